// Round-robin pick among N requesters, N a power of two, with the winner and
// its P bits of data held in registers. A requester must keep requesting, and
// keep its data, until it is taken. The winner taken or skipped in a cycle
// (advance) drops out of the pick made in that cycle, and the pick starts
// after it.
module glc_rt_pick #(
    parameter N = 256,
    parameter W = 8,
    parameter P = 1
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire [  N-1:0] req,
    input  wire [N*P-1:0] data,
    input  wire           advance,
    output wire           valid,
    output wire [  W-1:0] index,
    output wire [  P-1:0] picked,
    output wire [  N-1:0] held
);

  reg valid_reg;
  reg [W-1:0] index_reg;
  reg [P-1:0] picked_reg;
  // The winner one-hot and the positions above it, kept to spare a decode.
  // They are decoded from the next index, so the advance only picks that
  // index and does not fan out to every position.
  reg [N-1:0] here_reg;
  reg [N-1:0] above_reg;

  // Requesters above the held winner rank ahead of those below it
  wire [N-1:0] later = req & above_reg;
  wire [N-1:0] earlier = req & ~above_reg & ~here_reg;
  wire [2*N-1:0] order = {earlier, later};

  // First candidate, by a binary tree of depth W + 1. Each pass folds node
  // pairs into the lower half of the vectors in place.
  localparam L = W + 1;
  reg [2*N-1:0] node_any;
  reg [2*N*L-1:0] node_index;
  integer level;
  integer node;
  always @(*) begin
    node_any   = order;
    node_index = {2 * N * L{1'b0}};
    for (level = 0; level < L; level = level + 1) begin
      for (node = 0; node < (N >> level); node = node + 1) begin
        node_index[node*L+:L] = node_any[2*node] ? node_index[2*node*L+:L] :
            node_index[(2*node+1)*L+:L];
        node_index[node*L+level] = !node_any[2*node];
        node_any[node] = node_any[2*node] | node_any[2*node+1];
      end
    end
  end

  wire others = node_any[0];
  wire self = |(req & here_reg);
  wire [W-1:0] winner_index = node_index[W-1:0];

  wire load = advance || !valid_reg;
  wire [W-1:0] index_next = (load && others) ? winner_index : index_reg;

  // The data follows the index, so it is loaded whenever the index may change
  wire [W-1:0] load_index = others ? winner_index : index_reg;

  always @(posedge clk) begin
    if (load) begin
      picked_reg <= data[P*load_index+:P];
    end
  end

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      index_reg <= {W{1'b0}};
      here_reg  <= {{(N - 1) {1'b0}}, 1'b1};
      above_reg <= {{(N - 1) {1'b1}}, 1'b0};
    end else begin
      if (load) begin
        valid_reg <= others || (!advance && self);
      end
      index_reg <= index_next;
      for (i = 0; i < N; i = i + 1) begin
        here_reg[i]  <= index_next == i[W-1:0];
        above_reg[i] <= i[W-1:0] > index_next;
      end
    end
  end

  assign valid  = valid_reg;
  assign index  = index_reg;
  assign picked = picked_reg;
  assign held   = here_reg;

endmodule
