// Inbound channel handshake checks

`include "glc_defines.vh"

module glc_msg_ej_chan_sva #(
    parameter WIDTH = 51
) (
    input clk,
    input rst_n,
    input out_valid,
    input out_ready,
    input [WIDTH-1:0] out_msg
);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_msg
  ));

endmodule

bind glc_msg_ej_chan glc_msg_ej_chan_sva #(
    .WIDTH(WIDTH)
) u_msg_ej_chan_sva (
    .clk(clk),
    .rst_n(rst_n),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_msg(out_msg)
);
