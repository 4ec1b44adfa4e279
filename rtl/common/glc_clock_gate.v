// Clock gate: the library's integrated gate for synthesis, a latch model
// for simulation
module glc_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef GLC_USE_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg en_latch;

  // Transparent while the clock is low, so the enable cannot glitch gclk
  always @(clk or en or test_en) begin
    if (!clk) en_latch = en | test_en;
  end

  assign gclk = clk & en_latch;
`endif

endmodule
