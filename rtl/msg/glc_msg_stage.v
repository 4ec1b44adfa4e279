// Staging queue of one outbound channel on one injection lane
// A small circular queue in flops. The head is read straight from its slot,
// and a push and a pop may come in the same cycle.
`include "glc_defines.vh"

module glc_msg_stage #(
    parameter WIDTH = 64,
    parameter DEPTH = 2,
    parameter PTR_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire             full
);

  localparam CNT_W = PTR_W + 1;

  reg [WIDTH-1:0] slot_reg[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;

  // Pointers and count
  always @(*) begin
    if (push && !pop) count_next = count_reg + 1'b1;
    else if (pop && !push) count_next = count_reg - 1'b1;
    else count_next = count_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      count_reg <= count_next;
    end
  end

  // Slots have no reset, the count qualifies them
  always @(posedge clk) begin
    if (push) slot_reg[wr_ptr_reg] <= push_data;
  end

  assign head_valid = count_reg != {CNT_W{1'b0}};
  assign head_data  = slot_reg[rd_ptr_reg];
  assign full       = count_reg == DEPTH[CNT_W-1:0];

endmodule
