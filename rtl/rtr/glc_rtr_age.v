// Oldest-first arbiter for the router, ties broken round-robin
// older_reg[i*N+j] is set when requester i arrived before requester j, and
// ties among the oldest go round-robin from the requester after the last
// winner. The arrivals and the winner of a cycle are registered and folded
// into the order and the pointer at the start of the next one, because they
// follow the output grants, which settle at the end of the cycle. The grants
// are the same as with both updated at the edge. The arrivals of a cycle
// with a winner come in apart from the others, so the winner only selects
// among registers. A user whose requesters are all ordered, with no ties,
// sets ROUND_ROBIN to 0 and the oldest requester is the grant.
module glc_rtr_age #(
    parameter N = 4,
    parameter ROUND_ROBIN = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] arrive,
    input  wire [N-1:0] arrive_advance,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg     [N*N-1:0] older_reg;
  reg     [  N-1:0] arrive_reg;
  reg     [  N-1:0] arrive_advance_reg;
  reg               took_reg;
  reg     [  N-1:0] arrived;
  reg     [N*N-1:0] older;
  reg     [  N-1:0] oldest;
  integer           i;
  integer           j;

  // A new arrival becomes younger than every requester already present
  always @(*) begin
    arrived = took_reg ? arrive_advance_reg : arrive_reg;
    older   = older_reg;
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (i != j && arrived[i]) begin
          older[i*N+j] = 1'b0;
          if (!arrived[j]) older[j*N+i] = 1'b1;
        end
      end
    end
  end

  // Requesters with no older competitor
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      oldest[i] = req[i];
      for (j = 0; j < N; j = j + 1) begin
        if (j != i && req[j] && older[j*N+i]) oldest[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {N * N{1'b0}};
      arrive_reg <= {N{1'b0}};
      arrive_advance_reg <= {N{1'b0}};
      took_reg <= 1'b0;
    end else begin
      older_reg <= older;
      arrive_reg <= arrive;
      arrive_advance_reg <= arrive_advance;
      took_reg <= advance;
    end
  end

  // Round-robin among the oldest, from the mask of requesters past the last winner
  generate
    if (ROUND_ROBIN != 0) begin : g_rr
      reg  [N-1:0] mask_reg;
      reg  [N-1:0] mask;
      reg          advance_reg;
      reg  [N-1:0] winner_reg;
      wire [N-1:0] masked = oldest & mask;
      wire [N-1:0] first_masked = masked & ~(masked - 1'b1);
      wire [N-1:0] first_plain = oldest & ~(oldest - 1'b1);

      always @(*) begin
        if (advance_reg) mask = ~((winner_reg << 1) - 1'b1);
        else mask = mask_reg;
      end

      assign grant = (|masked) ? first_masked : first_plain;

      always @(posedge clk) begin
        if (!rst_n) begin
          mask_reg    <= {N{1'b1}};
          advance_reg <= 1'b0;
          winner_reg  <= {N{1'b0}};
        end else begin
          mask_reg    <= mask;
          advance_reg <= advance & (|oldest);
          winner_reg  <= grant;
        end
      end
    end else begin : g_oldest
      assign grant = oldest;
    end
  endgenerate

endmodule
