// Round-robin arbiter; the pointer moves past the winner on advance
module glc_arb_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // Mask of requesters at or above the pointer
  reg  [N-1:0] mask_reg;

  wire [N-1:0] req_masked = req & mask_reg;
  wire [N-1:0] grant_masked = req_masked & ~(req_masked - 1'b1);
  wire [N-1:0] grant_plain = req & ~(req - 1'b1);

  assign grant = (|req_masked) ? grant_masked : grant_plain;

  // Next mask: every position above the winner
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && |req) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
