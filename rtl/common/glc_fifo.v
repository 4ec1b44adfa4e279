// Synchronous FIFO with flop storage
module glc_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [CNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count_reg != DEPTH[CNT_W-1:0]);
  assign out_valid = (count_reg != {CNT_W{1'b0}});
  assign out_data  = mem_reg[rd_ptr_reg];
  assign count     = count_reg;

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_W-1:0] - 1'b1 || DEPTH == 1) ptr_inc = {PTR_W{1'b0}};
      else ptr_inc = ptr + 1'b1;
    end
  endfunction

  // Storage, not reset
  always @(posedge clk) begin
    if (push) mem_reg[wr_ptr_reg] <= in_data;
  end

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= ptr_inc(wr_ptr_reg);
      if (pop) rd_ptr_reg <= ptr_inc(rd_ptr_reg);
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

endmodule
