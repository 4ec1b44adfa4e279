// Entry bank clock gates of a tracker
module glc_bank_gate #(
    parameter BANKS = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             gate_en,
    input  wire             test_mode,
    input  wire [BANKS-1:0] busy_next,
    input  wire [BANKS-1:0] arrive,
    output wire [BANKS-1:0] bank_en,
    output wire [BANKS-1:0] bank_clk
);

  reg [BANKS-1:0] busy_reg;
  reg gate_en_reg;

  // The gate enable is registered to keep the register block off the bank
  // enables. It can only open banks, so a change seen a cycle late never
  // gates a busy one. It resets to the register block's reset value, so the
  // enables after reset are the same as without the register.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {BANKS{1'b0}};
      gate_en_reg <= 1'b1;
    end else begin
      busy_reg <= busy_next;
      gate_en_reg <= gate_en;
    end
  end

  // An arrival is known only in the cycle of its write, so it bypasses the
  // register. Reset and a cleared gate enable open every bank.
  assign bank_en = {BANKS{!rst_n || !gate_en_reg}} | busy_reg | arrive;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      glc_clock_gate u_gate (
          .clk    (clk),
          .en     (bank_en[bank]),
          .test_en(test_mode),
          .gclk   (bank_clk[bank])
      );
    end
  endgenerate

endmodule
