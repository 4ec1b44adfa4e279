// Home tracker push report and disarm queues

`include "glc_defines.vh"

module glc_ht_push_sva (
    input clk,
    input rst_n,
    input [3:0] event_valid_reg,
    input [3:0] queue_in_ready,
    input [1:0] kill_valid_in_reg,
    input [1:0] kill_in_ready,
    input rsp_valid,
    input [`GLC_PUSH_RPT_W-1:0] rsp_kind,
    input dat_valid,
    input [`GLC_PUSH_RPT_W-1:0] dat_kind,
    input ht_push_rpt_valid,
    input [`GLC_PUSH_RPT_W-1:0] ht_push_rpt_kind
);

  // Queues never overflow: an event is never dropped
  a_report_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (event_valid_reg & ~queue_in_ready) == '0);
  a_kill_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (kill_valid_in_reg & ~kill_in_ready) == '0);

  // Only defined report kinds
  a_report_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ht_push_rpt_valid |-> ht_push_rpt_kind <= `GLC_PUSH_RPT_SERVED_LATE);

  // Each channel brings only the kinds its messages can carry
  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_kind == `GLC_PUSH_RPT_USED || rsp_kind == `GLC_PUSH_RPT_UNUSED ||
      rsp_kind == `GLC_PUSH_RPT_DROPPED || rsp_kind == `GLC_PUSH_RPT_SERVED_LATE);
  a_dat_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid |-> dat_kind == `GLC_PUSH_RPT_USED || dat_kind == `GLC_PUSH_RPT_UNUSED);

endmodule

bind glc_ht_push glc_ht_push_sva u_ht_push_sva (
    .clk(clk),
    .rst_n(rst_n),
    .event_valid_reg(event_valid_reg),
    .queue_in_ready(queue_in_ready),
    .kill_valid_in_reg(kill_valid_in_reg),
    .kill_in_ready(kill_in_ready),
    .rsp_valid(rsp_valid),
    .rsp_kind(rsp_kind),
    .dat_valid(dat_valid),
    .dat_kind(dat_kind),
    .ht_push_rpt_valid(ht_push_rpt_valid),
    .ht_push_rpt_kind(ht_push_rpt_kind)
);
