// Matrix arbiter: the oldest requester wins, ties are broken round-robin.
// older_reg[i*N+j] is set when requester i arrived before requester j.
// Requesters that arrive in one cycle are tied with each other, and a
// requester with no older competitor goes to the round-robin stage.
module glc_arb_age #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] arrive,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg [N*N-1:0] older_reg;
  reg [N*N-1:0] older_next;
  reg [N-1:0] oldest;
  integer i;
  integer j;

  // Requesters with no older competitor
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      oldest[i] = req[i];
      for (j = 0; j < N; j = j + 1) begin
        if (j != i && req[j] && older_reg[j*N+i]) oldest[i] = 1'b0;
      end
    end
  end

  glc_arb_rr #(
      .N(N)
  ) u_tie (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (oldest),
      .advance(advance),
      .grant  (grant)
  );

  // A new arrival becomes younger than every requester already present
  always @(*) begin
    older_next = older_reg;
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (i != j && arrive[i]) begin
          older_next[i*N+j] = 1'b0;
          if (!arrive[j]) older_next[j*N+i] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) older_reg <= {N * N{1'b0}};
    else older_reg <= older_next;
  end

endmodule
