// Requester tracker picker checks

module glc_rt_pick_sva #(
    parameter N = 256,
    parameter W = 8,
    parameter P = 1
) (
    input clk,
    input rst_n,
    input [N-1:0] req,
    input [N*P-1:0] data,
    input advance,
    input valid,
    input [W-1:0] index,
    input [P-1:0] picked
);

  // A new winner requests. A held winner can stop requesting inside a group
  // pick that takes winners late, which then drops it.
  a_winner_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && (!$past(valid) || index != $past(index)) |-> req[index]);

  // The held data is the winner's own while it requests
  a_picked_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && req[index] |-> picked == data[P*index+:P]);

  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> valid);

endmodule

bind glc_rt_pick glc_rt_pick_sva #(
    .N(N),
    .W(W),
    .P(P)
) u_rt_pick_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .data(data),
    .advance(advance),
    .valid(valid),
    .index(index),
    .picked(picked)
);

// Two-level picker checks
module glc_rt_group_pick_sva #(
    parameter N = 256,
    parameter W = 8,
    parameter P = 1
) (
    input clk,
    input rst_n,
    input [N-1:0] req,
    input [N*P-1:0] data,
    input advance,
    input valid,
    input [W-1:0] index,
    input [P-1:0] picked,
    input [3:0] group_valid,
    input [3:0] group_live
);

  // A winner is given out only while it still requests, with its own data
  a_winner_requests :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> req[index]);
  a_picked_data :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> picked == data[P*index+:P]);
  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> valid);

  // A held winner whose request has gone is replaced in the next cycle
  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (group_valid & ~group_live) != 4'd0 |=> ($past(
      group_valid & ~group_live
  ) & group_valid & ~group_live) == 4'd0 || $past(
      req
  ) != req);

endmodule

bind glc_rt_group_pick glc_rt_group_pick_sva #(
    .N(N),
    .W(W),
    .P(P)
) u_rt_group_pick_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .data(data),
    .advance(advance),
    .valid(valid),
    .index(index),
    .picked(picked),
    .group_valid(group_valid),
    .group_live(group_live)
);
