// Behavioral model of a 1R1W register-file macro with a bit write mask. A
// read of the address written at the same edge returns the old data.
module glc_macro_rf_model #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output wire [ WIDTH-1:0] rdata_out,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge wclk) begin
    if (wen_in) mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_reg <= mem_reg[raddr_in];
  end

  assign rdata_out = rdata_reg;

endmodule
