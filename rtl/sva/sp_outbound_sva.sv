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
    input [1:0] rsp_valid,
    input [1:0] rsp_unit0,
    input [`GLC_LADDR_W-1:0] rsp_addr0,
    input [`GLC_LADDR_W-1:0] rsp_addr1,
    input [1:0] snp_valid,
    input [`GLC_LADDR_W-1:0] snp_addr0,
    input [`GLC_LADDR_W-1:0] snp_addr1,
    input [1:0] lane_m_valid,
    input [1:0] lane_m_ready,
    input [1:0] lane_m_beat,
    input [1:0] lane_m_from_ht,
    input [1:0] lane_out_valid0,
    input [1:0] lane_out_valid1,
    input [2*`GLC_LADDR_W-1:0] lane_out_addr0,
    input [2*`GLC_LADDR_W-1:0] lane_out_addr1,
    input [1:0] lane_out_from_ht0,
    input [1:0] lane_out_from_ht1,
    input [`GLC_MDAT_KIND_W-1:0] m_dat0_kind,
    input [`GLC_MDAT_KIND_W-1:0] m_dat1_kind,
    input [`GLC_TAG_W-1:0] m_dat0_tag,
    input [`GLC_TAG_W-1:0] m_dat1_tag,
    input [`GLC_BEAT_W-1:0] m_dat0_data,
    input [`GLC_BEAT_W-1:0] m_dat1_data,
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

  wire [A-1:0] rsp_addr[0:1];
  wire [A-1:0] snp_addr[0:1];
  wire [1:0] lane_out_valid[0:1];
  wire [2*A-1:0] lane_out_addr[0:1];
  wire [1:0] lane_out_from_ht[0:1];
  assign rsp_addr[0] = rsp_addr0;
  assign rsp_addr[1] = rsp_addr1;
  assign snp_addr[0] = snp_addr0;
  assign snp_addr[1] = snp_addr1;
  assign lane_out_valid[0] = lane_out_valid0;
  assign lane_out_valid[1] = lane_out_valid1;
  assign lane_out_addr[0] = lane_out_addr0;
  assign lane_out_addr[1] = lane_out_addr1;
  assign lane_out_from_ht[0] = lane_out_from_ht0;
  assign lane_out_from_ht[1] = lane_out_from_ht1;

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
      lane_m_valid[0] && !lane_m_ready[0] |=> lane_m_valid[0] &&
      $stable(
      {m_dat0_kind, m_dat0_tag, lane_m_beat[0], m_dat0_data}
  ));
  a_dat1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_m_valid[1] && !lane_m_ready[1] |=> lane_m_valid[1] &&
      $stable(
      {m_dat1_kind, m_dat1_tag, lane_m_beat[1], m_dat1_data}
  ));

  // Done strobes one cycle after the socket takes the transfer
  a_rt_rsp_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rt_rsp_done == $past(
      m_rsp_valid && m_rsp_ready && rsp_unit0 == UNIT_RT
  ));
  a_ht_rsp_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_ht_rsp_done == $past(
      m_rsp_valid && m_rsp_ready && rsp_unit0 == UNIT_HT
  ));
  a_snp_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rt_snp_done == $past(
      m_snp_valid && m_snp_ready
  ));
  a_req_done :
  assert property (@(posedge clk) disable iff (!rst_n) sp_ht_req_done == $past(
      m_req_valid && m_req_ready
  ));

  // A snoop and a response never wait on one line, in either skid entry
  genvar e;
  genvar f;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_snp
      for (f = 0; f < 2; f = f + 1) begin : g_rsp
        a_snp_rsp_line :
        assert property (@(posedge clk) disable iff (!rst_n)
            snp_valid[e] && rsp_valid[f] |-> snp_addr[e] != rsp_addr[f]);
      end
    end
  endgenerate

  // Line beats back to back on a lane, beat 0 first
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_lane
      wire fire = lane_m_valid[k] && lane_m_ready[k];
      wire [`GLC_TAG_W-1:0] tag = (k == 0) ? m_dat0_tag : m_dat1_tag;
      wire [`GLC_MDAT_KIND_W-1:0] kind = (k == 0) ? m_dat0_kind : m_dat1_kind;
      reg open_reg;
      reg [`GLC_TAG_W-1:0] open_tag_reg;
      reg [`GLC_MDAT_KIND_W-1:0] open_kind_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg <= 1'b0;
        end else if (fire) begin
          open_reg <= !lane_m_beat[k];
          open_tag_reg <= tag;
          open_kind_reg <= kind;
        end
      end
      a_beat_order :
      assert property (@(posedge clk) disable iff (!rst_n) fire |-> lane_m_beat[k] == open_reg);
      a_beat_same_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          fire && open_reg |-> tag == open_tag_reg && kind == open_kind_reg);
      a_rt_dat_done :
      assert property (@(posedge clk) disable iff (!rst_n) sp_rt_dat_done[k] == $past(
          fire && lane_m_beat[k] && !lane_m_from_ht[k]
      ));
      a_ht_dat_done :
      assert property (@(posedge clk) disable iff (!rst_n) sp_ht_dat_done[k] == $past(
          fire && lane_m_beat[k] && lane_m_from_ht[k]
      ));

      // A snoop never shares its line with an RT beat in a lane's skid
      for (e = 0; e < 2; e = e + 1) begin : g_entry
        for (f = 0; f < 2; f = f + 1) begin : g_snp
          a_snp_lane_line :
          assert property (@(posedge clk) disable iff (!rst_n)
              snp_valid[f] && lane_out_valid[k][e] && !lane_out_from_ht[k][e]
              |-> snp_addr[f] != lane_out_addr[k][e*A+:A]);
        end
      end
    end
  endgenerate

  // The two lanes never hold one line of one unit
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_lane0
      for (f = 0; f < 2; f = f + 1) begin : g_lane1
        a_lane_lane_line :
        assert property (@(posedge clk) disable iff (!rst_n)
            lane_out_valid[0][e] && lane_out_valid[1][f] &&
            lane_out_from_ht[0][e] == lane_out_from_ht[1][f]
            |-> lane_out_addr[0][e*A+:A] != lane_out_addr[1][f*A+:A]);
      end
    end
  endgenerate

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
    .rsp_valid(rsp_valid),
    .rsp_unit0(rsp_unit[0]),
    .rsp_addr0(rsp_addr[0]),
    .rsp_addr1(rsp_addr[1]),
    .snp_valid(snp_valid),
    .snp_addr0(snp_addr[0]),
    .snp_addr1(snp_addr[1]),
    .lane_m_valid(lane_m_valid),
    .lane_m_ready(lane_m_ready),
    .lane_m_beat(lane_m_beat),
    .lane_m_from_ht(lane_m_from_ht),
    .lane_out_valid0(lane_out_valid[0]),
    .lane_out_valid1(lane_out_valid[1]),
    .lane_out_addr0(lane_out_addr[0]),
    .lane_out_addr1(lane_out_addr[1]),
    .lane_out_from_ht0(lane_out_from_ht[0]),
    .lane_out_from_ht1(lane_out_from_ht[1]),
    .m_dat0_kind(m_dat0_kind),
    .m_dat1_kind(m_dat1_kind),
    .m_dat0_tag(m_dat0_tag),
    .m_dat1_tag(m_dat1_tag),
    .m_dat0_data(m_dat0_data),
    .m_dat1_data(m_dat1_data),
    .sp_rt_rsp_done(sp_rt_rsp_done),
    .sp_ht_rsp_done(sp_ht_rsp_done),
    .sp_rt_snp_done(sp_rt_snp_done),
    .sp_ht_req_done(sp_ht_req_done),
    .sp_rt_dat_done(sp_rt_dat_done),
    .sp_ht_dat_done(sp_ht_dat_done)
);
