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
    output wire [  P-1:0] picked
);

  reg valid_reg;
  reg [W-1:0] index_reg;
  reg [P-1:0] picked_reg;
  // The winner one-hot and the positions above it, kept to spare a decode
  reg [N-1:0] here_reg;
  reg [N-1:0] above_reg;

  // Every bit at or above the lowest set bit
  function [N-1:0] prefix_or;
    input [N-1:0] vector;
    integer step;
    begin
      prefix_or = vector;
      for (step = 1; step < N; step = step * 2) begin
        prefix_or = prefix_or | (prefix_or << step);
      end
    end
  endfunction

  // Requesters above the held winner rank ahead of those below it, and the
  // held position itself comes last. It is always a candidate, so that with
  // no other requester the pick falls back on the held index.
  wire [N-1:0] later = req & above_reg;
  wire [N-1:0] low = (req & ~above_reg) | here_reg;
  wire [N-1:0] later_above = prefix_or(later) << 1;
  wire [N-1:0] low_above = prefix_or(low) << 1;
  wire use_later = |later;

  // The pick stays one-hot up to the data select, so the priority and the
  // select of the P data bits do not wait on an encoded index. The positions
  // above it come from the same prefix ORs.
  wire [N-1:0] pick = use_later ? later & ~later_above : low & ~low_above;
  wire [N-1:0] pick_above = use_later ? later_above : low_above;

  wire others = |(req & ~here_reg);
  wire self = |(req & here_reg);

  reg [W-1:0] pick_index;
  reg [P-1:0] pick_data;
  integer i;
  always @(*) begin
    pick_index = {W{1'b0}};
    pick_data  = {P{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      pick_index = pick_index | ({W{pick[i]}} & i[W-1:0]);
      pick_data  = pick_data | ({P{pick[i]}} & data[P*i+:P]);
    end
  end

  always @(posedge clk) begin
    if (advance || !valid_reg) begin
      picked_reg <= pick_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      index_reg <= {W{1'b0}};
      here_reg  <= {{(N - 1) {1'b0}}, 1'b1};
      above_reg <= {{(N - 1) {1'b1}}, 1'b0};
    end else if (advance || !valid_reg) begin
      valid_reg <= others || (!advance && self);
      if (others) begin
        index_reg <= pick_index;
        here_reg  <= pick;
        above_reg <= pick_above;
      end
    end
  end

  assign valid  = valid_reg;
  assign index  = index_reg;
  assign picked = picked_reg;

endmodule
