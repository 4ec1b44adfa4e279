// Home tracker schedulers for the directory, snoops, replies without data,
// memory requests and consult results. Each output has a two-level entry
// picker and an output register, and the chosen entry is told in the cycle
// its message is loaded.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht_sched (
    input clk,
    input rst_n,

    input [`GLC_HT_ENTRIES-1:0] e_valid,
    input [`GLC_HT_ENTRIES-1:0] e_head,
    input [`GLC_HT_ENTRIES*`GLC_DIR_KIND_W-1:0] e_kind,
    input [`GLC_HT_ENTRIES*`GLC_SOCK_W-1:0] e_sock,
    input [`GLC_HT_ENTRIES*`GLC_TAG_W-1:0] e_tag,
    input [`GLC_HT_ENTRIES*`GLC_LADDR_W-1:0] e_addr,
    input [`GLC_HT_ENTRIES-1:0] e_way_valid,
    input [`GLC_HT_ENTRIES*`GLC_DIR_WAY_W-1:0] e_way,
    input [`GLC_HT_ENTRIES-1:0] e_want_look,
    input [`GLC_HT_ENTRIES-1:0] e_push_late,
    input [`GLC_HT_ENTRIES-1:0] e_want_upd,
    input [`GLC_HT_ENTRIES*`GLC_DIR_KIND_W-1:0] e_upd_kind,
    input [`GLC_HT_ENTRIES-1:0] e_want_snp,
    input [`GLC_HT_ENTRIES*`GLC_NSOCK-1:0] e_snp_todo,
    input [`GLC_HT_ENTRIES-1:0] e_snp_inv,
    input [`GLC_HT_ENTRIES-1:0] e_want_mreq,
    input [`GLC_HT_ENTRIES*`GLC_MREQ_OP_W-1:0] e_mreq_op,
    input [`GLC_HT_ENTRIES-1:0] e_want_rsp,
    input [`GLC_HT_ENTRIES-1:0] e_rsp_upgrade,
    input [`GLC_HT_ENTRIES-1:0] e_want_con,
    input [`GLC_HT_ENTRIES-1:0] e_con_data,

    input victim_valid,
    input apply_valid,
    input apply_victim,
    input apply_victim_first,
    input [`GLC_HT_IDX_W-1:0] apply_front,
    input [`GLC_HT_ENTRIES-1:0] apply_front_onehot,

    input grant_use,
    input [`GLC_SOCK_W-1:0] grant_sock,
    input retry_fire,
    input error_fire,
    input [`GLC_SOCK_W-1:0] sel_sock,
    input [`GLC_TAG_W-1:0] sel_tag,
    input [`GLC_LADDR_W-1:0] sel_addr,
    output rsp_load_ok,
    output credit_ready,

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
    input sp_ht_rsp_done,
    output con_order_valid,
    output [`GLC_HT_IDX_W-1:0] con_order_entry,

    output dir_fire,
    output dir_lookup,
    output [`GLC_HT_IDX_W-1:0] dir_entry,
    output [`GLC_HT_ENTRIES-1:0] snp_sent,
    output [`GLC_NSOCK-1:0] snp_sent_mask,
    output [`GLC_HT_ENTRIES-1:0] rsp_sent,
    output [`GLC_HT_ENTRIES-1:0] mreq_sent,
    output [`GLC_HT_ENTRIES-1:0] con_sent,
    output idle
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam TAG_W = `GLC_TAG_W;
  localparam KIND_W = `GLC_DIR_KIND_W;
  localparam WAY_W = `GLC_DIR_WAY_W;
  localparam WAYS = `GLC_DIR_WAYS;
  localparam SET_W = `GLC_DIR_SET_W;
  localparam REPLY_W = SOCK_W + `GLC_OP_W + TAG_W + LADDR_W;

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

  // ---------------------------------------------------------------------
  // Directory requests and lock mask
  // ---------------------------------------------------------------------

  reg dir_valid_reg;
  reg dir_op_reg;
  reg [KIND_W-1:0] dir_kind_reg;
  reg [LADDR_W-1:0] dir_addr_reg;
  reg [SOCK_W-1:0] dir_sock_reg;
  reg [IDX_W-1:0] dir_entry_reg;
  reg [SOCK_W-1:0] dir_writer_reg;
  reg dir_late_reg;

  // A lookup waits while a victim is not yet in the tracker, so that no line
  // head can miss on a line whose holders are still to be invalidated
  wire victim_coming = victim_valid || apply_valid && apply_victim;
  wire dir_lookup_held = dir_op_reg == `GLC_DIR_OP_LOOKUP && victim_coming;

  // The entry in the output register, one-hot, and the head being demoted
  reg [N-1:0] dir_hold_reg;
  wire [N-1:0] dir_drop = apply_front_onehot;
  wire demoting = apply_valid && apply_victim_first;

  // A demoted head's operation leaves the output register in the cycle after
  // the demotion, without issuing. Its picker may still hand it over in the
  // demotion cycle, when the victim hold keeps its lookup back, and the check
  // is then made on registers alone.
  reg demoted_valid_reg;
  reg [IDX_W-1:0] demoted_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) demoted_valid_reg <= 1'b0;
    else demoted_valid_reg <= demoting;
  end

  always @(posedge clk) begin
    demoted_entry_reg <= apply_front;
  end

  wire demote_dir = dir_valid_reg && demoted_valid_reg && dir_entry_reg == demoted_entry_reg;
  assign dir_fire = dir_valid_reg && !dir_lookup_held && !demote_dir && dir_ht_req_ready;
  wire dir_load_ok = !dir_valid_reg || dir_fire || demote_dir;

  // One picker per directory bank (line address bits 2:1). The output register
  // is loaded from a bank that the directory will not be writing in the next
  // cycle, which is the bank of the operation now in D1, so that runs of lines
  // in one bank leave room for the other banks instead of stalling the issue.
  localparam DIR_BANKS = 4;

  wire [N-1:0] dir_req = e_want_look | e_want_upd;
  wire [DIR_BANKS-1:0] dir_bank_valid;
  wire [DIR_BANKS*IDX_W-1:0] dir_bank_index;
  wire [DIR_BANKS*N-1:0] dir_bank_onehot;
  wire [DIR_BANKS-1:0] dir_bank_take;

  // Bank barred from the next issue: the operation that issued in the last
  // cycle is in D1 now
  reg skip_valid_reg;
  reg [1:0] skip_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) skip_valid_reg <= 1'b0;
    else skip_valid_reg <= dir_fire;
  end

  always @(posedge clk) begin
    skip_bank_reg <= dir_addr_reg[2:1];
  end

  wire [DIR_BANKS-1:0] dir_bank_busy = {{(DIR_BANKS - 1) {1'b0}}, skip_valid_reg} << skip_bank_reg;
  wire [DIR_BANKS-1:0] dir_bank_open = dir_bank_valid & ~dir_bank_busy;
  wire [DIR_BANKS-1:0] dir_bank_grant;
  wire dir_pick_valid = |dir_bank_open;
  wire dir_load = dir_load_ok && dir_pick_valid;

  glc_arb_rr #(
      .N(DIR_BANKS)
  ) u_dir_bank_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(dir_bank_open),
      .advance(dir_load),
      .grant(dir_bank_grant)
  );

  assign dir_bank_take = dir_bank_grant & {DIR_BANKS{dir_load}};

  genvar dir_bank;
  generate
    for (dir_bank = 0; dir_bank < DIR_BANKS; dir_bank = dir_bank + 1) begin : g_dir_bank
      wire [N-1:0] bank_req;
      genvar entry;
      for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
        assign bank_req[entry] = dir_req[entry] && e_addr[entry*LADDR_W+1+:2] == dir_bank;
      end

      wire dir_pick_data_unused;
      wire [3:0] dir_pick_groups_unused;
      wire [3:0] dir_pick_group_data_unused;

      // A head's lookup or update only stops asking when it issues or when
      // the head is demoted, which the picker drops a cycle later, so the
      // winners are not checked against the requests again
      glc_ht_pick #(
          .N(N),
          .IDX_W(IDX_W),
          .STABLE(1)
      ) u_dir_pick (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (bank_req),
          .mask (dir_hold_reg),
          .drop (dir_drop),
          .drop_valid(demoting),
          .drop_index(apply_front),
          .block(4'b0000),
          .data ({N{1'b0}}),
          .take (dir_bank_take[dir_bank]),
          .valid(dir_bank_valid[dir_bank]),
          .grant(dir_bank_onehot[dir_bank*N+:N]),
          .index(dir_bank_index[dir_bank*IDX_W+:IDX_W]),
          .pick_data(dir_pick_data_unused),
          .group_grant(dir_pick_groups_unused),
          .group_data(dir_pick_group_data_unused)
      );
    end
  endgenerate

  reg [IDX_W-1:0] dir_pick;
  reg [N-1:0] dir_pick_onehot;
  integer pick_bank;
  always @(*) begin
    dir_pick = {IDX_W{1'b0}};
    dir_pick_onehot = {N{1'b0}};
    for (pick_bank = 0; pick_bank < DIR_BANKS; pick_bank = pick_bank + 1) begin
      if (dir_bank_grant[pick_bank]) begin
        dir_pick = dir_bank_index[pick_bank*IDX_W+:IDX_W];
      end
      dir_pick_onehot = dir_pick_onehot |
          (dir_bank_onehot[pick_bank*N+:N] & {N{dir_bank_grant[pick_bank]}});
    end
  end

  // Lookup or update kind of every entry, chosen ahead of the pick
  reg [N*KIND_W-1:0] dir_kind_of;
  integer kind_entry;
  always @(*) begin
    for (kind_entry = 0; kind_entry < N; kind_entry = kind_entry + 1) begin
      dir_kind_of[kind_entry*KIND_W+:KIND_W] = e_want_look[kind_entry] ?
          e_kind[kind_entry*KIND_W+:KIND_W] : e_upd_kind[kind_entry*KIND_W+:KIND_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_valid_reg <= 1'b0;
      dir_hold_reg  <= {N{1'b0}};
    end else if (dir_load_ok) begin
      dir_valid_reg <= dir_pick_valid;
      dir_hold_reg  <= dir_pick_onehot;
    end
  end

  always @(posedge clk) begin
    if (dir_load) begin
      dir_op_reg <= e_want_look[dir_pick] ? `GLC_DIR_OP_LOOKUP : `GLC_DIR_OP_UPDATE;
      dir_kind_reg <= dir_kind_of[dir_pick*KIND_W+:KIND_W];
      dir_addr_reg <= e_addr[dir_pick*LADDR_W+:LADDR_W];
      dir_sock_reg <= e_sock[dir_pick*SOCK_W+:SOCK_W];
      dir_entry_reg <= dir_pick;
      // A push entry keeps its producer in the low bits of its tag field
      dir_writer_reg <= e_tag[dir_pick*TAG_W+:SOCK_W];
      dir_late_reg <= e_push_late[dir_pick];
    end
  end

  assign ht_dir_req_valid = dir_valid_reg && !dir_lookup_held && !demote_dir;
  assign ht_dir_req_op = dir_op_reg;
  assign ht_dir_req_kind = dir_kind_reg;
  assign ht_dir_req_addr = dir_addr_reg;
  assign ht_dir_req_sock = dir_sock_reg;
  assign ht_dir_req_writer = dir_writer_reg;
  assign ht_dir_req_late = dir_late_reg;
  assign ht_dir_req_entry = dir_entry_reg;
  assign dir_lookup = dir_op_reg == `GLC_DIR_OP_LOOKUP;
  assign dir_entry = dir_entry_reg;

  // Ways held by line heads in the set of the operation that issues, kept
  // for its D1 cycle. A head can only learn its way in that cycle from a
  // response in D3, which the same-set stall keeps off the issuing set.
  reg [WAYS-1:0] lock_mask;
  reg [WAYS-1:0] lock_mask_reg;
  integer entry_index;
  always @(*) begin
    lock_mask = {WAYS{1'b0}};
    for (entry_index = 0; entry_index < N; entry_index = entry_index + 1) begin
      if (e_valid[entry_index] && e_head[entry_index] && e_way_valid[entry_index] &&
          e_addr[entry_index*LADDR_W+1+:SET_W] == dir_ht_lock_set) begin
        lock_mask[e_way[entry_index*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dir_ht_lock_valid) lock_mask_reg <= lock_mask;
  end

  assign ht_dir_lock_mask = lock_mask_reg;

  // ---------------------------------------------------------------------
  // Snoops, one message a cycle
  // ---------------------------------------------------------------------

  reg snp_valid_reg;
  reg [SOCK_W-1:0] snp_dest_reg;
  reg snp_inv_reg;
  reg [IDX_W-1:0] snp_entry_reg;
  reg [LADDR_W-1:0] snp_addr_reg;

  wire snp_load_ok = !snp_valid_reg || ht_msg_snp_ready;
  wire snp_pick_valid;
  wire [N-1:0] snp_grant;
  wire [IDX_W-1:0] snp_pick;
  wire snp_load = snp_load_ok && snp_pick_valid;
  wire [NSOCK-1:0] snp_pick_todo;
  wire [3:0] snp_pick_groups_unused;
  wire [4*NSOCK-1:0] snp_pick_group_data_unused;
  wire [NSOCK-1:0] snp_pick_mask = snp_pick_todo & ~(snp_pick_todo -{{(NSOCK - 1) {1'b0}}, 1'b1});

  // An entry with snoops left may be picked again at once
  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W),
      .RETAKE(1),
      .DATA_W(NSOCK)
  ) u_snp_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_want_snp),
      .mask ({N{1'b0}}),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data (e_snp_todo),
      .take (snp_load),
      .valid(snp_pick_valid),
      .grant(snp_grant),
      .index(snp_pick),
      .pick_data(snp_pick_todo),
      .group_grant(snp_pick_groups_unused),
      .group_data(snp_pick_group_data_unused)
  );

  reg [SOCK_W-1:0] snp_pick_dest;
  integer sock_index;
  always @(*) begin
    snp_pick_dest = {SOCK_W{1'b0}};
    for (sock_index = 0; sock_index < NSOCK; sock_index = sock_index + 1) begin
      if (snp_pick_mask[sock_index]) snp_pick_dest = sock_index[SOCK_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_reg <= 1'b0;
    end else if (snp_load_ok) begin
      snp_valid_reg <= snp_pick_valid;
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
  assign snp_sent = snp_grant & {N{snp_load}};
  assign snp_sent_mask = snp_pick_mask;

  // ---------------------------------------------------------------------
  // Replies without data: CreditGrant, Retry, WbAck and CompUpgrade
  // ---------------------------------------------------------------------

  reg rsp_valid_reg;
  reg [REPLY_W-1:0] rsp_reg;

  // Entry replies queue ahead of the output, so that picking them does not
  // wait for the allocation and free decisions of the same cycle
  wire reply_in_ready;
  wire reply_out_valid;
  wire [REPLY_W-1:0] reply_out;
  wire [1:0] reply_count;
  wire rsp_pick_valid;
  wire [N-1:0] rsp_grant;
  wire [IDX_W-1:0] rsp_pick;
  wire rsp_pick_data_unused;
  wire [3:0] rsp_pick_groups_unused;
  wire [3:0] rsp_pick_group_data_unused;
  wire reply_load = reply_in_ready && rsp_pick_valid;
  wire [LADDR_W-1:0] rsp_pick_addr = e_addr[rsp_pick*LADDR_W+:LADDR_W];

  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_rsp_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_want_rsp),
      .mask ({N{1'b0}}),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (reply_load),
      .valid(rsp_pick_valid),
      .grant(rsp_grant),
      .index(rsp_pick),
      .pick_data(rsp_pick_data_unused),
      .group_grant(rsp_pick_groups_unused),
      .group_data(rsp_pick_group_data_unused)
  );

  glc_fifo #(
      .DEPTH(2),
      .WIDTH(REPLY_W)
  ) u_reply_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(reply_load),
      .in_ready(reply_in_ready),
      .in_data({
        e_sock[rsp_pick*SOCK_W+:SOCK_W],
        e_rsp_upgrade[rsp_pick] ? `GLC_OP_COMP_UPGRADE : `GLC_OP_WB_ACK,
        e_tag[rsp_pick*TAG_W+:TAG_W],
        e_rsp_upgrade[rsp_pick] ? with_aux(rsp_pick_addr, rsp_pick) : rsp_pick_addr
      }),
      .out_valid(reply_out_valid),
      .out_ready(rsp_load_ok && !retry_fire && !error_fire),
      .out_data(reply_out),
      .count(reply_count)
  );

  // A CreditGrant waits a cycle in its own register and then goes out first.
  // Retry then only looks at that register, not at the free decision of the
  // same cycle, which keeps the free pick off the request channel's ready.
  reg credit_valid_reg;
  reg [SOCK_W-1:0] credit_sock_reg;
  wire rsp_free = !rsp_valid_reg || ht_msg_rsp_ready;

  assign credit_ready = !credit_valid_reg || rsp_free;
  assign rsp_load_ok  = rsp_free && !credit_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= 1'b0;
    end else if (credit_ready) begin
      credit_valid_reg <= grant_use;
    end
  end

  always @(posedge clk) begin
    if (grant_use) credit_sock_reg <= grant_sock;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_free) begin
      rsp_valid_reg <= credit_valid_reg || retry_fire || error_fire || reply_out_valid;
    end
  end

  always @(posedge clk) begin
    if (rsp_free) begin
      if (credit_valid_reg) begin
        rsp_reg <= {credit_sock_reg, `GLC_OP_CREDIT_GRANT, {TAG_W{1'b0}}, {LADDR_W{1'b0}}};
      end else if (retry_fire || error_fire) begin
        rsp_reg <= {sel_sock, retry_fire ? `GLC_OP_RETRY : `GLC_OP_ERR_RSP, sel_tag, sel_addr};
      end else if (reply_out_valid) begin
        rsp_reg <= reply_out;
      end
    end
  end

  assign ht_msg_rsp_valid = rsp_valid_reg;
  assign ht_msg_rsp_addr = rsp_reg[0+:LADDR_W];
  assign ht_msg_rsp_tag = rsp_reg[LADDR_W+:TAG_W];
  assign ht_msg_rsp_op = rsp_reg[LADDR_W+TAG_W+:`GLC_OP_W];
  assign ht_msg_rsp_dest = rsp_reg[LADDR_W+TAG_W+`GLC_OP_W+:SOCK_W];
  assign ht_msg_rsp_flags = {`GLC_FLAGS_W{1'b0}};
  assign rsp_sent = rsp_grant & {N{reply_load}};

  // ---------------------------------------------------------------------
  // Memory requests and consult results
  // ---------------------------------------------------------------------

  reg mreq_valid_reg;
  reg [`GLC_MREQ_OP_W-1:0] mreq_op_reg;
  reg [IDX_W-1:0] mreq_entry_reg;
  reg [LADDR_W-1:0] mreq_addr_reg;

  wire mreq_load_ok = !mreq_valid_reg || ht_sp_req_ready;
  wire mreq_pick_valid;
  wire [N-1:0] mreq_grant;
  wire [IDX_W-1:0] mreq_pick;
  wire mreq_pick_data_unused;
  wire [3:0] mreq_pick_groups_unused;
  wire [3:0] mreq_pick_group_data_unused;
  wire mreq_load = mreq_load_ok && mreq_pick_valid;

  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_mreq_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_want_mreq),
      .mask ({N{1'b0}}),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (mreq_load),
      .valid(mreq_pick_valid),
      .grant(mreq_grant),
      .index(mreq_pick),
      .pick_data(mreq_pick_data_unused),
      .group_grant(mreq_pick_groups_unused),
      .group_data(mreq_pick_group_data_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mreq_valid_reg <= 1'b0;
    end else if (mreq_load_ok) begin
      mreq_valid_reg <= mreq_pick_valid;
    end
  end

  always @(posedge clk) begin
    if (mreq_load) begin
      mreq_op_reg <= e_mreq_op[mreq_pick*`GLC_MREQ_OP_W+:`GLC_MREQ_OP_W];
      mreq_entry_reg <= mreq_pick;
      mreq_addr_reg <= e_addr[mreq_pick*LADDR_W+:LADDR_W];
    end
  end

  assign ht_sp_req_valid = mreq_valid_reg;
  assign ht_sp_req_op = mreq_op_reg;
  assign ht_sp_req_tag = entry_tag(mreq_entry_reg);
  assign ht_sp_req_addr = mreq_addr_reg;
  assign mreq_sent = mreq_grant & {N{mreq_load}};

  reg con_valid_reg;
  reg con_data_reg;
  reg [TAG_W-1:0] con_tag_reg;
  reg [LADDR_W-1:0] con_addr_reg;
  wire con_order_in_ready;
  wire [3:0] con_order_count;

  wire con_load_ok = !con_valid_reg || ht_sp_rsp_ready;
  wire con_pick_valid;
  wire [N-1:0] con_grant;
  wire [IDX_W-1:0] con_pick;
  wire con_pick_data_unused;
  wire [3:0] con_pick_groups_unused;
  wire [3:0] con_pick_group_data_unused;
  wire con_load = con_load_ok && con_pick_valid && con_order_in_ready;

  // The take follows the socket port's ready, so it only reaches the
  // pickers' take flags and the bank sits out the next cycle
  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W),
      .LATE_TAKE(1)
  ) u_con_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_want_con),
      .mask ({N{1'b0}}),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (con_load),
      .valid(con_pick_valid),
      .grant(con_grant),
      .index(con_pick),
      .pick_data(con_pick_data_unused),
      .group_grant(con_pick_groups_unused),
      .group_data(con_pick_group_data_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      con_valid_reg <= 1'b0;
    end else if (con_load_ok) begin
      con_valid_reg <= con_load;
    end
  end

  always @(posedge clk) begin
    if (con_load) begin
      con_data_reg <= e_con_data[con_pick];
      con_tag_reg  <= e_tag[con_pick*TAG_W+:TAG_W];
      con_addr_reg <= e_addr[con_pick*LADDR_W+:LADDR_W];
    end
  end

  // Done strobes for consult results come back in sending order
  glc_fifo #(
      .DEPTH(8),
      .WIDTH(IDX_W)
  ) u_con_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(con_load),
      .in_ready(con_order_in_ready),
      .in_data(con_pick),
      .out_valid(con_order_valid),
      .out_ready(sp_ht_rsp_done),
      .out_data(con_order_entry),
      .count(con_order_count)
  );

  assign ht_sp_rsp_valid = con_valid_reg;
  assign ht_sp_rsp_op = con_data_reg ? `GLC_MRSP_CONSULT_DATA : `GLC_MRSP_CONSULT_DONE;
  assign ht_sp_rsp_tag = con_tag_reg;
  assign ht_sp_rsp_addr = con_addr_reg;
  assign con_sent = con_grant & {N{con_load}};

  assign idle = !dir_valid_reg && !snp_valid_reg && !rsp_valid_reg && !credit_valid_reg &&
      !reply_out_valid &&
      !mreq_valid_reg && !con_valid_reg;

endmodule
