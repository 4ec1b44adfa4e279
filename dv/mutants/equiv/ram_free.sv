// Bank stand-in for the directory proof. The read data is left undriven and
// the proof script makes it a free value every cycle.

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

endmodule
