// Register block APB checks

`include "glc_defines.vh"

module glc_regs_apb_sva (
    input clk,
    input rst_n,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pready,
    input s_apb_pslverr,
    input cfg_write,
    input pm_quiesced,
    input [2*`GLC_NSOCK*3-1:0] cfg_route_own,
    input s_apb_pwrite,
    input [`GLC_APB_ADDR_W-1:0] s_apb_paddr,
    input [`GLC_APB_DATA_W-1:0] s_apb_pwdata,
    input [`GLC_APB_DATA_W/8-1:0] s_apb_pstrb
);

  // Setup and access phases come in pairs, and the transfer holds still from
  // setup to completion
  wire access = s_apb_psel && s_apb_penable;

  m_apb_setup_first :
  assume property (@(posedge clk) access |-> $past(s_apb_psel) && (!$past(s_apb_penable) || !$past(s_apb_pready)));
  m_apb_hold :
  assume property (@(posedge clk) access |-> $stable(s_apb_pwrite) && $stable(s_apb_paddr) &&
      $stable(s_apb_pwdata) && $stable(s_apb_pstrb));
  m_apb_access_next :
  assume property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> access);

  // Offsets that the register map lists
  wire [`GLC_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire aligned = addr[1:0] == 2'b00;
  wire in_route = addr >= 12'h080 && addr <= 12'h09C;
  wire listed = aligned && ((addr <= 12'h064 && addr != 12'h04C) || in_route ||
      (addr >= 12'h100 && addr <= 12'h114) || (addr >= 12'h120 && addr <= 12'h134) ||
      (addr >= 12'h140 && addr <= 12'h154) || (addr >= 12'h160 && addr <= 12'h1C0));

  // Every access out of reset completes at once. PSLVERR answers a misaligned
  // or unlisted offset and a route-table write while not quiesced at setup.
  a_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(rst_n) |-> s_apb_pready);
  a_error_misaligned :
  assert property (@(posedge clk) disable iff (!rst_n) access && s_apb_pready && !aligned |-> s_apb_pslverr);
  a_error_route_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pready && $past(rst_n) && s_apb_pwrite && in_route && !$past(pm_quiesced) |-> s_apb_pslverr);
  a_no_error_route_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pready && $past(rst_n) && in_route && aligned && ($past(pm_quiesced) || !s_apb_pwrite) |->
      !s_apb_pslverr);
  a_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pready && $past(rst_n) && !in_route |-> s_apb_pslverr == !listed);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  // The write strobe toward the power manager marks exactly the writes that
  // complete without an error
  a_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pready && $past(rst_n) && s_apb_pwrite && !s_apb_pslverr |-> cfg_write);
  a_write_strobe_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_write |-> access && s_apb_pready && s_apb_pwrite && !s_apb_pslverr);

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
    .cfg_write(cfg_write),
    .pm_quiesced(pm_quiesced),
    .cfg_route_own(cfg_route_own),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb)
);
