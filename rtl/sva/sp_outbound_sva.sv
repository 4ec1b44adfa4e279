// Socket port outbound checks

`include "glc_defines.vh"

module glc_sp_outbound_sva (
    input clk,
    input rst_n,
    input m_req_valid,
    input m_req_ready,
    input [`GLC_MREQ_OP_W-1:0] m_req_op,
    input [`GLC_LADDR_W-1:0] m_req_addr,
    input [`GLC_TAG_W-1:0] m_req_tag,
    input m_snp_valid,
    input m_snp_ready,
    input m_snp_op,
    input [`GLC_LADDR_W-1:0] m_snp_addr,
    input [`GLC_TAG_W-1:0] m_snp_tag,
    input m_rsp_valid,
    input m_rsp_ready,
    input [`GLC_MRSP_OP_W-1:0] m_rsp_op,
    input [`GLC_TAG_W-1:0] m_rsp_tag,
    input [1:0] dat_valid_reg,
    input [1:0] lane_ready,
    input [1:0] lane_busy,
    input [1:0] dat_beat_reg,
    input [1:0] dat_from_ht_reg,
    input [`GLC_MDAT_KIND_W-1:0] m_dat0_kind,
    input [`GLC_MDAT_KIND_W-1:0] m_dat1_kind,
    input [`GLC_TAG_W-1:0] m_dat0_tag,
    input [`GLC_TAG_W-1:0] m_dat1_tag,
    input [`GLC_BEAT_W-1:0] m_dat0_data,
    input [`GLC_BEAT_W-1:0] m_dat1_data,
    input [`GLC_LADDR_W-1:0] dat_addr0,
    input [`GLC_LADDR_W-1:0] dat_addr1,
    input [`GLC_LADDR_W-1:0] rsp_addr_reg,
    input [1:0] rsp_unit_reg,
    input sp_rt_rsp_done,
    input sp_ht_rsp_done,
    input sp_rt_snp_done,
    input sp_ht_req_done,
    input [1:0] sp_rt_dat_done,
    input [1:0] sp_ht_dat_done
);

  localparam A = `GLC_LADDR_W;
  localparam [1:0] UNIT_RT = 2'd0;
  localparam [1:0] UNIT_HT = 2'd1;

  wire [A-1:0] lane_addr[0:1];
  assign lane_addr[0] = dat_addr0;
  assign lane_addr[1] = dat_addr1;

  // Valid held and payload stable until accepted
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      {m_req_op, m_req_addr, m_req_tag}
  ));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && !m_snp_ready |=> m_snp_valid && $stable(
      {m_snp_op, m_snp_addr, m_snp_tag}
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(
      {m_rsp_op, m_rsp_tag}
  ));
  a_dat0_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid_reg[0] && !lane_ready[0] |=> dat_valid_reg[0] &&
      $stable(
      {m_dat0_kind, m_dat0_tag, dat_beat_reg[0], m_dat0_data}
  ));
  a_dat1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid_reg[1] && !lane_ready[1] |=> dat_valid_reg[1] &&
      $stable(
      {m_dat1_kind, m_dat1_tag, dat_beat_reg[1], m_dat1_data}
  ));

  // Done strobes one cycle after the socket takes the transfer
  a_rt_rsp_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rt_rsp_done == $past(
      m_rsp_valid && m_rsp_ready && rsp_unit_reg == UNIT_RT
  ));
  a_ht_rsp_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_ht_rsp_done == $past(
      m_rsp_valid && m_rsp_ready && rsp_unit_reg == UNIT_HT
  ));
  a_snp_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rt_snp_done == $past(
      m_snp_valid && m_snp_ready
  ));
  a_req_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_ht_req_done == $past(
      m_req_valid && m_req_ready
  ));

  // Line beats back to back on a lane, beat 0 first
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_lane
      wire fire = dat_valid_reg[k] && lane_ready[k];
      wire [`GLC_TAG_W-1:0] tag = (k == 0) ? m_dat0_tag : m_dat1_tag;
      wire [`GLC_MDAT_KIND_W-1:0] kind = (k == 0) ? m_dat0_kind : m_dat1_kind;
      reg open_reg;
      reg [`GLC_TAG_W-1:0] open_tag_reg;
      reg [`GLC_MDAT_KIND_W-1:0] open_kind_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg <= 1'b0;
        end else if (fire) begin
          open_reg <= !dat_beat_reg[k];
          open_tag_reg <= tag;
          open_kind_reg <= kind;
        end
      end
      a_beat_order :
      assert property (@(posedge clk) disable iff (!rst_n) fire |-> dat_beat_reg[k] == open_reg);
      a_beat_same_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          fire && open_reg |-> tag == open_tag_reg && kind == open_kind_reg);
      a_rt_dat_done :
      assert property (@(posedge clk) disable iff (!rst_n) sp_rt_dat_done[k] == $past(
          fire && dat_beat_reg[k] && !dat_from_ht_reg[k]
      ));
      a_ht_dat_done :
      assert property (@(posedge clk) disable iff (!rst_n) sp_ht_dat_done[k] == $past(
          fire && dat_beat_reg[k] && dat_from_ht_reg[k]
      ));

      // A snoop never shares its line with an RT line in flight
      a_snp_lane_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_snp_valid && lane_busy[k] && !dat_from_ht_reg[k] |-> m_snp_addr != lane_addr[k]);
    end
  endgenerate

  a_snp_rsp_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && m_rsp_valid && rsp_unit_reg == UNIT_RT |-> m_snp_addr != rsp_addr_reg);
  a_lane_lane_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_busy[0] && lane_busy[1] && dat_from_ht_reg[0] == dat_from_ht_reg[1]
      |-> lane_addr[0] != lane_addr[1]);

endmodule

bind glc_sp_outbound glc_sp_outbound_sva u_sp_outbound_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_op(m_req_op),
    .m_req_addr(m_req_addr),
    .m_req_tag(m_req_tag),
    .m_snp_valid(m_snp_valid),
    .m_snp_ready(m_snp_ready),
    .m_snp_op(m_snp_op),
    .m_snp_addr(m_snp_addr),
    .m_snp_tag(m_snp_tag),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_op(m_rsp_op),
    .m_rsp_tag(m_rsp_tag),
    .dat_valid_reg(dat_valid_reg),
    .lane_ready(lane_ready),
    .lane_busy(lane_busy),
    .dat_beat_reg(dat_beat_reg),
    .dat_from_ht_reg(dat_from_ht_reg),
    .m_dat0_kind(m_dat0_kind),
    .m_dat1_kind(m_dat1_kind),
    .m_dat0_tag(m_dat0_tag),
    .m_dat1_tag(m_dat1_tag),
    .m_dat0_data(m_dat0_data),
    .m_dat1_data(m_dat1_data),
    .dat_addr0(dat_addr_reg[0]),
    .dat_addr1(dat_addr_reg[1]),
    .rsp_addr_reg(rsp_addr_reg),
    .rsp_unit_reg(rsp_unit_reg),
    .sp_rt_rsp_done(sp_rt_rsp_done),
    .sp_ht_rsp_done(sp_ht_rsp_done),
    .sp_rt_snp_done(sp_rt_snp_done),
    .sp_ht_req_done(sp_ht_req_done),
    .sp_rt_dat_done(sp_rt_dat_done),
    .sp_ht_dat_done(sp_ht_dat_done)
);
