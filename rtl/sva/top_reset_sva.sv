// Reset behaviour at the ports of one instance

`include "glc_defines.vh"

module glc_top_reset_sva (
    input                  clk,
    input                  rst_n,
    input                  s_req_ready,
    input                  s_snp_ready,
    input                  s_rsp_ready,
    input                  s_dat0_ready,
    input                  s_dat1_ready,
    input                  s_apb_pready,
    input                  m_req_valid,
    input                  m_snp_valid,
    input                  m_rsp_valid,
    input                  m_dat0_valid,
    input                  m_dat1_valid,
    input [`GLC_NLINK-1:0] phy_tx_valid,
    input [`GLC_NLINK-1:0] phy_sleep,
    input [`GLC_NLINK-1:0] phy_wake_out,
    input                  irq
);

  // Reset is synchronous, so the outputs are checked from the second cycle
  // of reset on, once a clock edge has seen rst_n low
  reg reset_edge_reg;
  initial reset_edge_reg = 1'b0;
  always @(posedge clk) reset_edge_reg <= !rst_n;

  wire in_reset = reset_edge_reg && !rst_n;

  a_ready_low_in_reset :
  assert property (@(posedge clk) in_reset |->
      !s_req_ready && !s_snp_ready && !s_rsp_ready && !s_dat0_ready && !s_dat1_ready && !s_apb_pready);

  a_valid_low_in_reset :
  assert property (@(posedge clk) in_reset |->
      !m_req_valid && !m_snp_valid && !m_rsp_valid && !m_dat0_valid && !m_dat1_valid && !irq);

  a_phy_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> phy_tx_valid == 0 && phy_sleep == 0 && phy_wake_out == 0);

endmodule

bind glc_top glc_top_reset_sva u_top_reset_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_ready(s_req_ready),
    .s_snp_ready(s_snp_ready),
    .s_rsp_ready(s_rsp_ready),
    .s_dat0_ready(s_dat0_ready),
    .s_dat1_ready(s_dat1_ready),
    .s_apb_pready(s_apb_pready),
    .m_req_valid(m_req_valid),
    .m_snp_valid(m_snp_valid),
    .m_rsp_valid(m_rsp_valid),
    .m_dat0_valid(m_dat0_valid),
    .m_dat1_valid(m_dat1_valid),
    .phy_tx_valid(phy_tx_valid),
    .phy_sleep(phy_sleep),
    .phy_wake_out(phy_wake_out),
    .irq(irq)
);
