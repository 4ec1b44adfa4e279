// Link layer proof: replay window, replay pointer, holding queue, credit
// counts and standby states, in the single-expression form that the proof
// reads

`include "glc_defines.vh"

module glc_link_fv (
    input clk,
    input rst_n,
    input link_clear,
    input rtr_link_valid,
    input stall_reg,
    input send_new,
    input send_replay,
    input [`GLC_SEQ_W-1:0] next_seq_reg,
    input [`GLC_SEQ_W-1:0] unacked,
    input [`GLC_SEQ_W-1:0] read_ptr_reg,
    input [`GLC_SEQ_W-1:0] read_seq_reg,
    input read_valid_reg,
    input replay_active_reg,
    input [1:0] hold_count_reg,
    input hold_push,
    input hold_pop,
    input link_rtr_valid,
    input [`GLC_RFLIT_W-1:0] link_rtr_flit,
    input rtr_link_free_valid,
    input [`GLC_VC_W-1:0] rtr_link_free_vc,
    input [`GLC_NVC*`GLC_CRD_W-1:0] crd_count_reg,
    input phy_sleep,
    input state_train
);

  localparam SEQ_W = `GLC_SEQ_W;
  localparam CRD_W = `GLC_CRD_W;
  localparam [SEQ_W:0] BUF_FLITS = `GLC_BUF_FLITS;

  wire active = rst_n && !link_clear;

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // Stall registered by the router and seen three cycles before its flit
  reg [2:0] stall_hist_reg;
  always @(posedge clk) begin
    if (!active) stall_hist_reg <= 3'b111;
    else stall_hist_reg <= {stall_hist_reg[1:0], stall_reg};
  end

  // Flits handed to the router and not yet freed, per VC
  wire [`GLC_VC_W-1:0] rx_vc = link_rtr_flit[`GLC_FL_HDR] >> 6;
  wire [`GLC_NVC*CRD_W-1:0] held;
  wire [`GLC_NVC*CRD_W-1:0] freed;
  reg [CRD_W+3:0] held_total;
  integer v;
  always @(*) begin
    held_total = '0;
    for (v = 0; v < `GLC_NVC; v = v + 1) held_total = held_total + held[v*CRD_W+:CRD_W];
  end

  genvar g;
  generate
    for (g = 0; g < `GLC_NVC; g = g + 1) begin : g_count
      reg [CRD_W-1:0] held_reg;
      reg [CRD_W-1:0] freed_reg;
      wire deliver = link_rtr_valid && rx_vc == g;
      wire free = rtr_link_free_valid && rtr_link_free_vc == g;
      always @(posedge clk) begin
        if (!active) begin
          held_reg  <= '0;
          freed_reg <= '0;
        end else begin
          held_reg  <= held_reg + deliver - free;
          freed_reg <= freed_reg + free;
        end
      end
      assign held[g*CRD_W+:CRD_W]  = held_reg;
      assign freed[g*CRD_W+:CRD_W] = freed_reg;
    end
  endgenerate

  // Interface rules
  always @(posedge clk) begin
    if (active) begin
      m_router_stall : assume (!rtr_link_valid || !stall_hist_reg[2]);
      m_free_held : assume (!rtr_link_free_valid || held[rtr_link_free_vc*CRD_W+:CRD_W] != '0);
      m_partner_credit : assume (!link_rtr_valid || held_total < BUF_FLITS);
    end
  end

  // Replay window and pointer
  wire [SEQ_W-1:0] read_behind = next_seq_reg - read_seq_reg;
  wire [SEQ_W-1:0] ptr_behind = next_seq_reg - read_ptr_reg;

  a_replay_bound :
  assert property (@(posedge clk) disable iff (!active) {1'b0, unacked} <= BUF_FLITS);
  a_replay_no_overflow :
  assert property (@(posedge clk) disable iff (!active) !send_new || {1'b0, unacked} < BUF_FLITS);
  a_replay_in_buffer :
  assert property (@(posedge clk) disable iff (!active)
      !read_valid_reg || (read_behind != '0 && {1'b0, read_behind} <= BUF_FLITS));
  a_replay_pointer :
  assert property (@(posedge clk) disable iff (!active)
      !replay_active_reg || {1'b0, ptr_behind} <= BUF_FLITS);
  a_replay_no_new :
  assert property (@(posedge clk) disable iff (!active) !(send_new && (replay_active_reg || read_valid_reg)));

  // Holding queue. The flits held and those that the last four stall values
  // still let the router send never exceed four, which the induction needs.
  a_hold_pending :
  assert property (@(posedge clk) disable iff (!active)
      {1'b0, hold_count_reg} + !stall_hist_reg[2] + !stall_hist_reg[1] + !stall_hist_reg[0] +
      !stall_reg <= 3'd4);
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!active) hold_count_reg <= 2'd3);
  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!active) !(hold_push && !hold_pop) || hold_count_reg < 2'd3);

  // Credits owed to the partner follow the frees exactly
  generate
    for (g = 0; g < `GLC_NVC; g = g + 1) begin : g_vc
      a_credit_count :
      assert property (@(posedge clk) disable iff (!active) crd_count_reg[g*CRD_W+:CRD_W] == freed[g*CRD_W+:CRD_W]);
      a_credit_range :
      assert property (@(posedge clk) disable iff (!active) {1'b0, held[g*CRD_W+:CRD_W]} <= BUF_FLITS);
    end
  endgenerate

  // A sleeping link is up, or went down in this cycle
  a_sleep_not_train :
  assert property (@(posedge clk) disable iff (!active) !(phy_sleep && state_train));

  // Covers
  always @(posedge clk) begin
    if (active) begin
      c_replay_full : cover ({1'b0, unacked} == BUF_FLITS);
      c_replay_send : cover (send_replay);
      c_hold_full : cover (hold_count_reg == 2'd3);
      c_credit : cover (rtr_link_free_valid);
    end
  end

endmodule

bind glc_link glc_link_fv u_link_fv (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_clear       (link_clear),
    .rtr_link_valid   (rtr_link_valid),
    .stall_reg        (stall_reg),
    .send_new         (send_new),
    .send_replay      (send_replay),
    .next_seq_reg     (next_seq_reg),
    .unacked          (unacked),
    .read_ptr_reg     (read_ptr_reg),
    .read_seq_reg     (read_seq_reg),
    .read_valid_reg   (read_valid_reg),
    .replay_active_reg(replay_active_reg),
    .hold_count_reg   (hold_count_reg),
    .hold_push        (hold_push),
    .hold_pop         (hold_pop),
    .link_rtr_valid   (link_rtr_valid),
    .link_rtr_flit    (link_rtr_flit),
    .rtr_link_free_valid(rtr_link_free_valid),
    .rtr_link_free_vc (rtr_link_free_vc),
    .crd_count_reg    (crd_count_reg),
    .phy_sleep        (phy_sleep),
    .state_train      (state_train)
);

// Standby controller: sleep follows the state, wake only in a wake, and
// the sleep of the cycle before never stands beside normal operation
module glc_link_stby_fv (
    input clk,
    input rst_n,
    input link_clear,
    input link_up,
    input [2:0] state_reg,
    input sleep_reg,
    input sleep_seen_reg,
    input wake_out_reg,
    input wake_armed_reg
);

  localparam [2:0] STBY_RUN = 3'd0;
  localparam [2:0] STBY_SLEEP = 3'd3;
  localparam [2:0] STBY_WAKE = 3'd4;

  always @(posedge clk) begin
    if (rst_n && !link_clear) begin
      a_sleep_state : assert (sleep_reg == (state_reg == STBY_SLEEP));
      a_sleep_seen_run : assert (!(sleep_seen_reg && link_up && state_reg == STBY_RUN));
      a_wake_state : assert (!wake_out_reg || state_reg == STBY_WAKE);
      a_wake_armed : assert (!(wake_armed_reg && sleep_seen_reg));
    end
  end

endmodule

bind glc_link_stby glc_link_stby_fv u_link_stby_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_clear    (link_clear),
    .link_up       (link_up),
    .state_reg     (state_reg),
    .sleep_reg     (sleep_reg),
    .sleep_seen_reg(sleep_seen_reg),
    .wake_out_reg  (wake_out_reg),
    .wake_armed_reg(wake_armed_reg)
);
