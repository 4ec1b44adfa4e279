// Requester tracker: one entry per socket request, indexed by the request's
// tag, with at most one transaction per line and later ones queued behind it.
// A new request is matched against every entry and, when its line is free,
// goes straight into the request register toward the homes. Grants land in
// a banked line buffer and are delivered to the socket, CompAck follows once
// the socket has accepted everything, and home snoops run in their own slots.
// Pushed lines wait in the push buffer and serve the socket's reads there.
`include "glc_defines.vh"

module glc_rt (
    input wire clk,
    input wire rst_n,

    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [           23:0] cfg_trk_timeout,
    input wire                   cfg_pm_gate_en,
    input wire                   test_mode,

    input  wire                      sp_rt_req_valid,
    output wire                      sp_rt_req_ready,
    input  wire [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    input  wire [  `GLC_LADDR_W-1:0] sp_rt_req_addr,
    input  wire [    `GLC_TAG_W-1:0] sp_rt_req_tag,

    input  wire                      sp_rt_rsp_valid,
    output wire                      sp_rt_rsp_ready,
    input  wire [`GLC_SRSP_OP_W-1:0] sp_rt_rsp_op,
    input  wire [    `GLC_TAG_W-1:0] sp_rt_rsp_tag,

    input  wire [                   1:0] sp_rt_dat_valid,
    output wire [                   1:0] sp_rt_dat_ready,
    input  wire [2*`GLC_SDAT_KIND_W-1:0] sp_rt_dat_kind,
    input  wire [      2*`GLC_TAG_W-1:0] sp_rt_dat_tag,
    input  wire [                   1:0] sp_rt_dat_beat,
    input  wire [     2*`GLC_BEAT_W-1:0] sp_rt_dat_data,

    output wire                      rt_sp_rsp_valid,
    input  wire                      rt_sp_rsp_ready,
    output wire [`GLC_MRSP_OP_W-1:0] rt_sp_rsp_op,
    output wire [    `GLC_TAG_W-1:0] rt_sp_rsp_tag,
    output wire [  `GLC_LADDR_W-1:0] rt_sp_rsp_addr,

    output wire [                   1:0] rt_sp_dat_valid,
    input  wire [                   1:0] rt_sp_dat_ready,
    output wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind,
    output wire [      2*`GLC_TAG_W-1:0] rt_sp_dat_tag,
    output wire [                   1:0] rt_sp_dat_beat,
    output wire [     2*`GLC_BEAT_W-1:0] rt_sp_dat_data,
    output wire [    2*`GLC_LADDR_W-1:0] rt_sp_dat_addr,

    output wire                    rt_sp_snp_valid,
    input  wire                    rt_sp_snp_ready,
    output wire                    rt_sp_snp_op,
    output wire [  `GLC_TAG_W-1:0] rt_sp_snp_tag,
    output wire [`GLC_LADDR_W-1:0] rt_sp_snp_addr,

    input wire                    sp_rt_rsp_done,
    input wire [  `GLC_TAG_W-1:0] sp_rt_rsp_done_tag,
    input wire [             1:0] sp_rt_dat_done,
    input wire [2*`GLC_TAG_W-1:0] sp_rt_dat_done_tag,
    input wire                    sp_rt_snp_done,
    input wire [  `GLC_TAG_W-1:0] sp_rt_snp_done_tag,

    output wire                    rt_msg_req_valid,
    input  wire                    rt_msg_req_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_req_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_req_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_req_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_req_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_req_flags,

    output wire                    rt_msg_rsp_valid,
    input  wire                    rt_msg_rsp_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_rsp_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_rsp_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_rsp_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_rsp_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_rsp_flags,

    output wire                    rt_msg_dat_valid,
    input  wire                    rt_msg_dat_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_dat_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_dat_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_dat_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_dat_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_dat_flags,
    output wire [ `GLC_LINE_W-1:0] rt_msg_dat_data,

    input  wire                    msg_rt_snp_valid,
    output wire                    msg_rt_snp_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_snp_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_snp_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_snp_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_snp_addr,
    input  wire [`GLC_FLAGS_W-1:0] msg_rt_snp_flags,

    input  wire                    msg_rt_rsp_valid,
    output wire                    msg_rt_rsp_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_rsp_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_rsp_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_rsp_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_rsp_addr,
    input  wire [`GLC_FLAGS_W-1:0] msg_rt_rsp_flags,

    input  wire                    msg_rt_dat_valid,
    output wire                    msg_rt_dat_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_dat_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_dat_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_dat_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_dat_addr,
    input  wire [`GLC_FLAGS_W-1:0] msg_rt_dat_flags,
    input  wire [ `GLC_LINE_W-1:0] msg_rt_dat_data,

    output wire                    rt_err_valid,
    output wire [             3:0] rt_err_code,
    output wire [`GLC_LADDR_W-1:0] rt_err_addr,

    output wire ev_push_used,
    output wire ev_push_unread,

    output wire [`GLC_RT_ENTRIES-1:0] rt_tag_busy,
    output wire [`GLC_TRK_BANKS-1:0] rt_bank_en,
    output wire                      rt_idle
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam KW = `GLC_SDAT_KIND_W;
  localparam LW = `GLC_LINE_W;
  localparam FW = `GLC_FLAGS_W;
  localparam HW = `GLC_SOCK_W;
  localparam OW = `GLC_SREQ_OP_W;
  localparam RW = `GLC_MRSP_OP_W;
  localparam PW = `GLC_PB_IDX_W;

  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // Entry table
  wire timeout_valid;
  wire timeout_ready;
  wire [W-1:0] timeout_index;
  wire alloc_valid;
  wire alloc_open;
  wire [W-1:0] alloc_index;
  wire [2:0] alloc_state;
  wire alloc_convert;
  wire link_valid;
  wire [N-1:0] tail_hit;
  wire bypass;
  wire send_load;
  wire [W-1:0] send_index;
  wire wb_issue;
  wire [W-1:0] wb_index;
  wire rsp_final;
  wire rsp_upgrade;
  wire rsp_retry;
  wire [W-1:0] rsp_index;
  wire [RW-1:0] rsp_result;
  wire [T-1:0] rsp_aux;
  wire credit_take;
  wire [W-1:0] credit_index;
  wire grant_in;
  wire [W-1:0] dat_index;
  wire grant_shared;
  wire [T-1:0] grant_aux;
  wire [LW-1:0] grant_data;
  wire snp_match_valid;
  wire [A-1:0] snp_match_addr;
  wire snp_match_inv;
  wire snp_match_hit_wb;
  wire [W-1:0] snp_match_wb_index;
  wire snp_match_busy;
  wire [`GLC_SNP_SLOTS-1:0] slot_at_socket;
  wire [`GLC_SNP_SLOTS-1:0] slot_inv_open;
  wire [`GLC_SNP_SLOTS*A-1:0] slot_addr;
  wire rsp_out_load;
  wire [W-1:0] rsp_out_index;
  wire dlv_issue;
  wire [W-1:0] dlv_index;
  wire ack_send;
  wire [W-1:0] ack_index;
  wire ack_wait_valid;
  wire [A-1:0] ack_wait_addr;

  wire [N-1:0] active;
  wire [N-1:0] slot_busy;
  wire [N-1:0] entry_served;
  wire grant_write;
  wire [N-1:0] freeing;
  wire [N-1:0] has_next;
  wire [N-1:0] send_req;
  wire [N-1:0] send_wb;
  wire [N-1:0] ack_due;
  wire [N-1:0] rsp_pend;
  wire [N-1:0] dlv_pend;
  wire [N-1:0] need_data;
  wire [N-1:0] convert;
  wire [3*N-1:0] entry_state;
  wire [OW*N-1:0] entry_op;
  wire [A*N-1:0] entry_addr;
  wire [T*N-1:0] entry_aux;
  wire [RW*N-1:0] entry_rsp_op;
  wire [N-1:0] entry_local;
  wire [N-1:0] entry_pb;
  wire [PW*N-1:0] entry_slot;
  wire [N-1:0] pack_owed;
  wire [N-1:0] hit_open;

  // Push buffer signals
  wire alloc_local;
  wire alloc_pb;
  wire pb_hit;
  wire [PW-1:0] pb_slot;
  wire pb_read;
  wire pb_take;
  wire pb_kill;
  wire pb_drop;
  wire pb_snp_hit;
  wire pb_snp_used;
  wire push_check;
  wire push_valid;
  wire [A-1:0] push_addr;
  wire [T-1:0] push_tag;
  wire push_line_busy;
  wire push_serve_ok;
  wire push_serve_slot;
  wire [`GLC_TRK_BANKS-1:0] push_serve_bank;
  wire [`GLC_TRK_BANKS-1:0] line_bank;
  wire [W-1:0] push_serve_index;
  wire push_serve;
  wire push_room;
  wire served_error;
  wire pack_valid;
  wire pack_ready;
  wire [HW-1:0] pack_dest;
  wire [T-1:0] pack_tag;
  wire [A-1:0] pack_addr;
  wire pack_kept;
  wire pack_send;
  wire release0_valid;
  wire [PW-1:0] release0_slot;
  wire release1_valid;
  wire [PW-1:0] release1_slot;
  wire pb_busy;
  wire pb_rd_valid;
  wire [PW-1:0] pb_rd_slot;
  wire [LW-1:0] pb_rd_data;
  wire push_idle;

  // Entry bank clocks
  // A request is written into its entry in the cycle in which the socket port
  // offers it, so the enable adds that arrival, decoded from the tag in the
  // port's request register. Every later write goes to an active entry.
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BANK_N = N / BANKS;

  wire [BANKS-1:0] bank_busy_next;
  wire [BANKS-1:0] bank_arrive;
  wire [BANKS-1:0] bank_clk;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire holds = |active[bank*BANK_N+:BANK_N];
      wire written = alloc_valid && alloc_index[W-1-:`GLC_TRK_BANK_W] == bank;

      assign bank_busy_next[bank] = holds || written;
      assign bank_arrive[bank] = sp_rt_req_valid && sp_rt_req_tag[W-1-:`GLC_TRK_BANK_W] == bank;
    end
  endgenerate

  glc_bank_gate #(
      .BANKS(BANKS)
  ) u_bank_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .gate_en  (cfg_pm_gate_en),
      .test_mode(test_mode),
      .busy_next(bank_busy_next),
      .arrive   (bank_arrive),
      .bank_en  (rt_bank_en),
      .bank_clk (bank_clk)
  );

  glc_rt_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .bank_clk(bank_clk),
      .cfg_trk_timeout(cfg_trk_timeout),
      .timeout_valid(timeout_valid),
      .timeout_ready(timeout_ready),
      .timeout_index(timeout_index),
      .alloc_valid(alloc_valid),
      .alloc_open(alloc_open),
      .alloc_index(alloc_index),
      .alloc_state(alloc_state),
      .alloc_convert(alloc_convert),
      .alloc_local(alloc_local),
      .alloc_pb(alloc_pb),
      .alloc_slot(pb_slot),
      .alloc_op(sp_rt_req_op),
      .alloc_addr(sp_rt_req_addr),
      .tail_hit(tail_hit),
      .send_done(send_load),
      .send_index(send_index),
      .wb_done(wb_issue),
      .wb_index(wb_index),
      .rsp_final(rsp_final),
      .rsp_upgrade(rsp_upgrade),
      .rsp_retry(rsp_retry),
      .rsp_index(rsp_index),
      .rsp_result(rsp_result),
      .rsp_aux(rsp_aux),
      .credit_take(credit_take),
      .credit_index(credit_index),
      .grant_valid(grant_in),
      .grant_index(dat_index),
      .grant_shared(grant_shared),
      .grant_aux(grant_aux),
      .push_check(push_check),
      .push_valid(push_valid),
      .push_addr(push_addr),
      .push_tag(push_tag),
      .push_line_busy(push_line_busy),
      .push_serve_ok(push_serve_ok),
      .push_serve_slot(push_serve_slot),
      .push_serve_bank(push_serve_bank),
      .push_serve_index(push_serve_index),
      .push_serve(push_serve),
      .served_error(served_error),
      .snp_match_valid(snp_match_valid),
      .snp_match_addr(snp_match_addr),
      .snp_match_inv(snp_match_inv),
      .snp_match_hit_wb(snp_match_hit_wb),
      .snp_match_wb_index(snp_match_wb_index),
      .snp_match_busy(snp_match_busy),
      .sp_rt_rsp_done(sp_rt_rsp_done),
      .sp_rt_rsp_done_tag(sp_rt_rsp_done_tag),
      .sp_rt_dat_done(sp_rt_dat_done),
      .sp_rt_dat_done_tag(sp_rt_dat_done_tag),
      .rsp_out_load(rsp_out_load),
      .rsp_out_index(rsp_out_index),
      .dlv_issue(dlv_issue),
      .dlv_index(dlv_index),
      .ack_send(ack_send),
      .ack_index(ack_index),
      .pack_send(pack_send),
      .pack_index(ack_index),
      .release0_valid(release0_valid),
      .release0_slot(release0_slot),
      .release1_valid(release1_valid),
      .release1_slot(release1_slot),
      .active(active),
      .slot_busy(slot_busy),
      .entry_served(entry_served),
      .freeing(freeing),
      .has_next(has_next),
      .send_req(send_req),
      .send_wb(send_wb),
      .ack_due(ack_due),
      .rsp_pend(rsp_pend),
      .dlv_pend(dlv_pend),
      .need_data(need_data),
      .convert(convert),
      .entry_local(entry_local),
      .entry_pb(entry_pb),
      .entry_slot(entry_slot),
      .pack_owed(pack_owed),
      .hit_open(hit_open),
      .entry_state(entry_state),
      .entry_op(entry_op),
      .entry_addr(entry_addr),
      .entry_aux(entry_aux),
      .entry_rsp_op(entry_rsp_op)
  );

  // Socket requests and the request register
  glc_rt_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .run(run_reg),
      .hold(push_check || push_valid),
      .sp_rt_req_valid(sp_rt_req_valid),
      .sp_rt_req_ready(sp_rt_req_ready),
      .sp_rt_req_op(sp_rt_req_op),
      .sp_rt_req_addr(sp_rt_req_addr),
      .sp_rt_req_tag(sp_rt_req_tag),
      .active(active),
      .freeing(freeing),
      .has_next(has_next),
      .send_req(send_req),
      .convert(convert),
      .entry_op(entry_op),
      .entry_addr(entry_addr),
      .snp_match_inv(snp_match_inv),
      .snp_match_addr(snp_match_addr),
      .slot_inv_open(slot_inv_open),
      .slot_addr(slot_addr),
      .ack_wait_valid(ack_wait_valid),
      .ack_wait_addr(ack_wait_addr),
      .pb_hit(pb_hit),
      .pb_read(pb_read),
      .pb_take(pb_take),
      .pb_kill(pb_kill),
      .pb_drop(pb_drop),
      .alloc_valid(alloc_valid),
      .alloc_open(alloc_open),
      .alloc_index(alloc_index),
      .alloc_state(alloc_state),
      .alloc_convert(alloc_convert),
      .alloc_local(alloc_local),
      .alloc_pb(alloc_pb),
      .link_valid(link_valid),
      .tail_hit(tail_hit),
      .bypass(bypass),
      .send_load(send_load),
      .send_index(send_index),
      .rt_msg_req_valid(rt_msg_req_valid),
      .rt_msg_req_ready(rt_msg_req_ready),
      .rt_msg_req_dest(rt_msg_req_dest),
      .rt_msg_req_op(rt_msg_req_op),
      .rt_msg_req_tag(rt_msg_req_tag),
      .rt_msg_req_addr(rt_msg_req_addr),
      .rt_msg_req_flags(rt_msg_req_flags)
  );

  // Responses and data from homes
  wire rsp_bad;
  wire [A-1:0] rsp_bad_addr;
  wire dat_bad;
  wire [A-1:0] dat_bad_addr;
  wire home_in_idle;

  glc_rt_home_in u_home_in (
      .clk(clk),
      .rst_n(rst_n),
      .run(run_reg),
      .push_room(push_room),
      .msg_rt_rsp_valid(msg_rt_rsp_valid),
      .msg_rt_rsp_ready(msg_rt_rsp_ready),
      .msg_rt_rsp_src(msg_rt_rsp_src),
      .msg_rt_rsp_op(msg_rt_rsp_op),
      .msg_rt_rsp_tag(msg_rt_rsp_tag),
      .msg_rt_rsp_addr(msg_rt_rsp_addr),
      .msg_rt_dat_valid(msg_rt_dat_valid),
      .msg_rt_dat_ready(msg_rt_dat_ready),
      .msg_rt_dat_src(msg_rt_dat_src),
      .msg_rt_dat_op(msg_rt_dat_op),
      .msg_rt_dat_tag(msg_rt_dat_tag),
      .msg_rt_dat_addr(msg_rt_dat_addr),
      .msg_rt_dat_data(msg_rt_dat_data),
      .entry_state(entry_state),
      .entry_op(entry_op),
      .entry_addr(entry_addr),
      .convert(convert),
      .rsp_final(rsp_final),
      .rsp_upgrade(rsp_upgrade),
      .rsp_retry(rsp_retry),
      .rsp_index(rsp_index),
      .rsp_result(rsp_result),
      .rsp_aux(rsp_aux),
      .credit_take(credit_take),
      .credit_index(credit_index),
      .entry_served(entry_served),
      .grant_valid(grant_in),
      .grant_write(grant_write),
      .grant_index(dat_index),
      .grant_shared(grant_shared),
      .grant_aux(grant_aux),
      .grant_data(grant_data),
      .serve_bank(push_serve_bank),
      .line_bank(line_bank),
      .push_check(push_check),
      .push_valid(push_valid),
      .push_addr(push_addr),
      .push_tag(push_tag),
      .rsp_bad(rsp_bad),
      .rsp_bad_addr(rsp_bad_addr),
      .dat_bad(dat_bad),
      .dat_bad_addr(dat_bad_addr),
      .idle(home_in_idle)
  );

  // Snoop slots
  wire [1:0] snp_line_valid;
  wire [1:0] snp_line_ready;
  wire [2*HW-1:0] snp_line_dest;
  wire [2*T-1:0] snp_line_tag;
  wire [2*A-1:0] snp_line_addr;
  wire [2*FW-1:0] snp_line_flags;
  wire [2*LW-1:0] snp_line_data;
  wire snp_read_valid;
  wire snp_read_grant;
  wire [W-1:0] snp_read_index;
  wire [HW-1:0] snp_read_dest;
  wire [T-1:0] snp_read_tag;
  wire [A-1:0] snp_read_addr;
  wire [FW-1:0] snp_read_flags;
  wire snp_reply_valid;
  wire snp_reply_ready;
  wire [HW-1:0] snp_reply_dest;
  wire [T-1:0] snp_reply_tag;
  wire [A-1:0] snp_reply_addr;
  wire [FW-1:0] snp_reply_flags;
  wire snp_err_valid;
  wire [A-1:0] snp_err_addr;
  wire snp_idle;

  // Socket data lanes
  // Each lane first enters a two-entry input register, so its ready is a
  // register and the kind, slot and bank checks see a registered beat.
  localparam BW = `GLC_BEAT_W;
  localparam BANK_W = `GLC_TRK_BANK_W;
  localparam DAT_W = KW + T + 1 + BW;

  wire [1:0] lane_valid;
  wire [1:0] lane_ready;
  wire [2*KW-1:0] lane_kind;
  wire [2*T-1:0] lane_tag;
  wire [1:0] lane_beat;
  wire [2*BW-1:0] lane_data;
  wire [1:0] lane_spare_valid;
  wire [1:0] lane_is_wb;
  wire [1:0] lane_is_snp;
  wire [1:0] snp_beat_ready;
  wire [1:0] beat_wr_ok;
  wire [1:0] lane_slot_free;
  wire [2*BANKS-1:0] lane_wb_bank;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_dat_in
      wire [DAT_W-1:0] spare;
      wire [KW-1:0] kind = lane_kind[lane*KW+:KW];
      wire [T-1:0] tag = lane_tag[lane*T+:T];
      wire [KW-1:0] spare_kind = spare[DAT_W-1-:KW];
      wire [T-1:0] spare_tag = spare[BW+1+:T];
      wire head_wb = lane_valid[lane] && lane_is_wb[lane];
      wire spare_wb = lane_spare_valid[lane] && (spare_kind == `GLC_SDAT_WB);

      glc_rt_skid #(
          .WIDTH(DAT_W)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(sp_rt_dat_valid[lane]),
          .in_ready(sp_rt_dat_ready[lane]),
          .in_data({
            sp_rt_dat_kind[lane*KW+:KW],
            sp_rt_dat_tag[lane*T+:T],
            sp_rt_dat_beat[lane],
            sp_rt_dat_data[lane*BW+:BW]
          }),
          .out_valid(lane_valid[lane]),
          .out_ready(lane_ready[lane]),
          .out_data({
            lane_kind[lane*KW+:KW], lane_tag[lane*T+:T], lane_beat[lane], lane_data[lane*BW+:BW]
          }),
          .spare_valid(lane_spare_valid[lane]),
          .spare_data(spare)
      );

      assign lane_is_wb[lane] = kind == `GLC_SDAT_WB;
      assign lane_is_snp[lane] = kind == `GLC_SDAT_SNP;

      // A WriteBack beat waits while its tag's line slot is still in use.
      // That slot frees without any home answer and without this lane, at
      // the latest when the last completion on the tag has been accepted and
      // its CompAck sent, so the wait is short and cannot close a loop.
      assign lane_slot_free[lane] = !slot_busy[tag[W-1:0]];

      // Beats of any other kind are dropped
      assign lane_ready[lane] = lane_is_wb[lane] ? (beat_wr_ok[lane] && lane_slot_free[lane]) :
          lane_is_snp[lane] ? snp_beat_ready[lane] : 1'b1;

      // Line buffer banks that still wait for a WriteBack beat of this lane
      assign lane_wb_bank[lane*BANKS+:BANKS] =
          ({{(BANKS - 1) {1'b0}}, head_wb} << tag[BANK_W-1:0]) |
          ({{(BANKS - 1) {1'b0}}, spare_wb} << spare_tag[BANK_W-1:0]);
    end
  endgenerate

  // The socket port passes a WriteBack on once its last beat is taken here,
  // which may be before the beat reaches the line buffer. The WriteBack and
  // held-copy reads therefore wait while a bank has such a beat in an input
  // register. A beat in the line buffer's own stage already blocks its bank.
  wire [BANKS-1:0] wb_bank_wait = lane_wb_bank[0+:BANKS] | lane_wb_bank[BANKS+:BANKS];
  wire dat_in_idle = !(|lane_valid);

  glc_rt_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .msg_rt_snp_valid(msg_rt_snp_valid),
      .msg_rt_snp_ready(msg_rt_snp_ready),
      .msg_rt_snp_src(msg_rt_snp_src),
      .msg_rt_snp_op(msg_rt_snp_op),
      .msg_rt_snp_tag(msg_rt_snp_tag),
      .msg_rt_snp_addr(msg_rt_snp_addr),
      .match_valid(snp_match_valid),
      .match_addr(snp_match_addr),
      .match_inv(snp_match_inv),
      .match_hit_wb(snp_match_hit_wb),
      .match_wb_index(snp_match_wb_index),
      .match_busy(snp_match_busy),
      .match_pb_hit(pb_snp_hit),
      .match_pb_used(pb_snp_used),
      .rt_sp_snp_valid(rt_sp_snp_valid),
      .rt_sp_snp_ready(rt_sp_snp_ready),
      .rt_sp_snp_op(rt_sp_snp_op),
      .rt_sp_snp_tag(rt_sp_snp_tag),
      .rt_sp_snp_addr(rt_sp_snp_addr),
      .sp_rt_rsp_valid(sp_rt_rsp_valid),
      .sp_rt_rsp_ready(sp_rt_rsp_ready),
      .sp_rt_rsp_op(sp_rt_rsp_op),
      .sp_rt_rsp_tag(sp_rt_rsp_tag),
      .beat_valid(lane_valid & lane_is_snp),
      .beat_ready(snp_beat_ready),
      .beat_tag(lane_tag),
      .beat_beat(lane_beat),
      .beat_data(lane_data),
      .line_valid(snp_line_valid),
      .line_ready(snp_line_ready),
      .line_dest(snp_line_dest),
      .line_tag(snp_line_tag),
      .line_addr(snp_line_addr),
      .line_flags(snp_line_flags),
      .line_data(snp_line_data),
      .read_valid(snp_read_valid),
      .read_grant(snp_read_grant),
      .read_index(snp_read_index),
      .read_dest(snp_read_dest),
      .read_tag(snp_read_tag),
      .read_addr(snp_read_addr),
      .read_flags(snp_read_flags),
      .reply_valid(snp_reply_valid),
      .reply_ready(snp_reply_ready),
      .reply_dest(snp_reply_dest),
      .reply_tag(snp_reply_tag),
      .reply_addr(snp_reply_addr),
      .reply_flags(snp_reply_flags),
      .slot_at_socket(slot_at_socket),
      .slot_inv_open(slot_inv_open),
      .slot_addr(slot_addr),
      .err_valid(snp_err_valid),
      .err_addr(snp_err_addr),
      .idle(snp_idle)
  );

  // Line buffer
  wire [`GLC_TRK_BANKS-1:0] bank_busy;
  wire rd_issue;
  wire [W-1:0] rd_index;
  wire [LW-1:0] rd_data;

  wire linebuf_idle;

  glc_rt_linebuf u_linebuf (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .line_wr_valid(grant_write || push_serve_slot),
      .line_wr_index(push_serve_slot ? push_serve_index : dat_index),
      .line_wr_bank(line_bank),
      .line_wr_data(grant_data),
      .beat_wr_valid(lane_valid & lane_is_wb & lane_slot_free),
      .beat_wr_index({lane_tag[T+:W], lane_tag[0+:W]}),
      .beat_wr_beat(lane_beat),
      .beat_wr_data(lane_data),
      .beat_wr_ok(beat_wr_ok),
      .bank_busy(bank_busy),
      .rd_valid(rd_issue),
      .rd_index(rd_index),
      .rd_data(rd_data),
      .idle(linebuf_idle)
  );

  // Completions, grant data and line buffer reads
  wire dat_read_ok;
  wire [HW-1:0] wb_dest;
  wire [T-1:0] wb_tag;
  wire [A-1:0] wb_addr;
  wire sock_out_idle;

  glc_rt_sock_out u_sock_out (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_pend(rsp_pend),
      .dlv_pend(dlv_pend),
      .send_wb(send_wb),
      .entry_addr(entry_addr),
      .entry_rsp_op(entry_rsp_op),
      .entry_pb(entry_pb),
      .entry_slot(entry_slot),
      .slot_at_socket(slot_at_socket),
      .slot_addr(slot_addr),
      .ack_wait_valid(ack_wait_valid),
      .ack_wait_addr(ack_wait_addr),
      .rt_sp_rsp_valid(rt_sp_rsp_valid),
      .rt_sp_rsp_ready(rt_sp_rsp_ready),
      .rt_sp_rsp_op(rt_sp_rsp_op),
      .rt_sp_rsp_tag(rt_sp_rsp_tag),
      .rt_sp_rsp_addr(rt_sp_rsp_addr),
      .rsp_out_load(rsp_out_load),
      .rsp_out_index(rsp_out_index),
      .bank_busy(bank_busy),
      .wb_bank_wait(wb_bank_wait),
      .snp_read_valid(snp_read_valid),
      .snp_read_index(snp_read_index),
      .dat_read_ok(dat_read_ok),
      .snp_read_grant(snp_read_grant),
      .rd_issue(rd_issue),
      .rd_index(rd_index),
      .dlv_issue(dlv_issue),
      .dlv_index(dlv_index),
      .wb_issue(wb_issue),
      .wb_index(wb_index),
      .wb_dest(wb_dest),
      .wb_tag(wb_tag),
      .wb_addr(wb_addr),
      .rd_data(rd_data),
      .pb_busy(pb_busy),
      .pb_rd_valid(pb_rd_valid),
      .pb_rd_slot(pb_rd_slot),
      .pb_rd_data(pb_rd_data),
      .rt_sp_dat_valid(rt_sp_dat_valid),
      .rt_sp_dat_ready(rt_sp_dat_ready),
      .rt_sp_dat_kind(rt_sp_dat_kind),
      .rt_sp_dat_tag(rt_sp_dat_tag),
      .rt_sp_dat_beat(rt_sp_dat_beat),
      .rt_sp_dat_data(rt_sp_dat_data),
      .rt_sp_dat_addr(rt_sp_dat_addr),
      .idle(sock_out_idle)
  );

  // Data messages toward the homes
  wire dat_out_idle;

  glc_rt_dat_out u_dat_out (
      .clk(clk),
      .rst_n(rst_n),
      .wb_issue(wb_issue),
      .wb_dest(wb_dest),
      .wb_tag(wb_tag),
      .wb_addr(wb_addr),
      .snp_read_grant(snp_read_grant),
      .snp_read_dest(snp_read_dest),
      .snp_read_tag(snp_read_tag),
      .snp_read_addr(snp_read_addr),
      .snp_read_flags(snp_read_flags),
      .rd_data(rd_data),
      .snp_line_valid(snp_line_valid),
      .snp_line_ready(snp_line_ready),
      .snp_line_dest(snp_line_dest),
      .snp_line_tag(snp_line_tag),
      .snp_line_addr(snp_line_addr),
      .snp_line_flags(snp_line_flags),
      .snp_line_data(snp_line_data),
      .read_ok(dat_read_ok),
      .rt_msg_dat_valid(rt_msg_dat_valid),
      .rt_msg_dat_ready(rt_msg_dat_ready),
      .rt_msg_dat_dest(rt_msg_dat_dest),
      .rt_msg_dat_op(rt_msg_dat_op),
      .rt_msg_dat_tag(rt_msg_dat_tag),
      .rt_msg_dat_addr(rt_msg_dat_addr),
      .rt_msg_dat_flags(rt_msg_dat_flags),
      .rt_msg_dat_data(rt_msg_dat_data),
      .idle(dat_out_idle)
  );

  // CompAck and snoop answers toward the homes
  glc_rt_ack_out u_ack_out (
      .clk(clk),
      .rst_n(rst_n),
      .ack_due(ack_due),
      .entry_addr(entry_addr),
      .entry_aux(entry_aux),
      .entry_local(entry_local),
      .pack_owed(pack_owed),
      .ack_send(ack_send),
      .ack_index(ack_index),
      .pack_send(pack_send),
      .ack_wait_valid(ack_wait_valid),
      .ack_wait_addr(ack_wait_addr),
      .pack_valid(pack_valid),
      .pack_ready(pack_ready),
      .pack_dest(pack_dest),
      .pack_tag(pack_tag),
      .pack_addr(pack_addr),
      .pack_kept(pack_kept),
      .snp_reply_valid(snp_reply_valid),
      .snp_reply_ready(snp_reply_ready),
      .snp_reply_dest(snp_reply_dest),
      .snp_reply_tag(snp_reply_tag),
      .snp_reply_addr(snp_reply_addr),
      .snp_reply_flags(snp_reply_flags),
      .rt_msg_rsp_valid(rt_msg_rsp_valid),
      .rt_msg_rsp_ready(rt_msg_rsp_ready),
      .rt_msg_rsp_dest(rt_msg_rsp_dest),
      .rt_msg_rsp_op(rt_msg_rsp_op),
      .rt_msg_rsp_tag(rt_msg_rsp_tag),
      .rt_msg_rsp_addr(rt_msg_rsp_addr),
      .rt_msg_rsp_flags(rt_msg_rsp_flags)
  );

  // Push buffer
  glc_rt_push u_push (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .req_addr(sp_rt_req_addr),
      .req_hit(pb_hit),
      .req_slot(pb_slot),
      .hit_read(pb_read),
      .hit_take(pb_take),
      .hit_kill(pb_kill),
      .hit_drop(pb_drop),
      .snp_addr(snp_match_addr),
      .snp_hit(pb_snp_hit),
      .snp_used(pb_snp_used),
      .snp_kill(snp_match_inv && !snp_match_busy),
      .push_check(push_check),
      .push_valid(push_valid),
      .push_addr(push_addr),
      .push_tag(push_tag),
      .push_data(grant_data),
      .push_line_busy(push_line_busy),
      .push_serve_ok(push_serve_ok),
      .push_serve(push_serve),
      .push_room(push_room),
      .pack_valid(pack_valid),
      .pack_ready(pack_ready),
      .pack_dest(pack_dest),
      .pack_tag(pack_tag),
      .pack_addr(pack_addr),
      .pack_kept(pack_kept),
      .release0_valid(release0_valid),
      .release0_slot(release0_slot),
      .release1_valid(release1_valid),
      .release1_slot(release1_slot),
      .rd_valid(pb_rd_valid),
      .rd_slot(pb_rd_slot),
      .rd_data(pb_rd_data),
      .busy(pb_busy),
      .ev_push_used(ev_push_used),
      .ev_push_unread(ev_push_unread),
      .idle(push_idle)
  );

  // Error reports
  wire errlog_idle;

  glc_rt_errlog u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_bad(rsp_bad || served_error),
      .rsp_addr(rsp_bad_addr),
      .dat_bad(dat_bad),
      .dat_addr(dat_bad_addr),
      .snp_bad(snp_err_valid),
      .snp_addr(snp_err_addr),
      .timeout_valid(timeout_valid),
      .timeout_ready(timeout_ready),
      .timeout_addr(entry_addr[A*timeout_index+:A]),
      .rt_err_valid(rt_err_valid),
      .rt_err_code(rt_err_code),
      .rt_err_addr(rt_err_addr),
      .idle(errlog_idle)
  );

  assign rt_tag_busy = active;

  assign rt_idle = !(|active) && dat_in_idle && snp_idle && home_in_idle && sock_out_idle &&
      linebuf_idle && !rt_msg_req_valid && dat_out_idle && !rt_msg_rsp_valid && errlog_idle &&
      push_idle;

endmodule
