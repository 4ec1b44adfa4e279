// Tracker entry bank gates: nothing writes an entry whose bank clock is off

`include "glc_defines.vh"

module glc_rt_bank_sva (
    input                       clk,
    input                       rst_n,
    input [ `GLC_TRK_BANKS-1:0] rt_bank_en,
    input [`GLC_RT_ENTRIES-1:0] active,
    input [`GLC_RT_ENTRIES-1:0] freeing,
    input                       alloc_valid,
    input [  `GLC_RT_IDX_W-1:0] alloc_index,
    input                       link_valid,
    input [`GLC_RT_ENTRIES-1:0] tail_hit,
    input                       send_load,
    input [  `GLC_RT_IDX_W-1:0] send_index,
    input                       wb_issue,
    input [  `GLC_RT_IDX_W-1:0] wb_index,
    input                       rsp_final,
    input                       rsp_retry,
    input [  `GLC_RT_IDX_W-1:0] rsp_index,
    input                       credit_take,
    input [  `GLC_RT_IDX_W-1:0] credit_index,
    input                       grant_in,
    input [  `GLC_RT_IDX_W-1:0] dat_index,
    input                       push_serve,
    input [  `GLC_RT_IDX_W-1:0] push_serve_index,
    input                       pack_send,
    input                       ack_send,
    input [  `GLC_RT_IDX_W-1:0] ack_index,
    input                       rsp_out_load,
    input [  `GLC_RT_IDX_W-1:0] rsp_out_index,
    input                       dlv_issue,
    input [  `GLC_RT_IDX_W-1:0] dlv_index,
    // Acceptance strobes as the table registers them
    input                       rsp_done,
    input [  `GLC_RT_IDX_W-1:0] rsp_done_index,
    input [                1:0] dat_done,
    input [  `GLC_RT_IDX_W-1:0] dat_done_index0,
    input [  `GLC_RT_IDX_W-1:0] dat_done_index1,
    // Allocation fields taken from the pending registers, and the table's
    // own choice of the entry written
    input [`GLC_RT_ENTRIES-1:0] pend_onehot,
    input [`GLC_RT_ENTRIES-1:0] alloc_here,
    // Completion fields written a cycle after their response
    input                       late_valid,
    input [  `GLC_RT_IDX_W-1:0] late_index
);

  localparam N = `GLC_RT_ENTRIES;
  localparam IDX_W = `GLC_RT_IDX_W;
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BANK_N = N / BANKS;

  `include "sva/trk_bank_functions.svh"

  wire [BANKS-1:0] entry_touch = bank_of(
      alloc_valid, alloc_index
  ) | banks_in(
      tail_hit & {N{link_valid}}
  ) | banks_in(
      freeing
  ) | bank_of(
      send_load, send_index
  ) | bank_of(
      wb_issue, wb_index
  ) | bank_of(
      rsp_final || rsp_retry, rsp_index
  ) | bank_of(
      credit_take, credit_index
  ) | bank_of(
      grant_in, dat_index
  ) | bank_of(
      push_serve, push_serve_index
  ) | bank_of(
      pack_send || ack_send, ack_index
  ) | bank_of(
      rsp_out_load, rsp_out_index
  ) | bank_of(
      dlv_issue, dlv_index
  ) | banks_in(
      pend_onehot
  ) | bank_of(
      late_valid, late_index
  );

  wire [BANKS-1:0] done_touch = bank_of(
      rsp_done, rsp_done_index
  ) | bank_of(
      dat_done[0], dat_done_index0
  ) | bank_of(
      dat_done[1], dat_done_index1
  );

  // The table's own choice of the written entry is the port's allocation
  a_alloc_here :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_here == (alloc_valid ? {{(N - 1) {1'b0}}, 1'b1} << alloc_index : {N{1'b0}}));

  // Every gate is open during reset
  a_open_in_reset :
  assert property (@(posedge clk) !rst_n |-> &rt_bank_en);

  // A bank with an active entry is clocked
  a_busy_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (banks_in(active) & ~rt_bank_en) == '0);

  // No write reaches a gated bank
  a_entry_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_touch & ~rt_bank_en) == '0);
  a_done_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (done_touch & ~rt_bank_en) == '0);

endmodule

bind glc_rt glc_rt_bank_sva u_rt_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rt_bank_en(rt_bank_en),
    .active(active),
    .freeing(freeing),
    .alloc_valid(alloc_valid),
    .alloc_index(alloc_index),
    .link_valid(link_valid),
    .tail_hit(tail_hit),
    .send_load(send_load),
    .send_index(send_index),
    .wb_issue(wb_issue),
    .wb_index(wb_index),
    .rsp_final(rsp_final),
    .rsp_retry(rsp_retry),
    .rsp_index(rsp_index),
    .credit_take(credit_take),
    .credit_index(credit_index),
    .grant_in(grant_in),
    .dat_index(dat_index),
    .push_serve(push_serve),
    .push_serve_index(push_serve_index),
    .pack_send(pack_send),
    .ack_send(ack_send),
    .ack_index(ack_index),
    .rsp_out_load(rsp_out_load),
    .rsp_out_index(rsp_out_index),
    .dlv_issue(dlv_issue),
    .dlv_index(dlv_index),
    .rsp_done(u_table.rsp_done_reg),
    .rsp_done_index(u_table.rsp_done_index_reg),
    .dat_done(u_table.dat_done_reg),
    .dat_done_index0(u_table.dat_done_index0_reg),
    .dat_done_index1(u_table.dat_done_index1_reg),
    .pend_onehot(u_table.pend_onehot_reg),
    .alloc_here(u_table.alloc_here),
    .late_valid(u_table.late_valid_reg),
    .late_index(u_table.late_index_reg)
);
