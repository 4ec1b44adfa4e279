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

  // Round-robin order among equals, from the mask of requesters past the last winner
  wire [N*N-1:0] first;

  generate
    if (ROUND_ROBIN != 0) begin : g_rr
      reg [  N-1:0] mask_reg;
      reg [  N-1:0] mask;
      reg           advance_reg;
      reg [  N-1:0] winner_reg;
      reg [N*N-1:0] ahead;

      always @(*) begin
        if (advance_reg) mask = ~((winner_reg << 1) - 1'b1);
        else mask = mask_reg;

        for (i = 0; i < N; i = i + 1) begin
          for (j = 0; j < N; j = j + 1) begin
            if (i < j) ahead[i*N+j] = mask[i] | ~mask[j];
            else ahead[i*N+j] = mask[i] & ~mask[j];
          end
        end
      end

      assign first = ahead;

      always @(posedge clk) begin
        if (!rst_n) begin
          mask_reg    <= {N{1'b1}};
          advance_reg <= 1'b0;
          winner_reg  <= {N{1'b0}};
        end else begin
          mask_reg    <= mask;
          advance_reg <= advance & (|grant);
          winner_reg  <= grant;
        end
      end
    end else begin : g_oldest
      assign first = {N * N{1'b0}};
    end
  endgenerate

  // Precedence
  // The order is a ranking with ties, so the oldest requester that comes
  // first in the round-robin is also the one that no other requester beats
  // pairwise. The pairs are formed from registers and the requests only
  // meet them in the last two gates, which keeps the late requests short.
  reg [N*N-1:0] beats;
  reg [  N-1:0] granted;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        beats[i*N+j] = older[i*N+j] | (~older[j*N+i] & first[i*N+j]);
      end
    end

    for (i = 0; i < N; i = i + 1) begin
      granted[i] = req[i];
      for (j = 0; j < N; j = j + 1) begin
        if (j != i && req[j] && beats[j*N+i]) granted[i] = 1'b0;
      end
    end
  end

  assign grant = granted;

endmodule
