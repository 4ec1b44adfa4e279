// Original and mutated age arbiter side by side on the same inputs

module age_miter #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] arrive,
    input wire [N-1:0] arrive_advance,
    input wire [N-1:0] req,
    input wire         advance
);

  wire [N-1:0] grant_gold;
  wire [N-1:0] grant_mut;

  glc_rtr_age #(
      .N(N)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .arrive        (arrive),
      .arrive_advance(arrive_advance),
      .req           (req),
      .advance       (advance),
      .grant         (grant_gold)
  );

  glc_rtr_age_mut #(
      .N(N)
  ) u_mut (
      .clk           (clk),
      .rst_n         (rst_n),
      .arrive        (arrive),
      .arrive_advance(arrive_advance),
      .req           (req),
      .advance       (advance),
      .grant         (grant_mut)
  );

  // Both copies start from any state and see one reset edge first
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
    if (!first) assert (grant_gold == grant_mut);
  end

endmodule
