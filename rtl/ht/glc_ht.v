// Home tracker: every transaction on a line homed here that involves a
// remote socket or the directory.
// One allocation stage a cycle takes a remote request, a WriteBack, a consult
// or a directory victim, checks the entry pools (Retry when a remote source
// has no room) and links the new entry behind any active entry on its line.
// Only the head of a line's queue works. Schedulers grant one entry a cycle
// for each output (directory, snoop, reply, grant data, memory request,
// consult result, memory write data) and one finished entry is freed a cycle,
// handing its slot to an owed source with CreditGrant when there is one.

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
    input dir_ht_rsp_victim_valid,
    input [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr,
    input dir_ht_rsp_victim_owned,
    input [`GLC_NSOCK-1:0] dir_ht_rsp_victim_vec,

    input [ 3:0] cfg_ht_rsv_sock,
    input [ 3:0] cfg_ht_rsv_push,
    input [ 3:0] cfg_ht_rsv_evict,
    input [ 8:0] cfg_ht_shared,
    input [23:0] cfg_trk_timeout,

    output ev_ht_retry,
    output ev_ht_remote_read,
    output ht_err_valid,
    output [3:0] ht_err_code,
    output [`GLC_LADDR_W-1:0] ht_err_addr,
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
  localparam WAYS = `GLC_DIR_WAYS;
  localparam SET_W = `GLC_DIR_SET_W;
  localparam BEAT_W = `GLC_BEAT_W;
  localparam LINE_W = `GLC_LINE_W;
  localparam [KIND_W-1:0] KIND_BACK_INV = 3'd7;
  localparam [3:0] ERR_UNEXPECTED = 4'd4;
  localparam [3:0] ERR_TIMEOUT = 4'd6;
  localparam VICTIM_W = LADDR_W + 1 + NSOCK;
  localparam DAT_HDR_W = SOCK_W + `GLC_OP_W + TAG_W + LADDR_W;
  localparam BEAT_HDR_W = `GLC_MDAT_KIND_W + TAG_W + 1 + LADDR_W;

  // Index of the set bit of a one-hot entry vector
  function [IDX_W-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {IDX_W{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) encode = bit_index[IDX_W-1:0];
      end
    end
  endfunction

  // Lowest set bit
  function [N-1:0] lowest;
    input [N-1:0] vector;
    begin
      lowest = vector & ~(vector -{{(N - 1) {1'b0}}, 1'b1});
    end
  endfunction

  // Entry index as a tag
  function [TAG_W-1:0] entry_tag;
    input [IDX_W-1:0] entry;
    begin
      entry_tag = {TAG_W{1'b0}};
      entry_tag[IDX_W-1:0] = entry;
    end
  endfunction

  // Line address with the home tracker entry in its low eight bits
  function [LADDR_W-1:0] with_aux;
    input [LADDR_W-1:0] line;
    input [IDX_W-1:0] entry;
    begin
      with_aux = line;
      with_aux[TAG_W-1:0] = entry_tag(entry);
    end
  endfunction

  // Tag that names an existing entry
  function tag_in_range;
    input [TAG_W-1:0] tag;
    integer bit_index;
    begin
      tag_in_range = 1'b1;
      for (bit_index = IDX_W; bit_index < TAG_W; bit_index = bit_index + 1) begin
        if (tag[bit_index]) tag_in_range = 1'b0;
      end
    end
  endfunction

  wire [`GLC_NSOCK-1:0] home_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << strap_socket_id;

  // ---------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------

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
  wire [N-1:0] e_want_upd;
  wire [N*KIND_W-1:0] e_upd_kind;
  wire [N-1:0] e_want_snp;
  wire [N*NSOCK-1:0] e_snp_todo;
  wire [N-1:0] e_snp_inv;
  wire [N-1:0] e_want_mreq;
  wire [N*`GLC_MREQ_OP_W-1:0] e_mreq_op;
  wire [N-1:0] e_want_dat;
  wire [N-1:0] e_dat_exclusive;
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

  // Pool of each entry, and entries held for a granted source
  reg [N-1:0] pool_shared_reg;
  reg [N*SRC_W-1:0] pool_src_reg;
  reg [N-1:0] granted_reg;
  reg [N*SOCK_W-1:0] granted_sock_reg;

  // ---------------------------------------------------------------------
  // Allocation stage
  // ---------------------------------------------------------------------

  wire victim_valid;
  wire [VICTIM_W-1:0] victim_data;
  wire victim_in_ready;
  wire [2:0] victim_count;

  wire req_op_ok = msg_ht_req_op == `GLC_OP_RD_SHARED || msg_ht_req_op == `GLC_OP_RD_OWN ||
      msg_ht_req_op == `GLC_OP_UPGRADE;
  wire wb_cand = msg_ht_dat_valid && msg_ht_dat_op == `GLC_OP_WRITE_BACK;
  wire req_cand = msg_ht_req_valid && req_op_ok;
  wire con_cand = sp_ht_con_valid;

  // Consults and victims take part only when they have room, so that they never hold
  // up the REQ and DAT channels, which must keep draining
  wire [`GLC_NSRC-1:0] reserve_room;
  wire can_share;
  wire [N-1:0] free_entries = ~e_valid & ~granted_reg;
  wire any_free = |free_entries;
  wire con_room = any_free && (reserve_room[{1'b0, strap_socket_id}] || can_share);
  wire victim_room = any_free && (reserve_room[`GLC_SRC_EVICT] || can_share);

  wire [2:0] input_grant;
  wire alloc_fire;
  wire retry_fire;
  wire error_fire;

  glc_arb_rr #(
      .N(3)
  ) u_input_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({con_cand && con_room, req_cand, wb_cand} & {3{!(victim_valid && victim_room)}}),
      .advance(alloc_fire || retry_fire || error_fire),
      .grant(input_grant)
  );

  wire sel_vic = victim_valid && victim_room;
  wire sel_wb = input_grant[0];
  wire sel_req = input_grant[1];
  wire sel_con = input_grant[2];
  wire sel_any = sel_vic || sel_wb || sel_req || sel_con;
  wire sel_socket = sel_wb || sel_req;

  reg [KIND_W-1:0] sel_kind;
  reg [SOCK_W-1:0] sel_sock;
  reg [TAG_W-1:0] sel_tag;
  reg [LADDR_W-1:0] sel_addr;
  reg [SRC_W-1:0] sel_src;
  always @(*) begin
    sel_kind = KIND_BACK_INV;
    sel_sock = strap_socket_id;
    sel_tag  = {TAG_W{1'b0}};
    sel_addr = victim_data[NSOCK+1+:LADDR_W];
    sel_src  = `GLC_SRC_EVICT;
    if (sel_wb) begin
      sel_kind = `GLC_DIR_KIND_WRITE_BACK;
      sel_sock = msg_ht_dat_src;
      sel_tag  = msg_ht_dat_tag;
      sel_addr = msg_ht_dat_addr;
      sel_src  = {1'b0, msg_ht_dat_src};
    end
    if (sel_req) begin
      sel_kind = msg_ht_req_op;
      sel_sock = msg_ht_req_src;
      sel_tag  = msg_ht_req_tag;
      sel_addr = msg_ht_req_addr;
      sel_src  = {1'b0, msg_ht_req_src};
    end
    if (sel_con) begin
      sel_kind = sp_ht_con_op ? `GLC_DIR_KIND_CONSULT_OWN : `GLC_DIR_KIND_CONSULT_SHARED;
      sel_sock = strap_socket_id;
      sel_tag  = sp_ht_con_tag;
      sel_addr = sp_ht_con_addr;
      sel_src  = {1'b0, strap_socket_id};
    end
  end

  // Room for the selected source
  wire can_reserve = reserve_room[sel_src];
  wire any_owed;
  wire [SOCK_W-1:0] grant_sock;
  wire msg_wr_ready;
  wire rsp_load_ok;
  wire grant_use;
  wire grant_eligible;

  reg [N-1:0] granted_match;
  reg [N-1:0] line_match;
  integer entry_index;
  always @(*) begin
    for (entry_index = 0; entry_index < N; entry_index = entry_index + 1) begin
      granted_match[entry_index] = granted_reg[entry_index] &&
          granted_sock_reg[entry_index*SOCK_W+:SOCK_W] == sel_sock;
      line_match[entry_index] = e_valid[entry_index] &&
          e_addr[entry_index*LADDR_W+:LADDR_W] == sel_addr;
    end
  end

  wire use_grant = sel_socket && |granted_match;
  wire has_room = any_free && (can_reserve || can_share);

  // A remote request for a line homed elsewhere can only come from wrong route tables
  wire misdirected = sel_socket && sel_addr[`GLC_HOME_MSB:`GLC_HOME_LSB] != strap_socket_id;
  wire [N-1:0] alloc_onehot = use_grant ? lowest(granted_match) : lowest(free_entries);
  wire [IDX_W-1:0] alloc_entry = encode(alloc_onehot);
  wire take_shared = !can_reserve;

  assign alloc_fire = sel_any && !misdirected && (use_grant || has_room) &&
      (!sel_wb || msg_wr_ready);
  wire retry_ok = rsp_load_ok && !grant_use;
  assign retry_fire = sel_socket && !misdirected && !use_grant && !has_room && retry_ok;
  assign error_fire = misdirected && retry_ok;

  // Queue position
  wire any_match = |line_match;
  wire [N-1:0] tail_match = line_match & ~e_has_next;
  wire [N-1:0] head_match = line_match & e_head;
  wire [IDX_W-1:0] tail_entry = encode(tail_match);
  wire [IDX_W-1:0] head_entry = encode(head_match);

  // A victim line that already has entries has only a head that has not looked up yet
  // (a looked-up head locks its way). The back-invalidation goes in front of it.
  wire victim_first = sel_vic && any_match;
  wire alloc_head = !any_match || sel_vic;

  // Inputs
  assign msg_ht_req_ready = sel_req && (alloc_fire || retry_fire || error_fire) || msg_ht_req_valid && !req_op_ok;
  assign sp_ht_con_ready = sel_con && alloc_fire;

  // ---------------------------------------------------------------------
  // Free stage
  // ---------------------------------------------------------------------

  wire [N-1:0] free_grant;
  wire [IDX_W-1:0] free_entry = encode(free_grant);
  wire free_block = sel_any && e_addr[free_entry*LADDR_W+:LADDR_W] == sel_addr;
  wire free_fire = |e_done && !free_block && (!grant_eligible || rsp_load_ok);
  assign grant_use = free_fire && grant_eligible;

  glc_arb_rr #(
      .N(N)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_done),
      .advance(free_fire),
      .grant(free_grant)
  );

  wire free_has_next = e_has_next[free_entry];
  wire [IDX_W-1:0] free_next = e_next[free_entry*IDX_W+:IDX_W];

  // Pool bookkeeping
  wire [SRC_W-1:0] free_src = pool_src_reg[free_entry*SRC_W+:SRC_W];
  wire free_shared = pool_shared_reg[free_entry];

  // The push and eviction reserves are never handed to an owed socket, so a
  // back-invalidation always finds an entry
  assign grant_eligible = any_owed && (free_shared || free_src < `GLC_SRC_PUSH);
  wire [`GLC_NSOCK*(IDX_W+1)-1:0] owed;
  wire [`GLC_NSRC*(IDX_W+1)-1:0] used;
  wire [IDX_W:0] shared_used;

  glc_ht_pool u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ht_rsv_sock(cfg_ht_rsv_sock),
      .cfg_ht_rsv_push(cfg_ht_rsv_push),
      .cfg_ht_rsv_evict(cfg_ht_rsv_evict),
      .cfg_ht_shared(cfg_ht_shared),
      .reserve_room(reserve_room),
      .can_share(can_share),
      .take_valid(alloc_fire && !use_grant),
      .take_src(sel_src),
      .take_shared(take_shared),
      .release_valid(free_fire && !grant_eligible),
      .release_src(free_src),
      .release_shared(free_shared),
      .retry_valid(retry_fire),
      .retry_sock(sel_sock),
      .any_owed(any_owed),
      .grant_sock(grant_sock),
      .grant_fire(grant_use),
      .owed(owed),
      .used(used),
      .shared_used(shared_used)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= {N{1'b0}};
    end else begin
      if (alloc_fire && use_grant) granted_reg[alloc_entry] <= 1'b0;
      if (grant_use) granted_reg[free_entry] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (alloc_fire && !use_grant) begin
      pool_shared_reg[alloc_entry] <= take_shared;
      pool_src_reg[alloc_entry*SRC_W+:SRC_W] <= sel_src;
    end
    if (grant_use) granted_sock_reg[free_entry*SOCK_W+:SOCK_W] <= grant_sock;
  end

  // ---------------------------------------------------------------------
  // Directory requests, lock mask, responses and victims
  // ---------------------------------------------------------------------

  reg dir_valid_reg;
  reg dir_op_reg;
  reg [KIND_W-1:0] dir_kind_reg;
  reg [LADDR_W-1:0] dir_addr_reg;
  reg [SOCK_W-1:0] dir_sock_reg;
  reg [IDX_W-1:0] dir_entry_reg;

  // A lookup waits while a victim is not yet in the tracker, so that no line
  // head can miss on a line whose holders are still to be invalidated
  wire dir_lookup_held = dir_op_reg == `GLC_DIR_OP_LOOKUP && victim_valid;
  wire dir_fire = dir_valid_reg && !dir_lookup_held && dir_ht_req_ready;
  wire dir_load_ok = !dir_valid_reg || dir_fire;

  reg [N-1:0] dir_in_reg;
  always @(*) begin
    dir_in_reg = {N{1'b0}};
    dir_in_reg[dir_entry_reg] = dir_valid_reg;
  end
  wire [N-1:0] dir_want = (e_want_look | e_want_upd) & ~dir_in_reg;
  wire [N-1:0] dir_grant;
  wire [IDX_W-1:0] dir_pick = encode(dir_grant);
  wire dir_load = dir_load_ok && |dir_want;
  wire demote_dir = alloc_fire && victim_first && dir_valid_reg && dir_entry_reg == head_entry;

  glc_arb_rr #(
      .N(N)
  ) u_dir_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(dir_want),
      .advance(dir_load),
      .grant(dir_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_valid_reg <= 1'b0;
    end else if (demote_dir) begin
      dir_valid_reg <= 1'b0;
    end else if (dir_load_ok) begin
      dir_valid_reg <= |dir_want;
    end
  end

  always @(posedge clk) begin
    if (dir_load) begin
      dir_op_reg <= e_want_look[dir_pick] ? `GLC_DIR_OP_LOOKUP : `GLC_DIR_OP_UPDATE;
      dir_kind_reg <= e_want_look[dir_pick] ? e_kind[dir_pick*KIND_W+:KIND_W] :
          e_upd_kind[dir_pick*KIND_W+:KIND_W];
      dir_addr_reg <= e_addr[dir_pick*LADDR_W+:LADDR_W];
      dir_sock_reg <= e_sock[dir_pick*SOCK_W+:SOCK_W];
      dir_entry_reg <= dir_pick;
    end
  end

  assign ht_dir_req_valid = dir_valid_reg && !dir_lookup_held;
  assign ht_dir_req_op = dir_op_reg;
  assign ht_dir_req_kind = dir_kind_reg;
  assign ht_dir_req_addr = dir_addr_reg;
  assign ht_dir_req_sock = dir_sock_reg;
  assign ht_dir_req_writer = strap_socket_id;
  assign ht_dir_req_entry = dir_entry_reg;

  // Ways held by line heads in the set being read
  reg [WAYS-1:0] lock_mask;
  always @(*) begin
    lock_mask = {WAYS{1'b0}};
    for (entry_index = 0; entry_index < N; entry_index = entry_index + 1) begin
      if (dir_ht_lock_valid && e_valid[entry_index] && e_head[entry_index] &&
          e_way_valid[entry_index] &&
          e_addr[entry_index*LADDR_W+1+:SET_W] == dir_ht_lock_set) begin
        lock_mask[e_way[entry_index*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end
  assign ht_dir_lock_mask = lock_mask;

  glc_fifo #(
      .DEPTH(4),
      .WIDTH(VICTIM_W)
  ) u_victim_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dir_ht_rsp_victim_valid),
      .in_ready(victim_in_ready),
      .in_data({dir_ht_rsp_victim_addr, dir_ht_rsp_victim_owned, dir_ht_rsp_victim_vec}),
      .out_valid(victim_valid),
      .out_ready(sel_vic && alloc_fire),
      .out_data(victim_data),
      .count(victim_count)
  );

  // ---------------------------------------------------------------------
  // Snoops, one message a cycle
  // ---------------------------------------------------------------------

  reg snp_valid_reg;
  reg [SOCK_W-1:0] snp_dest_reg;
  reg snp_inv_reg;
  reg [IDX_W-1:0] snp_entry_reg;
  reg [LADDR_W-1:0] snp_addr_reg;

  wire snp_load_ok = !snp_valid_reg || ht_msg_snp_ready;
  wire [N-1:0] snp_grant;
  wire [IDX_W-1:0] snp_pick = encode(snp_grant);
  wire snp_load = snp_load_ok && |e_want_snp;
  wire [NSOCK-1:0] snp_pick_todo = e_snp_todo[snp_pick*NSOCK+:NSOCK];
  wire [NSOCK-1:0] snp_pick_mask = snp_pick_todo & ~(snp_pick_todo -{{(NSOCK - 1) {1'b0}}, 1'b1});

  reg [SOCK_W-1:0] snp_pick_dest;
  integer sock_index;
  always @(*) begin
    snp_pick_dest = {SOCK_W{1'b0}};
    for (sock_index = 0; sock_index < NSOCK; sock_index = sock_index + 1) begin
      if (snp_pick_mask[sock_index]) snp_pick_dest = sock_index[SOCK_W-1:0];
    end
  end

  glc_arb_rr #(
      .N(N)
  ) u_snp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_want_snp),
      .advance(snp_load),
      .grant(snp_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_reg <= 1'b0;
    end else if (snp_load_ok) begin
      snp_valid_reg <= |e_want_snp;
    end
  end

  always @(posedge clk) begin
    if (snp_load) begin
      snp_dest_reg  <= snp_pick_dest;
      snp_inv_reg   <= e_snp_inv[snp_pick];
      snp_entry_reg <= snp_pick;
      snp_addr_reg  <= e_addr[snp_pick*LADDR_W+:LADDR_W];
    end
  end

  assign ht_msg_snp_valid = snp_valid_reg;
  assign ht_msg_snp_dest = snp_dest_reg;
  assign ht_msg_snp_op = snp_inv_reg ? `GLC_OP_SNP_INV : `GLC_OP_SNP_SHARED;
  assign ht_msg_snp_tag = entry_tag(snp_entry_reg);
  assign ht_msg_snp_addr = snp_addr_reg;
  assign ht_msg_snp_flags = {`GLC_FLAGS_W{1'b0}};

  // ---------------------------------------------------------------------
  // Replies without data: CreditGrant, Retry, WbAck and CompUpgrade
  // ---------------------------------------------------------------------

  reg rsp_valid_reg;
  reg [SOCK_W-1:0] rsp_dest_reg;
  reg [`GLC_OP_W-1:0] rsp_op_reg;
  reg [TAG_W-1:0] rsp_tag_reg;
  reg [LADDR_W-1:0] rsp_addr_reg;

  assign rsp_load_ok = !rsp_valid_reg || ht_msg_rsp_ready;
  wire [N-1:0] rsp_grant;
  wire [IDX_W-1:0] rsp_pick = encode(rsp_grant);
  wire entry_rsp_load = rsp_load_ok && !grant_use && !retry_fire && !error_fire && |e_want_rsp;

  glc_arb_rr #(
      .N(N)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_want_rsp),
      .advance(entry_rsp_load),
      .grant(rsp_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_load_ok) begin
      rsp_valid_reg <= grant_use || retry_fire || error_fire || |e_want_rsp;
    end
  end

  always @(posedge clk) begin
    if (grant_use) begin
      rsp_dest_reg <= grant_sock;
      rsp_op_reg   <= `GLC_OP_CREDIT_GRANT;
      rsp_tag_reg  <= {TAG_W{1'b0}};
      rsp_addr_reg <= {LADDR_W{1'b0}};
    end else if (retry_fire || error_fire) begin
      rsp_dest_reg <= sel_sock;
      rsp_op_reg   <= retry_fire ? `GLC_OP_RETRY : `GLC_OP_ERR_RSP;
      rsp_tag_reg  <= sel_tag;
      rsp_addr_reg <= sel_addr;
    end else if (entry_rsp_load) begin
      rsp_dest_reg <= e_sock[rsp_pick*SOCK_W+:SOCK_W];
      rsp_op_reg <= e_rsp_upgrade[rsp_pick] ? `GLC_OP_COMP_UPGRADE : `GLC_OP_WB_ACK;
      rsp_tag_reg <= e_tag[rsp_pick*TAG_W+:TAG_W];
      rsp_addr_reg <= e_rsp_upgrade[rsp_pick] ? with_aux(
          e_addr[rsp_pick*LADDR_W+:LADDR_W], rsp_pick
      ) : e_addr[rsp_pick*LADDR_W+:LADDR_W];
    end
  end

  assign ht_msg_rsp_valid = rsp_valid_reg;
  assign ht_msg_rsp_dest = rsp_dest_reg;
  assign ht_msg_rsp_op = rsp_op_reg;
  assign ht_msg_rsp_tag = rsp_tag_reg;
  assign ht_msg_rsp_addr = rsp_addr_reg;
  assign ht_msg_rsp_flags = {`GLC_FLAGS_W{1'b0}};

  // ---------------------------------------------------------------------
  // Line buffer and the data outputs
  // ---------------------------------------------------------------------

  wire dat_fifo_in_ready;
  wire dat_fifo_out_valid;
  wire [DAT_HDR_W+LINE_W-1:0] dat_fifo_out;
  wire [2:0] dat_fifo_count;
  wire line_rd_grant;
  wire line_rd_data_valid;
  wire [LINE_W-1:0] line_rd_data;

  wire beat_fifo_in_ready;
  wire beat_fifo_out_valid;
  wire [BEAT_HDR_W+BEAT_W-1:0] beat_fifo_out;
  wire [2:0] beat_fifo_count;
  wire beat_rd_grant;
  wire beat_rd_data_valid;
  wire [BEAT_W-1:0] beat_rd_data;

  wire msg_wr_valid;
  wire [IDX_W-1:0] msg_wr_entry;
  wire msg_wr_done;
  wire [IDX_W-1:0] msg_wr_done_entry;
  wire [1:0] lane_wr_valid;
  wire [1:0] lane_wr_ready;
  wire [1:0] lane_wr_done;
  wire [2*IDX_W-1:0] lane_wr_done_entry;
  wire lbuf_idle;

  // Grant data: one line read a cycle while the output queue has room
  wire [N-1:0] dat_grant;
  wire [IDX_W-1:0] dat_pick = encode(dat_grant);
  wire dat_room = {1'b0, dat_fifo_count} + {3'd0, line_rd_data_valid} < 4'd3;
  wire dat_sent = line_rd_grant;
  reg [DAT_HDR_W-1:0] dat_hdr_reg;

  glc_arb_rr #(
      .N(N)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_want_dat),
      .advance(dat_sent),
      .grant(dat_grant)
  );

  always @(posedge clk) begin
    if (dat_sent) begin
      dat_hdr_reg <= {
        e_sock[dat_pick*SOCK_W+:SOCK_W],
        e_dat_exclusive[dat_pick] ? `GLC_OP_DATA_M : `GLC_OP_DATA_S,
        e_tag[dat_pick*TAG_W+:TAG_W],
        with_aux(e_addr[dat_pick*LADDR_W+:LADDR_W], dat_pick)
      };
    end
  end

  glc_fifo #(
      .DEPTH(4),
      .WIDTH(DAT_HDR_W + LINE_W)
  ) u_dat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(line_rd_data_valid),
      .in_ready(dat_fifo_in_ready),
      .in_data({dat_hdr_reg, line_rd_data}),
      .out_valid(dat_fifo_out_valid),
      .out_ready(ht_msg_dat_ready),
      .out_data(dat_fifo_out),
      .count(dat_fifo_count)
  );

  assign ht_msg_dat_valid = dat_fifo_out_valid;
  assign ht_msg_dat_data = dat_fifo_out[LINE_W-1:0];
  assign ht_msg_dat_addr = dat_fifo_out[LINE_W+:LADDR_W];
  assign ht_msg_dat_tag = dat_fifo_out[LINE_W+LADDR_W+:TAG_W];
  assign ht_msg_dat_op = dat_fifo_out[LINE_W+LADDR_W+TAG_W+:`GLC_OP_W];
  assign ht_msg_dat_dest = dat_fifo_out[LINE_W+LADDR_W+TAG_W+`GLC_OP_W+:SOCK_W];
  assign ht_msg_dat_flags = {`GLC_FLAGS_W{1'b0}};

  // Memory write and consult data: both beats of a line back to back on lane 0
  reg beat_active_reg;
  reg [IDX_W-1:0] beat_entry_reg;
  reg beat_second_reg;
  reg [BEAT_HDR_W-1:0] beat_hdr_reg;
  wire order_in_ready;
  wire order_out_valid;
  wire [IDX_W-1:0] order_out;
  wire [3:0] order_count;

  wire [N-1:0] spdat_grant;
  wire [IDX_W-1:0] spdat_pick = encode(spdat_grant);
  wire spdat_sent = !beat_active_reg && |e_want_spdat && order_in_ready;
  wire beat_room = {1'b0, beat_fifo_count} + {3'd0, beat_rd_data_valid} < 4'd3;
  wire beat_consult = e_spdat_consult[beat_entry_reg];

  glc_arb_rr #(
      .N(N)
  ) u_spdat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_want_spdat),
      .advance(spdat_sent),
      .grant(spdat_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_active_reg <= 1'b0;
    end else if (spdat_sent) begin
      beat_active_reg <= 1'b1;
    end else if (beat_rd_grant && beat_second_reg) begin
      beat_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spdat_sent) begin
      beat_entry_reg  <= spdat_pick;
      beat_second_reg <= 1'b0;
    end else if (beat_rd_grant) begin
      beat_second_reg <= 1'b1;
    end
    if (beat_rd_grant) begin
      beat_hdr_reg <= {
        beat_consult ? `GLC_MDAT_CONSULT : `GLC_MDAT_MEM_WR,
        beat_consult ? e_tag[beat_entry_reg*TAG_W+:TAG_W] : entry_tag(beat_entry_reg),
        beat_second_reg,
        e_addr[beat_entry_reg*LADDR_W+:LADDR_W]
      };
    end
  end

  // Done strobes for the last beat come back in sending order
  glc_fifo #(
      .DEPTH(8),
      .WIDTH(IDX_W)
  ) u_beat_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(spdat_sent),
      .in_ready(order_in_ready),
      .in_data(spdat_pick),
      .out_valid(order_out_valid),
      .out_ready(sp_ht_dat_done[0]),
      .out_data(order_out),
      .count(order_count)
  );

  glc_fifo #(
      .DEPTH(4),
      .WIDTH(BEAT_HDR_W + BEAT_W)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_rd_data_valid),
      .in_ready(beat_fifo_in_ready),
      .in_data({beat_hdr_reg, beat_rd_data}),
      .out_valid(beat_fifo_out_valid),
      .out_ready(ht_sp_dat_ready[0]),
      .out_data(beat_fifo_out),
      .count(beat_fifo_count)
  );

  // Lane 1 stays idle: the tracker's own socket traffic is well under half a line a cycle
  assign ht_sp_dat_valid = {1'b0, beat_fifo_out_valid};
  assign ht_sp_dat_data = {{BEAT_W{1'b0}}, beat_fifo_out[BEAT_W-1:0]};
  assign ht_sp_dat_addr = {{LADDR_W{1'b0}}, beat_fifo_out[BEAT_W+:LADDR_W]};
  assign ht_sp_dat_beat = {1'b0, beat_fifo_out[BEAT_W+LADDR_W]};
  assign ht_sp_dat_tag = {{TAG_W{1'b0}}, beat_fifo_out[BEAT_W+LADDR_W+1+:TAG_W]};
  assign ht_sp_dat_kind = {
    {`GLC_MDAT_KIND_W{1'b0}}, beat_fifo_out[BEAT_W+LADDR_W+1+TAG_W+:`GLC_MDAT_KIND_W]
  };

  // Inbound data checks
  wire [IDX_W-1:0] dat_in_entry = msg_ht_dat_tag[IDX_W-1:0];
  wire dat_in_tag_ok = tag_in_range(msg_ht_dat_tag);
  wire [NSOCK-1:0] dat_in_wait = e_snp_wait[dat_in_entry*NSOCK+:NSOCK];
  wire snp_data_ok = msg_ht_dat_valid && msg_ht_dat_op == `GLC_OP_SNP_RSP_DATA &&
      dat_in_tag_ok && e_valid[dat_in_entry] && dat_in_wait[msg_ht_dat_src];
  wire snp_data_write = snp_data_ok && e_owner_snoop[dat_in_entry];
  wire snp_data_take = snp_data_ok && (!snp_data_write || msg_wr_ready);
  wire dat_bad = msg_ht_dat_valid && msg_ht_dat_op != `GLC_OP_WRITE_BACK && !snp_data_ok;

  assign msg_wr_valid = snp_data_write && msg_wr_ready || sel_wb && alloc_fire;
  assign msg_wr_entry = sel_wb ? alloc_entry : dat_in_entry;
  assign msg_ht_dat_ready = sel_wb && (alloc_fire || retry_fire || error_fire) || snp_data_take ||
      dat_bad;

  wire [1:0] lane_tag_ok;
  wire [1:0] lane_ok;
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [TAG_W-1:0] lane_tag = sp_ht_dat_tag[lane*TAG_W+:TAG_W];
      wire [IDX_W-1:0] lane_entry = lane_tag[IDX_W-1:0];
      assign lane_tag_ok[lane] = tag_in_range(lane_tag);
      assign lane_ok[lane] = sp_ht_dat_kind[lane*`GLC_SDAT_KIND_W+:`GLC_SDAT_KIND_W] ==
          `GLC_SDAT_MEM && lane_tag_ok[lane] && e_valid[lane_entry] && e_mem_data_wait[lane_entry];
    end
  endgenerate
  assign lane_wr_valid   = sp_ht_dat_valid & lane_ok;
  assign sp_ht_dat_ready = ~lane_ok | lane_wr_ready;
  wire [1:0] lane_bad = sp_ht_dat_valid & ~lane_ok;

  glc_ht_lbuf u_lbuf (
      .clk(clk),
      .rst_n(rst_n),
      .msg_wr_valid(msg_wr_valid),
      .msg_wr_ready(msg_wr_ready),
      .msg_wr_entry(msg_wr_entry),
      .msg_wr_data(msg_ht_dat_data),
      .msg_wr_done(msg_wr_done),
      .msg_wr_done_entry(msg_wr_done_entry),
      .lane_wr_valid(lane_wr_valid),
      .lane_wr_ready(lane_wr_ready),
      .lane_wr_entry({sp_ht_dat_tag[TAG_W+:IDX_W], sp_ht_dat_tag[0+:IDX_W]}),
      .lane_wr_beat(sp_ht_dat_beat),
      .lane_wr_data(sp_ht_dat_data),
      .lane_wr_done(lane_wr_done),
      .lane_wr_done_entry(lane_wr_done_entry),
      .line_rd_valid(|e_want_dat && dat_room),
      .line_rd_entry(dat_pick),
      .line_rd_grant(line_rd_grant),
      .line_rd_data_valid(line_rd_data_valid),
      .line_rd_data(line_rd_data),
      .beat_rd_valid(beat_active_reg && beat_room),
      .beat_rd_entry(beat_entry_reg),
      .beat_rd_beat(beat_second_reg),
      .beat_rd_grant(beat_rd_grant),
      .beat_rd_data_valid(beat_rd_data_valid),
      .beat_rd_data(beat_rd_data),
      .idle(lbuf_idle)
  );

  // ---------------------------------------------------------------------
  // Memory requests and consult results
  // ---------------------------------------------------------------------

  reg mreq_valid_reg;
  reg [`GLC_MREQ_OP_W-1:0] mreq_op_reg;
  reg [IDX_W-1:0] mreq_entry_reg;
  reg [LADDR_W-1:0] mreq_addr_reg;

  wire mreq_load_ok = !mreq_valid_reg || ht_sp_req_ready;
  wire [N-1:0] mreq_grant;
  wire [IDX_W-1:0] mreq_pick = encode(mreq_grant);
  wire mreq_sent = mreq_load_ok && |e_want_mreq;

  glc_arb_rr #(
      .N(N)
  ) u_mreq_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_want_mreq),
      .advance(mreq_sent),
      .grant(mreq_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mreq_valid_reg <= 1'b0;
    end else if (mreq_load_ok) begin
      mreq_valid_reg <= |e_want_mreq;
    end
  end

  always @(posedge clk) begin
    if (mreq_sent) begin
      mreq_op_reg <= e_mreq_op[mreq_pick*`GLC_MREQ_OP_W+:`GLC_MREQ_OP_W];
      mreq_entry_reg <= mreq_pick;
      mreq_addr_reg <= e_addr[mreq_pick*LADDR_W+:LADDR_W];
    end
  end

  assign ht_sp_req_valid = mreq_valid_reg;
  assign ht_sp_req_op = mreq_op_reg;
  assign ht_sp_req_tag = entry_tag(mreq_entry_reg);
  assign ht_sp_req_addr = mreq_addr_reg;

  reg con_valid_reg;
  reg con_data_reg;
  reg [TAG_W-1:0] con_tag_reg;
  reg [LADDR_W-1:0] con_addr_reg;
  wire con_order_in_ready;
  wire con_order_out_valid;
  wire [IDX_W-1:0] con_order_out;
  wire [3:0] con_order_count;

  wire con_load_ok = !con_valid_reg || ht_sp_rsp_ready;
  wire [N-1:0] con_grant;
  wire [IDX_W-1:0] con_pick = encode(con_grant);
  wire con_sent = con_load_ok && |e_want_con && con_order_in_ready;

  glc_arb_rr #(
      .N(N)
  ) u_con_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_want_con),
      .advance(con_sent),
      .grant(con_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      con_valid_reg <= 1'b0;
    end else if (con_load_ok) begin
      con_valid_reg <= con_sent;
    end
  end

  always @(posedge clk) begin
    if (con_sent) begin
      con_data_reg <= e_con_data[con_pick];
      con_tag_reg  <= e_tag[con_pick*TAG_W+:TAG_W];
      con_addr_reg <= e_addr[con_pick*LADDR_W+:LADDR_W];
    end
  end

  glc_fifo #(
      .DEPTH(8),
      .WIDTH(IDX_W)
  ) u_con_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(con_sent),
      .in_ready(con_order_in_ready),
      .in_data(con_pick),
      .out_valid(con_order_out_valid),
      .out_ready(sp_ht_rsp_done),
      .out_data(con_order_out),
      .count(con_order_count)
  );

  assign ht_sp_rsp_valid = con_valid_reg;
  assign ht_sp_rsp_op = con_data_reg ? `GLC_MRSP_CONSULT_DATA : `GLC_MRSP_CONSULT_DONE;
  assign ht_sp_rsp_tag = con_tag_reg;
  assign ht_sp_rsp_addr = con_addr_reg;

  // ---------------------------------------------------------------------
  // Inbound responses
  // ---------------------------------------------------------------------

  wire [IDX_W-1:0] rsp_in_entry = msg_ht_rsp_tag[IDX_W-1:0];
  wire rsp_in_tag_ok = tag_in_range(msg_ht_rsp_tag);
  wire [KIND_W-1:0] rsp_in_kind = e_kind[rsp_in_entry*KIND_W+:KIND_W];
  wire rsp_in_from_owner = e_sock[rsp_in_entry*SOCK_W+:SOCK_W] == msg_ht_rsp_src;
  wire rsp_in_live = rsp_in_tag_ok && e_valid[rsp_in_entry];
  wire [NSOCK-1:0] rsp_in_wait = e_snp_wait[rsp_in_entry*NSOCK+:NSOCK];
  wire snp_rsp_ok = msg_ht_rsp_op == `GLC_OP_SNP_RSP && rsp_in_live && rsp_in_wait[msg_ht_rsp_src];
  wire comp_ack_ok = msg_ht_rsp_op == `GLC_OP_COMP_ACK && rsp_in_live &&
      e_ack_wait[rsp_in_entry] && rsp_in_from_owner && rsp_in_kind != `GLC_DIR_KIND_PUSH;
  wire push_ack_ok = msg_ht_rsp_op == `GLC_OP_PUSH_ACK && rsp_in_live &&
      e_ack_wait[rsp_in_entry] && rsp_in_from_owner && rsp_in_kind == `GLC_DIR_KIND_PUSH;
  wire rsp_bad = msg_ht_rsp_valid && !snp_rsp_ok && !comp_ack_ok && !push_ack_ok;
  assign msg_ht_rsp_ready = 1'b1;

  wire [IDX_W-1:0] mem_in_entry = sp_ht_rsp_tag[IDX_W-1:0];
  wire mem_done_ok = (sp_ht_rsp_op == `GLC_SRSP_MEM_RD_DONE ||
      sp_ht_rsp_op == `GLC_SRSP_MEM_WR_DONE) && tag_in_range(
      sp_ht_rsp_tag
  ) && e_valid[mem_in_entry] && e_mreq_wait[mem_in_entry];
  wire sp_rsp_bad = sp_ht_rsp_valid && !mem_done_ok;
  assign sp_ht_rsp_ready = 1'b1;

  // ---------------------------------------------------------------------
  // Per-entry events
  // ---------------------------------------------------------------------

  wire [NSOCK-1:0] rsp_src_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << msg_ht_rsp_src;
  wire [NSOCK-1:0] dat_src_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << msg_ht_dat_src;
  wire [N-1:0] err_grant;
  wire [IDX_W-1:0] err_pick = encode(err_grant);
  // Done strobes return in sending order, and a tag that differs from the expected one is logged
  wire [TAG_W-1:0] beat_done_expected = e_spdat_consult[order_out] ?
      e_tag[order_out*TAG_W+:TAG_W] : entry_tag(
      order_out
  );
  wire beat_done_ok = order_out_valid && sp_ht_dat_done_tag[0+:TAG_W] == beat_done_expected;
  wire con_done_ok = con_order_out_valid && sp_ht_rsp_done_tag == e_tag[con_order_out*TAG_W+:TAG_W];
  wire done_bad = sp_ht_dat_done[0] && !beat_done_ok || sp_ht_rsp_done && !con_done_ok;
  wire err_inbound = rsp_bad || dat_bad || sp_rsp_bad || |lane_bad || done_bad || error_fire;
  wire err_timeout_sent = !err_inbound && |e_err_todo;

  reg [23:0] tick_count_reg;
  reg age_tick_reg;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      wire alloc_here = alloc_fire && alloc_entry == entry;
      wire link_here = alloc_here ? victim_first :
          (alloc_fire && any_match && !victim_first && tail_entry == entry);
      wire promote_here = free_fire && free_has_next && free_next == entry;
      wire [NSOCK-1:0] snp_rsp_mask =
          (msg_ht_rsp_valid && snp_rsp_ok && rsp_in_entry == entry ? rsp_src_bit : {NSOCK{1'b0}}) |
          (snp_data_take && dat_in_entry == entry ? dat_src_bit : {NSOCK{1'b0}});

      glc_ht_entry u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .home_sock(strap_socket_id),
          .alloc(alloc_here),
          .alloc_head(alloc_head),
          .alloc_kind(sel_kind),
          .alloc_sock(sel_sock),
          .alloc_tag(sel_tag),
          .alloc_addr(sel_addr),
          .alloc_vec(victim_data[0+:NSOCK] & ~home_bit),
          .alloc_owned(victim_data[NSOCK]),
          .link(link_here),
          .link_next(alloc_here ? head_entry : alloc_entry),
          .promote(promote_here),
          .promote_way_valid(e_way_valid[free_entry]),
          .promote_way(e_way[free_entry*WAY_W+:WAY_W]),
          .demote(alloc_fire && victim_first && head_entry == entry),
          .look_issue(dir_fire && dir_op_reg == `GLC_DIR_OP_LOOKUP && dir_entry_reg == entry),
          .upd_issue(dir_fire && dir_op_reg == `GLC_DIR_OP_UPDATE && dir_entry_reg == entry),
          .dir_rsp(dir_ht_rsp_valid && dir_ht_rsp_entry == entry),
          .dir_rsp_wait(dir_ht_rsp_wait),
          .dir_rsp_hit(dir_ht_rsp_hit),
          .dir_rsp_way(dir_ht_rsp_way),
          .dir_rsp_owned(dir_ht_rsp_owned),
          .dir_rsp_vec(dir_ht_rsp_vec),
          .snp_sent(snp_load && snp_pick == entry),
          .snp_sent_mask(snp_pick_mask),
          .snp_rsp_mask(snp_rsp_mask),
          .snp_rsp_data(snp_data_take && dat_in_entry == entry),
          .push_used(msg_ht_rsp_valid && snp_rsp_ok && rsp_in_entry == entry &&
                     msg_ht_rsp_flags[`GLC_FLAG_PUSH_USED]),
          .msg_data_written(msg_wr_done && msg_wr_done_entry == entry),
          .mem_data_written(lane_wr_done[0] && lane_wr_done_entry[0+:IDX_W] == entry ||
                            lane_wr_done[1] && lane_wr_done_entry[IDX_W+:IDX_W] == entry),
          .mreq_sent(mreq_sent && mreq_pick == entry),
          .req_done(sp_ht_req_done && sp_ht_req_done_tag == entry_tag(entry)),
          .mem_done(sp_ht_rsp_valid && mem_done_ok && mem_in_entry == entry),
          .dat_sent(dat_sent && dat_pick == entry),
          .rsp_sent(entry_rsp_load && rsp_pick == entry),
          .con_sent(con_sent && con_pick == entry),
          .spdat_sent(spdat_sent && spdat_pick == entry),
          .spdat_done(sp_ht_dat_done[0] && beat_done_ok && order_out == entry),
          .con_done(sp_ht_rsp_done && con_done_ok && con_order_out == entry),
          .ack(msg_ht_rsp_valid && (comp_ack_ok || push_ack_ok) && rsp_in_entry == entry),
          .ack_kept(msg_ht_rsp_flags[`GLC_FLAG_KEPT]),
          .age_tick(age_tick_reg),
          .err_sent(err_timeout_sent && err_pick == entry),
          .free(free_fire && free_entry == entry),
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
          .want_upd(e_want_upd[entry]),
          .upd_kind(e_upd_kind[entry*KIND_W+:KIND_W]),
          .want_snp(e_want_snp[entry]),
          .snp_todo(e_snp_todo[entry*NSOCK+:NSOCK]),
          .snp_inv(e_snp_inv[entry]),
          .want_mreq(e_want_mreq[entry]),
          .mreq_op(e_mreq_op[entry*`GLC_MREQ_OP_W+:`GLC_MREQ_OP_W]),
          .want_dat(e_want_dat[entry]),
          .dat_exclusive(e_dat_exclusive[entry]),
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

  // ---------------------------------------------------------------------
  // Errors, timeout, events and idle
  // ---------------------------------------------------------------------

  glc_arb_rr #(
      .N(N)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(e_err_todo),
      .advance(err_timeout_sent),
      .grant(err_grant)
  );

  // Entries age by one every timeout period and report at the second step,
  // so a report comes between one and two periods after allocation
  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= 24'd0;
      age_tick_reg   <= 1'b0;
    end else begin
      age_tick_reg <= 1'b0;
      if (cfg_trk_timeout == 24'd0) begin
        tick_count_reg <= 24'd0;
      end else if (tick_count_reg + 24'd1 >= cfg_trk_timeout) begin
        tick_count_reg <= 24'd0;
        age_tick_reg   <= 1'b1;
      end else begin
        tick_count_reg <= tick_count_reg + 24'd1;
      end
    end
  end

  reg err_valid_reg;
  reg [3:0] err_code_reg;
  reg [LADDR_W-1:0] err_addr_reg;
  reg retry_event_reg;
  reg read_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      retry_event_reg <= 1'b0;
      read_event_reg  <= 1'b0;
    end else begin
      err_valid_reg   <= err_inbound || err_timeout_sent;
      retry_event_reg <= retry_fire;
      read_event_reg  <= dat_sent && !e_dat_exclusive[dat_pick];
    end
  end

  always @(posedge clk) begin
    err_code_reg <= err_inbound ? ERR_UNEXPECTED : ERR_TIMEOUT;
    if (error_fire) err_addr_reg <= sel_addr;
    else if (rsp_bad) err_addr_reg <= msg_ht_rsp_addr;
    else if (dat_bad) err_addr_reg <= msg_ht_dat_addr;
    else if (sp_rsp_bad || |lane_bad || done_bad) err_addr_reg <= {LADDR_W{1'b0}};
    else err_addr_reg <= e_addr[err_pick*LADDR_W+:LADDR_W];
  end

  assign ht_err_valid = err_valid_reg;
  assign ht_err_code = err_code_reg;
  assign ht_err_addr = err_addr_reg;
  assign ev_ht_retry = retry_event_reg;
  assign ev_ht_remote_read = read_event_reg;

  assign ht_idle = !(|e_valid) && !victim_valid && !dir_valid_reg && !snp_valid_reg &&
      !rsp_valid_reg && !mreq_valid_reg && !con_valid_reg && !dat_fifo_out_valid &&
      !beat_fifo_out_valid && !beat_active_reg && lbuf_idle && !line_rd_data_valid;

endmodule
