// Register block proof: PREADY and PSLVERR at the APB port

`include "glc_defines.vh"

module glc_regs_fv (
    input clk,
    input rst_n,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [`GLC_APB_ADDR_W-1:0] s_apb_paddr,
    input [`GLC_APB_DATA_W-1:0] s_apb_pwdata,
    input [`GLC_APB_DATA_W/8-1:0] s_apb_pstrb,
    input s_apb_pready,
    input s_apb_pslverr,
    input pm_quiesced
);

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // The last cycle of the bus
  reg psel_reg;
  reg penable_reg;
  reg pready_reg;
  reg pwrite_reg;
  reg [`GLC_APB_ADDR_W-1:0] paddr_reg;
  reg [`GLC_APB_DATA_W-1:0] pwdata_reg;
  reg [`GLC_APB_DATA_W/8-1:0] pstrb_reg;
  reg rst_n_reg;
  reg quiesced_reg;
  always @(posedge clk) begin
    psel_reg <= s_apb_psel;
    penable_reg <= s_apb_penable;
    pready_reg <= s_apb_pready;
    pwrite_reg <= s_apb_pwrite;
    paddr_reg <= s_apb_paddr;
    pwdata_reg <= s_apb_pwdata;
    pstrb_reg <= s_apb_pstrb;
    rst_n_reg <= rst_n;
    quiesced_reg <= pm_quiesced;
  end

  // Offsets that the register map lists
  wire [`GLC_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire aligned = addr[1:0] == 2'b00;
  wire in_route = addr >= 12'h080 && addr <= 12'h09C;
  reg listed;
  always @(*) begin
    listed = 1'b0;
    if (addr <= 12'h064 && addr != 12'h04C) listed = 1'b1;
    if (in_route) listed = 1'b1;
    if (addr >= 12'h100 && addr <= 12'h114) listed = 1'b1;
    if (addr >= 12'h120 && addr <= 12'h134) listed = 1'b1;
    if (addr >= 12'h140 && addr <= 12'h154) listed = 1'b1;
    if (addr >= 12'h160 && addr <= 12'h1C0) listed = 1'b1;
    if (!aligned) listed = 1'b0;
  end

  // Interface rules of an APB4 requester: an access phase follows its setup
  // phase, and the transfer holds still from setup to completion
  wire access = s_apb_psel && s_apb_penable;
  wire continued = psel_reg && (!penable_reg || !pready_reg);
  always @(posedge clk) begin
    if (started) begin
      m_apb_setup_first : assume (!access || continued);
      m_apb_hold : assume (!access ||
          (s_apb_pwrite == pwrite_reg && s_apb_paddr == paddr_reg &&
           s_apb_pwdata == pwdata_reg && s_apb_pstrb == pstrb_reg));
    end
  end

  // Every access completes at once out of reset, and PSLVERR comes only with it
  a_ready_in_reset :
  assert property (@(posedge clk) rst_n || !s_apb_pready);
  a_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && rst_n_reg) || s_apb_pready);
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pslverr || (access && s_apb_pready));
  a_error_misaligned :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && s_apb_pready && !aligned) || s_apb_pslverr);
  a_error_route_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && s_apb_pready && rst_n_reg && s_apb_pwrite && in_route && !quiesced_reg) || s_apb_pslverr);
  a_no_error_route_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && s_apb_pready && rst_n_reg && in_route && aligned && (quiesced_reg || !s_apb_pwrite)) ||
      !s_apb_pslverr);

  // Listed offsets answer, the rest return PSLVERR. This one runs as a
  // proof of its own.
`ifdef GLC_FV_MAP
  a_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && s_apb_pready && rst_n_reg && !in_route) || s_apb_pslverr == !listed);
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      c_error : cover (s_apb_pslverr && s_apb_pwrite && in_route);
      c_write : cover (access && s_apb_pready && s_apb_pwrite && !s_apb_pslverr);
      c_first_access : cover (access && s_apb_pready && !$past(rst_n, 2));
    end
  end

endmodule

bind glc_regs glc_regs_fv u_regs_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .pm_quiesced  (pm_quiesced)
);
