// Behavioral model of a single-port macro: one read or one write a cycle,
// read data the next cycle, held until the next read
module glc_macro_sp_model #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output wire [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_reg;

  always @(posedge clk) begin
    if (ce_in && we_in) mem_reg[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_reg <= mem_reg[addr_in];
  end

  assign rd_out = rd_reg;

endmodule
