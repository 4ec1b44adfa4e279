// Output arbiter proof: one grant, only to a requester, and never none
// while someone requests

module glc_rtr_age_fv #(
    parameter N = 4,
    parameter ROUND_ROBIN = 1
) (
    input clk,
    input rst_n,
    input [N-1:0] req,
    input [N-1:0] grant
);

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0);
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) req == '0 || grant != '0);

  always @(posedge clk) if (rst_n) c_contended : cover ((req & (req - 1'b1)) != '0);

endmodule

bind glc_rtr_age glc_rtr_age_fv #(
    .N          (N),
    .ROUND_ROBIN(ROUND_ROBIN)
) u_rtr_age_fv (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .grant(grant)
);
