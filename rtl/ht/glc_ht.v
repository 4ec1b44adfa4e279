// Home tracker: every transaction on a line homed here that involves a
// remote socket or the directory.
// The allocation stage takes one candidate a cycle and links it behind any
// active entry on its line, and only the head of a line's queue works. Every
// decision over all entries is registered and the entries act on it a cycle
// later: allocation, free, and the picks of the output schedulers.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht (
    input clk,
    input rst_n,
    input [`GLC_SOCK_W-1:0] strap_socket_id,

    input sp_ht_con_valid,
    output sp_ht_con_ready,
    input sp_ht_con_op,
    input [`GLC_LADDR_W-1:0] sp_ht_con_addr,
    input [`GLC_TAG_W-1:0] sp_ht_con_tag,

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

    input sp_ht_req_done,
    input [`GLC_TAG_W-1:0] sp_ht_req_done_tag,
    input sp_ht_rsp_done,
    input [`GLC_TAG_W-1:0] sp_ht_rsp_done_tag,
    input [1:0] sp_ht_dat_done,
    input [2*`GLC_TAG_W-1:0] sp_ht_dat_done_tag,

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
    input [`GLC_NLINK-1:0] msg_ht_dat_sent,
    input [2*`GLC_NSOCK*3-1:0] cfg_route_own,
    output [`GLC_SOCK_W-1:0] ht_msg_dat_dest,
    output [`GLC_OP_W-1:0] ht_msg_dat_op,
    output [`GLC_TAG_W-1:0] ht_msg_dat_tag,
    output [`GLC_LADDR_W-1:0] ht_msg_dat_addr,
    output [`GLC_FLAGS_W-1:0] ht_msg_dat_flags,
    output [`GLC_LINE_W-1:0] ht_msg_dat_data,

    output ht_dir_req_valid,
    input dir_ht_req_ready,
    output ht_dir_req_op,
    output [`GLC_DIR_KIND_W-1:0] ht_dir_req_kind,
    output [`GLC_LADDR_W-1:0] ht_dir_req_addr,
    output [`GLC_SOCK_W-1:0] ht_dir_req_sock,
    output [`GLC_SOCK_W-1:0] ht_dir_req_writer,
    output [`GLC_HT_IDX_W-1:0] ht_dir_req_entry,
    output ht_dir_req_late,
    input dir_ht_lock_valid,
    input [`GLC_DIR_SET_W-1:0] dir_ht_lock_set,
    output [`GLC_DIR_WAYS-1:0] ht_dir_lock_mask,
    input dir_ht_rsp_valid,
    input [`GLC_HT_IDX_W-1:0] dir_ht_rsp_entry,
    input dir_ht_rsp_wait,
    input dir_ht_rsp_hit,
    input [`GLC_DIR_WAY_W-1:0] dir_ht_rsp_way,
    input dir_ht_rsp_owned,
    input [`GLC_NSOCK-1:0] dir_ht_rsp_vec,
    input dir_ht_rsp_cancel,
    input dir_ht_rsp_late,
    input [`GLC_SOCK_W-1:0] dir_ht_rsp_sock,
    input dir_ht_rsp_victim_valid,
    input [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr,
    input dir_ht_rsp_victim_owned,
    input [`GLC_NSOCK-1:0] dir_ht_rsp_victim_vec,
    input dir_ht_disarm_valid,
    input [`GLC_LADDR_W-1:0] dir_ht_disarm_addr,
    input dir_ht_disarm_late,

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

    input [3:0] cfg_ht_rsv_sock,
    input [3:0] cfg_ht_rsv_push,
    input [3:0] cfg_ht_rsv_evict,
    input [8:0] cfg_ht_shared,
    input [23:0] cfg_trk_timeout,
    input cfg_pm_gate_en,
    input test_mode,

    output ev_ht_retry,
    output ev_ht_remote_read,
    output ev_push_issued,
    output ht_err_valid,
    output [3:0] ht_err_code,
    output [`GLC_LADDR_W-1:0] ht_err_addr,
    output [`GLC_TRK_BANKS-1:0] ht_bank_en,
    output ht_idle
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam SRC_W = `GLC_SRC_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam TAG_W = `GLC_TAG_W;
  localparam KIND_W = `GLC_DIR_KIND_W;
  localparam WAY_W = `GLC_DIR_WAY_W;

  // Messages from the network wait a cycle in two-entry queues, so that no
  // valid or field of the message layer reaches further than a register in
  // its own cycle and the readies come from the queue counts
  localparam REQ_MSG_W = SOCK_W + `GLC_OP_W + TAG_W + LADDR_W;
  localparam RSP_MSG_W = REQ_MSG_W + `GLC_FLAGS_W;
  localparam DAT_MSG_W = RSP_MSG_W + `GLC_LINE_W;

  wire net_req_valid;
  wire net_req_ready;
  wire [SOCK_W-1:0] net_req_src;
  wire [`GLC_OP_W-1:0] net_req_op;
  wire [TAG_W-1:0] net_req_tag;
  wire [LADDR_W-1:0] net_req_addr;
  wire [1:0] net_req_count;

  wire net_rsp_valid;
  wire net_rsp_ready;
  wire [SOCK_W-1:0] net_rsp_src;
  wire [`GLC_OP_W-1:0] net_rsp_op;
  wire [TAG_W-1:0] net_rsp_tag;
  wire [LADDR_W-1:0] net_rsp_addr;
  wire [`GLC_FLAGS_W-1:0] net_rsp_flags;
  wire [1:0] net_rsp_count;

  wire net_dat_valid;
  wire net_dat_ready;
  wire [SOCK_W-1:0] net_dat_src;
  wire [`GLC_OP_W-1:0] net_dat_op;
  wire [TAG_W-1:0] net_dat_tag;
  wire [LADDR_W-1:0] net_dat_addr;
  wire [`GLC_FLAGS_W-1:0] net_dat_flags;
  wire [`GLC_LINE_W-1:0] net_dat_data;
  wire [1:0] net_dat_count;

  glc_fifo #(
      .DEPTH(2),
      .WIDTH(REQ_MSG_W)
  ) u_req_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msg_ht_req_valid),
      .in_ready(msg_ht_req_ready),
      .in_data({msg_ht_req_src, msg_ht_req_op, msg_ht_req_tag, msg_ht_req_addr}),
      .out_valid(net_req_valid),
      .out_ready(net_req_ready),
      .out_data({net_req_src, net_req_op, net_req_tag, net_req_addr}),
      .count(net_req_count)
  );

  glc_fifo #(
      .DEPTH(2),
      .WIDTH(RSP_MSG_W)
  ) u_rsp_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msg_ht_rsp_valid),
      .in_ready(msg_ht_rsp_ready),
      .in_data({msg_ht_rsp_src, msg_ht_rsp_op, msg_ht_rsp_tag, msg_ht_rsp_addr, msg_ht_rsp_flags}),
      .out_valid(net_rsp_valid),
      .out_ready(net_rsp_ready),
      .out_data({net_rsp_src, net_rsp_op, net_rsp_tag, net_rsp_addr, net_rsp_flags}),
      .count(net_rsp_count)
  );

  glc_fifo #(
      .DEPTH(2),
      .WIDTH(DAT_MSG_W)
  ) u_dat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msg_ht_dat_valid),
      .in_ready(msg_ht_dat_ready),
      .in_data({
        msg_ht_dat_src, msg_ht_dat_op, msg_ht_dat_tag, msg_ht_dat_addr, msg_ht_dat_flags, msg_ht_dat_data
      }),
      .out_valid(net_dat_valid),
      .out_ready(net_dat_ready),
      .out_data({net_dat_src, net_dat_op, net_dat_tag, net_dat_addr, net_dat_flags, net_dat_data}),
      .count(net_dat_count)
  );

  // Consults and pushes wait a cycle in two-entry queues as well, so that
  // their readies come from the queue counts and not from the allocation
  // stage's choice. A push taken into its queue always allocates later,
  // because nothing but its own reserve holds it back.
  localparam CON_W = 1 + LADDR_W + TAG_W;
  localparam PUSH_W = LADDR_W + 2 * SOCK_W;

  wire con_valid;
  wire con_ready;
  wire con_op;
  wire [LADDR_W-1:0] con_addr;
  wire [TAG_W-1:0] con_tag;
  wire [1:0] con_count;

  wire push_valid;
  wire push_ready;
  wire [LADDR_W-1:0] push_addr;
  wire [SOCK_W-1:0] push_writer;
  wire [SOCK_W-1:0] push_reader;
  wire [1:0] push_count;

  glc_fifo #(
      .DEPTH(2),
      .WIDTH(CON_W)
  ) u_con_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sp_ht_con_valid),
      .in_ready(sp_ht_con_ready),
      .in_data({sp_ht_con_op, sp_ht_con_addr, sp_ht_con_tag}),
      .out_valid(con_valid),
      .out_ready(con_ready),
      .out_data({con_op, con_addr, con_tag}),
      .count(con_count)
  );

  glc_fifo #(
      .DEPTH(2),
      .WIDTH(PUSH_W)
  ) u_push_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_ht_req_valid),
      .in_ready(push_ht_req_ready),
      .in_data({push_ht_req_addr, push_ht_req_writer, push_ht_req_reader}),
      .out_valid(push_valid),
      .out_ready(push_ready),
      .out_data({push_addr, push_writer, push_reader}),
      .count(push_count)
  );

  // The socket strap is static, so a copy in a register keeps it off the
  // allocation paths. It is loaded in every cycle, reset included.
  reg [SOCK_W-1:0] home_sock_reg;
  always @(posedge clk) home_sock_reg <= strap_socket_id;

  // Entry state
  wire [N-1:0] e_valid;
  wire [N-1:0] e_head;
  wire [N-1:0] e_has_next;
  wire [N*IDX_W-1:0] e_next;
  wire [N*KIND_W-1:0] e_kind;
  wire [N*SOCK_W-1:0] e_sock;
  wire [N*TAG_W-1:0] e_tag;
  wire [N*LADDR_W-1:0] e_addr;
  wire [N-1:0] e_way_valid;
  wire [N*WAY_W-1:0] e_way;
  wire [N-1:0] e_want_look;
  wire [N-1:0] e_push_late;
  wire [N-1:0] e_want_upd;
  wire [N*KIND_W-1:0] e_upd_kind;
  wire [N-1:0] e_want_snp;
  wire [N*NSOCK-1:0] e_snp_todo;
  wire [N-1:0] e_snp_inv;
  wire [N-1:0] e_want_mreq;
  wire [N*`GLC_MREQ_OP_W-1:0] e_mreq_op;
  wire [N-1:0] e_want_dat;
  wire [N-1:0] e_dat_exclusive;
  wire [N-1:0] e_dat_push;
  wire [N-1:0] e_want_rsp;
  wire [N-1:0] e_rsp_upgrade;
  wire [N-1:0] e_want_con;
  wire [N-1:0] e_con_data;
  wire [N-1:0] e_want_spdat;
  wire [N-1:0] e_spdat_consult;
  wire [N*NSOCK-1:0] e_snp_wait;
  wire [N-1:0] e_owner_snoop;
  wire [N-1:0] e_ack_wait;
  wire [N-1:0] e_mreq_wait;
  wire [N-1:0] e_mem_data_wait;
  wire [N-1:0] e_done;
  wire [N-1:0] e_err_todo;

  // Allocation
  wire victim_valid;
  wire victim_in_ready;
  wire sel_any;
  wire sel_wb;
  wire [SOCK_W-1:0] sel_sock;
  wire [TAG_W-1:0] sel_tag;
  wire [LADDR_W-1:0] sel_addr;
  wire [SRC_W-1:0] sel_src;
  wire alloc_fire;
  wire retry_fire;
  wire error_fire;
  wire req_unknown;
  wire use_grant;
  wire take_shared;
  wire [IDX_W-1:0] alloc_entry;
  wire [IDX_W-1:0] wb_entry;
  wire wb_taken;
  wire apply_valid;
  wire [IDX_W-1:0] apply_entry;
  wire apply_head;
  wire [KIND_W-1:0] apply_kind;
  wire [SOCK_W-1:0] apply_sock;
  wire [TAG_W-1:0] apply_tag;
  wire [LADDR_W-1:0] apply_addr;
  wire [NSOCK-1:0] apply_vec;
  wire apply_owned;
  wire apply_victim_first;
  wire [IDX_W-1:0] apply_front;
  wire [N-1:0] apply_front_onehot;
  wire apply_tail_link;
  wire [IDX_W-1:0] apply_tail;
  wire [N-1:0] apply_tail_onehot;
  wire apply_grant;
  wire [SRC_W-1:0] apply_src;
  wire apply_shared;
  wire apply_victim;
  wire [N-1:0] apply_onehot;
  wire [N-1:0] apply_match;
  wire apply_remote;
  wire [N-1:0] head_match;
  wire victim_first;
  wire alloc_head;
  wire [IDX_W-1:0] head_entry;

  // Free and accounting
  wire [`GLC_NSRC-1:0] reserve_room;
  wire can_share;
  wire grant_use;
  wire home_turn;
  wire con_wait;
  wire [SOCK_W-1:0] grant_sock;
  wire [N-1:0] granted_reg;
  wire [N*SOCK_W-1:0] granted_sock;
  wire free_valid;
  wire [IDX_W-1:0] free_apply_entry;
  wire [LADDR_W-1:0] free_apply_addr;
  wire free_apply_grant;
  wire [SOCK_W-1:0] free_apply_sock;
  wire promote_valid;
  wire [IDX_W-1:0] promote_entry;
  wire promote_way_valid;
  wire [WAY_W-1:0] promote_way;
  wire [NSOCK*(IDX_W+1)-1:0] owed;
  wire [`GLC_NSRC*(IDX_W+1)-1:0] used;
  wire [IDX_W:0] shared_used;

  // Schedulers and data
  wire rsp_load_ok;
  wire credit_ready;
  wire con_order_valid;
  wire [IDX_W-1:0] con_order_entry;
  wire dir_fire;
  wire dir_lookup;
  wire [IDX_W-1:0] dir_entry;
  wire [N-1:0] snp_sent;
  wire [NSOCK-1:0] snp_sent_mask;
  wire [N-1:0] rsp_sent;
  wire [N-1:0] mreq_sent;
  wire [N-1:0] con_sent;
  wire sched_idle;
  wire msg_wr_ready;
  wire snp_data_take;
  wire [IDX_W-1:0] dat_in_entry;
  wire dat_bad;
  wire [1:0] lane_bad;
  wire msg_wr_done;
  wire [IDX_W-1:0] msg_wr_done_entry;
  wire [1:0] lane_wr_done;
  wire [2*IDX_W-1:0] lane_wr_done_entry;
  wire [N-1:0] dat_sent;
  wire remote_read;
  wire [N-1:0] spdat_sent;
  wire order_valid;
  wire [IDX_W-1:0] order_entry;
  wire line_rd_data_valid;
  wire dat_fifo_in_ready;
  wire beat_rd_data_valid;
  wire beat_fifo_in_ready;
  wire data_idle;

  // Inbound
  wire snp_rsp_take;
  wire ack_take;
  wire [IDX_W-1:0] rsp_in_entry;
  wire mem_done_take;
  wire [IDX_W-1:0] mem_in_entry;
  wire spdat_done_take;
  wire con_done_take;
  wire age_tick;
  wire err_sent_valid;
  wire [IDX_W-1:0] err_sent_entry;

  glc_ht_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .strap_socket_id(home_sock_reg),
      .con_valid(con_valid),
      .con_ready(con_ready),
      .con_op(con_op),
      .con_addr(con_addr),
      .con_tag(con_tag),
      .msg_ht_req_valid(net_req_valid),
      .msg_ht_req_ready(net_req_ready),
      .msg_ht_req_src(net_req_src),
      .msg_ht_req_op(net_req_op),
      .msg_ht_req_tag(net_req_tag),
      .msg_ht_req_addr(net_req_addr),
      .msg_ht_dat_valid(net_dat_valid),
      .msg_ht_dat_src(net_dat_src),
      .msg_ht_dat_op(net_dat_op),
      .msg_ht_dat_tag(net_dat_tag),
      .msg_ht_dat_addr(net_dat_addr),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_addr(push_addr),
      .push_writer(push_writer),
      .push_reader(push_reader),
      .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid),
      .dir_ht_rsp_victim_addr(dir_ht_rsp_victim_addr),
      .dir_ht_rsp_victim_owned(dir_ht_rsp_victim_owned),
      .dir_ht_rsp_victim_vec(dir_ht_rsp_victim_vec),
      .victim_valid(victim_valid),
      .victim_in_ready(victim_in_ready),
      .e_valid(e_valid),
      .e_head(e_head),
      .e_has_next(e_has_next),
      .e_addr(e_addr),
      .granted(granted_reg),
      .granted_sock(granted_sock),
      .reserve_room(reserve_room),
      .can_share(can_share),
      .msg_wr_ready(msg_wr_ready),
      .rsp_load_ok(rsp_load_ok),
      .home_turn(home_turn),
      .free_pending(free_valid),
      .free_pending_addr(free_apply_addr),
      .free_pending_grant(free_apply_grant),
      .free_pending_entry(free_apply_entry),
      .free_pending_sock(free_apply_sock),
      .sel_any(sel_any),
      .sel_wb(sel_wb),
      .sel_sock(sel_sock),
      .sel_tag(sel_tag),
      .sel_addr(sel_addr),
      .sel_src(sel_src),
      .alloc_fire(alloc_fire),
      .retry_fire(retry_fire),
      .error_fire(error_fire),
      .req_unknown(req_unknown),
      .use_grant(use_grant),
      .take_shared(take_shared),
      .alloc_entry(alloc_entry),
      .wb_entry(wb_entry),
      .wb_taken(wb_taken),
      .con_wait(con_wait),
      .apply_valid(apply_valid),
      .apply_entry(apply_entry),
      .apply_head(apply_head),
      .apply_kind(apply_kind),
      .apply_sock(apply_sock),
      .apply_tag(apply_tag),
      .apply_addr(apply_addr),
      .apply_vec(apply_vec),
      .apply_owned(apply_owned),
      .apply_victim_first(apply_victim_first),
      .apply_front(apply_front),
      .apply_front_onehot(apply_front_onehot),
      .apply_tail_link(apply_tail_link),
      .apply_tail(apply_tail),
      .apply_tail_onehot(apply_tail_onehot),
      .apply_grant(apply_grant),
      .apply_src(apply_src),
      .apply_shared(apply_shared),
      .apply_victim(apply_victim),
      .apply_onehot(apply_onehot),
      .apply_match(apply_match),
      .apply_remote(apply_remote),
      .head_match(head_match),
      .victim_first(victim_first),
      .alloc_head(alloc_head),
      .head_entry(head_entry)
  );

  glc_ht_free u_free (
      .clk(clk),
      .rst_n(rst_n),
      .home_sock(home_sock_reg),
      .cfg_ht_rsv_sock(cfg_ht_rsv_sock),
      .cfg_ht_rsv_push(cfg_ht_rsv_push),
      .cfg_ht_rsv_evict(cfg_ht_rsv_evict),
      .cfg_ht_shared(cfg_ht_shared),
      .e_done(e_done),
      .e_has_next(e_has_next),
      .e_next(e_next),
      .e_addr(e_addr),
      .e_way_valid(e_way_valid),
      .e_way(e_way),
      .sel_any(sel_any),
      .sel_addr(sel_addr),
      .sel_sock(sel_sock),
      .sel_src(sel_src),
      .alloc_fire(alloc_fire),
      .use_grant(use_grant),
      .take_shared(take_shared),
      .retry_fire(retry_fire),
      .credit_ready(credit_ready),
      .con_wait(con_wait),
      .apply_valid(apply_valid),
      .apply_entry(apply_entry),
      .apply_grant(apply_grant),
      .apply_src(apply_src),
      .apply_shared(apply_shared),
      .reserve_room(reserve_room),
      .can_share(can_share),
      .grant_use(grant_use),
      .home_turn(home_turn),
      .grant_sock(grant_sock),
      .granted(granted_reg),
      .granted_sock(granted_sock),
      .free_valid(free_valid),
      .free_apply_entry(free_apply_entry),
      .free_apply_addr(free_apply_addr),
      .free_apply_grant(free_apply_grant),
      .free_apply_sock(free_apply_sock),
      .promote_valid(promote_valid),
      .promote_entry(promote_entry),
      .promote_way_valid(promote_way_valid),
      .promote_way(promote_way),
      .owed(owed),
      .used(used),
      .shared_used(shared_used)
  );

  glc_ht_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .e_valid(e_valid),
      .e_head(e_head),
      .e_kind(e_kind),
      .e_sock(e_sock),
      .e_tag(e_tag),
      .e_addr(e_addr),
      .e_way_valid(e_way_valid),
      .e_way(e_way),
      .e_want_look(e_want_look),
      .e_push_late(e_push_late),
      .e_want_upd(e_want_upd),
      .e_upd_kind(e_upd_kind),
      .e_want_snp(e_want_snp),
      .e_snp_todo(e_snp_todo),
      .e_snp_inv(e_snp_inv),
      .e_want_mreq(e_want_mreq),
      .e_mreq_op(e_mreq_op),
      .e_want_rsp(e_want_rsp),
      .e_rsp_upgrade(e_rsp_upgrade),
      .e_want_con(e_want_con),
      .e_con_data(e_con_data),
      .victim_valid(victim_valid),
      .apply_valid(apply_valid),
      .apply_victim(apply_victim),
      .apply_victim_first(apply_victim_first),
      .apply_front(apply_front),
      .apply_front_onehot(apply_front_onehot),
      .grant_use(grant_use),
      .grant_sock(grant_sock),
      .retry_fire(retry_fire),
      .error_fire(error_fire),
      .sel_sock(sel_sock),
      .sel_tag(sel_tag),
      .sel_addr(sel_addr),
      .rsp_load_ok(rsp_load_ok),
      .credit_ready(credit_ready),
      .ht_dir_req_valid(ht_dir_req_valid),
      .dir_ht_req_ready(dir_ht_req_ready),
      .ht_dir_req_op(ht_dir_req_op),
      .ht_dir_req_kind(ht_dir_req_kind),
      .ht_dir_req_addr(ht_dir_req_addr),
      .ht_dir_req_sock(ht_dir_req_sock),
      .ht_dir_req_writer(ht_dir_req_writer),
      .ht_dir_req_entry(ht_dir_req_entry),
      .ht_dir_req_late(ht_dir_req_late),
      .dir_ht_lock_valid(dir_ht_lock_valid),
      .dir_ht_lock_set(dir_ht_lock_set),
      .ht_dir_lock_mask(ht_dir_lock_mask),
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
      .sp_ht_rsp_done(sp_ht_rsp_done),
      .con_order_valid(con_order_valid),
      .con_order_entry(con_order_entry),
      .dir_fire(dir_fire),
      .dir_lookup(dir_lookup),
      .dir_entry(dir_entry),
      .snp_sent(snp_sent),
      .snp_sent_mask(snp_sent_mask),
      .rsp_sent(rsp_sent),
      .mreq_sent(mreq_sent),
      .con_sent(con_sent),
      .idle(sched_idle)
  );

  glc_ht_data u_data (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .cfg_route_own(cfg_route_own),
      .msg_ht_dat_sent(msg_ht_dat_sent),
      .e_valid(e_valid),
      .e_sock(e_sock),
      .e_tag(e_tag),
      .e_addr(e_addr),
      .e_want_dat(e_want_dat),
      .e_dat_exclusive(e_dat_exclusive),
      .e_dat_push(e_dat_push),
      .e_want_spdat(e_want_spdat),
      .e_spdat_consult(e_spdat_consult),
      .e_snp_wait(e_snp_wait),
      .e_owner_snoop(e_owner_snoop),
      .e_mem_data_wait(e_mem_data_wait),
      .msg_ht_dat_valid(net_dat_valid),
      .msg_ht_dat_ready(net_dat_ready),
      .msg_ht_dat_src(net_dat_src),
      .msg_ht_dat_op(net_dat_op),
      .msg_ht_dat_tag(net_dat_tag),
      .msg_ht_dat_data(net_dat_data),
      .wb_alloc(sel_wb && alloc_fire),
      .wb_taken(wb_taken),
      .wb_entry(wb_entry),
      .msg_wr_ready(msg_wr_ready),
      .sp_ht_dat_valid(sp_ht_dat_valid),
      .sp_ht_dat_ready(sp_ht_dat_ready),
      .sp_ht_dat_kind(sp_ht_dat_kind),
      .sp_ht_dat_tag(sp_ht_dat_tag),
      .sp_ht_dat_beat(sp_ht_dat_beat),
      .sp_ht_dat_data(sp_ht_dat_data),
      .ht_msg_dat_valid(ht_msg_dat_valid),
      .ht_msg_dat_ready(ht_msg_dat_ready),
      .ht_msg_dat_dest(ht_msg_dat_dest),
      .ht_msg_dat_op(ht_msg_dat_op),
      .ht_msg_dat_tag(ht_msg_dat_tag),
      .ht_msg_dat_addr(ht_msg_dat_addr),
      .ht_msg_dat_flags(ht_msg_dat_flags),
      .ht_msg_dat_data(ht_msg_dat_data),
      .ht_sp_dat_valid(ht_sp_dat_valid),
      .ht_sp_dat_ready(ht_sp_dat_ready),
      .ht_sp_dat_kind(ht_sp_dat_kind),
      .ht_sp_dat_tag(ht_sp_dat_tag),
      .ht_sp_dat_beat(ht_sp_dat_beat),
      .ht_sp_dat_data(ht_sp_dat_data),
      .ht_sp_dat_addr(ht_sp_dat_addr),
      .snp_data_take(snp_data_take),
      .dat_in_entry(dat_in_entry),
      .dat_bad(dat_bad),
      .lane_bad(lane_bad),
      .msg_wr_done(msg_wr_done),
      .msg_wr_done_entry(msg_wr_done_entry),
      .lane_wr_done(lane_wr_done),
      .lane_wr_done_entry(lane_wr_done_entry),
      .dat_sent(dat_sent),
      .remote_read(remote_read),
      .spdat_sent(spdat_sent),
      .order_valid(order_valid),
      .order_entry(order_entry),
      .spdat_done(sp_ht_dat_done[0]),
      .line_rd_data_valid(line_rd_data_valid),
      .dat_fifo_in_ready(dat_fifo_in_ready),
      .beat_rd_data_valid(beat_rd_data_valid),
      .beat_fifo_in_ready(beat_fifo_in_ready),
      .idle(data_idle)
  );

  glc_ht_inbound u_inbound (
      .clk(clk),
      .rst_n(rst_n),
      .msg_ht_rsp_valid(net_rsp_valid),
      .msg_ht_rsp_ready(net_rsp_ready),
      .msg_ht_rsp_src(net_rsp_src),
      .msg_ht_rsp_op(net_rsp_op),
      .msg_ht_rsp_tag(net_rsp_tag),
      .msg_ht_rsp_addr(net_rsp_addr),
      .sp_ht_rsp_valid(sp_ht_rsp_valid),
      .sp_ht_rsp_ready(sp_ht_rsp_ready),
      .sp_ht_rsp_op(sp_ht_rsp_op),
      .sp_ht_rsp_tag(sp_ht_rsp_tag),
      .sp_ht_rsp_done(sp_ht_rsp_done),
      .sp_ht_rsp_done_tag(sp_ht_rsp_done_tag),
      .sp_ht_dat_done(sp_ht_dat_done[0]),
      .sp_ht_dat_done_tag(sp_ht_dat_done_tag[0+:TAG_W]),
      .e_valid(e_valid),
      .e_kind(e_kind),
      .e_sock(e_sock),
      .e_tag(e_tag),
      .e_addr(e_addr),
      .e_snp_wait(e_snp_wait),
      .e_ack_wait(e_ack_wait),
      .e_mreq_wait(e_mreq_wait),
      .e_spdat_consult(e_spdat_consult),
      .e_err_todo(e_err_todo),
      .order_valid(order_valid),
      .order_entry(order_entry),
      .con_order_valid(con_order_valid),
      .con_order_entry(con_order_entry),
      .dat_bad(dat_bad),
      .lane_bad(lane_bad),
      .msg_ht_dat_addr(net_dat_addr),
      .error_fire(error_fire),
      .req_unknown(req_unknown),
      .msg_ht_req_addr(net_req_addr),
      .retry_fire(retry_fire),
      .sel_addr(sel_addr),
      .remote_read(remote_read),
      .cfg_trk_timeout(cfg_trk_timeout),
      .snp_rsp_take(snp_rsp_take),
      .ack_take(ack_take),
      .rsp_in_entry(rsp_in_entry),
      .mem_done_take(mem_done_take),
      .mem_in_entry(mem_in_entry),
      .spdat_done_take(spdat_done_take),
      .con_done_take(con_done_take),
      .age_tick(age_tick),
      .err_sent_valid(err_sent_valid),
      .err_sent_entry(err_sent_entry),
      .ev_ht_retry(ev_ht_retry),
      .ev_ht_remote_read(ev_ht_remote_read),
      .ht_err_valid(ht_err_valid),
      .ht_err_code(ht_err_code),
      .ht_err_addr(ht_err_addr)
  );

  // Entry bank clocks
  // A bank needs the next edge while one of its entries is valid, and for an
  // allocation, which is chosen a cycle before the entry is written. The
  // enable therefore comes straight from a register.
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BANK_N = N / BANKS;

  wire [BANKS-1:0] bank_busy_next;
  wire [BANKS-1:0] bank_clk;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire holds = |e_valid[bank*BANK_N+:BANK_N];
      wire applied = |apply_onehot[bank*BANK_N+:BANK_N];
      wire chosen = alloc_fire && alloc_entry[IDX_W-1-:`GLC_TRK_BANK_W] == bank;

      assign bank_busy_next[bank] = holds || applied || chosen;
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
      .arrive   ({BANKS{1'b0}}),
      .bank_en  (ht_bank_en),
      .bank_clk (bank_clk)
  );

  // Entries
  wire [NSOCK-1:0] rsp_src_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << net_rsp_src;
  wire [NSOCK-1:0] dat_src_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << net_dat_src;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      localparam [IDX_W-1:0] ID = entry;
      wire alloc_here = apply_onehot[entry];
      wire rsp_here = rsp_in_entry == ID;
      wire dat_here = snp_data_take && dat_in_entry == ID;
      wire [NSOCK-1:0] snp_rsp_mask = (snp_rsp_take && rsp_here ? rsp_src_bit : {NSOCK{1'b0}}) |
          (dat_here ? dat_src_bit : {NSOCK{1'b0}});

      glc_ht_entry u_entry (
          .clk(bank_clk[entry/BANK_N]),
          .rst_n(rst_n),
          .home_sock(home_sock_reg),
          .alloc(alloc_here),
          .alloc_head(apply_head),
          .alloc_kind(apply_kind),
          .alloc_sock(apply_sock),
          .alloc_tag(apply_tag),
          .alloc_addr(apply_addr),
          .alloc_vec(apply_vec),
          .alloc_owned(apply_owned),
          .link(alloc_here ? apply_victim_first :
                apply_valid && apply_tail_link && apply_tail_onehot[entry]),
          .link_next(alloc_here ? apply_front : apply_entry),
          .promote(promote_valid && promote_entry == ID),
          .promote_way_valid(promote_way_valid),
          .promote_way(promote_way),
          .demote(apply_front_onehot[entry]),
          .queued_mark(apply_valid && apply_remote && apply_match[entry]),
          .queued_sock(apply_sock),
          .look_issue(dir_fire && dir_lookup && dir_entry == ID),
          .upd_issue(dir_fire && !dir_lookup && dir_entry == ID),
          .upd_issue_kind(ht_dir_req_kind),
          .dir_rsp(dir_ht_rsp_valid && dir_ht_rsp_entry == ID),
          .dir_rsp_wait(dir_ht_rsp_wait),
          .dir_rsp_hit(dir_ht_rsp_hit),
          .dir_rsp_way(dir_ht_rsp_way),
          .dir_rsp_owned(dir_ht_rsp_owned),
          .dir_rsp_vec(dir_ht_rsp_vec),
          .dir_rsp_cancel(dir_ht_rsp_cancel),
          .snp_sent(snp_sent[entry]),
          .snp_sent_mask(snp_sent_mask),
          .snp_rsp_mask(snp_rsp_mask),
          .snp_rsp_data(dat_here),
          .pushed({
            dat_here && net_dat_flags[`GLC_FLAG_PUSHED],
            snp_rsp_take && rsp_here && net_rsp_flags[`GLC_FLAG_PUSHED]
          }),
          .pushed_used({
            net_dat_flags[`GLC_FLAG_PUSH_USED], net_rsp_flags[`GLC_FLAG_PUSH_USED]
          }),
          .msg_data_written(msg_wr_done && msg_wr_done_entry == ID),
          .mem_data_written(lane_wr_done[0] && lane_wr_done_entry[0+:IDX_W] == ID ||
                            lane_wr_done[1] && lane_wr_done_entry[IDX_W+:IDX_W] == ID),
          .mreq_sent(mreq_sent[entry]),
          .req_done(sp_ht_req_done && sp_ht_req_done_tag == {{(TAG_W - IDX_W) {1'b0}}, ID}),
          .mem_done(mem_done_take && mem_in_entry == ID),
          .dat_sent(dat_sent[entry]),
          .rsp_sent(rsp_sent[entry]),
          .con_sent(con_sent[entry]),
          .spdat_sent(spdat_sent[entry]),
          .spdat_done(spdat_done_take && order_entry == ID),
          .con_done(con_done_take && con_order_entry == ID),
          .ack(ack_take && rsp_here),
          .ack_kept(net_rsp_flags[`GLC_FLAG_KEPT]),
          .age_tick(age_tick),
          .err_sent(err_sent_valid && err_sent_entry == ID),
          .free(free_valid && free_apply_entry == ID),
          .valid(e_valid[entry]),
          .head(e_head[entry]),
          .has_next(e_has_next[entry]),
          .next(e_next[entry*IDX_W+:IDX_W]),
          .kind(e_kind[entry*KIND_W+:KIND_W]),
          .sock(e_sock[entry*SOCK_W+:SOCK_W]),
          .tag(e_tag[entry*TAG_W+:TAG_W]),
          .addr(e_addr[entry*LADDR_W+:LADDR_W]),
          .way_valid(e_way_valid[entry]),
          .way(e_way[entry*WAY_W+:WAY_W]),
          .want_look(e_want_look[entry]),
          .push_late(e_push_late[entry]),
          .want_upd(e_want_upd[entry]),
          .upd_kind(e_upd_kind[entry*KIND_W+:KIND_W]),
          .want_snp(e_want_snp[entry]),
          .snp_todo(e_snp_todo[entry*NSOCK+:NSOCK]),
          .snp_inv(e_snp_inv[entry]),
          .want_mreq(e_want_mreq[entry]),
          .mreq_op(e_mreq_op[entry*`GLC_MREQ_OP_W+:`GLC_MREQ_OP_W]),
          .want_dat(e_want_dat[entry]),
          .dat_exclusive(e_dat_exclusive[entry]),
          .dat_push(e_dat_push[entry]),
          .want_rsp(e_want_rsp[entry]),
          .rsp_upgrade(e_rsp_upgrade[entry]),
          .want_con(e_want_con[entry]),
          .con_data(e_con_data[entry]),
          .want_spdat(e_want_spdat[entry]),
          .spdat_consult(e_spdat_consult[entry]),
          .snp_wait(e_snp_wait[entry*NSOCK+:NSOCK]),
          .owner_snoop(e_owner_snoop[entry]),
          .ack_wait(e_ack_wait[entry]),
          .mreq_wait(e_mreq_wait[entry]),
          .mem_data_wait(e_mem_data_wait[entry]),
          .done(e_done[entry]),
          .err_todo(e_err_todo[entry])
      );
    end
  endgenerate

  // Push reports
  wire rsp_pushed = snp_rsp_take && net_rsp_flags[`GLC_FLAG_PUSHED] && e_snp_inv[rsp_in_entry];
  // A PushAck with KEPT alone reports nothing, because the consumer's answer
  // to a later SnpInv tells whether the kept line was read
  wire rsp_push_ack = ack_take && net_rsp_op == `GLC_OP_PUSH_ACK;
  wire rsp_dropped = rsp_push_ack && !net_rsp_flags[`GLC_FLAG_KEPT];
  wire rsp_served_late = rsp_push_ack && net_rsp_flags[`GLC_FLAG_KEPT] &&
      net_rsp_flags[`GLC_FLAG_LATE];
  wire [`GLC_PUSH_RPT_W-1:0] rsp_ack_kind = net_rsp_flags[`GLC_FLAG_KEPT] ?
      `GLC_PUSH_RPT_SERVED_LATE : `GLC_PUSH_RPT_DROPPED;
  wire [`GLC_PUSH_RPT_W-1:0] rsp_snoop_kind = net_rsp_flags[`GLC_FLAG_PUSH_USED] ?
      `GLC_PUSH_RPT_USED : `GLC_PUSH_RPT_UNUSED;
  wire [`GLC_PUSH_RPT_W-1:0] rsp_kind = net_rsp_op == `GLC_OP_PUSH_ACK ? rsp_ack_kind :
      rsp_snoop_kind;
  wire dat_pushed = snp_data_take && net_dat_flags[`GLC_FLAG_PUSHED] && e_snp_inv[dat_in_entry];
  wire push_idle;

  glc_ht_push u_push (
      .clk(clk),
      .rst_n(rst_n),
      .issued_valid(ht_msg_dat_valid && ht_msg_dat_ready && ht_msg_dat_op == `GLC_OP_PUSH_DATA),
      .issued_reader(ht_msg_dat_dest),
      .cancel_valid(dir_ht_rsp_valid && dir_ht_rsp_cancel),
      .cancel_late(dir_ht_rsp_late),
      .cancel_reader(dir_ht_rsp_sock),
      .rsp_valid(rsp_pushed || rsp_dropped || rsp_served_late),
      .rsp_kind(rsp_kind),
      .rsp_reader(net_rsp_src),
      .dat_valid(dat_pushed),
      .dat_kind(net_dat_flags[`GLC_FLAG_PUSH_USED] ? `GLC_PUSH_RPT_USED : `GLC_PUSH_RPT_UNUSED),
      .dat_reader(net_dat_src),
      .victim_valid(dir_ht_rsp_victim_valid),
      .victim_addr(dir_ht_rsp_victim_addr),
      .disarm_valid(dir_ht_disarm_valid),
      .disarm_addr(dir_ht_disarm_addr),
      .disarm_late(dir_ht_disarm_late),
      .ht_push_rpt_valid(ht_push_rpt_valid),
      .ht_push_rpt_kind(ht_push_rpt_kind),
      .ht_push_rpt_reader(ht_push_rpt_reader),
      .ht_push_kill_valid(ht_push_kill_valid),
      .ht_push_kill_addr(ht_push_kill_addr),
      .ht_push_kill_late(ht_push_kill_late),
      .ev_push_issued(ev_push_issued),
      .idle(push_idle)
  );

  assign ht_idle = !(|e_valid) && !apply_valid && !free_valid && !victim_valid && sched_idle &&
      data_idle && push_idle && !net_req_valid && !net_rsp_valid && !net_dat_valid &&
      con_count == 2'd0 && push_count == 2'd0;

endmodule
