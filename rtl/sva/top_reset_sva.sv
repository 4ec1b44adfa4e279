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

  // A concurrent assertion samples its inputs just before the edge, so the
  // edge after rst_n falls checks the outputs of the first reset cycle. The
  // outputs must be low there without help from the edge that resets them.

  // Readies
  a_req_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready);

  a_snp_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_snp_ready);

  a_rsp_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rsp_ready);

  a_dat0_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_dat0_ready);

  a_dat1_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_dat1_ready);

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  // Valids and irq
  a_req_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_req_valid);

  a_snp_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_snp_valid);

  a_rsp_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_rsp_valid);

  a_dat0_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_dat0_valid);

  a_dat1_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_dat1_valid);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // PHY
  a_tx_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> phy_tx_valid == 0);

  a_sleep_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> phy_sleep == 0);

  a_wake_out_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> phy_wake_out == 0);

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
