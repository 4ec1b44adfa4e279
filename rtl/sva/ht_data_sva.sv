// Grant data lanes: the lines in flight per injection lane stay within its
// staging queue, and a line is read only from a bank that no write holds

`include "glc_defines.vh"

module glc_ht_data_sva (
    input clk,
    input rst_n,
    input [`GLC_NLINK*2-1:0] lane_count_reg,
    input [`GLC_NLINK-1:0] msg_ht_dat_sent,
    input line_rd_grant,
    input [`GLC_HT_IDX_W-1:0] dat_pick,
    input [3:0] line_busy
);

  a_line_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) line_rd_grant |-> !line_busy[dat_pick[1:0]]);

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
    .msg_ht_dat_sent(msg_ht_dat_sent),
    .line_rd_grant(line_rd_grant),
    .dat_pick(dat_pick),
    .line_busy(line_busy)
);
