// Tracker entry bank gates: nothing writes an entry whose bank clock is off

`include "glc_defines.vh"

module glc_ht_bank_sva (
    input                       clk,
    input                       rst_n,
    input [ `GLC_TRK_BANKS-1:0] ht_bank_en,
    input [`GLC_HT_ENTRIES-1:0] e_valid,
    // Allocation and the line queue
    input                       apply_valid,
    input [  `GLC_HT_IDX_W-1:0] apply_entry,
    input                       apply_tail_link,
    input [  `GLC_HT_IDX_W-1:0] apply_tail,
    input                       apply_victim_first,
    input [  `GLC_HT_IDX_W-1:0] apply_front,
    input                       apply_remote,
    input [`GLC_HT_ENTRIES-1:0] apply_match,
    input                       promote_valid,
    input [  `GLC_HT_IDX_W-1:0] promote_entry,
    input                       free_valid,
    input [  `GLC_HT_IDX_W-1:0] free_apply_entry,
    // Directory
    input                       dir_fire,
    input [  `GLC_HT_IDX_W-1:0] dir_entry,
    input                       dir_ht_rsp_valid,
    input [  `GLC_HT_IDX_W-1:0] dir_ht_rsp_entry,
    // Messages, data and socket strobes
    input                       snp_rsp_take,
    input                       ack_take,
    input [  `GLC_HT_IDX_W-1:0] rsp_in_entry,
    input                       snp_data_take,
    input [  `GLC_HT_IDX_W-1:0] dat_in_entry,
    input                       msg_wr_done,
    input [  `GLC_HT_IDX_W-1:0] msg_wr_done_entry,
    input [                1:0] lane_wr_done,
    input [2*`GLC_HT_IDX_W-1:0] lane_wr_done_entry,
    input                       sp_ht_req_done,
    input [     `GLC_TAG_W-1:0] sp_ht_req_done_tag,
    input                       mem_done_take,
    input [  `GLC_HT_IDX_W-1:0] mem_in_entry,
    input                       spdat_done_take,
    input [  `GLC_HT_IDX_W-1:0] order_entry,
    input                       con_done_take,
    input [  `GLC_HT_IDX_W-1:0] con_order_entry,
    input                       err_sent_valid,
    input [  `GLC_HT_IDX_W-1:0] err_sent_entry,
    // Scheduler grants
    input [`GLC_HT_ENTRIES-1:0] snp_sent,
    input [`GLC_HT_ENTRIES-1:0] mreq_sent,
    input [`GLC_HT_ENTRIES-1:0] dat_sent,
    input [`GLC_HT_ENTRIES-1:0] rsp_sent,
    input [`GLC_HT_ENTRIES-1:0] con_sent,
    input [`GLC_HT_ENTRIES-1:0] spdat_sent
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BANK_N = N / BANKS;

  `include "sva/trk_bank_functions.svh"

  wire [BANKS-1:0] queue_touch = bank_of(
      apply_valid, apply_entry
  ) | bank_of(
      apply_valid && apply_tail_link, apply_tail
  ) | bank_of(
      apply_valid && apply_victim_first, apply_front
  ) | banks_in(
      apply_match & {N{apply_valid && apply_remote}}
  ) | bank_of(
      promote_valid, promote_entry
  ) | bank_of(
      free_valid, free_apply_entry
  );

  wire [BANKS-1:0] event_touch = bank_of(
      dir_fire, dir_entry
  ) | bank_of(
      dir_ht_rsp_valid, dir_ht_rsp_entry
  ) | bank_of(
      snp_rsp_take || ack_take, rsp_in_entry
  ) | bank_of(
      snp_data_take, dat_in_entry
  ) | bank_of(
      msg_wr_done, msg_wr_done_entry
  ) | bank_of(
      lane_wr_done[0], lane_wr_done_entry[0+:IDX_W]
  ) | bank_of(
      lane_wr_done[1], lane_wr_done_entry[IDX_W+:IDX_W]
  ) | bank_of(
      sp_ht_req_done, sp_ht_req_done_tag[IDX_W-1:0]
  ) | bank_of(
      mem_done_take, mem_in_entry
  ) | bank_of(
      spdat_done_take, order_entry
  ) | bank_of(
      con_done_take, con_order_entry
  ) | bank_of(
      err_sent_valid, err_sent_entry
  );

  wire [BANKS-1:0] grant_touch = banks_in(
      snp_sent | mreq_sent | dat_sent | rsp_sent | con_sent | spdat_sent
  );

  // Every gate is open during reset
  a_open_in_reset :
  assert property (@(posedge clk) !rst_n |-> &ht_bank_en);

  // A bank with a valid entry is clocked
  a_busy_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (banks_in(e_valid) & ~ht_bank_en) == '0);

  // No write reaches a gated bank
  a_queue_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_touch & ~ht_bank_en) == '0);
  a_event_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (event_touch & ~ht_bank_en) == '0);
  a_grant_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_touch & ~ht_bank_en) == '0);

endmodule

bind glc_ht glc_ht_bank_sva u_ht_bank_sva (.*);
