// Requester tracker checks

`include "glc_defines.vh"

module glc_rt_sva (
    input clk,
    input rst_n,
    input [3*`GLC_RT_ENTRIES-1:0] entry_state,
    input [`GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,
    input [`GLC_RT_ENTRIES-1:0] need_data,
    input send_load,
    input [`GLC_RT_IDX_W-1:0] send_index,
    input bypass,
    input [`GLC_RT_IDX_W-1:0] req_index,
    input [`GLC_LADDR_W-1:0] sp_rt_req_addr,
    input [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    input wb_issue,
    input [`GLC_RT_IDX_W-1:0] wb_index,
    input ack_send,
    input [`GLC_RT_IDX_W-1:0] ack_index,
    input grant_in,
    input grant_write,
    input [`GLC_RT_IDX_W-1:0] dat_index,
    input upgrade_ok,
    input [`GLC_RT_IDX_W-1:0] rsp_index,
    input sp_rt_rsp_done,
    input [`GLC_TAG_W-1:0] sp_rt_rsp_done_tag,
    input [1:0] sp_rt_dat_done,
    input [2*`GLC_TAG_W-1:0] sp_rt_dat_done_tag,
    input rt_msg_req_valid,
    input rt_msg_req_ready,
    input [`GLC_OP_W-1:0] rt_msg_req_op,
    input [`GLC_TAG_W-1:0] rt_msg_req_tag,
    input [`GLC_LADDR_W-1:0] rt_msg_req_addr,
    input rd_issue,
    input [`GLC_RT_IDX_W-1:0] rd_index,
    input alloc_valid,
    input alloc_local,
    input pb_take,
    input [2:0] snp_state[`GLC_SNP_SLOTS],
    input [`GLC_SNP_SLOTS-1:0] snp_inv,
    input [`GLC_SNP_SLOTS*`GLC_LADDR_W-1:0] snp_addr,
    input push_valid,
    input push_serve,
    input push_serve_slot,
    input [`GLC_TRK_BANKS-1:0] line_bank,
    input [`GLC_RT_IDX_W-1:0] push_serve_index,
    input served_error,
    input snp_read_grant,
    input [1:0] lane_valid,
    input [1:0] lane_is_wb,
    input [2*`GLC_TAG_W-1:0] lane_tag,
    input [1:0] spare_wb,
    input [2*`GLC_TAG_W-1:0] spare_tag,
    input [1:0] stage_valid,
    input [`GLC_RT_IDX_W-1:0] stage_index0,
    input [`GLC_RT_IDX_W-1:0] stage_index1,
    input rt_idle
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;

  // Entry states, as in the tracker
  localparam [2:0] ST_SENT = 3'd3;
  localparam [2:0] ST_RETRY = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_ACK = 3'd6;

  // Snoop slot states, as in the snoop unit
  localparam [2:0] SNP_MATCH = 3'd1;
  localparam [2:0] SNP_SEND = 3'd2;
  localparam [2:0] SNP_WAIT = 3'd3;

  function automatic bit line_taken(input [`GLC_LADDR_W-1:0] addr, input [W-1:0] self);
    line_taken = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (i[W-1:0] != self && entry_addr[A*i+:A] == addr &&
          (entry_state[3*i+:3] == ST_SENT || entry_state[3*i+:3] == ST_RETRY ||
           entry_state[3*i+:3] == ST_DONE || entry_state[3*i+:3] == ST_ACK)) begin
        line_taken = 1'b1;
      end
    end
  endfunction

  // One transaction per line toward the homes
  a_one_per_line_send :
  assert property (@(posedge clk) disable iff (!rst_n) send_load |-> !line_taken(
      entry_addr[A*send_index+:A], send_index
  ));
  a_one_per_line_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> !line_taken(
      sp_rt_req_addr, req_index
  ));
  a_one_per_line_wb :
  assert property (@(posedge clk) disable iff (!rst_n) wb_issue |-> !line_taken(
      entry_addr[A*wb_index+:A], wb_index
  ));

  // Done strobes seen since the grant, kept here apart from the tracker
  reg [N-1:0] rsp_seen;
  reg [N-1:0] dat_seen;
  reg [N-1:0] granted;
  reg [N-1:0] served;
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_seen <= '0;
      dat_seen <= '0;
      granted  <= '0;
      served   <= '0;
    end else begin
      if (sp_rt_rsp_done) rsp_seen[sp_rt_rsp_done_tag[W-1:0]] <= 1'b1;
      if (sp_rt_dat_done[0]) dat_seen[sp_rt_dat_done_tag[W-1:0]] <= 1'b1;
      if (sp_rt_dat_done[1]) dat_seen[sp_rt_dat_done_tag[T+:W]] <= 1'b1;
      // A read already served from a push keeps what the socket took
      if (grant_in && !served[dat_index]) begin
        rsp_seen[dat_index] <= 1'b0;
        dat_seen[dat_index] <= 1'b0;
      end
      if (grant_in) granted[dat_index] <= 1'b1;
      if (push_serve) begin
        rsp_seen[push_serve_index] <= 1'b0;
        dat_seen[push_serve_index] <= 1'b0;
        served[push_serve_index]   <= 1'b1;
      end
      if (alloc_valid) begin
        rsp_seen[req_index] <= 1'b0;
        dat_seen[req_index] <= 1'b0;
        granted[req_index]  <= alloc_local;
        served[req_index]   <= 1'b0;
      end
      if (upgrade_ok) begin
        rsp_seen[rsp_index] <= 1'b0;
        dat_seen[rsp_index] <= 1'b0;
        granted[rsp_index]  <= 1'b1;
      end
      // An ErrRsp ends a read that a push served, without CompAck
      if (served_error) granted[rsp_index] <= 1'b1;
      if (ack_send) granted[ack_index] <= 1'b0;
    end
  end

  // CompAck only after the socket took the completion and the last beat
  a_ack_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_send |-> granted[ack_index] && rsp_seen[ack_index] &&
      (dat_seen[ack_index] || !need_data[ack_index]));

  // Request register holds until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_msg_req_valid && !rt_msg_req_ready |=> rt_msg_req_valid &&
      $stable(
      {rt_msg_req_op, rt_msg_req_tag, rt_msg_req_addr}
  ));

  // The line write of the cycle is a grant's data or a push decided as a
  // serve. Such a push writes its slot even when the entry leaves its open
  // read in the compare cycle and the serve turns into a drop. The home's data
  // for a read that a push has served is granted and not written.
  wire line_write = grant_write || push_serve_slot;
  wire [`GLC_RT_IDX_W-1:0] line_index = push_serve_slot ? push_serve_index : dat_index;

  // A line buffer read never shares its bank with the line write of the cycle
  a_read_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_write && rd_issue |-> line_index[`GLC_TRK_BANK_W-1:0] != rd_index[`GLC_TRK_BANK_W-1:0]);

  // The registered bank of the line write is the bank that the write takes
  a_line_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_bank == (line_write ? 4'b0001 << line_index[`GLC_TRK_BANK_W-1:0] : 4'b0000));
  // The home's data for a read that a push has served is not written, so a
  // WriteBack's beats on the same tag stay in the slot
  a_served_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) grant_write |-> !served[dat_index]);
  // Intake pauses while a push is compared, so no grant meets the push's
  // decision and the line buffer takes one line write a cycle
  a_push_decide_alone :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !grant_in);

  // A WriteBack beat that the socket port counts as delivered may still wait
  // in a data input register or the line buffer's stage. No WriteBack or
  // held-copy read of its slot may pass it.
  function automatic bit beat_waits(input [W-1:0] index);
    beat_waits = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (lane_valid[k] && lane_is_wb[k] && lane_tag[k*T+:W] == index) beat_waits = 1'b1;
      if (spare_wb[k] && spare_tag[k*T+:W] == index) beat_waits = 1'b1;
    end
    if (stage_valid[0] && stage_index0 == index) beat_waits = 1'b1;
    if (stage_valid[1] && stage_index1 == index) beat_waits = 1'b1;
  endfunction

  a_wb_read_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue && (wb_issue || snp_read_grant) |-> !beat_waits(
      rd_index
  ));

  // A SnpInv is open from its intake until the socket's answer is in, or until
  // its check answers it without the socket. An Upgrade that the socket sends
  // meanwhile has lost its copy once the socket takes the SnpInv.
  function automatic bit inv_open(input [A-1:0] addr);
    inv_open = 1'b0;
    for (int s = 0; s < `GLC_SNP_SLOTS; s++) begin
      if (snp_inv[s] && snp_addr[A*s+:A] == addr &&
          (snp_state[s] == SNP_MATCH || snp_state[s] == SNP_SEND || snp_state[s] == SNP_WAIT)) begin
        inv_open = 1'b1;
      end
    end
  endfunction

  wire upgrade_open = alloc_valid && sp_rt_req_op == `GLC_SREQ_UPGRADE && inv_open(sp_rt_req_addr);

  // Entries allocated as such an Upgrade
  reg [N-1:0] upgrade_lost;
  always @(posedge clk) begin
    if (!rst_n) begin
      upgrade_lost <= '0;
    end else if (alloc_valid) begin
      upgrade_lost[req_index] <= upgrade_open;
    end
  end

  // Such an Upgrade goes to the home as RdOwn, resends included
  a_open_inv_upgrade_rd_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_msg_req_valid && upgrade_lost[rt_msg_req_tag[W-1:0]] |-> rt_msg_req_op == `GLC_OP_RD_OWN);

  // and drops a pushed line instead of taking it
  a_open_inv_upgrade_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) upgrade_open |-> !pb_take);

  // A beat held at the input keeps the tracker busy
  a_dat_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_valid |-> !rt_idle);

endmodule

bind glc_rt glc_rt_sva u_rt_sva (
    .clk(clk),
    .rst_n(rst_n),
    .entry_state(entry_state),
    .entry_addr(entry_addr),
    .need_data(need_data),
    .send_load(send_load),
    .send_index(send_index),
    .bypass(bypass),
    .req_index(alloc_index),
    .sp_rt_req_addr(sp_rt_req_addr),
    .sp_rt_req_op(sp_rt_req_op),
    .wb_issue(wb_issue),
    .wb_index(wb_index),
    .ack_send(ack_send),
    .ack_index(ack_index),
    .grant_in(grant_in),
    .grant_write(grant_write),
    .dat_index(dat_index),
    .upgrade_ok(rsp_upgrade),
    .rsp_index(rsp_index),
    .sp_rt_rsp_done(sp_rt_rsp_done),
    .sp_rt_rsp_done_tag(sp_rt_rsp_done_tag),
    .sp_rt_dat_done(sp_rt_dat_done),
    .sp_rt_dat_done_tag(sp_rt_dat_done_tag),
    .rt_msg_req_valid(rt_msg_req_valid),
    .rt_msg_req_ready(rt_msg_req_ready),
    .rt_msg_req_op(rt_msg_req_op),
    .rt_msg_req_tag(rt_msg_req_tag),
    .rt_msg_req_addr(rt_msg_req_addr),
    .rd_issue(rd_issue),
    .rd_index(rd_index),
    .alloc_valid(alloc_valid),
    .alloc_local(alloc_local),
    .pb_take(pb_take),
    .snp_state(u_snoop.state_reg),
    .snp_inv(u_snoop.inv_reg),
    .snp_addr(slot_addr),
    .push_valid(push_valid),
    .push_serve(push_serve),
    .push_serve_slot(push_serve_slot),
    .line_bank(line_bank),
    .push_serve_index(push_serve_index),
    .served_error(served_error),
    .snp_read_grant(snp_read_grant),
    .lane_valid(lane_valid),
    .lane_is_wb(lane_is_wb),
    .lane_tag(lane_tag),
    .spare_wb({g_dat_in[1].spare_wb, g_dat_in[0].spare_wb}),
    .spare_tag({g_dat_in[1].spare_tag, g_dat_in[0].spare_tag}),
    .stage_valid(u_linebuf.stage_valid_reg),
    .stage_index0(u_linebuf.stage_index_reg[0]),
    .stage_index1(u_linebuf.stage_index_reg[1]),
    .rt_idle(rt_idle)
);
