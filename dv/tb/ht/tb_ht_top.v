// Home tracker and directory joined for the unit testbench
`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module tb_ht_top (
    input clk,
    input rst_n,
    input [`GLC_SOCK_W-1:0] strap_socket_id,
    input test_mode,

    // Unit clock gate as the power manager drives it, open while the gate is off
    input unit_gate_on,
    input [3:0] unit_hold,
    output ht_gate_en,

    // Configuration
    input [3:0] cfg_ht_rsv_sock,
    input [3:0] cfg_ht_rsv_push,
    input [3:0] cfg_ht_rsv_evict,
    input [8:0] cfg_ht_shared,
    input [23:0] cfg_trk_timeout,
    input [`GLC_DIR_CONF_W-1:0] cfg_push_thresh,

    // Push engine side
    input push_ht_req_valid,
    output push_ht_req_ready,
    input [`GLC_LADDR_W-1:0] push_ht_req_addr,
    input [`GLC_SOCK_W-1:0] push_ht_req_writer,
    input [`GLC_SOCK_W-1:0] push_ht_req_reader,
    output ht_push_rpt_valid,
    output [`GLC_PUSH_RPT_W-1:0] ht_push_rpt_kind,
    output [`GLC_SOCK_W-1:0] ht_push_rpt_reader,
    output ht_push_kill_valid,
    output [`GLC_LADDR_W-1:0] ht_push_kill_addr,
    output ht_push_kill_late,
    output ev_push_issued,
    output dir_arm_valid,
    output [`GLC_LADDR_W-1:0] dir_arm_addr,
    output [`GLC_SOCK_W-1:0] dir_arm_writer,
    output [`GLC_SOCK_W-1:0] dir_arm_reader,

    // Directory contents read straight from the bank models
    input [`GLC_DIR_SET_W-1:0] peek_set,
    output [`GLC_DIR_WAYS*`GLC_DIR_ENTRY_W-1:0] peek_row,

    // Consults
    input sp_ht_con_valid,
    output sp_ht_con_ready,
    input sp_ht_con_op,
    input [`GLC_LADDR_W-1:0] sp_ht_con_addr,
    input [`GLC_TAG_W-1:0] sp_ht_con_tag,

    // Memory answers
    input sp_ht_rsp_valid,
    output sp_ht_rsp_ready,
    input [`GLC_SRSP_OP_W-1:0] sp_ht_rsp_op,
    input [`GLC_TAG_W-1:0] sp_ht_rsp_tag,

    input [1:0] sp_ht_dat_valid,
    output [1:0] sp_ht_dat_ready,
    input [2*`GLC_SDAT_KIND_W-1:0] sp_ht_dat_kind,
    input [2*`GLC_TAG_W-1:0] sp_ht_dat_tag,
    input [1:0] sp_ht_dat_beat,
    input [2*`GLC_BEAT_W-1:0] sp_ht_dat_data,

    // Toward the socket
    output ht_sp_req_valid,
    input ht_sp_req_ready,
    output [`GLC_MREQ_OP_W-1:0] ht_sp_req_op,
    output [`GLC_TAG_W-1:0] ht_sp_req_tag,
    output [`GLC_LADDR_W-1:0] ht_sp_req_addr,

    output ht_sp_rsp_valid,
    input ht_sp_rsp_ready,
    output [`GLC_MRSP_OP_W-1:0] ht_sp_rsp_op,
    output [`GLC_TAG_W-1:0] ht_sp_rsp_tag,
    output [`GLC_LADDR_W-1:0] ht_sp_rsp_addr,

    output [1:0] ht_sp_dat_valid,
    input [1:0] ht_sp_dat_ready,
    output [2*`GLC_MDAT_KIND_W-1:0] ht_sp_dat_kind,
    output [2*`GLC_TAG_W-1:0] ht_sp_dat_tag,
    output [1:0] ht_sp_dat_beat,
    output [2*`GLC_BEAT_W-1:0] ht_sp_dat_data,
    output [2*`GLC_LADDR_W-1:0] ht_sp_dat_addr,

    // Acceptance strobes
    input sp_ht_req_done,
    input [`GLC_TAG_W-1:0] sp_ht_req_done_tag,
    input sp_ht_rsp_done,
    input [`GLC_TAG_W-1:0] sp_ht_rsp_done_tag,
    input [1:0] sp_ht_dat_done,
    input [2*`GLC_TAG_W-1:0] sp_ht_dat_done_tag,

    // From the network
    input msg_ht_req_valid,
    output msg_ht_req_ready,
    input [`GLC_SOCK_W-1:0] msg_ht_req_src,
    input [`GLC_OP_W-1:0] msg_ht_req_op,
    input [`GLC_TAG_W-1:0] msg_ht_req_tag,
    input [`GLC_LADDR_W-1:0] msg_ht_req_addr,
    input [`GLC_FLAGS_W-1:0] msg_ht_req_flags,

    input msg_ht_rsp_valid,
    output msg_ht_rsp_ready,
    input [`GLC_SOCK_W-1:0] msg_ht_rsp_src,
    input [`GLC_OP_W-1:0] msg_ht_rsp_op,
    input [`GLC_TAG_W-1:0] msg_ht_rsp_tag,
    input [`GLC_LADDR_W-1:0] msg_ht_rsp_addr,
    input [`GLC_FLAGS_W-1:0] msg_ht_rsp_flags,

    input msg_ht_dat_valid,
    output msg_ht_dat_ready,
    input [`GLC_SOCK_W-1:0] msg_ht_dat_src,
    input [`GLC_OP_W-1:0] msg_ht_dat_op,
    input [`GLC_TAG_W-1:0] msg_ht_dat_tag,
    input [`GLC_LADDR_W-1:0] msg_ht_dat_addr,
    input [`GLC_FLAGS_W-1:0] msg_ht_dat_flags,
    input [`GLC_LINE_W-1:0] msg_ht_dat_data,

    // To the network
    output ht_msg_snp_valid,
    input ht_msg_snp_ready,
    output [`GLC_SOCK_W-1:0] ht_msg_snp_dest,
    output [`GLC_OP_W-1:0] ht_msg_snp_op,
    output [`GLC_TAG_W-1:0] ht_msg_snp_tag,
    output [`GLC_LADDR_W-1:0] ht_msg_snp_addr,
    output [`GLC_FLAGS_W-1:0] ht_msg_snp_flags,

    output ht_msg_rsp_valid,
    input ht_msg_rsp_ready,
    output [`GLC_SOCK_W-1:0] ht_msg_rsp_dest,
    output [`GLC_OP_W-1:0] ht_msg_rsp_op,
    output [`GLC_TAG_W-1:0] ht_msg_rsp_tag,
    output [`GLC_LADDR_W-1:0] ht_msg_rsp_addr,
    output [`GLC_FLAGS_W-1:0] ht_msg_rsp_flags,

    output ht_msg_dat_valid,
    input ht_msg_dat_ready,
    output [`GLC_SOCK_W-1:0] ht_msg_dat_dest,
    output [`GLC_OP_W-1:0] ht_msg_dat_op,
    output [`GLC_TAG_W-1:0] ht_msg_dat_tag,
    output [`GLC_LADDR_W-1:0] ht_msg_dat_addr,
    output [`GLC_FLAGS_W-1:0] ht_msg_dat_flags,
    output [`GLC_LINE_W-1:0] ht_msg_dat_data,

    // Events and errors
    output ev_ht_retry,
    output ev_ht_remote_read,
    output ht_err_valid,
    output [3:0] ht_err_code,
    output [`GLC_LADDR_W-1:0] ht_err_addr,
    output ht_idle,
    output dir_idle,

    // Directory traffic, observed
    output mon_dir_req_fire,
    output mon_dir_req_op,
    output [`GLC_DIR_KIND_W-1:0] mon_dir_req_kind,
    output [`GLC_LADDR_W-1:0] mon_dir_req_addr,
    output [`GLC_SOCK_W-1:0] mon_dir_req_sock,
    output [`GLC_HT_IDX_W-1:0] mon_dir_req_entry,
    output mon_dir_rsp_valid,
    output [`GLC_HT_IDX_W-1:0] mon_dir_rsp_entry,
    output mon_dir_rsp_wait,
    output mon_dir_rsp_hit,
    output mon_dir_rsp_owned,
    output [`GLC_NSOCK-1:0] mon_dir_rsp_vec,
    output mon_dir_victim_valid,
    output [`GLC_LADDR_W-1:0] mon_dir_victim_addr,
    output mon_dir_victim_owned,
    output [`GLC_NSOCK-1:0] mon_dir_victim_vec,

    // Tracker's issue register held back by the directory, and a demoted head,
    // one that a directory picker holds, one held while the issue register
    // could load, and one loaded into the issue register in that cycle
    output mon_dir_req_wait,
    output mon_demote,
    output mon_demote_held,
    output mon_demote_held_free,
    output mon_demote_loaded,

    // Push report events registered in a cycle, a bit for each source
    // (PushData, cancel, RSP, DAT), and the kind of the RSP channel's event
    output [3:0] mon_rpt_events,
    output [`GLC_PUSH_RPT_W-1:0] mon_rpt_rsp_kind,

    // Requests and WriteBacks leaving the tracker's input queues for the
    // allocation stage
    output mon_alloc_req,
    output [`GLC_SOCK_W-1:0] mon_alloc_req_src,
    output [`GLC_TAG_W-1:0] mon_alloc_req_tag,
    output mon_alloc_wb,
    output [`GLC_SOCK_W-1:0] mon_alloc_wb_src,
    output [`GLC_TAG_W-1:0] mon_alloc_wb_tag,

    // Every output of the tracker in one vector, for the cycle compare of
    // two runs
    output [2047:0] mon_ports
);

  // Home tracker to directory
  wire dir_req_valid;
  wire dir_req_ready;
  wire dir_req_op;
  wire [`GLC_DIR_KIND_W-1:0] dir_req_kind;
  wire [`GLC_LADDR_W-1:0] dir_req_addr;
  wire [`GLC_SOCK_W-1:0] dir_req_sock;
  wire [`GLC_SOCK_W-1:0] dir_req_writer;
  wire [`GLC_HT_IDX_W-1:0] dir_req_entry;
  wire dir_lock_valid;
  wire [`GLC_DIR_SET_W-1:0] dir_lock_set;
  wire [`GLC_DIR_WAYS-1:0] dir_lock_mask;
  wire dir_rsp_valid;
  wire [`GLC_HT_IDX_W-1:0] dir_rsp_entry;
  wire dir_rsp_wait;
  wire dir_rsp_hit;
  wire [`GLC_DIR_WAY_W-1:0] dir_rsp_way;
  wire dir_rsp_owned;
  wire [`GLC_NSOCK-1:0] dir_rsp_vec;
  wire dir_rsp_cancel;
  wire dir_req_late;
  wire dir_rsp_late;
  wire [`GLC_SOCK_W-1:0] dir_rsp_sock;
  wire dir_disarm_valid;
  wire [`GLC_LADDR_W-1:0] dir_disarm_addr;
  wire dir_disarm_late;
  wire dir_rsp_victim_valid;
  wire [`GLC_LADDR_W-1:0] dir_rsp_victim_addr;
  wire dir_rsp_victim_owned;
  wire [`GLC_NSOCK-1:0] dir_rsp_victim_vec;

  // Route table in e-cube order, and a message layer that passes every
  // accepted data message on to its lane in the next cycle
  reg [2*`GLC_NSOCK*3-1:0] route_own;
  reg [`GLC_NLINK-1:0] dat_sent_reg;
  integer route_sock;
  integer route_bit;

  always @(*) begin
    route_own = {(2 * `GLC_NSOCK * 3) {1'b0}};
    for (route_sock = 0; route_sock < `GLC_NSOCK; route_sock = route_sock + 1) begin
      for (route_bit = `GLC_SOCK_W - 1; route_bit >= 0; route_bit = route_bit - 1) begin
        if (((route_sock ^ strap_socket_id) >> route_bit) & 1) route_own[route_sock*3+:3] = route_bit;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) dat_sent_reg <= {`GLC_NLINK{1'b0}};
    else begin
      dat_sent_reg <= {`GLC_NLINK{1'b0}};
      if (ht_msg_dat_valid && ht_msg_dat_ready) begin
        dat_sent_reg[route_own[ht_msg_dat_dest*3+:2]] <= 1'b1;
      end
    end
  end

  // Unit clock gate
  // The gate opens for an arrival, while the tracker was busy in the last
  // cycle and for the hold time after, as in the power manager.
  wire ht_arrive = sp_ht_con_valid || sp_ht_rsp_valid || |sp_ht_dat_valid || sp_ht_req_done ||
      sp_ht_rsp_done || |sp_ht_dat_done || msg_ht_req_valid || msg_ht_rsp_valid ||
      msg_ht_dat_valid || dir_lock_valid || dir_rsp_valid || push_ht_req_valid;
  reg ht_busy_reg;
  reg [4:0] ht_hold_reg;
  wire ht_clk;
  wire [`GLC_TRK_BANKS-1:0] ht_bank_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      ht_busy_reg <= 1'b1;
      ht_hold_reg <= 5'h1f;
    end else begin
      ht_busy_reg <= !ht_idle;
      if (ht_busy_reg || ht_arrive) ht_hold_reg <= {1'b0, unit_hold} + 5'd1;
      else if (ht_hold_reg != 5'd0) ht_hold_reg <= ht_hold_reg - 5'd1;
    end
  end

  assign ht_gate_en = !unit_gate_on || !rst_n || ht_arrive || ht_busy_reg || ht_hold_reg != 5'd0;

  glc_clock_gate u_ht_gate (
      .clk    (clk),
      .en     (ht_gate_en),
      .test_en(test_mode),
      .gclk   (ht_clk)
  );

  glc_ht u_ht (
      .clk(ht_clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .strap_socket_id(strap_socket_id),
      .cfg_ht_rsv_sock(cfg_ht_rsv_sock),
      .cfg_ht_rsv_push(cfg_ht_rsv_push),
      .cfg_ht_rsv_evict(cfg_ht_rsv_evict),
      .cfg_ht_shared(cfg_ht_shared),
      .cfg_trk_timeout(cfg_trk_timeout),
      .cfg_pm_gate_en(1'b1),
      .sp_ht_con_valid(sp_ht_con_valid),
      .sp_ht_con_ready(sp_ht_con_ready),
      .sp_ht_con_op(sp_ht_con_op),
      .sp_ht_con_addr(sp_ht_con_addr),
      .sp_ht_con_tag(sp_ht_con_tag),
      .sp_ht_rsp_valid(sp_ht_rsp_valid),
      .sp_ht_rsp_ready(sp_ht_rsp_ready),
      .sp_ht_rsp_op(sp_ht_rsp_op),
      .sp_ht_rsp_tag(sp_ht_rsp_tag),
      .sp_ht_dat_valid(sp_ht_dat_valid),
      .sp_ht_dat_ready(sp_ht_dat_ready),
      .sp_ht_dat_kind(sp_ht_dat_kind),
      .sp_ht_dat_tag(sp_ht_dat_tag),
      .sp_ht_dat_beat(sp_ht_dat_beat),
      .sp_ht_dat_data(sp_ht_dat_data),
      .ht_sp_req_valid(ht_sp_req_valid),
      .ht_sp_req_ready(ht_sp_req_ready),
      .ht_sp_req_op(ht_sp_req_op),
      .ht_sp_req_tag(ht_sp_req_tag),
      .ht_sp_req_addr(ht_sp_req_addr),
      .ht_sp_rsp_valid(ht_sp_rsp_valid),
      .ht_sp_rsp_ready(ht_sp_rsp_ready),
      .ht_sp_rsp_op(ht_sp_rsp_op),
      .ht_sp_rsp_tag(ht_sp_rsp_tag),
      .ht_sp_rsp_addr(ht_sp_rsp_addr),
      .ht_sp_dat_valid(ht_sp_dat_valid),
      .ht_sp_dat_ready(ht_sp_dat_ready),
      .ht_sp_dat_kind(ht_sp_dat_kind),
      .ht_sp_dat_tag(ht_sp_dat_tag),
      .ht_sp_dat_beat(ht_sp_dat_beat),
      .ht_sp_dat_data(ht_sp_dat_data),
      .ht_sp_dat_addr(ht_sp_dat_addr),
      .sp_ht_req_done(sp_ht_req_done),
      .sp_ht_req_done_tag(sp_ht_req_done_tag),
      .sp_ht_rsp_done(sp_ht_rsp_done),
      .sp_ht_rsp_done_tag(sp_ht_rsp_done_tag),
      .sp_ht_dat_done(sp_ht_dat_done),
      .sp_ht_dat_done_tag(sp_ht_dat_done_tag),
      .msg_ht_req_valid(msg_ht_req_valid),
      .msg_ht_req_ready(msg_ht_req_ready),
      .msg_ht_req_src(msg_ht_req_src),
      .msg_ht_req_op(msg_ht_req_op),
      .msg_ht_req_tag(msg_ht_req_tag),
      .msg_ht_req_addr(msg_ht_req_addr),
      .msg_ht_req_flags(msg_ht_req_flags),
      .msg_ht_rsp_valid(msg_ht_rsp_valid),
      .msg_ht_rsp_ready(msg_ht_rsp_ready),
      .msg_ht_rsp_src(msg_ht_rsp_src),
      .msg_ht_rsp_op(msg_ht_rsp_op),
      .msg_ht_rsp_tag(msg_ht_rsp_tag),
      .msg_ht_rsp_addr(msg_ht_rsp_addr),
      .msg_ht_rsp_flags(msg_ht_rsp_flags),
      .msg_ht_dat_valid(msg_ht_dat_valid),
      .msg_ht_dat_ready(msg_ht_dat_ready),
      .msg_ht_dat_src(msg_ht_dat_src),
      .msg_ht_dat_op(msg_ht_dat_op),
      .msg_ht_dat_tag(msg_ht_dat_tag),
      .msg_ht_dat_addr(msg_ht_dat_addr),
      .msg_ht_dat_flags(msg_ht_dat_flags),
      .msg_ht_dat_data(msg_ht_dat_data),
      .ht_msg_snp_valid(ht_msg_snp_valid),
      .ht_msg_snp_ready(ht_msg_snp_ready),
      .ht_msg_snp_dest(ht_msg_snp_dest),
      .ht_msg_snp_op(ht_msg_snp_op),
      .ht_msg_snp_tag(ht_msg_snp_tag),
      .ht_msg_snp_addr(ht_msg_snp_addr),
      .ht_msg_snp_flags(ht_msg_snp_flags),
      .ht_msg_rsp_valid(ht_msg_rsp_valid),
      .ht_msg_rsp_ready(ht_msg_rsp_ready),
      .ht_msg_rsp_dest(ht_msg_rsp_dest),
      .ht_msg_rsp_op(ht_msg_rsp_op),
      .ht_msg_rsp_tag(ht_msg_rsp_tag),
      .ht_msg_rsp_addr(ht_msg_rsp_addr),
      .ht_msg_rsp_flags(ht_msg_rsp_flags),
      .ht_msg_dat_valid(ht_msg_dat_valid),
      .ht_msg_dat_ready(ht_msg_dat_ready),
      .msg_ht_dat_sent(dat_sent_reg),
      .cfg_route_own(route_own),
      .ht_msg_dat_dest(ht_msg_dat_dest),
      .ht_msg_dat_op(ht_msg_dat_op),
      .ht_msg_dat_tag(ht_msg_dat_tag),
      .ht_msg_dat_addr(ht_msg_dat_addr),
      .ht_msg_dat_flags(ht_msg_dat_flags),
      .ht_msg_dat_data(ht_msg_dat_data),
      .ht_dir_req_valid(dir_req_valid),
      .dir_ht_req_ready(dir_req_ready),
      .ht_dir_req_op(dir_req_op),
      .ht_dir_req_kind(dir_req_kind),
      .ht_dir_req_addr(dir_req_addr),
      .ht_dir_req_sock(dir_req_sock),
      .ht_dir_req_writer(dir_req_writer),
      .ht_dir_req_entry(dir_req_entry),
      .ht_dir_req_late(dir_req_late),
      .dir_ht_lock_valid(dir_lock_valid),
      .dir_ht_lock_set(dir_lock_set),
      .ht_dir_lock_mask(dir_lock_mask),
      .dir_ht_rsp_valid(dir_rsp_valid),
      .dir_ht_rsp_entry(dir_rsp_entry),
      .dir_ht_rsp_wait(dir_rsp_wait),
      .dir_ht_rsp_hit(dir_rsp_hit),
      .dir_ht_rsp_way(dir_rsp_way),
      .dir_ht_rsp_owned(dir_rsp_owned),
      .dir_ht_rsp_vec(dir_rsp_vec),
      .dir_ht_rsp_cancel(dir_rsp_cancel),
      .dir_ht_rsp_late(dir_rsp_late),
      .dir_ht_rsp_sock(dir_rsp_sock),
      .dir_ht_rsp_victim_valid(dir_rsp_victim_valid),
      .dir_ht_rsp_victim_addr(dir_rsp_victim_addr),
      .dir_ht_rsp_victim_owned(dir_rsp_victim_owned),
      .dir_ht_rsp_victim_vec(dir_rsp_victim_vec),
      .dir_ht_disarm_valid(dir_disarm_valid),
      .dir_ht_disarm_addr(dir_disarm_addr),
      .dir_ht_disarm_late(dir_disarm_late),
      .push_ht_req_valid(push_ht_req_valid),
      .push_ht_req_ready(push_ht_req_ready),
      .push_ht_req_addr(push_ht_req_addr),
      .push_ht_req_writer(push_ht_req_writer),
      .push_ht_req_reader(push_ht_req_reader),
      .ht_push_rpt_valid(ht_push_rpt_valid),
      .ht_push_rpt_kind(ht_push_rpt_kind),
      .ht_push_rpt_reader(ht_push_rpt_reader),
      .ht_push_kill_valid(ht_push_kill_valid),
      .ht_push_kill_addr(ht_push_kill_addr),
      .ht_push_kill_late(ht_push_kill_late),
      .ev_push_issued(ev_push_issued),
      .ev_ht_retry(ev_ht_retry),
      .ev_ht_remote_read(ev_ht_remote_read),
      .ht_err_valid(ht_err_valid),
      .ht_err_code(ht_err_code),
      .ht_err_addr(ht_err_addr),
      .ht_bank_en(ht_bank_en),
      .ht_idle(ht_idle)
  );

  glc_dir u_dir (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .pm_dir_en(1'b1),
      .strap_socket_id(strap_socket_id),
      .ht_dir_req_valid(dir_req_valid),
      .dir_ht_req_ready(dir_req_ready),
      .ht_dir_req_op(dir_req_op),
      .ht_dir_req_kind(dir_req_kind),
      .ht_dir_req_addr(dir_req_addr),
      .ht_dir_req_sock(dir_req_sock),
      .ht_dir_req_writer(dir_req_writer),
      .ht_dir_req_entry(dir_req_entry),
      .ht_dir_req_late(dir_req_late),
      .dir_ht_lock_valid(dir_lock_valid),
      .dir_ht_lock_set(dir_lock_set),
      .ht_dir_lock_mask(dir_lock_mask),
      .dir_ht_rsp_valid(dir_rsp_valid),
      .dir_ht_rsp_entry(dir_rsp_entry),
      .dir_ht_rsp_wait(dir_rsp_wait),
      .dir_ht_rsp_hit(dir_rsp_hit),
      .dir_ht_rsp_way(dir_rsp_way),
      .dir_ht_rsp_owned(dir_rsp_owned),
      .dir_ht_rsp_vec(dir_rsp_vec),
      .dir_ht_rsp_cancel(dir_rsp_cancel),
      .dir_ht_rsp_late(dir_rsp_late),
      .dir_ht_rsp_sock(dir_rsp_sock),
      .dir_ht_rsp_victim_valid(dir_rsp_victim_valid),
      .dir_ht_rsp_victim_addr(dir_rsp_victim_addr),
      .dir_ht_rsp_victim_owned(dir_rsp_victim_owned),
      .dir_ht_rsp_victim_vec(dir_rsp_victim_vec),
      .cfg_push_thresh(cfg_push_thresh),
      .dir_push_arm_valid(dir_arm_valid),
      .dir_push_arm_addr(dir_arm_addr),
      .dir_push_arm_writer(dir_arm_writer),
      .dir_push_arm_reader(dir_arm_reader),
      .dir_ht_disarm_valid(dir_disarm_valid),
      .dir_ht_disarm_addr(dir_disarm_addr),
      .dir_ht_disarm_late(dir_disarm_late),
      .dir_idle(dir_idle)
  );

  // Bank b holds the sets whose low two index bits are b
  localparam PEEK_ROW_W = `GLC_DIR_WAYS * `GLC_DIR_ENTRY_W;
  wire [`GLC_DIR_SET_W-3:0] peek_index = peek_set[`GLC_DIR_SET_W-1:2];
  wire [PEEK_ROW_W-1:0] peek_bank0 = u_dir.g_bank[0].u_ram.g_flop.mem_reg[peek_index];
  wire [PEEK_ROW_W-1:0] peek_bank1 = u_dir.g_bank[1].u_ram.g_flop.mem_reg[peek_index];
  wire [PEEK_ROW_W-1:0] peek_bank2 = u_dir.g_bank[2].u_ram.g_flop.mem_reg[peek_index];
  wire [PEEK_ROW_W-1:0] peek_bank3 = u_dir.g_bank[3].u_ram.g_flop.mem_reg[peek_index];
  assign peek_row = peek_set[1:0] == 2'd0 ? peek_bank0 : peek_set[1:0] == 2'd1 ? peek_bank1 :
      peek_set[1:0] == 2'd2 ? peek_bank2 : peek_bank3;

  assign mon_dir_req_fire = dir_req_valid & dir_req_ready;
  assign mon_dir_req_op = dir_req_op;
  assign mon_dir_req_kind = dir_req_kind;
  assign mon_dir_req_addr = dir_req_addr;
  assign mon_dir_req_sock = dir_req_sock;
  assign mon_dir_req_entry = dir_req_entry;
  assign mon_dir_rsp_valid = dir_rsp_valid;
  assign mon_dir_rsp_entry = dir_rsp_entry;
  assign mon_dir_rsp_wait = dir_rsp_wait;
  assign mon_dir_rsp_hit = dir_rsp_hit;
  assign mon_dir_rsp_owned = dir_rsp_owned;
  assign mon_dir_rsp_vec = dir_rsp_vec;
  assign mon_dir_victim_valid = dir_rsp_valid & dir_rsp_victim_valid;
  assign mon_dir_victim_addr = dir_rsp_victim_addr;
  assign mon_dir_victim_owned = dir_rsp_victim_owned;
  assign mon_dir_victim_vec = dir_rsp_victim_vec;
  assign mon_dir_req_wait = dir_req_valid & !dir_req_ready;

  wire [`GLC_HT_ENTRIES-1:0] dir_held = u_ht.u_sched.g_dir_bank[0].u_dir_pick.held_reg |
      u_ht.u_sched.g_dir_bank[1].u_dir_pick.held_reg | u_ht.u_sched.g_dir_bank[2].u_dir_pick.held_reg |
      u_ht.u_sched.g_dir_bank[3].u_dir_pick.held_reg;
  assign mon_alloc_req = u_ht.net_req_valid & u_ht.net_req_ready;
  assign mon_alloc_req_src = u_ht.net_req_src;
  assign mon_alloc_req_tag = u_ht.net_req_tag;
  assign mon_alloc_wb = u_ht.net_dat_valid & u_ht.net_dat_ready & u_ht.net_dat_op == `GLC_OP_WRITE_BACK;
  assign mon_alloc_wb_src = u_ht.net_dat_src;
  assign mon_alloc_wb_tag = u_ht.net_dat_tag;
  assign mon_demote = u_ht.u_sched.demoting;
  assign mon_demote_held = |(u_ht.u_sched.dir_drop & dir_held);
  assign mon_demote_held_free = mon_demote_held & u_ht.u_sched.dir_load_ok;
  assign mon_demote_loaded = u_ht.u_sched.dir_load & |(u_ht.u_sched.dir_drop & u_ht.u_sched.dir_pick_onehot);
  assign mon_rpt_events = u_ht.u_push.event_valid_reg;
  assign mon_rpt_rsp_kind = u_ht.u_push.event_reg[2*`GLC_PUSH_RPT_W+3*`GLC_SOCK_W+:`GLC_PUSH_RPT_W];

  // A payload is compared only while its valid is high, because the
  // registers behind it are not reset
  localparam MREQ_W = `GLC_MREQ_OP_W + `GLC_TAG_W + `GLC_LADDR_W;
  localparam MRSP_W = `GLC_MRSP_OP_W + `GLC_TAG_W + `GLC_LADDR_W;
  localparam LANE_W = `GLC_MDAT_KIND_W + `GLC_TAG_W + 1 + `GLC_BEAT_W + `GLC_LADDR_W;
  localparam MSG_W = `GLC_SOCK_W + `GLC_OP_W + `GLC_TAG_W + `GLC_LADDR_W + `GLC_FLAGS_W;
  localparam DIR_W = 1 + `GLC_DIR_KIND_W + `GLC_LADDR_W + 2 * `GLC_SOCK_W + `GLC_HT_IDX_W + 1;
  localparam RPT_W = `GLC_PUSH_RPT_W + `GLC_SOCK_W;
  localparam KILL_W = `GLC_LADDR_W + 1;
  localparam ERR_W = 4 + `GLC_LADDR_W;

  wire [MREQ_W-1:0] mon_mreq = {ht_sp_req_op, ht_sp_req_tag, ht_sp_req_addr} & {MREQ_W{ht_sp_req_valid}};
  wire [MRSP_W-1:0] mon_mrsp = {ht_sp_rsp_op, ht_sp_rsp_tag, ht_sp_rsp_addr} & {MRSP_W{ht_sp_rsp_valid}};
  wire [2*LANE_W-1:0] mon_mdat;
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_mon_lane
      assign mon_mdat[lane*LANE_W+:LANE_W] = {
        ht_sp_dat_kind[lane*`GLC_MDAT_KIND_W+:`GLC_MDAT_KIND_W],
        ht_sp_dat_tag[lane*`GLC_TAG_W+:`GLC_TAG_W],
        ht_sp_dat_beat[lane],
        ht_sp_dat_data[lane*`GLC_BEAT_W+:`GLC_BEAT_W],
        ht_sp_dat_addr[lane*`GLC_LADDR_W+:`GLC_LADDR_W]
      } & {LANE_W{ht_sp_dat_valid[lane]}};
    end
  endgenerate
  wire [MSG_W-1:0] mon_snp = {
    ht_msg_snp_dest, ht_msg_snp_op, ht_msg_snp_tag, ht_msg_snp_addr, ht_msg_snp_flags
  } & {MSG_W{ht_msg_snp_valid}};
  wire [MSG_W-1:0] mon_rsp = {
    ht_msg_rsp_dest, ht_msg_rsp_op, ht_msg_rsp_tag, ht_msg_rsp_addr, ht_msg_rsp_flags
  } & {MSG_W{ht_msg_rsp_valid}};
  wire [MSG_W+`GLC_LINE_W-1:0] mon_dat = {
    ht_msg_dat_dest, ht_msg_dat_op, ht_msg_dat_tag, ht_msg_dat_addr, ht_msg_dat_flags, ht_msg_dat_data
  } & {(MSG_W + `GLC_LINE_W) {ht_msg_dat_valid}};
  wire [DIR_W-1:0] mon_dir = {
    dir_req_op, dir_req_kind, dir_req_addr, dir_req_sock, dir_req_writer, dir_req_entry, dir_req_late
  } & {DIR_W{dir_req_valid}};
  wire [RPT_W-1:0] mon_rpt = {ht_push_rpt_kind, ht_push_rpt_reader} & {RPT_W{ht_push_rpt_valid}};
  wire [KILL_W-1:0] mon_kill = {ht_push_kill_addr, ht_push_kill_late} & {KILL_W{ht_push_kill_valid}};
  wire [ERR_W-1:0] mon_err = {ht_err_code, ht_err_addr} & {ERR_W{ht_err_valid}};

  // The directory reads the lock mask in the cycle after its lock strobe
  reg mon_lock_read_reg;
  always @(posedge clk) mon_lock_read_reg <= rst_n && dir_lock_valid;
  wire [`GLC_DIR_WAYS-1:0] mon_lock = dir_lock_mask & {`GLC_DIR_WAYS{mon_lock_read_reg}};

  assign mon_ports = {
    sp_ht_con_ready, sp_ht_rsp_ready, sp_ht_dat_ready,
    ht_sp_req_valid, mon_mreq, ht_sp_rsp_valid, mon_mrsp, ht_sp_dat_valid, mon_mdat,
    msg_ht_req_ready, msg_ht_rsp_ready, msg_ht_dat_ready,
    ht_msg_snp_valid, mon_snp, ht_msg_rsp_valid, mon_rsp, ht_msg_dat_valid, mon_dat,
    dir_req_valid, mon_dir, mon_lock,
    push_ht_req_ready, ht_push_rpt_valid, mon_rpt, ht_push_kill_valid, mon_kill,
    ev_ht_retry, ev_ht_remote_read, ev_push_issued, ht_err_valid, mon_err,
    ht_bank_en, ht_idle
  };

endmodule
