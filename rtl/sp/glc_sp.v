// Socket port: skid registers and checks inbound, merge and line order outbound
`include "glc_defines.vh"

module glc_sp (
    input wire clk,
    input wire rst_n,

    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [`GLC_DIM_W-1:0] strap_dim,
    input wire strap_half,
    input wire pm_quiesce,

    input wire [`GLC_RT_ENTRIES-1:0] rt_tag_busy,

    input wire s_req_valid,
    output wire s_req_ready,
    input wire [`GLC_SREQ_OP_W-1:0] s_req_op,
    input wire [`GLC_LADDR_W-1:0] s_req_addr,
    input wire [`GLC_TAG_W-1:0] s_req_tag,

    input wire s_snp_valid,
    output wire s_snp_ready,
    input wire s_snp_op,
    input wire [`GLC_LADDR_W-1:0] s_snp_addr,
    input wire [`GLC_TAG_W-1:0] s_snp_tag,

    input wire s_rsp_valid,
    output wire s_rsp_ready,
    input wire [`GLC_SRSP_OP_W-1:0] s_rsp_op,
    input wire [`GLC_TAG_W-1:0] s_rsp_tag,

    input wire s_dat0_valid,
    output wire s_dat0_ready,
    input wire [`GLC_SDAT_KIND_W-1:0] s_dat0_kind,
    input wire [`GLC_TAG_W-1:0] s_dat0_tag,
    input wire s_dat0_beat,
    input wire [`GLC_BEAT_W-1:0] s_dat0_data,

    input wire s_dat1_valid,
    output wire s_dat1_ready,
    input wire [`GLC_SDAT_KIND_W-1:0] s_dat1_kind,
    input wire [`GLC_TAG_W-1:0] s_dat1_tag,
    input wire s_dat1_beat,
    input wire [`GLC_BEAT_W-1:0] s_dat1_data,

    output wire sp_rt_req_valid,
    input wire sp_rt_req_ready,
    output wire [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    output wire [`GLC_LADDR_W-1:0] sp_rt_req_addr,
    output wire [`GLC_TAG_W-1:0] sp_rt_req_tag,

    output wire sp_rt_rsp_valid,
    input wire sp_rt_rsp_ready,
    output wire [`GLC_SRSP_OP_W-1:0] sp_rt_rsp_op,
    output wire [`GLC_TAG_W-1:0] sp_rt_rsp_tag,

    output wire [1:0] sp_rt_dat_valid,
    input wire [1:0] sp_rt_dat_ready,
    output wire [2*`GLC_SDAT_KIND_W-1:0] sp_rt_dat_kind,
    output wire [2*`GLC_TAG_W-1:0] sp_rt_dat_tag,
    output wire [1:0] sp_rt_dat_beat,
    output wire [2*`GLC_BEAT_W-1:0] sp_rt_dat_data,

    output wire sp_ht_con_valid,
    input wire sp_ht_con_ready,
    output wire sp_ht_con_op,
    output wire [`GLC_LADDR_W-1:0] sp_ht_con_addr,
    output wire [`GLC_TAG_W-1:0] sp_ht_con_tag,

    output wire sp_ht_rsp_valid,
    input wire sp_ht_rsp_ready,
    output wire [`GLC_SRSP_OP_W-1:0] sp_ht_rsp_op,
    output wire [`GLC_TAG_W-1:0] sp_ht_rsp_tag,

    output wire [1:0] sp_ht_dat_valid,
    input wire [1:0] sp_ht_dat_ready,
    output wire [2*`GLC_SDAT_KIND_W-1:0] sp_ht_dat_kind,
    output wire [2*`GLC_TAG_W-1:0] sp_ht_dat_tag,
    output wire [1:0] sp_ht_dat_beat,
    output wire [2*`GLC_BEAT_W-1:0] sp_ht_dat_data,

    output wire sp_err_valid,
    output wire [3:0] sp_err_code,
    output wire [`GLC_LADDR_W-1:0] sp_err_addr,

    input wire rt_sp_rsp_valid,
    output wire rt_sp_rsp_ready,
    input wire [`GLC_MRSP_OP_W-1:0] rt_sp_rsp_op,
    input wire [`GLC_TAG_W-1:0] rt_sp_rsp_tag,
    input wire [`GLC_LADDR_W-1:0] rt_sp_rsp_addr,

    input wire [1:0] rt_sp_dat_valid,
    output wire [1:0] rt_sp_dat_ready,
    input wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind,
    input wire [2*`GLC_TAG_W-1:0] rt_sp_dat_tag,
    input wire [1:0] rt_sp_dat_beat,
    input wire [2*`GLC_BEAT_W-1:0] rt_sp_dat_data,
    input wire [2*`GLC_LADDR_W-1:0] rt_sp_dat_addr,

    input wire rt_sp_snp_valid,
    output wire rt_sp_snp_ready,
    input wire rt_sp_snp_op,
    input wire [`GLC_TAG_W-1:0] rt_sp_snp_tag,
    input wire [`GLC_LADDR_W-1:0] rt_sp_snp_addr,

    input wire ht_sp_req_valid,
    output wire ht_sp_req_ready,
    input wire [`GLC_MREQ_OP_W-1:0] ht_sp_req_op,
    input wire [`GLC_TAG_W-1:0] ht_sp_req_tag,
    input wire [`GLC_LADDR_W-1:0] ht_sp_req_addr,

    input wire ht_sp_rsp_valid,
    output wire ht_sp_rsp_ready,
    input wire [`GLC_MRSP_OP_W-1:0] ht_sp_rsp_op,
    input wire [`GLC_TAG_W-1:0] ht_sp_rsp_tag,
    input wire [`GLC_LADDR_W-1:0] ht_sp_rsp_addr,

    input wire [1:0] ht_sp_dat_valid,
    output wire [1:0] ht_sp_dat_ready,
    input wire [2*`GLC_MDAT_KIND_W-1:0] ht_sp_dat_kind,
    input wire [2*`GLC_TAG_W-1:0] ht_sp_dat_tag,
    input wire [1:0] ht_sp_dat_beat,
    input wire [2*`GLC_BEAT_W-1:0] ht_sp_dat_data,
    input wire [2*`GLC_LADDR_W-1:0] ht_sp_dat_addr,

    output wire m_req_valid,
    input wire m_req_ready,
    output wire [`GLC_MREQ_OP_W-1:0] m_req_op,
    output wire [`GLC_LADDR_W-1:0] m_req_addr,
    output wire [`GLC_TAG_W-1:0] m_req_tag,

    output wire m_snp_valid,
    input wire m_snp_ready,
    output wire m_snp_op,
    output wire [`GLC_LADDR_W-1:0] m_snp_addr,
    output wire [`GLC_TAG_W-1:0] m_snp_tag,

    output wire m_rsp_valid,
    input wire m_rsp_ready,
    output wire [`GLC_MRSP_OP_W-1:0] m_rsp_op,
    output wire [`GLC_TAG_W-1:0] m_rsp_tag,

    output wire m_dat0_valid,
    input wire m_dat0_ready,
    output wire [`GLC_MDAT_KIND_W-1:0] m_dat0_kind,
    output wire [`GLC_TAG_W-1:0] m_dat0_tag,
    output wire m_dat0_beat,
    output wire [`GLC_BEAT_W-1:0] m_dat0_data,

    output wire m_dat1_valid,
    input wire m_dat1_ready,
    output wire [`GLC_MDAT_KIND_W-1:0] m_dat1_kind,
    output wire [`GLC_TAG_W-1:0] m_dat1_tag,
    output wire m_dat1_beat,
    output wire [`GLC_BEAT_W-1:0] m_dat1_data,

    output wire sp_rt_rsp_done,
    output wire [`GLC_TAG_W-1:0] sp_rt_rsp_done_tag,
    output wire [1:0] sp_rt_dat_done,
    output wire [2*`GLC_TAG_W-1:0] sp_rt_dat_done_tag,
    output wire sp_rt_snp_done,
    output wire [`GLC_TAG_W-1:0] sp_rt_snp_done_tag,
    output wire sp_ht_req_done,
    output wire [`GLC_TAG_W-1:0] sp_ht_req_done_tag,
    output wire sp_ht_rsp_done,
    output wire [`GLC_TAG_W-1:0] sp_ht_rsp_done_tag,
    output wire [1:0] sp_ht_dat_done,
    output wire [2*`GLC_TAG_W-1:0] sp_ht_dat_done_tag,

    output wire sp_idle
);

  wire err_req_valid;
  wire err_req_ready;
  wire [`GLC_TAG_W-1:0] err_req_tag;
  wire [`GLC_LADDR_W-1:0] err_req_addr;
  wire err_snp_valid;
  wire err_snp_ready;
  wire [`GLC_TAG_W-1:0] err_snp_tag;
  wire [`GLC_LADDR_W-1:0] err_snp_addr;
  wire in_idle;
  wire out_idle;

  // Socket-side valids and readies of the outbound side, gated with reset so
  // that nothing is offered or taken from the first cycle of reset
  wire m_req_valid_out;
  wire m_snp_valid_out;
  wire m_rsp_valid_out;
  wire m_dat0_valid_out;
  wire m_dat1_valid_out;

  assign m_req_valid  = rst_n && m_req_valid_out;
  assign m_snp_valid  = rst_n && m_snp_valid_out;
  assign m_rsp_valid  = rst_n && m_rsp_valid_out;
  assign m_dat0_valid = rst_n && m_dat0_valid_out;
  assign m_dat1_valid = rst_n && m_dat1_valid_out;

  // SnpInv taken by the socket, for the inbound Upgrade check
  wire snp_inv_taken = m_snp_valid && m_snp_ready && (m_snp_op == `GLC_MSNP_INV);

  glc_sp_inbound u_inbound (
      .clk(clk),
      .rst_n(rst_n),
      .strap_socket_id(strap_socket_id),
      .strap_dim(strap_dim),
      .strap_half(strap_half),
      .pm_quiesce(pm_quiesce),
      .rt_tag_busy(rt_tag_busy),
      .snp_inv_taken(snp_inv_taken),
      .snp_inv_addr(m_snp_addr),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_op(s_req_op),
      .s_req_addr(s_req_addr),
      .s_req_tag(s_req_tag),
      .s_snp_valid(s_snp_valid),
      .s_snp_ready(s_snp_ready),
      .s_snp_op(s_snp_op),
      .s_snp_addr(s_snp_addr),
      .s_snp_tag(s_snp_tag),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_ready(s_rsp_ready),
      .s_rsp_op(s_rsp_op),
      .s_rsp_tag(s_rsp_tag),
      .s_dat0_valid(s_dat0_valid),
      .s_dat0_ready(s_dat0_ready),
      .s_dat0_kind(s_dat0_kind),
      .s_dat0_tag(s_dat0_tag),
      .s_dat0_beat(s_dat0_beat),
      .s_dat0_data(s_dat0_data),
      .s_dat1_valid(s_dat1_valid),
      .s_dat1_ready(s_dat1_ready),
      .s_dat1_kind(s_dat1_kind),
      .s_dat1_tag(s_dat1_tag),
      .s_dat1_beat(s_dat1_beat),
      .s_dat1_data(s_dat1_data),
      .sp_rt_req_valid(sp_rt_req_valid),
      .sp_rt_req_ready(sp_rt_req_ready),
      .sp_rt_req_op(sp_rt_req_op),
      .sp_rt_req_addr(sp_rt_req_addr),
      .sp_rt_req_tag(sp_rt_req_tag),
      .sp_rt_rsp_valid(sp_rt_rsp_valid),
      .sp_rt_rsp_ready(sp_rt_rsp_ready),
      .sp_rt_rsp_op(sp_rt_rsp_op),
      .sp_rt_rsp_tag(sp_rt_rsp_tag),
      .sp_rt_dat_valid(sp_rt_dat_valid),
      .sp_rt_dat_ready(sp_rt_dat_ready),
      .sp_rt_dat_kind(sp_rt_dat_kind),
      .sp_rt_dat_tag(sp_rt_dat_tag),
      .sp_rt_dat_beat(sp_rt_dat_beat),
      .sp_rt_dat_data(sp_rt_dat_data),
      .sp_ht_con_valid(sp_ht_con_valid),
      .sp_ht_con_ready(sp_ht_con_ready),
      .sp_ht_con_op(sp_ht_con_op),
      .sp_ht_con_addr(sp_ht_con_addr),
      .sp_ht_con_tag(sp_ht_con_tag),
      .sp_ht_rsp_valid(sp_ht_rsp_valid),
      .sp_ht_rsp_ready(sp_ht_rsp_ready),
      .sp_ht_rsp_op(sp_ht_rsp_op),
      .sp_ht_rsp_tag(sp_ht_rsp_tag),
      .sp_ht_dat_valid(sp_ht_dat_valid),
      .sp_ht_dat_ready(sp_ht_dat_ready),
      .sp_ht_dat_kind(sp_ht_dat_kind),
      .sp_ht_dat_tag(sp_ht_dat_tag),
      .sp_ht_dat_beat(sp_ht_dat_beat),
      .sp_ht_dat_data(sp_ht_dat_data),
      .err_req_valid(err_req_valid),
      .err_req_ready(err_req_ready),
      .err_req_tag(err_req_tag),
      .err_req_addr(err_req_addr),
      .err_snp_valid(err_snp_valid),
      .err_snp_ready(err_snp_ready),
      .err_snp_tag(err_snp_tag),
      .err_snp_addr(err_snp_addr),
      .sp_err_valid(sp_err_valid),
      .sp_err_code(sp_err_code),
      .sp_err_addr(sp_err_addr),
      .in_idle(in_idle)
  );

  glc_sp_outbound u_outbound (
      .clk(clk),
      .rst_n(rst_n),
      .rt_sp_rsp_valid(rt_sp_rsp_valid),
      .rt_sp_rsp_ready(rt_sp_rsp_ready),
      .rt_sp_rsp_op(rt_sp_rsp_op),
      .rt_sp_rsp_tag(rt_sp_rsp_tag),
      .rt_sp_rsp_addr(rt_sp_rsp_addr),
      .rt_sp_dat_valid(rt_sp_dat_valid),
      .rt_sp_dat_ready(rt_sp_dat_ready),
      .rt_sp_dat_kind(rt_sp_dat_kind),
      .rt_sp_dat_tag(rt_sp_dat_tag),
      .rt_sp_dat_beat(rt_sp_dat_beat),
      .rt_sp_dat_data(rt_sp_dat_data),
      .rt_sp_dat_addr(rt_sp_dat_addr),
      .rt_sp_snp_valid(rt_sp_snp_valid),
      .rt_sp_snp_ready(rt_sp_snp_ready),
      .rt_sp_snp_op(rt_sp_snp_op),
      .rt_sp_snp_tag(rt_sp_snp_tag),
      .rt_sp_snp_addr(rt_sp_snp_addr),
      .ht_sp_req_valid(ht_sp_req_valid),
      .ht_sp_req_ready(ht_sp_req_ready),
      .ht_sp_req_op(ht_sp_req_op),
      .ht_sp_req_tag(ht_sp_req_tag),
      .ht_sp_req_addr(ht_sp_req_addr),
      .ht_sp_rsp_valid(ht_sp_rsp_valid),
      .ht_sp_rsp_ready(ht_sp_rsp_ready),
      .ht_sp_rsp_op(ht_sp_rsp_op),
      .ht_sp_rsp_tag(ht_sp_rsp_tag),
      .ht_sp_rsp_addr(ht_sp_rsp_addr),
      .ht_sp_dat_valid(ht_sp_dat_valid),
      .ht_sp_dat_ready(ht_sp_dat_ready),
      .ht_sp_dat_kind(ht_sp_dat_kind),
      .ht_sp_dat_tag(ht_sp_dat_tag),
      .ht_sp_dat_beat(ht_sp_dat_beat),
      .ht_sp_dat_data(ht_sp_dat_data),
      .ht_sp_dat_addr(ht_sp_dat_addr),
      .err_req_valid(err_req_valid),
      .err_req_ready(err_req_ready),
      .err_req_tag(err_req_tag),
      .err_req_addr(err_req_addr),
      .err_snp_valid(err_snp_valid),
      .err_snp_ready(err_snp_ready),
      .err_snp_tag(err_snp_tag),
      .err_snp_addr(err_snp_addr),
      .m_req_valid(m_req_valid_out),
      .m_req_ready(rst_n && m_req_ready),
      .m_req_op(m_req_op),
      .m_req_addr(m_req_addr),
      .m_req_tag(m_req_tag),
      .m_snp_valid(m_snp_valid_out),
      .m_snp_ready(rst_n && m_snp_ready),
      .m_snp_op(m_snp_op),
      .m_snp_addr(m_snp_addr),
      .m_snp_tag(m_snp_tag),
      .m_rsp_valid(m_rsp_valid_out),
      .m_rsp_ready(rst_n && m_rsp_ready),
      .m_rsp_op(m_rsp_op),
      .m_rsp_tag(m_rsp_tag),
      .m_dat0_valid(m_dat0_valid_out),
      .m_dat0_ready(rst_n && m_dat0_ready),
      .m_dat0_kind(m_dat0_kind),
      .m_dat0_tag(m_dat0_tag),
      .m_dat0_beat(m_dat0_beat),
      .m_dat0_data(m_dat0_data),
      .m_dat1_valid(m_dat1_valid_out),
      .m_dat1_ready(rst_n && m_dat1_ready),
      .m_dat1_kind(m_dat1_kind),
      .m_dat1_tag(m_dat1_tag),
      .m_dat1_beat(m_dat1_beat),
      .m_dat1_data(m_dat1_data),
      .sp_rt_rsp_done(sp_rt_rsp_done),
      .sp_rt_rsp_done_tag(sp_rt_rsp_done_tag),
      .sp_rt_dat_done(sp_rt_dat_done),
      .sp_rt_dat_done_tag(sp_rt_dat_done_tag),
      .sp_rt_snp_done(sp_rt_snp_done),
      .sp_rt_snp_done_tag(sp_rt_snp_done_tag),
      .sp_ht_req_done(sp_ht_req_done),
      .sp_ht_req_done_tag(sp_ht_req_done_tag),
      .sp_ht_rsp_done(sp_ht_rsp_done),
      .sp_ht_rsp_done_tag(sp_ht_rsp_done_tag),
      .sp_ht_dat_done(sp_ht_dat_done),
      .sp_ht_dat_done_tag(sp_ht_dat_done_tag),
      .out_idle(out_idle)
  );

  assign sp_idle = in_idle && out_idle;

endmodule
