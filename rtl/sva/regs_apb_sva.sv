// Register block APB checks

`include "glc_defines.vh"

module glc_regs_apb_sva (
    input clk,
    input rst_n,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pready,
    input s_apb_pslverr,
    input pm_quiesced,
    input [2*`GLC_NSOCK*3-1:0] cfg_route_own
);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  // Route tables change only while quiesced
  reg [2*`GLC_NSOCK*3-1:0] route_reg;
  reg quiesced_reg;

  always @(posedge clk) begin
    route_reg <= cfg_route_own;
    quiesced_reg <= pm_quiesced;
  end

  a_route_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_route_own != route_reg |-> quiesced_reg);

endmodule

bind glc_regs glc_regs_apb_sva u_regs_apb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .pm_quiesced(pm_quiesced),
    .cfg_route_own(cfg_route_own)
);
