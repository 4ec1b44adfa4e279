// Link layer checks

`include "glc_defines.vh"

module glc_link_sva (
    input clk,
    input rst_n,
    input link_clear,
    input phy_tx_valid,
    input [`GLC_FLIT_W-1:0] phy_tx_flit,
    input rtr_link_valid,
    input stall_reg,
    input send_new,
    input [`GLC_SEQ_W-1:0] next_seq_reg,
    input [`GLC_SEQ_W-1:0] unacked,
    input [1:0] hold_count_reg,
    input hold_push,
    input hold_pop,
    input state_up,
    input phy_sleep,
    input phy_awake,
    input phy_wake_out,
    input awake_lost,
    input replay_write,
    input ev_link_standby,
    input rx_good,
    input [`GLC_CMD_W-1:0] rx_cmd,
    input stby_run,
    input stby_settled,
    input send_replay,
    input [`GLC_SEQ_W-1:0] read_ptr_reg,
    input [`GLC_SEQ_W-1:0] read_seq_reg,
    input read_valid_reg,
    input replay_active_reg,
    input link_rtr_valid,
    input [`GLC_RFLIT_W-1:0] link_rtr_flit,
    input rtr_link_free_valid,
    input [`GLC_VC_W-1:0] rtr_link_free_vc,
    input [`GLC_NVC*`GLC_CRD_W-1:0] crd_count_reg,
    input [15:0] initack_holdoff_reg,
    input [15:0] initack_holdoff_less_reg
);

  localparam SEQ_W = `GLC_SEQ_W;
  localparam [SEQ_W:0] BUF_FLITS = `GLC_BUF_FLITS;

  wire active = rst_n && !link_clear;

  // Reference CRC, zlib bit order
  function automatic [31:0] ref_crc(input [`GLC_CRC_DATA_W-1:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < `GLC_CRC_DATA_W / 8; i++) begin
      crc = crc ^ {24'd0, data[8*i+:8]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  wire [`GLC_CTRL_W-1:0] tx_ctrl = phy_tx_flit[`GLC_FL_CTRL];
  wire tx_payload = phy_tx_valid && (tx_ctrl[`GLC_C_KIND] == `GLC_KIND_PAYLOAD);
  wire [SEQ_W-1:0] tx_seq = tx_ctrl[`GLC_C_SEQ];

  // Sent flits
  a_tx_crc :
  assert property (@(posedge clk) disable iff (!active)
      phy_tx_valid |-> phy_tx_flit[`GLC_FL_CRC] == ref_crc(
      phy_tx_flit[`GLC_FL_CRC_DATA]
  ));

  // Highest sequence number sent so far
  logic [SEQ_W-1:0] top_seq_reg;
  logic top_valid_reg;
  always_ff @(posedge clk) begin
    if (!active) begin
      top_valid_reg <= 1'b0;
      top_seq_reg   <= '0;
    end else if (tx_payload && (!top_valid_reg || tx_seq == top_seq_reg + 1'b1)) begin
      top_valid_reg <= 1'b1;
      top_seq_reg   <= tx_seq;
    end
  end

  // A payload flit is the next new one or a replay within the window
  wire [SEQ_W-1:0] behind = top_seq_reg - tx_seq;
  a_seq_monotonic :
  assert property (@(posedge clk) disable iff (!active)
      tx_payload && top_valid_reg |-> tx_seq == top_seq_reg + 1'b1 || {1'b0, behind} < BUF_FLITS);
  a_seq_first :
  assert property (@(posedge clk) disable iff (!active)
      tx_payload && !top_valid_reg |-> tx_seq == '0);

  // Replay buffer and holding queue
  a_replay_bound :
  assert property (@(posedge clk) disable iff (!active) {1'b0, unacked} <= BUF_FLITS);
  a_replay_no_overflow :
  assert property (@(posedge clk) disable iff (!active) send_new |-> {1'b0, unacked} < BUF_FLITS);
  a_seq_step :
  assert property (@(posedge clk) disable iff (!active) send_new |=> next_seq_reg == $past(
      next_seq_reg
  ) + 1'b1);
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!active) hold_count_reg <= 2'd3);
  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!active)
      hold_push && !hold_pop |-> hold_count_reg < 2'd3);

  // The router registers the stall, so it sends nothing that a stall three
  // cycles earlier should have held
  logic [2:0] stall_hist_reg;
  always_ff @(posedge clk) begin
    if (!active) stall_hist_reg <= 3'b111;
    else stall_hist_reg <= {stall_hist_reg[1:0], stall_reg};
  end
  m_router_stall :
  assume property (@(posedge clk) disable iff (!active) rtr_link_valid |-> !stall_hist_reg[2]);

  // The flits held and those that the last four stall values still let the
  // router send never exceed four
  a_hold_pending :
  assert property (@(posedge clk) disable iff (!active)
      3'(hold_count_reg) + 3'(!stall_hist_reg[2]) + 3'(!stall_hist_reg[1]) + 3'(!stall_hist_reg[0]) +
      3'(!stall_reg) <= 3'd4);

  // Replay reads stay within the flits still held in the buffer, and no new
  // flit goes out while a replay runs
  wire [SEQ_W-1:0] read_behind = next_seq_reg - read_seq_reg;
  wire [SEQ_W-1:0] ptr_behind = next_seq_reg - read_ptr_reg;

  a_replay_in_buffer :
  assert property (@(posedge clk) disable iff (!active)
      read_valid_reg |-> read_behind != '0 && {1'b0, read_behind} <= BUF_FLITS);
  a_replay_pointer :
  assert property (@(posedge clk) disable iff (!active) replay_active_reg |-> {1'b0, ptr_behind} <= BUF_FLITS);
  a_replay_no_new :
  assert property (@(posedge clk) disable iff (!active) send_new |-> !replay_active_reg && !read_valid_reg);

  // Flits handed to the router and not yet freed, per VC. The router frees
  // only flits it was given, and the partner sends only within its credits.
  localparam CRD_W = `GLC_CRD_W;
  wire [`GLC_VC_W-1:0] rx_vc = link_rtr_flit[`GLC_FL_HDR] >> 6;
  logic [CRD_W-1:0] held_reg[`GLC_NVC];
  logic [CRD_W-1:0] freed_reg[`GLC_NVC];
  logic [CRD_W+3:0] held_total;
  always_comb begin
    held_total = '0;
    for (int v = 0; v < `GLC_NVC; v++) held_total += (CRD_W + 4)'(held_reg[v]);
  end
  always_ff @(posedge clk) begin
    for (int v = 0; v < `GLC_NVC; v++) begin
      if (!active) begin
        held_reg[v]  <= '0;
        freed_reg[v] <= '0;
      end else begin
        held_reg[v] <= held_reg[v] + CRD_W'(link_rtr_valid && rx_vc == v) -
            CRD_W'(rtr_link_free_valid && rtr_link_free_vc == v);
        if (rtr_link_free_valid && rtr_link_free_vc == v) freed_reg[v] <= freed_reg[v] + 1'b1;
      end
    end
  end

  m_free_held :
  assume property (@(posedge clk) disable iff (!active) rtr_link_free_valid |-> held_reg[rtr_link_free_vc] != '0);
  m_partner_credit :
  assume property (@(posedge clk) disable iff (!active) link_rtr_valid |-> held_total < (CRD_W + 4)'(BUF_FLITS));

  // Credits owed to the partner follow the frees exactly
  genvar g;
  generate
    for (g = 0; g < `GLC_NVC; g = g + 1) begin : g_vc
      a_credit_count :
      assert property (@(posedge clk) disable iff (!active) crd_count_reg[g*CRD_W+:CRD_W] == freed_reg[g]);
      a_credit_range :
      assert property (@(posedge clk) disable iff (!active) {1'b0, held_reg[g]} <= BUF_FLITS);
    end
  endgenerate

  // Standby and wake
  wire [`GLC_CMD_W-1:0] tx_cmd = tx_ctrl[`GLC_C_CMD];
  wire rx_awake = rx_good && (rx_cmd == `GLC_CMD_AWAKE);

  // phy_awake is registered on the way in, and the transmit register adds a
  // cycle
  a_no_tx_asleep :
  assert property (@(posedge clk) disable iff (!active) phy_tx_valid |-> $past(phy_awake, 2));
  a_no_payload_in_standby :
  assert property (@(posedge clk) disable iff (!active) tx_payload |-> $past(
      stby_run
  ) && !phy_sleep);
  a_cmd_idle_only :
  assert property (@(posedge clk) disable iff (!active) tx_payload |-> tx_cmd == `GLC_CMD_NONE);
  a_wake_held :
  assert property (@(posedge clk) disable iff (!active) $fell(
      phy_wake_out
  ) |-> $past(
      !state_up
  ) || ($past(
      rx_awake
  ) && $past(
      phy_wake_out, 2
  )));
  // A fall of phy_awake is a PHY fault only after a cycle without sleep
  a_awake_lost_fault :
  assert property (@(posedge clk) disable iff (!active)
      awake_lost |-> $past(phy_awake, 2) && !$past(phy_awake) && !$past(phy_sleep, 2));
  a_no_wake_asleep :
  assert property (@(posedge clk) disable iff (!active) !(phy_sleep && phy_wake_out));
  a_stby_entry :
  assert property (@(posedge clk) disable iff (!active) $rose(
      ev_link_standby
  ) |-> $past(
      stby_settled
  ) && $past(
      unacked == '0
  ) && $past(
      hold_count_reg == 2'd0
  ));
  a_stby_no_unacked :
  assert property (@(posedge clk) disable iff (!active) ev_link_standby |-> unacked == '0);
  a_stby_level :
  assert property (@(posedge clk) disable iff (!active) ev_link_standby == phy_sleep);

  // Reset, from its first cycle
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !phy_tx_valid && !phy_sleep && !phy_wake_out);
  a_reset_no_write :
  assert property (@(posedge clk) !rst_n |-> !replay_write);

  // The hold-off copy stays one below the INIT_ACK hold-off count
  a_holdoff_less :
  assert property (@(posedge clk) disable iff (!rst_n)
      initack_holdoff_less_reg == initack_holdoff_reg - 16'd1);

endmodule

// Standby controller: sleep is lowered only for a wake, a reset or when the
// link leaves up
module glc_link_stby_sva (
    input clk,
    input rst_n,
    input link_clear,
    input link_up,
    input sleep_reg,
    input owe_any,
    input wake_in_reg
);

  a_sleep_until_wake :
  assert property (@(posedge clk) disable iff (!rst_n || link_clear) $fell(
      sleep_reg
  ) |-> $past(
      !rst_n || link_clear || !link_up || owe_any || wake_in_reg
  ));

endmodule

bind glc_link glc_link_sva u_link_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_clear     (link_clear),
    .phy_tx_valid   (phy_tx_valid),
    .phy_tx_flit    (phy_tx_flit),
    .rtr_link_valid (rtr_link_valid),
    .stall_reg      (stall_reg),
    .send_new       (send_new),
    .next_seq_reg   (next_seq_reg),
    .unacked        (unacked),
    .hold_count_reg (hold_count_reg),
    .hold_push      (hold_push),
    .hold_pop       (hold_pop),
    .state_up       (state_up),
    .phy_sleep      (phy_sleep),
    .phy_awake      (phy_awake),
    .phy_wake_out   (phy_wake_out),
    .awake_lost     (awake_lost),
    .replay_write   (replay_write),
    .ev_link_standby(ev_link_standby),
    .rx_good        (rx_good),
    .rx_cmd         (rx_cmd),
    .stby_run       (stby_run),
    .stby_settled   (stby_settled),
    .send_replay    (send_replay),
    .read_ptr_reg   (read_ptr_reg),
    .read_seq_reg   (read_seq_reg),
    .read_valid_reg (read_valid_reg),
    .replay_active_reg(replay_active_reg),
    .link_rtr_valid (link_rtr_valid),
    .link_rtr_flit  (link_rtr_flit),
    .rtr_link_free_valid(rtr_link_free_valid),
    .rtr_link_free_vc(rtr_link_free_vc),
    .crd_count_reg  (crd_count_reg),
    .initack_holdoff_reg(initack_holdoff_reg),
    .initack_holdoff_less_reg(initack_holdoff_less_reg)
);

bind glc_link_stby glc_link_stby_sva u_link_stby_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_clear (link_clear),
    .link_up    (link_up),
    .sleep_reg  (sleep_reg),
    .owe_any    (owe_any),
    .wake_in_reg(wake_in_reg)
);
