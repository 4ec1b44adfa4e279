`include "glc_defines.vh"

module glc_top (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                `GLC_SOCK_W-1:0] strap_socket_id,
    input  wire [                 `GLC_DIM_W-1:0] strap_dim,
    input  wire                                 strap_half,
    // s_req
    input  wire                                 s_req_valid,
    output wire                                 s_req_ready,
    input  wire [             `GLC_SREQ_OP_W-1:0] s_req_op,
    input  wire [               `GLC_LADDR_W-1:0] s_req_addr,
    input  wire [                 `GLC_TAG_W-1:0] s_req_tag,
    // s_snp
    input  wire                                 s_snp_valid,
    output wire                                 s_snp_ready,
    input  wire                                 s_snp_op,
    input  wire [               `GLC_LADDR_W-1:0] s_snp_addr,
    input  wire [                 `GLC_TAG_W-1:0] s_snp_tag,
    // s_rsp
    input  wire                                 s_rsp_valid,
    output wire                                 s_rsp_ready,
    input  wire [             `GLC_SRSP_OP_W-1:0] s_rsp_op,
    input  wire [                 `GLC_TAG_W-1:0] s_rsp_tag,
    // s_dat0
    input  wire                                 s_dat0_valid,
    output wire                                 s_dat0_ready,
    input  wire [           `GLC_SDAT_KIND_W-1:0] s_dat0_kind,
    input  wire [                 `GLC_TAG_W-1:0] s_dat0_tag,
    input  wire                                 s_dat0_beat,
    input  wire [                `GLC_BEAT_W-1:0] s_dat0_data,
    // s_dat1
    input  wire                                 s_dat1_valid,
    output wire                                 s_dat1_ready,
    input  wire [           `GLC_SDAT_KIND_W-1:0] s_dat1_kind,
    input  wire [                 `GLC_TAG_W-1:0] s_dat1_tag,
    input  wire                                 s_dat1_beat,
    input  wire [                `GLC_BEAT_W-1:0] s_dat1_data,
    // m_req
    output wire                                 m_req_valid,
    input  wire                                 m_req_ready,
    output wire [             `GLC_MREQ_OP_W-1:0] m_req_op,
    output wire [               `GLC_LADDR_W-1:0] m_req_addr,
    output wire [                 `GLC_TAG_W-1:0] m_req_tag,
    // m_snp
    output wire                                 m_snp_valid,
    input  wire                                 m_snp_ready,
    output wire                                 m_snp_op,
    output wire [               `GLC_LADDR_W-1:0] m_snp_addr,
    output wire [                 `GLC_TAG_W-1:0] m_snp_tag,
    // m_rsp
    output wire                                 m_rsp_valid,
    input  wire                                 m_rsp_ready,
    output wire [             `GLC_MRSP_OP_W-1:0] m_rsp_op,
    output wire [                 `GLC_TAG_W-1:0] m_rsp_tag,
    // m_dat0
    output wire                                 m_dat0_valid,
    input  wire                                 m_dat0_ready,
    output wire [           `GLC_MDAT_KIND_W-1:0] m_dat0_kind,
    output wire [                 `GLC_TAG_W-1:0] m_dat0_tag,
    output wire                                 m_dat0_beat,
    output wire [                `GLC_BEAT_W-1:0] m_dat0_data,
    // m_dat1
    output wire                                 m_dat1_valid,
    input  wire                                 m_dat1_ready,
    output wire [           `GLC_MDAT_KIND_W-1:0] m_dat1_kind,
    output wire [                 `GLC_TAG_W-1:0] m_dat1_tag,
    output wire                                 m_dat1_beat,
    output wire [                `GLC_BEAT_W-1:0] m_dat1_data,
    // PHY ports
    output wire [                `GLC_NLINK-1:0] phy_tx_valid,
    output wire [`GLC_NLINK*`GLC_FLIT_W-1:0]     phy_tx_flit,
    input  wire [                `GLC_NLINK-1:0] phy_rx_valid,
    input  wire [`GLC_NLINK*`GLC_FLIT_W-1:0]     phy_rx_flit,
    output wire [                `GLC_NLINK-1:0] phy_sleep,
    input  wire [                `GLC_NLINK-1:0] phy_awake,
    output wire [                `GLC_NLINK-1:0] phy_wake_out,
    input  wire [                `GLC_NLINK-1:0] phy_wake_in,
    // APB4
    input  wire                                 s_apb_psel,
    input  wire                                 s_apb_penable,
    input  wire                                 s_apb_pwrite,
    input  wire [            `GLC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [            `GLC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                           3:0] s_apb_pstrb,
    input  wire [                           2:0] s_apb_pprot,
    output wire [            `GLC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                 s_apb_pready,
    output wire                                 s_apb_pslverr,
    output wire                                 irq
);

endmodule
