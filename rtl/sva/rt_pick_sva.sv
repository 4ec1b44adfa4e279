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

  // The held winner still requests, because only taking it ends its request
  a_winner_requests :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> req[index]);

  // The held data is the winner's own
  a_picked_data :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> picked == data[P*index+:P]);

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
