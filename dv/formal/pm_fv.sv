// Power manager proof: a gate is open whenever an arrival waits at its unit

`include "glc_defines.vh"

module glc_pm_fv (
    input clk,
    input rst_n,
    input [`GLC_PM_GATES-1:0] arrive,
    input [`GLC_PM_GATES-1:0] busy_reg,
    input [`GLC_PM_GATES-1:0] gate_en,
    input [`GLC_PM_UNITS-1:0] pm_unit_en,
    input [`GLC_NLINK-1:0] link_stall,
    input [`GLC_NLINK-1:0] link_standby,
    input cfg_pm_gate_en
);

  localparam GATES = `GLC_PM_GATES;
  localparam BANKS = `GLC_TRK_BANKS;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // Arrivals and stall one cycle back
  reg [GATES-1:0] arrive_last_reg;
  reg [GATES-1:0] gate_last_reg;
  reg [`GLC_NLINK-1:0] stall_last_reg;
  reg checked_reg;
  always @(posedge clk) begin
    arrive_last_reg <= arrive;
    gate_last_reg <= gate_en;
    stall_last_reg <= link_stall;
    checked_reg <= rst_n;
  end

  wire [GATES-1:0] link_settled = {{(GATES - `GLC_PM_LINK0 - `GLC_NLINK) {1'b0}},
      link_stall & stall_last_reg, {`GLC_PM_LINK0{1'b0}}};
  wire [GATES-1:0] link_mask = {{(GATES - `GLC_PM_LINK0 - `GLC_NLINK) {1'b0}},
      {`GLC_NLINK{1'b1}}, {`GLC_PM_LINK0{1'b0}}};

  // The unit enables are the gates, then the HT banks, then the RT banks
  wire [BANKS-1:0] ht_banks = pm_unit_en[GATES+:BANKS];
  wire [BANKS-1:0] rt_banks = pm_unit_en[GATES+BANKS+:BANKS];

  a_gate_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) (arrive & ~gate_en) == '0);
  a_gate_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) !checked_reg || (arrive_last_reg & ~gate_en) == '0);
  a_gate_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (busy_reg & ~gate_en) == '0);
  a_link_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !checked_reg || (link_mask & ~gate_en & ~link_settled) == '0);
  a_unit_gates :
  assert property (@(posedge clk) pm_unit_en[GATES-1:0] == gate_en);
  // Bank bits follow their tracker's gate a cycle late
  a_ht_banks :
  assert property (@(posedge clk) disable iff (!rst_n) !checked_reg || gate_last_reg[`GLC_PM_HT] || ht_banks == '0);
  a_rt_banks :
  assert property (@(posedge clk) disable iff (!rst_n) !checked_reg || gate_last_reg[`GLC_PM_RT] || rt_banks == '0);
  a_reset_open :
  assert property (@(posedge clk) rst_n || gate_en == {GATES{1'b1}});

  always @(posedge clk) begin
    if (rst_n) begin
      c_gated : cover (cfg_pm_gate_en && gate_en != {GATES{1'b1}});
      c_arrival_wakes : cover (arrive[`GLC_PM_HT] && !busy_reg[`GLC_PM_HT] && arrive_last_reg == '0);
    end
  end

endmodule

bind glc_pm glc_pm_fv u_pm_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .arrive        (arrive),
    .busy_reg      (busy_reg),
    .gate_en       (gate_en),
    .pm_unit_en    (pm_unit_en),
    .link_stall    (link_stall),
    .link_standby  (link_standby),
    .cfg_pm_gate_en(cfg_pm_gate_en)
);
