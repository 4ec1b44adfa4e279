// Grant data lanes: the lines in flight per injection lane stay within its
// staging queue

`include "glc_defines.vh"

module glc_ht_data_sva (
    input clk,
    input rst_n,
    input [`GLC_NLINK*2-1:0] lane_count_reg,
    input [`GLC_NLINK-1:0] msg_ht_dat_sent
);

  genvar lane;
  generate
    for (lane = 0; lane < `GLC_NLINK; lane = lane + 1) begin : g_lane
      a_lane_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_count_reg[lane*2+:2] <= `GLC_MSG_STAGE_DEPTH);

      a_sent_owed :
      assert property (@(posedge clk) disable iff (!rst_n)
          msg_ht_dat_sent[lane] |-> lane_count_reg[lane*2+:2] != 2'd0);
    end
  endgenerate

endmodule

bind glc_ht_data glc_ht_data_sva u_ht_data_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lane_count_reg(lane_count_reg),
    .msg_ht_dat_sent(msg_ht_dat_sent)
);
