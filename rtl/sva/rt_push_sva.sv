// Requester tracker push checks

`include "glc_defines.vh"

module glc_rt_push_sva (
    input clk,
    input rst_n,
    input [3*`GLC_RT_ENTRIES-1:0] entry_state,
    input [`GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,
    input [`GLC_RT_ENTRIES-1:0] hit_open,
    input [`GLC_RT_ENTRIES-1:0] freeing,
    input alloc_valid,
    input alloc_local,
    input [`GLC_RT_IDX_W-1:0] alloc_index,
    input [2:0] alloc_state,
    input [`GLC_LADDR_W-1:0] sp_rt_req_addr,
    input rt_sp_snp_valid,
    input rt_sp_snp_ready,
    input rt_sp_snp_op,
    input [`GLC_LADDR_W-1:0] rt_sp_snp_addr,
    input push_valid,
    input [`GLC_LADDR_W-1:0] push_addr,
    input [`GLC_TAG_W-1:0] push_tag,
    input push_serve,
    input rt_msg_rsp_valid,
    input rt_msg_rsp_ready,
    input [`GLC_OP_W-1:0] rt_msg_rsp_op,
    input [`GLC_SOCK_W-1:0] rt_msg_rsp_dest,
    input [`GLC_TAG_W-1:0] rt_msg_rsp_tag,
    input [`GLC_FLAGS_W-1:0] rt_msg_rsp_flags,
    input rt_idle
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam A = `GLC_LADDR_W;
  localparam T = `GLC_TAG_W;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;

  function automatic bit line_active(input [A-1:0] addr, input [W-1:0] self);
    line_active = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (i[W-1:0] != self && entry_state[3*i+:3] != ST_IDLE && entry_addr[A*i+:A] == addr &&
          !freeing[i]) begin
        line_active = 1'b1;
      end
    end
  endfunction

  function automatic bit line_hit_open(input [A-1:0] addr);
    line_hit_open = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (hit_open[i] && entry_addr[A*i+:A] == addr) begin
        line_hit_open = 1'b1;
      end
    end
  endfunction

  // A hit starts only on a line without entries, and then owns the line
  a_hit_alone :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_local |-> !line_active(
      sp_rt_req_addr, alloc_index
  ));
  a_hit_owns_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && line_hit_open(
      sp_rt_req_addr
  ) |-> alloc_state == ST_WAIT);

  // No SnpInv reaches the socket for a line whose hit data is still on its way
  reg snp_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      snp_held <= 1'b0;
    end else begin
      snp_held <= rt_sp_snp_valid && !rt_sp_snp_ready;
    end
  end
  wire snp_new = rt_sp_snp_valid && !snp_held;
  a_snoop_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_new && rt_sp_snp_op == `GLC_MSNP_INV |-> !line_hit_open(
      rt_sp_snp_addr
  ));

  // Exactly one PushAck for each PushData, by home and home entry
  reg [`GLC_NSOCK*(1<<T)-1:0] owed;
  wire pushack = rt_msg_rsp_valid && rt_msg_rsp_ready && rt_msg_rsp_op == `GLC_OP_PUSH_ACK;
  wire [`GLC_SOCK_W+T-1:0] push_key = {push_addr[`GLC_HOME_MSB:`GLC_HOME_LSB], push_tag};
  wire [`GLC_SOCK_W+T-1:0] ack_key = {rt_msg_rsp_dest, rt_msg_rsp_tag};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (pushack) owed[ack_key] <= 1'b0;
      if (push_valid) owed[push_key] <= 1'b1;
    end
  end

  // Pushes that served the socket's own RdShared, by the same key
  reg [`GLC_NSOCK*(1<<T)-1:0] served;

  always @(posedge clk) begin
    if (!rst_n) begin
      served <= '0;
    end else if (push_valid) begin
      served[push_key] <= push_serve;
    end
  end

  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !owed[push_key]);
  a_pushack_owed :
  assert property (@(posedge clk) disable iff (!rst_n) pushack |-> owed[ack_key]);

  // LATE exactly on the PushAck of a push that served a read, and always with KEPT
  a_pushack_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      pushack && owed[ack_key] |-> rt_msg_rsp_flags[`GLC_FLAG_LATE] == served[ack_key]);
  a_pushack_late_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pushack && rt_msg_rsp_flags[`GLC_FLAG_LATE] |-> rt_msg_rsp_flags[`GLC_FLAG_KEPT]);

  a_pushack_at_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rt_idle |-> owed == '0);

endmodule

bind glc_rt glc_rt_push_sva u_rt_push_sva (
    .clk(clk),
    .rst_n(rst_n),
    .entry_state(entry_state),
    .entry_addr(entry_addr),
    .hit_open(hit_open),
    .freeing(freeing),
    .alloc_valid(alloc_valid),
    .alloc_local(alloc_local),
    .alloc_index(alloc_index),
    .alloc_state(alloc_state),
    .sp_rt_req_addr(sp_rt_req_addr),
    .rt_sp_snp_valid(rt_sp_snp_valid),
    .rt_sp_snp_ready(rt_sp_snp_ready),
    .rt_sp_snp_op(rt_sp_snp_op),
    .rt_sp_snp_addr(rt_sp_snp_addr),
    .push_valid(push_valid),
    .push_addr(push_addr),
    .push_tag(push_tag),
    .push_serve(push_serve),
    .rt_msg_rsp_valid(rt_msg_rsp_valid),
    .rt_msg_rsp_ready(rt_msg_rsp_ready),
    .rt_msg_rsp_op(rt_msg_rsp_op),
    .rt_msg_rsp_dest(rt_msg_rsp_dest),
    .rt_msg_rsp_tag(rt_msg_rsp_tag),
    .rt_msg_rsp_flags(rt_msg_rsp_flags),
    .rt_idle(rt_idle)
);
