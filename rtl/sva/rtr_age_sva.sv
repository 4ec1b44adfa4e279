// Oldest-first arbiter checks

module glc_rtr_age_sva #(
    parameter N = 4
) (
    input clk,
    input rst_n,
    input [N-1:0] req,
    input [N-1:0] grant
);

  // One grant, only to a requester, and never none while someone requests
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0);

endmodule

bind glc_rtr_age glc_rtr_age_sva #(
    .N(N)
) u_rtr_age_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .grant(grant)
);
