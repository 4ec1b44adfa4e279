// One home tracker entry.
// The entry keeps the progress of one transaction as a set of pending-work
// flags. The directory response turns the transaction kind and the line's
// state into snoops, a memory request and a reply, and the entry raises a
// want for each piece of work that the tracker's schedulers then grant.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht_entry (
    input clk,
    input rst_n,
    input [`GLC_SOCK_W-1:0] home_sock,

    input alloc,
    input alloc_head,
    input [`GLC_DIR_KIND_W-1:0] alloc_kind,
    input [`GLC_SOCK_W-1:0] alloc_sock,
    input [`GLC_TAG_W-1:0] alloc_tag,
    input [`GLC_LADDR_W-1:0] alloc_addr,
    input [`GLC_NSOCK-1:0] alloc_vec,
    input alloc_owned,

    input link,
    input [`GLC_HT_IDX_W-1:0] link_next,
    input promote,
    input promote_way_valid,
    input [`GLC_DIR_WAY_W-1:0] promote_way,
    input demote,
    input queued_mark,
    input [`GLC_SOCK_W-1:0] queued_sock,

    input look_issue,
    input upd_issue,
    input [`GLC_DIR_KIND_W-1:0] upd_issue_kind,
    input dir_rsp,
    input dir_rsp_wait,
    input dir_rsp_hit,
    input [`GLC_DIR_WAY_W-1:0] dir_rsp_way,
    input dir_rsp_owned,
    input [`GLC_NSOCK-1:0] dir_rsp_vec,
    input dir_rsp_cancel,

    input snp_sent,
    input [`GLC_NSOCK-1:0] snp_sent_mask,
    input [`GLC_NSOCK-1:0] snp_rsp_mask,
    input snp_rsp_data,
    input [1:0] pushed,
    input [1:0] pushed_used,

    input msg_data_written,
    input mem_data_written,
    input mreq_sent,
    input req_done,
    input mem_done,

    input dat_sent,
    input rsp_sent,
    input con_sent,
    input spdat_sent,
    input spdat_done,
    input con_done,
    input ack,
    input ack_kept,

    input age_tick,
    input err_sent,
    input free,

    output valid,
    output head,
    output has_next,
    output [`GLC_HT_IDX_W-1:0] next,
    output [`GLC_DIR_KIND_W-1:0] kind,
    output [`GLC_SOCK_W-1:0] sock,
    output [`GLC_TAG_W-1:0] tag,
    output [`GLC_LADDR_W-1:0] addr,
    output way_valid,
    output [`GLC_DIR_WAY_W-1:0] way,

    output want_look,
    output push_late,
    output want_upd,
    output [`GLC_DIR_KIND_W-1:0] upd_kind,
    output want_snp,
    output [`GLC_NSOCK-1:0] snp_todo,
    output snp_inv,
    output want_mreq,
    output [`GLC_MREQ_OP_W-1:0] mreq_op,
    output want_dat,
    output dat_exclusive,
    output dat_push,
    output want_rsp,
    output rsp_upgrade,
    output want_con,
    output con_data,
    output want_spdat,
    output spdat_consult,

    output [`GLC_NSOCK-1:0] snp_wait,
    output owner_snoop,
    output ack_wait,
    output mreq_wait,
    output mem_data_wait,
    output done,
    output err_todo
);

  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam KIND_W = `GLC_DIR_KIND_W;
  localparam WAY_W = `GLC_DIR_WAY_W;
  localparam [KIND_W-1:0] KIND_BACK_INV = 3'd7;
  localparam [2:0] AGE_OLD = 3'd5;

  reg valid_reg;
  reg head_reg;
  reg has_next_reg;
  reg [IDX_W-1:0] next_reg;
  reg [KIND_W-1:0] kind_reg;
  reg [SOCK_W-1:0] sock_reg;
  reg [`GLC_TAG_W-1:0] tag_reg;
  reg [`GLC_LADDR_W-1:0] addr_reg;
  reg way_valid_reg;
  reg [WAY_W-1:0] way_reg;

  reg look_todo_reg;
  reg look_busy_reg;
  reg [NSOCK-1:0] snp_todo_reg;
  reg [NSOCK-1:0] snp_wait_reg;
  reg snp_inv_reg;
  reg owner_snoop_reg;
  reg snp_data_reg;
  reg defer_reg;
  reg data_valid_reg;
  reg mreq_todo_reg;
  reg [`GLC_MREQ_OP_W-1:0] mreq_op_reg;
  reg mreq_acc_reg;
  reg mreq_wait_reg;
  reg mem_data_wait_reg;
  reg spdat_todo_reg;
  reg spdat_consult_reg;
  reg spdat_wait_reg;
  reg dat_todo_reg;
  reg dat_exclusive_reg;
  reg rsp_todo_reg;
  reg rsp_upgrade_reg;
  reg con_todo_reg;
  reg con_data_reg;
  reg con_wait_reg;
  reg ack_wait_reg;
  reg push_late_reg;
  reg upd_clear_reg;
  reg upd_up_reg;
  reg upd_down_reg;
  reg [2:0] age_reg;
  reg err_done_reg;

  // Kind decode
  wire is_rd_shared = kind_reg == `GLC_DIR_KIND_RD_SHARED;
  wire is_rd_own = kind_reg == `GLC_DIR_KIND_RD_OWN;
  wire is_upgrade = kind_reg == `GLC_DIR_KIND_UPGRADE;
  wire is_write_back = kind_reg == `GLC_DIR_KIND_WRITE_BACK;
  wire is_consult_shared = kind_reg == `GLC_DIR_KIND_CONSULT_SHARED;
  wire is_consult_own = kind_reg == `GLC_DIR_KIND_CONSULT_OWN;
  wire is_back_inv = kind_reg == KIND_BACK_INV;
  wire is_push = kind_reg == `GLC_DIR_KIND_PUSH;
  wire reads_shared = is_rd_shared || is_push && !dir_rsp_cancel;
  wire allocating_kind = is_rd_shared || is_rd_own || is_upgrade || is_consult_own;

  // Directory decision
  wire [NSOCK-1:0] sock_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << sock_reg;
  wire [NSOCK-1:0] home_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << home_sock;
  wire [NSOCK-1:0] others = dir_rsp_vec & ~sock_bit & ~home_bit;
  wire remote_owner = dir_rsp_owned && others != {NSOCK{1'b0}};
  wire upgrade_in_vector = is_upgrade && dir_rsp_vec[sock_reg];
  wire write_back_owner = dir_rsp_owned && dir_rsp_vec == sock_bit;

  // Work that waits on earlier work
  wire snoops_done = snp_todo_reg == {NSOCK{1'b0}} && snp_wait_reg == {NSOCK{1'b0}};
  wire read_pending = mem_data_wait_reg ||
      (mreq_op_reg != `GLC_MREQ_WR && (mreq_todo_reg || mreq_wait_reg));
  wire resolve = defer_reg && snoops_done && (!snp_data_reg || data_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      head_reg <= 1'b0;
      has_next_reg <= 1'b0;
      way_valid_reg <= 1'b0;
      look_todo_reg <= 1'b0;
      look_busy_reg <= 1'b0;
      snp_todo_reg <= {NSOCK{1'b0}};
      snp_wait_reg <= {NSOCK{1'b0}};
      owner_snoop_reg <= 1'b0;
      snp_data_reg <= 1'b0;
      defer_reg <= 1'b0;
      data_valid_reg <= 1'b0;
      mreq_todo_reg <= 1'b0;
      mreq_acc_reg <= 1'b0;
      mreq_wait_reg <= 1'b0;
      mem_data_wait_reg <= 1'b0;
      spdat_todo_reg <= 1'b0;
      spdat_wait_reg <= 1'b0;
      dat_todo_reg <= 1'b0;
      rsp_todo_reg <= 1'b0;
      con_todo_reg <= 1'b0;
      con_wait_reg <= 1'b0;
      ack_wait_reg <= 1'b0;
      push_late_reg <= 1'b0;
      upd_clear_reg <= 1'b0;
      upd_up_reg <= 1'b0;
      upd_down_reg <= 1'b0;
      age_reg <= 3'd0;
      err_done_reg <= 1'b0;
    end else if (alloc) begin
      valid_reg <= 1'b1;
      head_reg <= alloc_head;
      has_next_reg <= link;
      next_reg <= link_next;
      kind_reg <= alloc_kind;
      sock_reg <= alloc_sock;
      tag_reg <= alloc_tag;
      addr_reg <= alloc_addr;
      way_valid_reg <= 1'b0;
      look_todo_reg <= alloc_kind != KIND_BACK_INV;
      look_busy_reg <= 1'b0;
      snp_todo_reg <= alloc_kind == KIND_BACK_INV ? alloc_vec : {NSOCK{1'b0}};
      snp_wait_reg <= {NSOCK{1'b0}};
      snp_inv_reg <= 1'b1;
      owner_snoop_reg <= alloc_kind == KIND_BACK_INV && alloc_owned;
      snp_data_reg <= 1'b0;
      defer_reg <= alloc_kind == KIND_BACK_INV;
      // A WriteBack's data can land in the cycle its entry is written
      data_valid_reg <= msg_data_written;
      mreq_todo_reg <= 1'b0;
      mreq_op_reg <= `GLC_MREQ_WR;
      mreq_acc_reg <= 1'b0;
      mreq_wait_reg <= 1'b0;
      mem_data_wait_reg <= 1'b0;
      spdat_todo_reg <= 1'b0;
      spdat_consult_reg <= 1'b0;
      spdat_wait_reg <= 1'b0;
      dat_todo_reg <= 1'b0;
      rsp_todo_reg <= 1'b0;
      con_todo_reg <= 1'b0;
      con_data_reg <= 1'b0;
      con_wait_reg <= 1'b0;
      ack_wait_reg <= 1'b0;
      push_late_reg <= 1'b0;
      upd_clear_reg <= 1'b0;
      upd_up_reg <= 1'b0;
      upd_down_reg <= 1'b0;
      age_reg <= 3'd0;
      err_done_reg <= 1'b0;
    end else begin
      if (free) valid_reg <= 1'b0;

      // Queue
      if (free || demote) head_reg <= 1'b0;
      if (promote) begin
        head_reg <= 1'b1;
        way_valid_reg <= promote_way_valid;
        way_reg <= promote_way;
      end
      if (free) has_next_reg <= 1'b0;
      if (link) begin
        has_next_reg <= 1'b1;
        next_reg <= link_next;
      end

      // Directory operations
      if (look_issue) begin
        look_todo_reg <= 1'b0;
        look_busy_reg <= 1'b1;
      end

      // A request of the consumer that joins the line before the push looks
      // up makes the push late
      if (queued_mark && is_push && look_todo_reg && queued_sock == sock_reg) begin
        push_late_reg <= 1'b1;
      end

      // Directory updates after a push, each its own operation
      if (upd_issue && upd_issue_kind == `GLC_DIR_UPD_CLEAR) upd_clear_reg <= 1'b0;
      if (upd_issue && upd_issue_kind == `GLC_DIR_UPD_CONF_UP) upd_up_reg <= 1'b0;
      if (upd_issue && upd_issue_kind == `GLC_DIR_UPD_CONF_DOWN) upd_down_reg <= 1'b0;
      if (snp_inv_reg && |(pushed & pushed_used)) upd_up_reg <= 1'b1;
      if (snp_inv_reg && |(pushed & ~pushed_used)) upd_down_reg <= 1'b1;
      if (ack && !ack_kept && is_push) begin
        upd_clear_reg <= 1'b1;
        upd_down_reg  <= 1'b1;
      end

      if (dir_rsp && look_busy_reg) begin
        look_busy_reg <= 1'b0;
        if (dir_rsp_wait) begin
          look_todo_reg <= 1'b1;
        end else begin
          way_valid_reg <= dir_rsp_hit || allocating_kind;
          way_reg <= dir_rsp_way;

          if (reads_shared) begin
            if (remote_owner) begin
              snp_todo_reg <= others;
              snp_inv_reg <= 1'b0;
              owner_snoop_reg <= 1'b1;
              defer_reg <= 1'b1;
            end else begin
              mreq_todo_reg <= 1'b1;
              mreq_op_reg <= `GLC_MREQ_RD_SHARED;
              dat_todo_reg <= 1'b1;
              dat_exclusive_reg <= 1'b0;
            end
          end

          if (is_rd_own || is_upgrade) begin
            snp_todo_reg <= others;
            snp_inv_reg  <= 1'b1;
            if (upgrade_in_vector) begin
              mreq_todo_reg <= 1'b1;
              mreq_op_reg <= `GLC_MREQ_RD_OWN;
              rsp_todo_reg <= 1'b1;
              rsp_upgrade_reg <= 1'b1;
            end else if (remote_owner) begin
              owner_snoop_reg <= 1'b1;
              defer_reg <= 1'b1;
            end else begin
              mreq_todo_reg <= 1'b1;
              mreq_op_reg <= `GLC_MREQ_RD_OWN;
              dat_todo_reg <= 1'b1;
              dat_exclusive_reg <= 1'b1;
            end
          end

          if (is_write_back) begin
            rsp_todo_reg <= 1'b1;
            rsp_upgrade_reg <= 1'b0;
            if (write_back_owner) begin
              mreq_todo_reg <= 1'b1;
              mreq_op_reg <= `GLC_MREQ_WR;
              spdat_todo_reg <= 1'b1;
              spdat_consult_reg <= 1'b0;
            end
          end

          if (is_consult_shared || is_consult_own) begin
            snp_todo_reg <= is_consult_own ? others : remote_owner ? others : {NSOCK{1'b0}};
            snp_inv_reg <= is_consult_own;
            owner_snoop_reg <= remote_owner;
            defer_reg <= 1'b1;
          end
        end
      end

      // Snoops
      if (snp_sent) begin
        snp_todo_reg <= snp_todo_reg & ~snp_sent_mask;
        snp_wait_reg <= (snp_wait_reg | snp_sent_mask) & ~snp_rsp_mask;
      end else begin
        snp_wait_reg <= snp_wait_reg & ~snp_rsp_mask;
      end
      if (snp_rsp_data && owner_snoop_reg) snp_data_reg <= 1'b1;

      // The outcome once every snoop has answered
      if (resolve) begin
        defer_reg <= 1'b0;
        if (is_rd_shared || is_push) begin
          mreq_todo_reg <= 1'b1;
          mreq_op_reg <= snp_data_reg ? `GLC_MREQ_WR : `GLC_MREQ_RD_SHARED;
          spdat_todo_reg <= snp_data_reg;
          spdat_consult_reg <= 1'b0;
          dat_todo_reg <= 1'b1;
          dat_exclusive_reg <= 1'b0;
        end
        if (is_rd_own || is_upgrade) begin
          mreq_todo_reg <= !snp_data_reg;
          mreq_op_reg <= `GLC_MREQ_RD_OWN;
          dat_todo_reg <= 1'b1;
          dat_exclusive_reg <= 1'b1;
        end
        if (is_consult_shared || is_consult_own) begin
          con_todo_reg <= 1'b1;
          con_data_reg <= snp_data_reg;
          spdat_todo_reg <= snp_data_reg;
          spdat_consult_reg <= 1'b1;
        end
        if (is_back_inv && snp_data_reg) begin
          mreq_todo_reg <= 1'b1;
          mreq_op_reg <= `GLC_MREQ_WR;
          spdat_todo_reg <= 1'b1;
          spdat_consult_reg <= 1'b0;
        end
      end

      // Line buffer
      if (msg_data_written || mem_data_written) data_valid_reg <= 1'b1;
      if (mem_data_written) mem_data_wait_reg <= 1'b0;

      // Memory request
      if (mreq_sent) begin
        mreq_todo_reg <= 1'b0;
        mreq_acc_reg <= 1'b1;
        mreq_wait_reg <= 1'b1;
        mem_data_wait_reg <= mreq_op_reg != `GLC_MREQ_WR;
      end
      if (req_done) mreq_acc_reg <= 1'b0;
      if (mem_done) mreq_wait_reg <= 1'b0;

      // Replies
      if (dat_sent) begin
        dat_todo_reg <= 1'b0;
        ack_wait_reg <= 1'b1;
      end
      if (rsp_sent) begin
        rsp_todo_reg <= 1'b0;
        if (rsp_upgrade_reg) ack_wait_reg <= 1'b1;
      end
      if (con_sent) begin
        con_todo_reg <= 1'b0;
        con_wait_reg <= 1'b1;
      end
      if (con_done) con_wait_reg <= 1'b0;
      if (spdat_sent) begin
        spdat_todo_reg <= 1'b0;
        spdat_wait_reg <= 1'b1;
      end
      if (spdat_done) spdat_wait_reg <= 1'b0;
      if (ack) ack_wait_reg <= 1'b0;

      // Timeout, reported once
      if (age_tick && valid_reg && age_reg != AGE_OLD) age_reg <= age_reg + 3'd1;
      if (err_sent) err_done_reg <= 1'b1;
    end
  end

  // Ready work
  wire live = valid_reg && head_reg;
  assign want_look = live && look_todo_reg;
  wire upd_todo = upd_clear_reg || upd_up_reg || upd_down_reg;
  assign want_upd = valid_reg && upd_todo && !look_busy_reg;
  assign upd_kind = upd_clear_reg ? `GLC_DIR_UPD_CLEAR :
      upd_down_reg ? `GLC_DIR_UPD_CONF_DOWN : `GLC_DIR_UPD_CONF_UP;
  assign push_late = push_late_reg;
  assign want_snp = live && snp_todo_reg != {NSOCK{1'b0}};
  assign snp_todo = snp_todo_reg;
  assign snp_inv = snp_inv_reg;
  assign want_mreq = live && mreq_todo_reg && (mreq_op_reg != `GLC_MREQ_WR || data_valid_reg);
  assign mreq_op = mreq_op_reg;
  assign want_dat = live && dat_todo_reg && snoops_done && !defer_reg && !read_pending &&
      data_valid_reg;
  assign dat_exclusive = dat_exclusive_reg;
  assign dat_push = is_push;
  assign want_rsp = live && rsp_todo_reg && (!rsp_upgrade_reg || (snoops_done && !read_pending));
  assign rsp_upgrade = rsp_upgrade_reg;
  assign want_con = live && con_todo_reg;
  assign con_data = con_data_reg;
  assign want_spdat = live && spdat_todo_reg && data_valid_reg;
  assign spdat_consult = spdat_consult_reg;

  assign valid = valid_reg;
  assign head = head_reg;
  assign has_next = has_next_reg;
  assign next = next_reg;
  assign kind = kind_reg;
  assign sock = sock_reg;
  assign tag = tag_reg;
  assign addr = addr_reg;
  assign way_valid = way_valid_reg;
  assign way = way_reg;
  assign snp_wait = snp_wait_reg;
  assign owner_snoop = owner_snoop_reg;
  assign ack_wait = ack_wait_reg;
  assign mreq_wait = mreq_wait_reg;
  assign mem_data_wait = mem_data_wait_reg;

  // A WriteBack also waits for its data to land, so that no late buffer write hits the next user
  assign done = live && !look_todo_reg && !look_busy_reg && snoops_done && !defer_reg &&
      !mreq_todo_reg && !mreq_acc_reg && !mreq_wait_reg && !mem_data_wait_reg &&
      !spdat_todo_reg && !spdat_wait_reg && !dat_todo_reg && !rsp_todo_reg && !con_todo_reg &&
      !con_wait_reg && !ack_wait_reg && !upd_todo && (!is_write_back || data_valid_reg);

  assign err_todo = valid_reg && age_reg == AGE_OLD && !err_done_reg;

endmodule
