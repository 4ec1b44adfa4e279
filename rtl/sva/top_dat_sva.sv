// Home tracker grant data: the message layer takes every offered line at once

`include "glc_defines.vh"

module glc_top_dat_sva (
    input clk,
    input rst_n,
    input ht_msg_dat_valid,
    input ht_msg_dat_ready
);

  a_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) ht_msg_dat_valid |-> ht_msg_dat_ready);

endmodule

bind glc_top glc_top_dat_sva u_top_dat_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ht_msg_dat_valid(ht_msg_dat_valid),
    .ht_msg_dat_ready(ht_msg_dat_ready)
);
