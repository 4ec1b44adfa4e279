// Home tracker entry checks

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht_entry_sva (
    input clk,
    input rst_n,
    input valid_reg,
    input head_reg,
    input con_sent,
    input dat_sent,
    input rsp_sent,
    input alloc,
    input free,
    input snoops_done,
    input is_push,
    input ack,
    input ack_kept,
    input upd_issue,
    input [`GLC_DIR_KIND_W-1:0] upd_issue_kind,
    input dir_rsp,
    input dir_rsp_cancel,
    input done,
    input [2:0] age_reg,
    input err_sent,
    input err_done_reg
);

  localparam [2:0] AGE_OLD = 3'd5;

  // No consult result before the last snoop response
  a_consult_after_snoops :
  assert property (@(posedge clk) disable iff (!rst_n) con_sent |-> snoops_done);

  // Only an active line head replies
  a_reply_from_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      con_sent || dat_sent || rsp_sent |-> valid_reg && head_reg);

  // Allocation finds the entry free, and only an active entry is freed
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !valid_reg);
  a_free_active :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> valid_reg && head_reg);

  // A finished entry stays finished until it is freed, which lets the free
  // picker keep its registered pick without checking it again
  a_done_kept :
  assert property (@(posedge clk) disable iff (!rst_n) done && !free |=> done);

  // The age stops at the report value, and an entry is reported once
  a_age_bound :
  assert property (@(posedge clk) disable iff (!rst_n) age_reg <= AGE_OLD);
  a_timeout_once :
  assert property (@(posedge clk) disable iff (!rst_n) err_sent && valid_reg |-> !err_done_reg);

  // Push lifecycle
  logic push_sent;
  logic push_acked;
  logic push_dropped;
  logic push_cleared;
  logic push_cancelled;
  always_ff @(posedge clk) begin
    if (!rst_n || alloc) begin
      push_sent <= 1'b0;
      push_acked <= 1'b0;
      push_dropped <= 1'b0;
      push_cleared <= 1'b0;
      push_cancelled <= 1'b0;
    end else begin
      if (dat_sent && is_push) push_sent <= 1'b1;
      if (ack && is_push) push_acked <= 1'b1;
      if (ack && is_push && !ack_kept) push_dropped <= 1'b1;
      if (upd_issue && upd_issue_kind == `GLC_DIR_UPD_CLEAR) push_cleared <= 1'b1;
      if (dir_rsp && is_push && dir_rsp_cancel) push_cancelled <= 1'b1;
    end
  end

  // At most one PushData per push entry, and none after a cancel
  a_push_data_once :
  assert property (@(posedge clk) disable iff (!rst_n) dat_sent && is_push |-> !push_sent);
  a_push_cancel_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) dat_sent && is_push |-> !push_cancelled);

  // The line stays held until PushAck, and a drop clears the consumer's bit first
  a_push_held_to_ack :
  assert property (@(posedge clk) disable iff (!rst_n) free && push_sent |-> push_acked);
  a_push_clear_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) free && push_dropped |-> push_cleared);
  a_push_ack_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) ack && is_push |-> push_sent);

endmodule

bind glc_ht_entry glc_ht_entry_sva u_ht_entry_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .head_reg(head_reg),
    .con_sent(con_sent),
    .dat_sent(dat_sent),
    .rsp_sent(rsp_sent),
    .alloc(alloc),
    .free(free),
    .snoops_done(snoops_done),
    .is_push(is_push),
    .ack(ack),
    .ack_kept(ack_kept),
    .upd_issue(upd_issue),
    .upd_issue_kind(upd_issue_kind),
    .dir_rsp(dir_rsp),
    .dir_rsp_cancel(dir_rsp_cancel),
    .done(done),
    .age_reg(age_reg),
    .err_sent(err_sent),
    .err_done_reg(err_done_reg)
);
