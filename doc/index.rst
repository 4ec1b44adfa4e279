=======================
glaucodot-ccb documents
=======================

* `Bridge interface specification <interface.rst>`_ gives everything seen at
  the ports: socket channels and rules, the link flit format and behaviour,
  registers, errors and reset.
* `Bridge microarchitecture <architecture.rst>`_ explains the units, their
  pipelines and budgets, and fixes the signals between them.
* `Register map <registers.rst>`_ is generated from the register description.
* `Protocol models <models.rst>`_ gives what the protocol models check, what
  they leave out and what they found.
* `Design review <design_review.rst>`_ lists the faults found in the plan and
  the test that covers each.
* `Test plan <test_plan.rst>`_ lists every test target, what it covers and
  the tests that wait for features not built yet.
