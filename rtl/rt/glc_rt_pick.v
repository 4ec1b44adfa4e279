// Round-robin pick among N requesters, with the winner as an index
module glc_rt_pick #(
    parameter N = 256,
    parameter W = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire         valid,
    output reg  [W-1:0] index
);

  wire [N-1:0] grant;

  glc_arb_rr #(
      .N(N)
  ) arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant)
  );

  assign valid = |req;

  // One-hot to index
  integer i;
  always @(*) begin
    index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        index = index | i[W-1:0];
      end
    end
  end

endmodule
