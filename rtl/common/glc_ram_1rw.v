// Single-port RAM, one read or one write a cycle, read data the next cycle
module glc_ram_1rw #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (ce && we) mem_reg[addr] <= wdata;
    if (ce && !we) rdata_reg <= mem_reg[addr];
  end

  assign rdata = rdata_reg;

endmodule
