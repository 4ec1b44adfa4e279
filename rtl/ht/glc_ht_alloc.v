// Home tracker allocation stage.
// One candidate a cycle (directory victim, WriteBack, remote request or
// consult) is checked for room and matched against every active entry's line.
// The outcome is registered and the entries act on it in the next cycle, so
// the match also looks at the allocation still in flight.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht_alloc (
    input clk,
    input rst_n,
    input [`GLC_SOCK_W-1:0] strap_socket_id,

    input con_valid,
    output con_ready,
    input con_op,
    input [`GLC_LADDR_W-1:0] con_addr,
    input [`GLC_TAG_W-1:0] con_tag,

    input msg_ht_req_valid,
    output msg_ht_req_ready,
    input [`GLC_SOCK_W-1:0] msg_ht_req_src,
    input [`GLC_OP_W-1:0] msg_ht_req_op,
    input [`GLC_TAG_W-1:0] msg_ht_req_tag,
    input [`GLC_LADDR_W-1:0] msg_ht_req_addr,

    input msg_ht_dat_valid,
    input [`GLC_SOCK_W-1:0] msg_ht_dat_src,
    input [`GLC_OP_W-1:0] msg_ht_dat_op,
    input [`GLC_TAG_W-1:0] msg_ht_dat_tag,
    input [`GLC_LADDR_W-1:0] msg_ht_dat_addr,

    input push_valid,
    output push_ready,
    input [`GLC_LADDR_W-1:0] push_addr,
    input [`GLC_SOCK_W-1:0] push_writer,
    input [`GLC_SOCK_W-1:0] push_reader,

    input dir_ht_rsp_victim_valid,
    input [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr,
    input dir_ht_rsp_victim_owned,
    input [`GLC_NSOCK-1:0] dir_ht_rsp_victim_vec,
    output victim_valid,
    output victim_in_ready,

    input [`GLC_HT_ENTRIES-1:0] e_valid,
    input [`GLC_HT_ENTRIES-1:0] e_head,
    input [`GLC_HT_ENTRIES-1:0] e_has_next,
    input [`GLC_HT_ENTRIES*`GLC_LADDR_W-1:0] e_addr,
    input [`GLC_HT_ENTRIES-1:0] granted,
    input [`GLC_HT_ENTRIES*`GLC_SOCK_W-1:0] granted_sock,

    input [`GLC_NSRC-1:0] reserve_room,
    input can_share,
    input msg_wr_ready,
    input rsp_load_ok,
    input home_turn,
    input free_pending,
    input [`GLC_LADDR_W-1:0] free_pending_addr,
    input free_pending_grant,
    input [`GLC_HT_IDX_W-1:0] free_pending_entry,
    input [`GLC_SOCK_W-1:0] free_pending_sock,

    output sel_any,
    output sel_wb,
    output [`GLC_SOCK_W-1:0] sel_sock,
    output [`GLC_TAG_W-1:0] sel_tag,
    output [`GLC_LADDR_W-1:0] sel_addr,
    output [`GLC_SRC_W-1:0] sel_src,
    output alloc_fire,
    output retry_fire,
    output error_fire,
    output req_unknown,
    output use_grant,
    output take_shared,
    output [`GLC_HT_IDX_W-1:0] alloc_entry,
    output [`GLC_HT_IDX_W-1:0] wb_entry,
    output wb_taken,
    output con_wait,

    output apply_valid,
    output [`GLC_HT_IDX_W-1:0] apply_entry,
    output apply_head,
    output [`GLC_DIR_KIND_W-1:0] apply_kind,
    output [`GLC_SOCK_W-1:0] apply_sock,
    output [`GLC_TAG_W-1:0] apply_tag,
    output [`GLC_LADDR_W-1:0] apply_addr,
    output [`GLC_NSOCK-1:0] apply_vec,
    output apply_owned,
    output apply_victim_first,
    output [`GLC_HT_IDX_W-1:0] apply_front,
    output [`GLC_HT_ENTRIES-1:0] apply_front_onehot,
    output apply_tail_link,
    output [`GLC_HT_IDX_W-1:0] apply_tail,
    output [`GLC_HT_ENTRIES-1:0] apply_tail_onehot,
    output apply_grant,
    output [`GLC_SRC_W-1:0] apply_src,
    output apply_shared,
    output apply_victim,
    output [`GLC_HT_ENTRIES-1:0] apply_onehot,
    output [`GLC_HT_ENTRIES-1:0] apply_match,
    output apply_remote,

    output [`GLC_HT_ENTRIES-1:0] head_match,
    output victim_first,
    output alloc_head,
    output [`GLC_HT_IDX_W-1:0] head_entry
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam SRC_W = `GLC_SRC_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam TAG_W = `GLC_TAG_W;
  localparam KIND_W = `GLC_DIR_KIND_W;
  localparam [KIND_W-1:0] KIND_BACK_INV = 3'd7;
  localparam VICTIM_W = LADDR_W + 1 + NSOCK;

  // Index of the set bit of a one-hot entry vector, as an OR tree
  function [IDX_W-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {IDX_W{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        encode = encode | ({IDX_W{onehot[bit_index]}} & bit_index[IDX_W-1:0]);
      end
    end
  endfunction

  wire [NSOCK-1:0] home_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << strap_socket_id;

  // Decision in flight
  reg apply_valid_reg;
  reg [IDX_W-1:0] apply_entry_reg;
  reg apply_head_reg;
  reg [KIND_W-1:0] apply_kind_reg;
  reg [SOCK_W-1:0] apply_sock_reg;
  reg [TAG_W-1:0] apply_tag_reg;
  reg [LADDR_W-1:0] apply_addr_reg;
  reg [NSOCK-1:0] apply_vec_reg;
  reg apply_owned_reg;
  reg apply_victim_first_reg;
  reg [N-1:0] apply_front_onehot_reg;
  reg apply_tail_link_reg;
  reg [N-1:0] apply_tail_onehot_reg;
  reg apply_grant_reg;
  reg [SRC_W-1:0] apply_src_reg;
  reg apply_shared_reg;
  reg apply_victim_reg;
  reg [N-1:0] apply_match_reg;
  reg apply_remote_reg;

  reg [N-1:0] pending_onehot_reg;

  // Victims from the directory
  wire sel_vic;
  wire [VICTIM_W-1:0] victim_data;
  wire [2:0] victim_count;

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

  // Free entry and granted entries, picked a cycle ahead
  wire free_slot_valid;
  wire [N-1:0] free_slot_grant;
  wire [IDX_W-1:0] free_slot_entry;
  wire free_slot_data_unused;
  wire [3:0] free_slot_groups_unused;
  wire [3:0] free_slot_group_data_unused;

  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W),
      .LATE_TAKE(1),
      .STABLE(1),
      .LOWEST(1)
  ) u_free_slot (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (~e_valid & ~granted),
      .mask (pending_onehot_reg),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (alloc_fire && !use_grant),
      .valid(free_slot_valid),
      .grant(free_slot_grant),
      .index(free_slot_entry),
      .pick_data(free_slot_data_unused),
      .group_grant(free_slot_groups_unused),
      .group_data(free_slot_group_data_unused)
  );

  wire grant_from_pick;
  wire [NSOCK-1:0] grant_slot_valid;
  wire [NSOCK*IDX_W-1:0] grant_slot_entry;

  // A held entry is only ever taken through its socket's picker once the
  // picker can see it: the entry being written and the one offered by the
  // recent-grant register are kept from the pickers' first level. A held
  // winner therefore stays held until its picker takes it, and is not
  // checked again.
  reg recent_valid_reg;
  reg [IDX_W-1:0] recent_entry_reg;
  wire [N-1:0] recent_onehot = {N{recent_valid_reg}} &
      ({{(N - 1) {1'b0}}, 1'b1} << recent_entry_reg);
  wire [N-1:0] grant_slot_mask = pending_onehot_reg | recent_onehot;

  genvar sock;
  genvar entry;
  generate
    for (sock = 0; sock < NSOCK; sock = sock + 1) begin : g_grant_slot
      wire [N-1:0] held_for;
      wire [N-1:0] slot_grant;
      wire pick_data_unused;
      wire [3:0] pick_groups_unused;
      wire [3:0] pick_group_data_unused;
      for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
        assign held_for[entry] = granted[entry] && granted_sock[entry*SOCK_W+:SOCK_W] == sock;
      end

      glc_ht_pick #(
          .N(N),
          .IDX_W(IDX_W),
          .LATE_TAKE(1),
          .STABLE(1)
      ) u_pick (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (held_for),
          .mask (grant_slot_mask),
          .drop ({N{1'b0}}),
          .drop_valid(1'b0),
          .drop_index({IDX_W{1'b0}}),
          .block(4'b0000),
          .data ({N{1'b0}}),
          .take (alloc_fire && grant_from_pick && sel_sock == sock),
          .valid(grant_slot_valid[sock]),
          .grant(slot_grant),
          .index(grant_slot_entry[sock*IDX_W+:IDX_W]),
          .pick_data(pick_data_unused),
          .group_grant(pick_groups_unused),
          .group_data(pick_group_data_unused)
      );
    end
  endgenerate

  // Room flags padded to every source number
  wire [(1<<SRC_W)-1:0] room = {{((1 << SRC_W) - `GLC_NSRC) {1'b0}}, reserve_room};

  // Candidates
  wire req_op_ok = msg_ht_req_op == `GLC_OP_RD_SHARED || msg_ht_req_op == `GLC_OP_RD_OWN ||
      msg_ht_req_op == `GLC_OP_UPGRADE;
  wire wb_cand = msg_ht_dat_valid && msg_ht_dat_op == `GLC_OP_WRITE_BACK;
  wire req_cand = msg_ht_req_valid && req_op_ok;

  // Consults and victims take part only when they have room, so that they never hold
  // up the REQ and DAT channels, which must keep draining. A consult's room
  // includes an entry held for the home socket.
  wire home_grant;
  wire con_room = free_slot_valid && (room[{1'b0, strap_socket_id}] || can_share) || home_grant;
  wire victim_room = free_slot_valid && (room[`GLC_SRC_EVICT] || can_share);
  assign sel_vic = victim_valid && victim_room;

  // Pushes take only their own reserve. They share the consult input and
  // alternate with consults, so that the input choice stays three wide.
  wire con_cand = con_valid && con_room;
  wire push_cand = push_valid && free_slot_valid && room[`GLC_SRC_PUSH];
  reg push_turn_reg;
  wire pick_push = push_cand && (!con_cand || push_turn_reg);

  wire [2:0] input_grant;

  glc_arb_rr #(
      .N(3)
  ) u_input_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({con_cand || push_cand, req_cand, wb_cand} & {3{!sel_vic}}),
      .advance(alloc_fire || retry_fire || error_fire),
      .grant(input_grant)
  );

  assign sel_wb = input_grant[0];
  wire sel_req = input_grant[1];
  wire sel_con = input_grant[2] && !pick_push;
  wire sel_push = input_grant[2] && pick_push;
  assign sel_any = sel_vic || sel_wb || sel_req || input_grant[2];
  wire sel_socket = sel_wb || sel_req;
  wire sel_holder = sel_socket || sel_con;

  reg [KIND_W-1:0] kind;
  reg [SOCK_W-1:0] sock_sel;
  reg [TAG_W-1:0] tag;
  reg [LADDR_W-1:0] addr;
  reg [SRC_W-1:0] src;
  always @(*) begin
    kind = KIND_BACK_INV;
    sock_sel = strap_socket_id;
    tag = {TAG_W{1'b0}};
    addr = victim_data[NSOCK+1+:LADDR_W];
    src = `GLC_SRC_EVICT;
    if (sel_wb) begin
      kind = `GLC_DIR_KIND_WRITE_BACK;
      sock_sel = msg_ht_dat_src;
      tag = msg_ht_dat_tag;
      addr = msg_ht_dat_addr;
      src = {1'b0, msg_ht_dat_src};
    end
    if (sel_req) begin
      kind = msg_ht_req_op;
      sock_sel = msg_ht_req_src;
      tag = msg_ht_req_tag;
      addr = msg_ht_req_addr;
      src = {1'b0, msg_ht_req_src};
    end
    if (sel_con) begin
      kind = con_op ? `GLC_DIR_KIND_CONSULT_OWN : `GLC_DIR_KIND_CONSULT_SHARED;
      sock_sel = strap_socket_id;
      tag = con_tag;
      addr = con_addr;
      src = {1'b0, strap_socket_id};
    end
    if (sel_push) begin
      kind = `GLC_DIR_KIND_PUSH;
      sock_sel = push_reader;
      tag = {{(TAG_W - SOCK_W) {1'b0}}, push_writer};
      addr = push_addr;
      src = `GLC_SRC_PUSH;
    end
  end

  assign sel_sock = sock_sel;
  assign sel_tag  = tag;
  assign sel_addr = addr;
  assign sel_src  = src;

  // An entry granted in the last two cycles is not seen by its socket's
  // picker yet, so it is offered here. The socket can answer a CreditGrant at once.
  reg [SOCK_W-1:0] recent_sock_reg;
  assign grant_from_pick = sel_holder && grant_slot_valid[sock_sel];
  wire grant_from_free = free_pending && free_pending_grant && free_pending_sock == sock_sel;
  wire grant_from_recent = recent_valid_reg && recent_sock_reg == sock_sel;
  wire [IDX_W-1:0] grant_entry = grant_slot_valid[sock_sel] ?
      grant_slot_entry[sock_sel*IDX_W+:IDX_W] : grant_from_free ? free_pending_entry :
      recent_entry_reg;
  wire fresh_used = alloc_fire && sel_holder && !grant_slot_valid[sock_sel] && grant_from_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= 1'b0;
    end else begin
      recent_valid_reg <= free_pending && free_pending_grant && !fresh_used;
    end
  end

  always @(posedge clk) begin
    recent_entry_reg <= free_pending_entry;
    recent_sock_reg  <= free_pending_sock;
  end

  // Room
  wire can_reserve = room[src];
  assign use_grant = sel_holder && (grant_slot_valid[sock_sel] || grant_from_free ||
      grant_from_recent);

  // Entry held for a consult
  wire home_from_free = free_pending && free_pending_grant && free_pending_sock == strap_socket_id;
  assign home_grant = grant_slot_valid[strap_socket_id] || home_from_free ||
      recent_valid_reg && recent_sock_reg == strap_socket_id;

  // A consult still waits for the home socket's turn while no entry is held or
  // being held for it. Registered, and the holds of the last cycle are masked,
  // so that one wait never gets two entries.
  reg home_held;
  integer held_index;
  always @(*) begin
    home_held = 1'b0;
    for (held_index = 0; held_index < N; held_index = held_index + 1) begin
      home_held = home_held || granted[held_index] &&
          granted_sock[held_index*SOCK_W+:SOCK_W] == strap_socket_id;
    end
  end

  // A request never gets Retry while an entry is held for its socket. In the
  // cycles in which the held entry is not offered yet (the picker of a
  // granted entry reloads a cycle after a take) the request waits instead.
  reg [NSOCK-1:0] held_sock_reg;
  integer held_sock_index;
  integer held_entry;
  reg [NSOCK-1:0] held_sock;
  always @(*) begin
    for (held_sock_index = 0; held_sock_index < NSOCK; held_sock_index = held_sock_index + 1) begin
      held_sock[held_sock_index] = 1'b0;
      for (held_entry = 0; held_entry < N; held_entry = held_entry + 1) begin
        held_sock[held_sock_index] = held_sock[held_sock_index] || granted[held_entry] &&
            granted_sock[held_entry*SOCK_W+:SOCK_W] == held_sock_index[SOCK_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) held_sock_reg <= {NSOCK{1'b0}};
    else held_sock_reg <= held_sock;
  end

  reg con_wait_reg;
  always @(posedge clk) begin
    if (!rst_n) con_wait_reg <= 1'b0;
    else
      con_wait_reg <= con_valid && !con_ready && !home_held && !home_from_free &&
          !home_turn;
  end
  assign con_wait = con_wait_reg;

  assign take_shared = !can_reserve;
  assign alloc_entry = use_grant ? grant_entry : free_slot_entry;

  // Outcome of each input as if it were selected, formed beside the input
  // choice, so that a queue head's valid only passes the choice on its way
  // to the allocation registers
  wire [NSOCK-1:0] from_free = {NSOCK{free_pending && free_pending_grant}} &
      ({{(NSOCK - 1) {1'b0}}, 1'b1} << free_pending_sock);
  wire [NSOCK-1:0] from_recent = {NSOCK{recent_valid_reg}} &
      ({{(NSOCK - 1) {1'b0}}, 1'b1} << recent_sock_reg);
  wire [NSOCK-1:0] held_now = grant_slot_valid | from_free | from_recent;

  // The line of an entry whose free is in flight waits a cycle, until its
  // successor has become the head. A remote request for a line homed
  // elsewhere can only come from wrong route tables.
  wire wb_wait = free_pending && free_pending_addr == msg_ht_dat_addr;
  wire req_wait = free_pending && free_pending_addr == msg_ht_req_addr;
  wire con_line_wait = free_pending && free_pending_addr == con_addr;
  wire push_wait = free_pending && free_pending_addr == push_addr;
  wire vic_wait = free_pending && free_pending_addr == victim_data[NSOCK+1+:LADDR_W];

  wire wb_astray = msg_ht_dat_addr[`GLC_HOME_MSB:`GLC_HOME_LSB] != strap_socket_id;
  wire req_astray = msg_ht_req_addr[`GLC_HOME_MSB:`GLC_HOME_LSB] != strap_socket_id;

  wire wb_held = held_now[msg_ht_dat_src];
  wire req_held = held_now[msg_ht_req_src];
  wire con_held = held_now[strap_socket_id];

  wire wb_room = free_slot_valid && (room[{1'b0, msg_ht_dat_src}] || can_share);
  wire req_room = free_slot_valid && (room[{1'b0, msg_ht_req_src}] || can_share);
  wire con_free = free_slot_valid && (room[{1'b0, strap_socket_id}] || can_share);
  wire push_room = free_slot_valid && (room[`GLC_SRC_PUSH] || can_share);

  wire wb_fire = !wb_astray && (wb_held || wb_room) && msg_wr_ready && !wb_wait;
  wire req_fire = !req_astray && (req_held || req_room) && !req_wait;
  wire con_fire = (con_held || con_free) && !con_line_wait;
  wire push_fire = push_room && !push_wait;
  wire vic_fire = victim_room && !vic_wait;

  // Entry that the WriteBack at the head of its queue takes if it is chosen,
  // for the line buffer's staging register
  wire [IDX_W-1:0] wb_grant_entry = grant_slot_valid[msg_ht_dat_src] ?
      grant_slot_entry[msg_ht_dat_src*IDX_W+:IDX_W] : from_free[msg_ht_dat_src] ? free_pending_entry :
      recent_entry_reg;
  assign wb_entry = wb_held ? wb_grant_entry : free_slot_entry;

  wire wb_retry = !wb_astray && !wb_held && !wb_room && !held_sock_reg[msg_ht_dat_src];
  wire req_retry = !req_astray && !req_held && !req_room && !held_sock_reg[msg_ht_req_src];

  assign alloc_fire = sel_vic && vic_fire || sel_wb && wb_fire || sel_req && req_fire ||
      sel_con && con_fire || sel_push && push_fire;
  assign retry_fire = rsp_load_ok && (sel_wb && wb_retry || sel_req && req_retry);
  assign error_fire = rsp_load_ok && (sel_wb && wb_astray || sel_req && req_astray);

  // Line match
  reg [N-1:0] match;
  integer entry_index;
  always @(*) begin
    for (entry_index = 0; entry_index < N; entry_index = entry_index + 1) begin
      match[entry_index] = e_valid[entry_index] && e_addr[entry_index*LADDR_W+:LADDR_W] == addr;
    end
  end

  // The entry allocated in the last cycle is not active yet, so it is matched
  // here. It is the line's new tail unless it went in front of a head.
  wire pending_match = apply_valid_reg && apply_addr_reg == addr;
  wire any_match = |match || pending_match;
  wire [N-1:0] tail_match = match & ~e_has_next;
  assign head_match = match & e_head;
  wire tail_pending = pending_match && !apply_victim_first_reg;
  wire [N-1:0] tail_onehot = tail_pending ? pending_onehot_reg : tail_match;
  wire head_pending = pending_match && apply_head_reg;
  assign head_entry = head_pending ? apply_entry_reg : encode(head_match);
  wire [N-1:0] head_onehot = head_pending ? pending_onehot_reg : head_match;

  // A victim line that already has entries has only a head that has not looked up yet
  // (a looked-up head locks its way). The back-invalidation goes in front of it.
  assign victim_first = sel_vic && any_match;
  assign alloc_head = !any_match || sel_vic;

  // Inputs
  assign msg_ht_req_ready = sel_req && (alloc_fire || retry_fire || error_fire) || req_unknown;
  assign req_unknown = msg_ht_req_valid && !req_op_ok;
  assign con_ready = sel_con && alloc_fire;
  assign push_ready = sel_push && alloc_fire;
  assign wb_taken = sel_wb && (alloc_fire || retry_fire || error_fire);

  // Registered outcome
  reg [N-1:0] alloc_onehot;
  always @(*) begin
    alloc_onehot = {N{1'b0}};
    alloc_onehot[alloc_entry] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_valid_reg <= 1'b0;
      pending_onehot_reg <= {N{1'b0}};
      apply_front_onehot_reg <= {N{1'b0}};
      push_turn_reg <= 1'b0;
    end else begin
      apply_valid_reg <= alloc_fire;
      pending_onehot_reg <= alloc_onehot & {N{alloc_fire}};
      // Zero unless a head is demoted, so the directory issue reads it as the
      // demotion itself. The head vector is zero when the line has no entry.
      apply_front_onehot_reg <= head_onehot & {N{sel_vic && vic_fire}};
      if (alloc_fire && input_grant[2]) push_turn_reg <= !pick_push;
    end
  end

  always @(posedge clk) begin
    if (alloc_fire) begin
      apply_entry_reg <= alloc_entry;
      apply_head_reg <= alloc_head;
      apply_kind_reg <= kind;
      apply_sock_reg <= sock_sel;
      apply_tag_reg <= tag;
      apply_addr_reg <= addr;
      apply_vec_reg <= victim_data[0+:NSOCK] & ~home_bit;
      apply_owned_reg <= victim_data[NSOCK];
      apply_victim_first_reg <= victim_first;
      apply_tail_link_reg <= any_match && !victim_first;
      apply_tail_onehot_reg <= tail_onehot;
      apply_grant_reg <= use_grant;
      apply_src_reg <= src;
      apply_shared_reg <= take_shared;
      apply_victim_reg <= sel_vic;
      apply_match_reg <= match | (pending_onehot_reg & {N{pending_match}});
      apply_remote_reg <= sel_socket;
    end
  end

  assign apply_valid = apply_valid_reg;
  assign apply_entry = apply_entry_reg;
  assign apply_head = apply_head_reg;
  assign apply_kind = apply_kind_reg;
  assign apply_sock = apply_sock_reg;
  assign apply_tag = apply_tag_reg;
  assign apply_addr = apply_addr_reg;
  assign apply_vec = apply_vec_reg;
  assign apply_owned = apply_owned_reg;
  assign apply_victim_first = apply_victim_first_reg;
  assign apply_front = encode(apply_front_onehot_reg);
  assign apply_front_onehot = apply_front_onehot_reg;
  assign apply_tail_link = apply_tail_link_reg;
  assign apply_tail = encode(apply_tail_onehot_reg);
  assign apply_tail_onehot = apply_tail_onehot_reg;
  assign apply_grant = apply_grant_reg;
  assign apply_src = apply_src_reg;
  assign apply_shared = apply_shared_reg;
  assign apply_victim = apply_victim_reg;
  assign apply_onehot = pending_onehot_reg;
  assign apply_match = apply_match_reg;
  assign apply_remote = apply_remote_reg;

endmodule
