// Home tracker entry checks

`include "glc_defines.vh"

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
    input snoops_done
);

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
    .snoops_done(snoops_done)
);
