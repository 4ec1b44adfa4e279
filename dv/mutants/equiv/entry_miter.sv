// Original and mutated tracker entry side by side on the same inputs

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module entry_miter (
    input wire clk,
    input wire rst_n,
    input wire [`GLC_SOCK_W-1:0] home_sock,
    input wire alloc,
    input wire alloc_head,
    input wire [`GLC_DIR_KIND_W-1:0] alloc_kind,
    input wire [`GLC_SOCK_W-1:0] alloc_sock,
    input wire [`GLC_TAG_W-1:0] alloc_tag,
    input wire [`GLC_LADDR_W-1:0] alloc_addr,
    input wire [`GLC_NSOCK-1:0] alloc_vec,
    input wire alloc_owned,
    input wire link,
    input wire [`GLC_HT_IDX_W-1:0] link_next,
    input wire promote,
    input wire promote_way_valid,
    input wire [`GLC_DIR_WAY_W-1:0] promote_way,
    input wire demote,
    input wire queued_mark,
    input wire [`GLC_SOCK_W-1:0] queued_sock,
    input wire look_issue,
    input wire upd_issue,
    input wire [`GLC_DIR_KIND_W-1:0] upd_issue_kind,
    input wire dir_rsp,
    input wire dir_rsp_wait,
    input wire dir_rsp_hit,
    input wire [`GLC_DIR_WAY_W-1:0] dir_rsp_way,
    input wire dir_rsp_owned,
    input wire [`GLC_NSOCK-1:0] dir_rsp_vec,
    input wire dir_rsp_cancel,
    input wire snp_sent,
    input wire [`GLC_NSOCK-1:0] snp_sent_mask,
    input wire [`GLC_NSOCK-1:0] snp_rsp_mask,
    input wire snp_rsp_data,
    input wire [1:0] pushed,
    input wire [1:0] pushed_used,
    input wire msg_data_written,
    input wire mem_data_written,
    input wire mreq_sent,
    input wire req_done,
    input wire mem_done,
    input wire dat_sent,
    input wire rsp_sent,
    input wire con_sent,
    input wire spdat_sent,
    input wire spdat_done,
    input wire con_done,
    input wire ack,
    input wire ack_kept,
    input wire age_tick,
    input wire err_sent,
    input wire free
);

  wire valid_gold;
  wire valid_mut;
  wire head_gold;
  wire head_mut;
  wire has_next_gold;
  wire has_next_mut;
  wire [`GLC_HT_IDX_W-1:0] next_gold;
  wire [`GLC_HT_IDX_W-1:0] next_mut;
  wire [`GLC_DIR_KIND_W-1:0] kind_gold;
  wire [`GLC_DIR_KIND_W-1:0] kind_mut;
  wire [`GLC_SOCK_W-1:0] sock_gold;
  wire [`GLC_SOCK_W-1:0] sock_mut;
  wire [`GLC_TAG_W-1:0] tag_gold;
  wire [`GLC_TAG_W-1:0] tag_mut;
  wire [`GLC_LADDR_W-1:0] addr_gold;
  wire [`GLC_LADDR_W-1:0] addr_mut;
  wire way_valid_gold;
  wire way_valid_mut;
  wire [`GLC_DIR_WAY_W-1:0] way_gold;
  wire [`GLC_DIR_WAY_W-1:0] way_mut;
  wire want_look_gold;
  wire want_look_mut;
  wire push_late_gold;
  wire push_late_mut;
  wire want_upd_gold;
  wire want_upd_mut;
  wire [`GLC_DIR_KIND_W-1:0] upd_kind_gold;
  wire [`GLC_DIR_KIND_W-1:0] upd_kind_mut;
  wire want_snp_gold;
  wire want_snp_mut;
  wire [`GLC_NSOCK-1:0] snp_todo_gold;
  wire [`GLC_NSOCK-1:0] snp_todo_mut;
  wire snp_inv_gold;
  wire snp_inv_mut;
  wire want_mreq_gold;
  wire want_mreq_mut;
  wire [`GLC_MREQ_OP_W-1:0] mreq_op_gold;
  wire [`GLC_MREQ_OP_W-1:0] mreq_op_mut;
  wire want_dat_gold;
  wire want_dat_mut;
  wire dat_exclusive_gold;
  wire dat_exclusive_mut;
  wire dat_push_gold;
  wire dat_push_mut;
  wire want_rsp_gold;
  wire want_rsp_mut;
  wire rsp_upgrade_gold;
  wire rsp_upgrade_mut;
  wire want_con_gold;
  wire want_con_mut;
  wire con_data_gold;
  wire con_data_mut;
  wire want_spdat_gold;
  wire want_spdat_mut;
  wire spdat_consult_gold;
  wire spdat_consult_mut;
  wire [`GLC_NSOCK-1:0] snp_wait_gold;
  wire [`GLC_NSOCK-1:0] snp_wait_mut;
  wire owner_snoop_gold;
  wire owner_snoop_mut;
  wire ack_wait_gold;
  wire ack_wait_mut;
  wire mreq_wait_gold;
  wire mreq_wait_mut;
  wire mem_data_wait_gold;
  wire mem_data_wait_mut;
  wire done_gold;
  wire done_mut;
  wire err_todo_gold;
  wire err_todo_mut;

  glc_ht_entry u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .home_sock(home_sock),
      .alloc(alloc),
      .alloc_head(alloc_head),
      .alloc_kind(alloc_kind),
      .alloc_sock(alloc_sock),
      .alloc_tag(alloc_tag),
      .alloc_addr(alloc_addr),
      .alloc_vec(alloc_vec),
      .alloc_owned(alloc_owned),
      .link(link),
      .link_next(link_next),
      .promote(promote),
      .promote_way_valid(promote_way_valid),
      .promote_way(promote_way),
      .demote(demote),
      .queued_mark(queued_mark),
      .queued_sock(queued_sock),
      .look_issue(look_issue),
      .upd_issue(upd_issue),
      .upd_issue_kind(upd_issue_kind),
      .dir_rsp(dir_rsp),
      .dir_rsp_wait(dir_rsp_wait),
      .dir_rsp_hit(dir_rsp_hit),
      .dir_rsp_way(dir_rsp_way),
      .dir_rsp_owned(dir_rsp_owned),
      .dir_rsp_vec(dir_rsp_vec),
      .dir_rsp_cancel(dir_rsp_cancel),
      .snp_sent(snp_sent),
      .snp_sent_mask(snp_sent_mask),
      .snp_rsp_mask(snp_rsp_mask),
      .snp_rsp_data(snp_rsp_data),
      .pushed(pushed),
      .pushed_used(pushed_used),
      .msg_data_written(msg_data_written),
      .mem_data_written(mem_data_written),
      .mreq_sent(mreq_sent),
      .req_done(req_done),
      .mem_done(mem_done),
      .dat_sent(dat_sent),
      .rsp_sent(rsp_sent),
      .con_sent(con_sent),
      .spdat_sent(spdat_sent),
      .spdat_done(spdat_done),
      .con_done(con_done),
      .ack(ack),
      .ack_kept(ack_kept),
      .age_tick(age_tick),
      .err_sent(err_sent),
      .free(free),
      .valid(valid_gold),
      .head(head_gold),
      .has_next(has_next_gold),
      .next(next_gold),
      .kind(kind_gold),
      .sock(sock_gold),
      .tag(tag_gold),
      .addr(addr_gold),
      .way_valid(way_valid_gold),
      .way(way_gold),
      .want_look(want_look_gold),
      .push_late(push_late_gold),
      .want_upd(want_upd_gold),
      .upd_kind(upd_kind_gold),
      .want_snp(want_snp_gold),
      .snp_todo(snp_todo_gold),
      .snp_inv(snp_inv_gold),
      .want_mreq(want_mreq_gold),
      .mreq_op(mreq_op_gold),
      .want_dat(want_dat_gold),
      .dat_exclusive(dat_exclusive_gold),
      .dat_push(dat_push_gold),
      .want_rsp(want_rsp_gold),
      .rsp_upgrade(rsp_upgrade_gold),
      .want_con(want_con_gold),
      .con_data(con_data_gold),
      .want_spdat(want_spdat_gold),
      .spdat_consult(spdat_consult_gold),
      .snp_wait(snp_wait_gold),
      .owner_snoop(owner_snoop_gold),
      .ack_wait(ack_wait_gold),
      .mreq_wait(mreq_wait_gold),
      .mem_data_wait(mem_data_wait_gold),
      .done(done_gold),
      .err_todo(err_todo_gold)
  );

  glc_ht_entry_mut u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .home_sock(home_sock),
      .alloc(alloc),
      .alloc_head(alloc_head),
      .alloc_kind(alloc_kind),
      .alloc_sock(alloc_sock),
      .alloc_tag(alloc_tag),
      .alloc_addr(alloc_addr),
      .alloc_vec(alloc_vec),
      .alloc_owned(alloc_owned),
      .link(link),
      .link_next(link_next),
      .promote(promote),
      .promote_way_valid(promote_way_valid),
      .promote_way(promote_way),
      .demote(demote),
      .queued_mark(queued_mark),
      .queued_sock(queued_sock),
      .look_issue(look_issue),
      .upd_issue(upd_issue),
      .upd_issue_kind(upd_issue_kind),
      .dir_rsp(dir_rsp),
      .dir_rsp_wait(dir_rsp_wait),
      .dir_rsp_hit(dir_rsp_hit),
      .dir_rsp_way(dir_rsp_way),
      .dir_rsp_owned(dir_rsp_owned),
      .dir_rsp_vec(dir_rsp_vec),
      .dir_rsp_cancel(dir_rsp_cancel),
      .snp_sent(snp_sent),
      .snp_sent_mask(snp_sent_mask),
      .snp_rsp_mask(snp_rsp_mask),
      .snp_rsp_data(snp_rsp_data),
      .pushed(pushed),
      .pushed_used(pushed_used),
      .msg_data_written(msg_data_written),
      .mem_data_written(mem_data_written),
      .mreq_sent(mreq_sent),
      .req_done(req_done),
      .mem_done(mem_done),
      .dat_sent(dat_sent),
      .rsp_sent(rsp_sent),
      .con_sent(con_sent),
      .spdat_sent(spdat_sent),
      .spdat_done(spdat_done),
      .con_done(con_done),
      .ack(ack),
      .ack_kept(ack_kept),
      .age_tick(age_tick),
      .err_sent(err_sent),
      .free(free),
      .valid(valid_mut),
      .head(head_mut),
      .has_next(has_next_mut),
      .next(next_mut),
      .kind(kind_mut),
      .sock(sock_mut),
      .tag(tag_mut),
      .addr(addr_mut),
      .way_valid(way_valid_mut),
      .way(way_mut),
      .want_look(want_look_mut),
      .push_late(push_late_mut),
      .want_upd(want_upd_mut),
      .upd_kind(upd_kind_mut),
      .want_snp(want_snp_mut),
      .snp_todo(snp_todo_mut),
      .snp_inv(snp_inv_mut),
      .want_mreq(want_mreq_mut),
      .mreq_op(mreq_op_mut),
      .want_dat(want_dat_mut),
      .dat_exclusive(dat_exclusive_mut),
      .dat_push(dat_push_mut),
      .want_rsp(want_rsp_mut),
      .rsp_upgrade(rsp_upgrade_mut),
      .want_con(want_con_mut),
      .con_data(con_data_mut),
      .want_spdat(want_spdat_mut),
      .spdat_consult(spdat_consult_mut),
      .snp_wait(snp_wait_mut),
      .owner_snoop(owner_snoop_mut),
      .ack_wait(ack_wait_mut),
      .mreq_wait(mreq_wait_mut),
      .mem_data_wait(mem_data_wait_mut),
      .done(done_mut),
      .err_todo(err_todo_mut)
  );

  // Both copies start from the same arbitrary state, and reset may come at any cycle
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) begin
      assume (u_gold.valid_reg == u_mut.valid_reg);
      assume (u_gold.head_reg == u_mut.head_reg);
      assume (u_gold.has_next_reg == u_mut.has_next_reg);
      assume (u_gold.next_reg == u_mut.next_reg);
      assume (u_gold.kind_reg == u_mut.kind_reg);
      assume (u_gold.sock_reg == u_mut.sock_reg);
      assume (u_gold.tag_reg == u_mut.tag_reg);
      assume (u_gold.addr_reg == u_mut.addr_reg);
      assume (u_gold.way_valid_reg == u_mut.way_valid_reg);
      assume (u_gold.way_reg == u_mut.way_reg);
      assume (u_gold.look_todo_reg == u_mut.look_todo_reg);
      assume (u_gold.look_busy_reg == u_mut.look_busy_reg);
      assume (u_gold.snp_todo_reg == u_mut.snp_todo_reg);
      assume (u_gold.snp_wait_reg == u_mut.snp_wait_reg);
      assume (u_gold.snp_inv_reg == u_mut.snp_inv_reg);
      assume (u_gold.owner_snoop_reg == u_mut.owner_snoop_reg);
      assume (u_gold.snp_data_reg == u_mut.snp_data_reg);
      assume (u_gold.defer_reg == u_mut.defer_reg);
      assume (u_gold.data_valid_reg == u_mut.data_valid_reg);
      assume (u_gold.mreq_todo_reg == u_mut.mreq_todo_reg);
      assume (u_gold.mreq_op_reg == u_mut.mreq_op_reg);
      assume (u_gold.mreq_acc_reg == u_mut.mreq_acc_reg);
      assume (u_gold.mreq_wait_reg == u_mut.mreq_wait_reg);
      assume (u_gold.mem_data_wait_reg == u_mut.mem_data_wait_reg);
      assume (u_gold.spdat_todo_reg == u_mut.spdat_todo_reg);
      assume (u_gold.spdat_consult_reg == u_mut.spdat_consult_reg);
      assume (u_gold.spdat_wait_reg == u_mut.spdat_wait_reg);
      assume (u_gold.dat_todo_reg == u_mut.dat_todo_reg);
      assume (u_gold.dat_exclusive_reg == u_mut.dat_exclusive_reg);
      assume (u_gold.rsp_todo_reg == u_mut.rsp_todo_reg);
      assume (u_gold.rsp_upgrade_reg == u_mut.rsp_upgrade_reg);
      assume (u_gold.con_todo_reg == u_mut.con_todo_reg);
      assume (u_gold.con_data_reg == u_mut.con_data_reg);
      assume (u_gold.con_wait_reg == u_mut.con_wait_reg);
      assume (u_gold.ack_wait_reg == u_mut.ack_wait_reg);
      assume (u_gold.push_late_reg == u_mut.push_late_reg);
      assume (u_gold.upd_clear_reg == u_mut.upd_clear_reg);
      assume (u_gold.upd_up_reg == u_mut.upd_up_reg);
      assume (u_gold.upd_down_reg == u_mut.upd_down_reg);
      assume (u_gold.age_reg == u_mut.age_reg);
      assume (u_gold.err_done_reg == u_mut.err_done_reg);
    end
    assert (valid_gold == valid_mut);
    assert (head_gold == head_mut);
    assert (has_next_gold == has_next_mut);
    assert (next_gold == next_mut);
    assert (kind_gold == kind_mut);
    assert (sock_gold == sock_mut);
    assert (tag_gold == tag_mut);
    assert (addr_gold == addr_mut);
    assert (way_valid_gold == way_valid_mut);
    assert (way_gold == way_mut);
    assert (want_look_gold == want_look_mut);
    assert (push_late_gold == push_late_mut);
    assert (want_upd_gold == want_upd_mut);
    assert (upd_kind_gold == upd_kind_mut);
    assert (want_snp_gold == want_snp_mut);
    assert (snp_todo_gold == snp_todo_mut);
    assert (snp_inv_gold == snp_inv_mut);
    assert (want_mreq_gold == want_mreq_mut);
    assert (mreq_op_gold == mreq_op_mut);
    assert (want_dat_gold == want_dat_mut);
    assert (dat_exclusive_gold == dat_exclusive_mut);
    assert (dat_push_gold == dat_push_mut);
    assert (want_rsp_gold == want_rsp_mut);
    assert (rsp_upgrade_gold == rsp_upgrade_mut);
    assert (want_con_gold == want_con_mut);
    assert (con_data_gold == con_data_mut);
    assert (want_spdat_gold == want_spdat_mut);
    assert (spdat_consult_gold == spdat_consult_mut);
    assert (snp_wait_gold == snp_wait_mut);
    assert (owner_snoop_gold == owner_snoop_mut);
    assert (ack_wait_gold == ack_wait_mut);
    assert (mreq_wait_gold == mreq_wait_mut);
    assert (mem_data_wait_gold == mem_data_wait_mut);
    assert (done_gold == done_mut);
    assert (err_todo_gold == err_todo_mut);
  end

endmodule
