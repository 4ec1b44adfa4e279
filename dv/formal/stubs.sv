// Stand-ins for the proofs. Read data and CRC outputs are left undriven and
// each proof script makes them free values every cycle, so a proof holds for
// any contents. The clock gate passes the clock, because in the proved units
// it only clocks a RAM.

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
endmodule

module glc_crc32 (
    input  wire [351:0] data,
    output wire [ 31:0] crc
);
endmodule

module glc_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);
  assign gclk = clk;
endmodule
