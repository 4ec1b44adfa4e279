`include "glc_defines.vh"

// Power manager. It watches the units' idle outputs and the valids that
// arrive at each gated unit, and drives one clock enable per gated unit: an
// enable is up while an arrival is waiting at the unit, while the unit is
// busy, and for a hold time after both. The instance counts as idle once
// every unit has been idle for the instance idle time, and then every link
// may enter standby. Lines armed in the push engine are not work and stay
// armed. Quiesce stops new socket requests and reports quiesced once every
// unit that can hold traffic is idle.
module glc_pm (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // Configuration
    input  wire                                    cfg_quiesce,
    input  wire                                    cfg_pm_gate_en,
    input  wire                                    cfg_pm_stby_en,
    input  wire [                             7:0] cfg_pm_hold,
    input  wire [                            15:0] cfg_pm_idle,
    input  wire [                            15:0] cfg_pm_link_idle,
    input  wire                                    cfg_write,
    input  wire [                  `GLC_NLINK-1:0] cfg_link_en,
    input  wire [                  `GLC_NLINK-1:0] cfg_link_failed,
    // Idle outputs of the units
    input  wire                                    sp_idle,
    input  wire                                    rt_idle,
    input  wire                                    ht_idle,
    input  wire                                    dir_idle,
    input  wire                                    msg_idle,
    input  wire                                    rtr_idle,
    input  wire [                  `GLC_NLINK-1:0] link_idle,
    input  wire                                    push_idle,
    input  wire                                    push_busy,
    input  wire [                  `GLC_NLINK-1:0] link_standby,
    input  wire [                  `GLC_NLINK-1:0] link_stall,
    // Arrivals at the gated units
    input  wire [             `GLC_PM_HT_IN_W-1:0] ht_arrive,
    input  wire [             `GLC_PM_RT_IN_W-1:0] rt_arrive,
    input  wire [            `GLC_PM_DIR_IN_W-1:0] dir_arrive,
    input  wire [            `GLC_PM_MSG_IN_W-1:0] msg_arrive,
    input  wire [            `GLC_PM_RTR_IN_W-1:0] rtr_arrive,
    input  wire [`GLC_NLINK*`GLC_PM_LINK_IN_W-1:0] link_arrive,
    input  wire [           `GLC_PM_PUSH_IN_W-1:0] push_arrive,
    // Entry bank enables of the trackers
    input  wire [              `GLC_TRK_BANKS-1:0] ht_bank_en,
    input  wire [              `GLC_TRK_BANKS-1:0] rt_bank_en,
    // Outputs
    output wire [               `GLC_PM_UNITS-1:0] pm_unit_en,
    output wire [                  `GLC_NLINK-1:0] pm_link_stby_allow,
    output wire                                    pm_quiesce,
    output wire                                    pm_quiesced,
    output wire                                    pm_inst_idle,
    output wire [              `GLC_PM_IDLE_W-1:0] pm_unit_idle
);

  localparam NL = `GLC_NLINK;
  localparam GATES = `GLC_PM_GATES;
  localparam HOLD_W = `GLC_PM_HOLD_W;
  localparam LIN_W = `GLC_PM_LINK_IN_W;

  // Quiesce
  reg quiesce_reg;
  reg quiesce_seen_reg;
  reg quiesced_reg;

  // Idle detection
  reg [`GLC_PM_IDLE_W-1:0] unit_idle_reg;
  reg all_idle_reg;
  reg [15:0] idle_count_reg;
  reg inst_idle_reg;
  reg [NL*16-1:0] link_quiet_reg;
  reg [NL-1:0] allow_reg;

  // Clock enables
  reg [GATES-1:0] busy_reg;
  reg [GATES*HOLD_W-1:0] hold_reg;
  reg wake_all_reg;
  reg gate_en_reg;
  reg [NL-1:0] stall_prev_reg;
  reg [2*`GLC_TRK_BANKS-1:0] bank_en_reg;

  wire [NL-1:0] link_present = cfg_link_en & ~cfg_link_failed;
  wire [NL-1:0] link_idle_or_off = link_idle | ~link_present;

  // A line armed in the push engine is not work, a due push is
  wire all_idle = sp_idle && rt_idle && ht_idle && dir_idle && msg_idle && rtr_idle &&
      (&link_idle_or_off) && !push_busy;

  // The SP registers quiesce into its readies, so it can still take a
  // request or consult in the first cycle of pm_quiesce. Idle is therefore
  // sampled from the second cycle on, when that request is already in the
  // SP. Once set, quiesced no longer waits for the links, because init,
  // acks, credits and standby commands carry no messages. Table writes after
  // the poll are then not refused while a link finishes its init.
  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_reg      <= 1'b0;
      quiesce_seen_reg <= 1'b0;
      quiesced_reg     <= 1'b0;
    end else begin
      quiesce_reg <= cfg_quiesce;
      quiesce_seen_reg <= quiesce_reg;
      quiesced_reg <= quiesce_seen_reg && quiesce_reg && cfg_quiesce && sp_idle && rt_idle &&
          ht_idle && msg_idle && rtr_idle && (quiesced_reg || (&link_idle_or_off)) && push_idle;
    end
  end

  // Instance idle timer
  wire idle_count_full = (idle_count_reg == 16'hFFFF);
  wire inst_idle_next = all_idle_reg && (idle_count_reg >= cfg_pm_idle);

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_idle_reg  <= {`GLC_PM_IDLE_W{1'b0}};
      all_idle_reg   <= 1'b0;
      idle_count_reg <= 16'd0;
      inst_idle_reg  <= 1'b0;
    end else begin
      unit_idle_reg <= {
        push_idle, link_idle, rtr_idle, msg_idle, dir_idle, ht_idle, rt_idle, sp_idle
      };
      all_idle_reg <= all_idle;
      if (!all_idle_reg) idle_count_reg <= 16'd0;
      else if (!idle_count_full) idle_count_reg <= idle_count_reg + 1'b1;
      inst_idle_reg <= inst_idle_next;
    end
  end

  // Standby policy
  // Every link may sleep once the instance is idle. A link that carried
  // nothing for the link idle time may sleep earlier, unless that time is 0.
  integer k;
  reg [NL*16-1:0] link_quiet_next;
  reg [   NL-1:0] allow_next;
  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      if (!link_idle[k]) link_quiet_next[k*16+:16] = 16'd0;
      else if (link_quiet_reg[k*16+:16] == 16'hFFFF) link_quiet_next[k*16+:16] = 16'hFFFF;
      else link_quiet_next[k*16+:16] = link_quiet_reg[k*16+:16] + 1'b1;
      allow_next[k] = cfg_pm_stby_en && (inst_idle_reg || ((cfg_pm_link_idle != 16'd0) &&
          (link_quiet_reg[k*16+:16] >= cfg_pm_link_idle)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      link_quiet_reg <= {NL * 16{1'b0}};
      allow_reg <= {NL{1'b0}};
    end else begin
      link_quiet_reg <= link_quiet_next;
      allow_reg <= allow_next;
    end
  end

  // Busy and arrivals per gated unit
  wire [GATES-1:0] busy;
  wire [GATES-1:0] arrive;
  wire [GATES-1:0] unsettled;

  assign busy[`GLC_PM_HT] = !ht_idle;
  assign busy[`GLC_PM_RT] = !rt_idle;
  assign busy[`GLC_PM_DIR] = !dir_idle;
  assign busy[`GLC_PM_MSG] = !msg_idle;
  assign busy[`GLC_PM_RTR] = !rtr_idle;
  assign arrive[`GLC_PM_HT] = |ht_arrive;
  assign arrive[`GLC_PM_RT] = |rt_arrive;
  assign arrive[`GLC_PM_DIR] = |dir_arrive;
  assign arrive[`GLC_PM_MSG] = |msg_arrive;
  assign arrive[`GLC_PM_RTR] = |rtr_arrive;
  // The push engine's count and deadline compares run on the free clock, so
  // an armed line alone leaves its gate closed. Its arrivals are its own
  // input and compare registers, and quiesce, which drops its armed lines.
  assign busy[`GLC_PM_PUSH] = push_busy;
  assign arrive[`GLC_PM_PUSH] = (|push_arrive) || (quiesce_reg && !push_idle);

  // A link runs unless it sleeps with the router idle, or is held off
  genvar g;
  generate
    for (g = 0; g < NL; g = g + 1) begin : g_link
      assign busy[`GLC_PM_LINK0+g] = link_present[g] && (!link_standby[g] || !rtr_idle);
      assign arrive[`GLC_PM_LINK0+g] = |link_arrive[g*LIN_W+:LIN_W];

      // A sleeping link keeps probing the router with one low stall cycle in
      // three. Its gate closes only after two high cycles, so that it stops
      // with the router held off and with its own stall history true.
      assign unsettled[`GLC_PM_LINK0+g] = !(link_stall[g] && stall_prev_reg[g]);
    end
  endgenerate

  assign unsettled[`GLC_PM_LINK0-1:0] = {`GLC_PM_LINK0{1'b0}};
  assign unsettled[`GLC_PM_PUSH] = 1'b0;

  // Hold counters
  // A counter reloads while its unit is busy or has an arrival, and the
  // enable stays up until it runs out. The reload is at least 1, so a unit
  // that took an arrival is clocked again in the next cycle even with a
  // hold time of 0. The push engine always gets the reload of 1, because
  // its busy output covers every longer tail, and a longer hold after each
  // deadline would be counted in the idle duty.
  wire [HOLD_W-1:0] hold_reload = {1'b0, cfg_pm_hold} + 1'b1;
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  reg [GATES*HOLD_W-1:0] hold_next;
  integer u;
  always @(*) begin
    for (u = 0; u < GATES; u = u + 1) begin
      if (busy_reg[u] || arrive[u] || wake_all_reg)
        hold_next[u*HOLD_W+:HOLD_W] = (u == `GLC_PM_PUSH) ? HOLD_ONE : hold_reload;
      else if (hold_reg[u*HOLD_W+:HOLD_W] != {HOLD_W{1'b0}})
        hold_next[u*HOLD_W+:HOLD_W] = hold_reg[u*HOLD_W+:HOLD_W] - 1'b1;
      else hold_next[u*HOLD_W+:HOLD_W] = {HOLD_W{1'b0}};
    end
  end

  // After reset every unit runs for the longest hold
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {GATES{1'b1}};
      hold_reg <= {GATES * HOLD_W{1'b1}};
      wake_all_reg <= 1'b1;
      gate_en_reg <= 1'b1;
      stall_prev_reg <= {NL{1'b1}};
    end else begin
      busy_reg <= busy;
      hold_reg <= hold_next;
      wake_all_reg <= cfg_write;
      gate_en_reg <= cfg_pm_gate_en;
      stall_prev_reg <= link_stall;
    end
  end

  // Enables
  // The arrival term is combinational from the registers that hold the
  // valids outside the unit's gate, so the gate opens for the edge that
  // takes the arrival. Reset and a cleared gate enable open every gate. The
  // gate enable is taken a cycle late, which closes no gate early, because
  // the write that sets it raises wake_all_reg in the same cycle.
  reg [GATES-1:0] gate_en;
  always @(*) begin
    for (u = 0; u < GATES; u = u + 1) begin
      gate_en[u] = !rst_n || !gate_en_reg || arrive[u] || busy_reg[u] || wake_all_reg ||
          unsettled[u] || (hold_reg[u*HOLD_W+:HOLD_W] != {HOLD_W{1'b0}});
    end
  end

  // Bank clocks for the counters
  // A bank's clock runs only while its tracker's gate is open too. Only the
  // UNITn_EN counters read these bits, so they are registered and the
  // counts of the banks lag the gates by a cycle. The register resets to 0,
  // so that the counters, which count from the first cycle after reset, do
  // not count the last reset cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_en_reg <= {2 * `GLC_TRK_BANKS{1'b0}};
    end else begin
      bank_en_reg <= {
        rt_bank_en & {`GLC_TRK_BANKS{gate_en[`GLC_PM_RT]}},
        ht_bank_en & {`GLC_TRK_BANKS{gate_en[`GLC_PM_HT]}}
      };
    end
  end

  assign pm_unit_en = {bank_en_reg, gate_en};
  assign pm_link_stby_allow = allow_reg;
  assign pm_quiesce = quiesce_reg;
  assign pm_quiesced = quiesced_reg;
  assign pm_inst_idle = inst_idle_reg;
  assign pm_unit_idle = unit_idle_reg;

endmodule
