// Requester tracker snoop slot checks

`include "glc_defines.vh"

module glc_rt_snoop_sva (
    input clk,
    input rst_n,
    input snp_take,
    input [`GLC_SNP_SLOTS-1:0] is_free,
    input [1:0] line_done,
    input read_grant,
    input reply_fire,
    input msg_rt_snp_ready
);

  // Slots in use, counted from the snoops taken and the answers sent
  reg [`GLC_SNP_IDX_W:0] in_use;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      in_use <= in_use + snp_take - line_done[0] - line_done[1] - read_grant - reply_fire;
    end
  end

  a_slot_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) in_use == `GLC_SNP_SLOTS - $countones(
      is_free
  ));

  // The snoop channel is held back exactly while every slot is busy
  a_full_backpressure :
  assert property (@(posedge clk) disable iff (!rst_n) msg_rt_snp_ready == (is_free != '0));

endmodule

bind glc_rt_snoop glc_rt_snoop_sva u_rt_snoop_sva (
    .clk(clk),
    .rst_n(rst_n),
    .snp_take(snp_take),
    .is_free(is_free),
    .line_done(line_done),
    .read_grant(read_grant),
    .reply_fire(reply_fire),
    .msg_rt_snp_ready(msg_rt_snp_ready)
);
