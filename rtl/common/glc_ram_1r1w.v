// Two-port RAM, one read and one write a cycle, read data the next cycle.
// A read of the address written in the same cycle returns the old data.
module glc_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 320,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (we) mem_reg[waddr] <= wdata;
    if (re) rdata_reg <= mem_reg[raddr];
  end

  assign rdata = rdata_reg;

endmodule
