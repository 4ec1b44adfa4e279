`verilator_config
// Lint waivers, each with its reason
// The simulation model of the clock gate is a latch by design; synthesis uses the library gate
lint_off -rule LATCH -file "*rtl/common/glc_clock_gate.v"
