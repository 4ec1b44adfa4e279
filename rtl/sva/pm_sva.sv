// Power manager checks

`include "glc_defines.vh"

module glc_pm_sva (
    input                     clk,
    input                     rst_n,
    input                     cfg_pm_stby_en,
    input                     cfg_pm_gate_en,
    input                     cfg_quiesce,
    input                     cfg_write,
    input                     inst_idle_reg,
    input                     all_idle_reg,
    input                     push_idle,
    input                     push_busy,
    input [   `GLC_NLINK-1:0] pm_link_stby_allow,
    input                     pm_quiesce,
    input                     pm_quiesced,
    input                     sp_idle,
    input                     rt_idle,
    input                     ht_idle,
    input                     msg_idle,
    input                     rtr_idle,
    input [   `GLC_NLINK-1:0] link_idle_or_off,
    input [`GLC_PM_GATES-1:0] gate_en,
    input [`GLC_PM_GATES-1:0] arrive,
    input [`GLC_PM_GATES-1:0] busy_reg,
    input [`GLC_PM_UNITS-1:0] pm_unit_en,
    input [`GLC_TRK_BANKS-1:0] ht_bank_en,
    input [`GLC_TRK_BANKS-1:0] rt_bank_en,
    input [`GLC_NLINK-1:0] link_stall
);

  localparam GATES = `GLC_PM_GATES;
  localparam BANKS = `GLC_TRK_BANKS;

  // Standby is allowed only while enabled, one cycle behind the register
  a_allow_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) |pm_link_stby_allow |-> $past(
      cfg_pm_stby_en
  ));

  // The instance is idle only after every unit was idle
  a_idle_needs_units :
  assert property (@(posedge clk) disable iff (!rst_n) inst_idle_reg |-> $past(all_idle_reg));

  // A due push counts as work, an armed line does not
  a_idle_no_push_due :
  assert property (@(posedge clk) disable iff (!rst_n) all_idle_reg |-> !$past(push_busy));

  // Quiesce drops the push engine's armed lines, so it opens the engine's
  // gate, and an armed line alone does not
  a_push_quiesce_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_quiesce && !push_idle |-> gate_en[`GLC_PM_PUSH]);
  a_push_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(push_busy) |-> gate_en[`GLC_PM_PUSH]);

  // Quiesced needs the request and idle units. Only its set waits for the
  // links, and it then holds until the release or a busy unit.
  wire units_idle = sp_idle && rt_idle && ht_idle && msg_idle && rtr_idle && push_idle;
  a_quiesced_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pm_quiesced |-> $past(
      cfg_quiesce && units_idle
  ));

  // The socket port can take one request in the first cycle of quiesce, so
  // its idle output counts only from the second
  a_quiesced_after_sp :
  assert property (@(posedge clk) disable iff (!rst_n) pm_quiesced |-> $past(pm_quiesce, 2));
  a_quiesced_links :
  assert property (@(posedge clk) disable iff (!rst_n) pm_quiesced && !$past(
      pm_quiesced
  ) |-> $past(
      &link_idle_or_off
  ));
  a_quiesced_holds :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pm_quiesced && cfg_quiesce && units_idle
  ) |-> pm_quiesced);

  // With gating off every gate is open from the next cycle, and a write
  // opens every gate in the cycle after it
  a_gating_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(cfg_pm_gate_en) |-> &gate_en);
  a_write_opens :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(cfg_write) |-> &gate_en);

  // No valid reaches a gated unit: the gate is open in the cycle of an
  // arrival and in the next one, and while the unit was busy
  a_gate_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) (arrive & ~gate_en) == '0);
  a_gate_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> ($past(arrive) & ~gate_en) == '0);
  a_gate_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (busy_reg & ~gate_en) == '0);

  // A link gate closes only after two cycles of high stall
  genvar g;
  generate
    for (g = 0; g < `GLC_NLINK; g = g + 1) begin : g_link
      a_link_settled :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && !gate_en[`GLC_PM_LINK0+g] |-> link_stall[g] && $past(link_stall[g]));
    end
  endgenerate

  // Bank clocks are counted a cycle late and only under their tracker's
  // gate, and reset opens every gate
  a_unit_gates :
  assert property (@(posedge clk) pm_unit_en[GATES-1:0] == gate_en);
  a_ht_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> pm_unit_en[GATES+:BANKS] == $past(ht_bank_en & {BANKS{gate_en[`GLC_PM_HT]}}));
  a_rt_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> pm_unit_en[GATES+BANKS+:BANKS] == $past(rt_bank_en & {BANKS{gate_en[`GLC_PM_RT]}}));
  a_reset_open :
  assert property (@(posedge clk) !rst_n |-> &gate_en);

  // Covers
  c_idle :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(inst_idle_reg));
  c_gated :
  cover property (@(posedge clk) disable iff (!rst_n) !(&gate_en));
  c_idle_armed :
  cover property (@(posedge clk) disable iff (!rst_n) inst_idle_reg && !push_idle);

endmodule

bind glc_pm glc_pm_sva u_pm_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_pm_stby_en    (cfg_pm_stby_en),
    .cfg_pm_gate_en    (cfg_pm_gate_en),
    .cfg_quiesce       (cfg_quiesce),
    .cfg_write         (cfg_write),
    .inst_idle_reg     (inst_idle_reg),
    .all_idle_reg      (all_idle_reg),
    .push_idle         (push_idle),
    .push_busy         (push_busy),
    .pm_link_stby_allow(pm_link_stby_allow),
    .pm_quiesce        (pm_quiesce),
    .pm_quiesced       (pm_quiesced),
    .sp_idle           (sp_idle),
    .rt_idle           (rt_idle),
    .ht_idle           (ht_idle),
    .msg_idle          (msg_idle),
    .rtr_idle          (rtr_idle),
    .link_idle_or_off  (link_idle_or_off),
    .gate_en           (gate_en),
    .arrive            (arrive),
    .busy_reg          (busy_reg),
    .pm_unit_en        (pm_unit_en),
    .ht_bank_en        (ht_bank_en),
    .rt_bank_en        (rt_bank_en),
    .link_stall        (link_stall)
);
