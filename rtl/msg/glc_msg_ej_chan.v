// Merge of the lane queues onto one inbound tracker channel
`include "glc_defines.vh"

module glc_msg_ej_chan #(
    parameter N = 6,
    parameter WIDTH = 51
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] cand_valid,
    input wire [N*WIDTH-1:0] cand_msg,
    output wire [N-1:0] pop,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_msg
);

  reg out_valid_reg;
  reg [WIDTH-1:0] out_msg_reg;
  wire [N-1:0] grant;
  wire load = |cand_valid && (!out_valid_reg || out_ready);

  glc_arb_rr #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(cand_valid),
      .advance(load),
      .grant(grant)
  );

  integer i;
  reg [WIDTH-1:0] select;
  always @(*) begin
    select = {WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) select = select | cand_msg[i*WIDTH+:WIDTH];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else if (load) out_valid_reg <= 1'b1;
    else if (out_ready) out_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (load) out_msg_reg <= select;
  end

  assign pop = load ? grant : {N{1'b0}};
  assign out_valid = out_valid_reg;
  assign out_msg = out_msg_reg;

endmodule
