// Socket port outbound side: a two-entry skid per channel and lane, the
// merge of RT, HT and error traffic, and the done strobes. A message about a
// line is held back while an older message about that line from another
// transaction still sits in either entry of a skid or half way through a
// lane, so the socket accepts one line's messages in the order we loaded
// them. A grant or consult result and its own data beats are exempt from that
// wait. Every tracker channel but the HT's memory requests passes an input
// stage first, so the compares and merges start from registers, and every
// ready toward a tracker is a register: the socket's readies only move the
// skids.
`include "glc_defines.vh"

module glc_sp_outbound (
    input wire clk,
    input wire rst_n,

    input  wire                      rt_sp_rsp_valid,
    output wire                      rt_sp_rsp_ready,
    input  wire [`GLC_MRSP_OP_W-1:0] rt_sp_rsp_op,
    input  wire [    `GLC_TAG_W-1:0] rt_sp_rsp_tag,
    input  wire [  `GLC_LADDR_W-1:0] rt_sp_rsp_addr,

    input  wire [                   1:0] rt_sp_dat_valid,
    output wire [                   1:0] rt_sp_dat_ready,
    input  wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind,
    input  wire [      2*`GLC_TAG_W-1:0] rt_sp_dat_tag,
    input  wire [                   1:0] rt_sp_dat_beat,
    input  wire [     2*`GLC_BEAT_W-1:0] rt_sp_dat_data,
    input  wire [    2*`GLC_LADDR_W-1:0] rt_sp_dat_addr,

    input  wire                    rt_sp_snp_valid,
    output wire                    rt_sp_snp_ready,
    input  wire                    rt_sp_snp_op,
    input  wire [  `GLC_TAG_W-1:0] rt_sp_snp_tag,
    input  wire [`GLC_LADDR_W-1:0] rt_sp_snp_addr,

    input  wire                      ht_sp_req_valid,
    output wire                      ht_sp_req_ready,
    input  wire [`GLC_MREQ_OP_W-1:0] ht_sp_req_op,
    input  wire [    `GLC_TAG_W-1:0] ht_sp_req_tag,
    input  wire [  `GLC_LADDR_W-1:0] ht_sp_req_addr,

    input  wire                      ht_sp_rsp_valid,
    output wire                      ht_sp_rsp_ready,
    input  wire [`GLC_MRSP_OP_W-1:0] ht_sp_rsp_op,
    input  wire [    `GLC_TAG_W-1:0] ht_sp_rsp_tag,
    input  wire [  `GLC_LADDR_W-1:0] ht_sp_rsp_addr,

    input  wire [                   1:0] ht_sp_dat_valid,
    output wire [                   1:0] ht_sp_dat_ready,
    input  wire [2*`GLC_MDAT_KIND_W-1:0] ht_sp_dat_kind,
    input  wire [      2*`GLC_TAG_W-1:0] ht_sp_dat_tag,
    input  wire [                   1:0] ht_sp_dat_beat,
    input  wire [     2*`GLC_BEAT_W-1:0] ht_sp_dat_data,
    input  wire [    2*`GLC_LADDR_W-1:0] ht_sp_dat_addr,

    input  wire                    err_req_valid,
    output wire                    err_req_ready,
    input  wire [  `GLC_TAG_W-1:0] err_req_tag,
    input  wire [`GLC_LADDR_W-1:0] err_req_addr,

    input  wire                    err_snp_valid,
    output wire                    err_snp_ready,
    input  wire [  `GLC_TAG_W-1:0] err_snp_tag,
    input  wire [`GLC_LADDR_W-1:0] err_snp_addr,

    output wire                      m_req_valid,
    input  wire                      m_req_ready,
    output wire [`GLC_MREQ_OP_W-1:0] m_req_op,
    output wire [  `GLC_LADDR_W-1:0] m_req_addr,
    output wire [    `GLC_TAG_W-1:0] m_req_tag,

    output wire                    m_snp_valid,
    input  wire                    m_snp_ready,
    output wire                    m_snp_op,
    output wire [`GLC_LADDR_W-1:0] m_snp_addr,
    output wire [  `GLC_TAG_W-1:0] m_snp_tag,

    output wire                      m_rsp_valid,
    input  wire                      m_rsp_ready,
    output wire [`GLC_MRSP_OP_W-1:0] m_rsp_op,
    output wire [    `GLC_TAG_W-1:0] m_rsp_tag,

    output wire                        m_dat0_valid,
    input  wire                        m_dat0_ready,
    output wire [`GLC_MDAT_KIND_W-1:0] m_dat0_kind,
    output wire [      `GLC_TAG_W-1:0] m_dat0_tag,
    output wire                        m_dat0_beat,
    output wire [     `GLC_BEAT_W-1:0] m_dat0_data,

    output wire                        m_dat1_valid,
    input  wire                        m_dat1_ready,
    output wire [`GLC_MDAT_KIND_W-1:0] m_dat1_kind,
    output wire [      `GLC_TAG_W-1:0] m_dat1_tag,
    output wire                        m_dat1_beat,
    output wire [     `GLC_BEAT_W-1:0] m_dat1_data,

    output wire                    sp_rt_rsp_done,
    output wire [  `GLC_TAG_W-1:0] sp_rt_rsp_done_tag,
    output wire [             1:0] sp_rt_dat_done,
    output wire [2*`GLC_TAG_W-1:0] sp_rt_dat_done_tag,
    output wire                    sp_rt_snp_done,
    output wire [  `GLC_TAG_W-1:0] sp_rt_snp_done_tag,
    output wire                    sp_ht_req_done,
    output wire [  `GLC_TAG_W-1:0] sp_ht_req_done_tag,
    output wire                    sp_ht_rsp_done,
    output wire [  `GLC_TAG_W-1:0] sp_ht_rsp_done_tag,
    output wire [             1:0] sp_ht_dat_done,
    output wire [2*`GLC_TAG_W-1:0] sp_ht_dat_done_tag,

    output wire out_idle
);

  localparam A = `GLC_LADDR_W;
  localparam T = `GLC_TAG_W;
  localparam KW = `GLC_MDAT_KIND_W;
  localparam BW = `GLC_BEAT_W;
  localparam OW = `GLC_MRSP_OP_W;
  localparam QW = `GLC_MREQ_OP_W;
  localparam RSP_W = 2 + OW + T + A;
  localparam SNP_W = 1 + T + A;

  // Unit that sent an m_rsp
  localparam [1:0] UNIT_RT = 2'd0;
  localparam [1:0] UNIT_HT = 2'd1;
  localparam [1:0] UNIT_SP = 2'd2;

  // Response sources in arbiter order
  localparam NRSP = 4;

  // A response and data beats that belong to one transaction
  function same_transaction;
    input [1:0] rsp_unit;
    input [OW-1:0] rsp_op;
    input [T-1:0] rsp_tag;
    input dat_from_ht;
    input [KW-1:0] dat_kind;
    input [T-1:0] dat_tag;
    begin
      same_transaction = (rsp_tag == dat_tag) &&
          (((rsp_unit == UNIT_RT) && !dat_from_ht && (dat_kind == `GLC_MDAT_RD) &&
            ((rsp_op == `GLC_MRSP_GRANT_S) || (rsp_op == `GLC_MRSP_GRANT_M))) ||
           ((rsp_unit == UNIT_HT) && dat_from_ht && (dat_kind == `GLC_MDAT_CONSULT) &&
            (rsp_op == `GLC_MRSP_CONSULT_DATA)));
    end
  endfunction

  reg run_reg;

  // Input stages of the RT's responses and snoops and the HT's responses.
  // A snoop is taken only while the RT's response and data stages have room,
  // so a snoop never gets ahead of a response or beat offered before or with
  // it. The stages are then compared entry by entry.
  wire rt_rsp_valid;
  wire rt_rsp_ready;
  wire [OW-1:0] rt_rsp_op;
  wire [T-1:0] rt_rsp_tag;
  wire [A-1:0] rt_rsp_addr;
  wire rt_rsp_spare_valid;
  wire [OW-1:0] rt_rsp_spare_op;
  wire [T-1:0] rt_rsp_spare_tag;
  wire [A-1:0] rt_rsp_spare_addr;

  glc_sp_stage #(
      .WIDTH(OW + T + A)
  ) u_rt_rsp_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rt_sp_rsp_valid),
      .in_ready(rt_sp_rsp_ready),
      .in_data({rt_sp_rsp_op, rt_sp_rsp_tag, rt_sp_rsp_addr}),
      .out_valid(rt_rsp_valid),
      .out_ready(rt_rsp_ready),
      .out_data({rt_rsp_op, rt_rsp_tag, rt_rsp_addr}),
      .spare_valid(rt_rsp_spare_valid),
      .spare_data({rt_rsp_spare_op, rt_rsp_spare_tag, rt_rsp_spare_addr})
  );

  wire rt_snp_valid;
  wire rt_snp_ready;
  wire rt_snp_op;
  wire [T-1:0] rt_snp_tag;
  wire [A-1:0] rt_snp_addr;
  wire rt_snp_in_ready;
  wire rt_stages_room = rt_sp_rsp_ready && (&rt_sp_dat_ready);

  glc_sp_skid #(
      .WIDTH(1 + T + A)
  ) u_rt_snp_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rt_sp_snp_valid && rt_stages_room),
      .in_ready(rt_snp_in_ready),
      .in_data({rt_sp_snp_op, rt_sp_snp_tag, rt_sp_snp_addr}),
      .out_valid(rt_snp_valid),
      .out_ready(rt_snp_ready),
      .out_data({rt_snp_op, rt_snp_tag, rt_snp_addr})
  );

  assign rt_sp_snp_ready = rt_snp_in_ready && rt_stages_room;

  wire ht_rsp_valid;
  wire ht_rsp_ready;
  wire [OW-1:0] ht_rsp_op;
  wire [T-1:0] ht_rsp_tag;
  wire [A-1:0] ht_rsp_addr;
  wire ht_rsp_spare_valid;
  wire [OW-1:0] ht_rsp_spare_op;
  wire [T-1:0] ht_rsp_spare_tag;
  wire [A-1:0] ht_rsp_spare_addr;

  glc_sp_stage #(
      .WIDTH(OW + T + A)
  ) u_ht_rsp_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ht_sp_rsp_valid),
      .in_ready(ht_sp_rsp_ready),
      .in_data({ht_sp_rsp_op, ht_sp_rsp_tag, ht_sp_rsp_addr}),
      .out_valid(ht_rsp_valid),
      .out_ready(ht_rsp_ready),
      .out_data({ht_rsp_op, ht_rsp_tag, ht_rsp_addr}),
      .spare_valid(ht_rsp_spare_valid),
      .spare_data({ht_rsp_spare_op, ht_rsp_spare_tag, ht_rsp_spare_addr})
  );

  // Skids toward the socket
  wire rsp_load;
  wire rsp_skid_ready;
  wire [RSP_W-1:0] rsp_in;
  wire [1:0] rsp_valid;
  wire [RSP_W-1:0] rsp_entry[0:1];

  glc_sp_stage #(
      .WIDTH(RSP_W)
  ) u_rsp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_load),
      .in_ready(rsp_skid_ready),
      .in_data(rsp_in),
      .out_valid(rsp_valid[0]),
      .out_ready(m_rsp_ready),
      .out_data(rsp_entry[0]),
      .spare_valid(rsp_valid[1]),
      .spare_data(rsp_entry[1])
  );

  wire snp_load;
  wire snp_skid_ready;
  wire [1:0] snp_valid;
  wire [SNP_W-1:0] snp_entry[0:1];

  glc_sp_stage #(
      .WIDTH(SNP_W)
  ) u_snp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(snp_load),
      .in_ready(snp_skid_ready),
      .in_data({rt_snp_op, rt_snp_tag, rt_snp_addr}),
      .out_valid(snp_valid[0]),
      .out_ready(m_snp_ready),
      .out_data(snp_entry[0]),
      .spare_valid(snp_valid[1]),
      .spare_data(snp_entry[1])
  );

  // Memory requests are ordered by the HT itself
  wire req_skid_ready;

  glc_sp_skid #(
      .WIDTH(QW + T + A)
  ) u_req_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(run_reg && ht_sp_req_valid),
      .in_ready(req_skid_ready),
      .in_data({ht_sp_req_op, ht_sp_req_tag, ht_sp_req_addr}),
      .out_valid(m_req_valid),
      .out_ready(m_req_ready),
      .out_data({m_req_op, m_req_tag, m_req_addr})
  );

  assign ht_sp_req_ready = req_skid_ready;

  // Fields of the skid entries
  wire [1:0] rsp_unit[0:1];
  wire [OW-1:0] rsp_op[0:1];
  wire [T-1:0] rsp_tag[0:1];
  wire [A-1:0] rsp_addr[0:1];
  wire [A-1:0] snp_addr[0:1];

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_entry
      assign {rsp_unit[e], rsp_op[e], rsp_tag[e], rsp_addr[e]} = rsp_entry[e];
      assign snp_addr[e] = snp_entry[e][A-1:0];
    end
  endgenerate

  // Data lanes
  wire [1:0] lane_rt_head_valid;
  wire [KW-1:0] lane_rt_head_kind[0:1];
  wire [T-1:0] lane_rt_head_tag[0:1];
  wire [A-1:0] lane_rt_head_addr[0:1];
  wire [1:0] lane_rt_spare_valid;
  wire [A-1:0] lane_rt_spare_addr[0:1];
  wire [1:0] lane_ht_head_valid;
  wire [KW-1:0] lane_ht_head_kind[0:1];
  wire [T-1:0] lane_ht_head_tag[0:1];
  wire [A-1:0] lane_ht_head_addr[0:1];
  wire [1:0] lane_rt_hold;
  wire [1:0] lane_ht_hold;
  wire [1:0] lane_out_valid[0:1];
  wire [1:0] lane_out_from_ht[0:1];
  wire [2*KW-1:0] lane_out_kind[0:1];
  wire [2*T-1:0] lane_out_tag[0:1];
  wire [2*A-1:0] lane_out_addr[0:1];
  wire [1:0] lane_open_valid;
  wire [1:0] lane_open_from_ht;
  wire [KW-1:0] lane_open_kind[0:1];
  wire [T-1:0] lane_open_tag[0:1];
  wire [A-1:0] lane_open_addr[0:1];
  wire [1:0] lane_m_valid;
  wire [1:0] lane_m_ready = {m_dat1_ready, m_dat0_ready};
  wire [KW-1:0] lane_m_kind[0:1];
  wire [T-1:0] lane_m_tag[0:1];
  wire [1:0] lane_m_beat;
  wire [BW-1:0] lane_m_data[0:1];
  wire [1:0] lane_m_from_ht;
  wire [1:0] lane_idle;

  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_lane
      glc_sp_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .rt_valid(rt_sp_dat_valid[j]),
          .rt_ready(rt_sp_dat_ready[j]),
          .rt_kind(rt_sp_dat_kind[j*KW+:KW]),
          .rt_tag(rt_sp_dat_tag[j*T+:T]),
          .rt_beat(rt_sp_dat_beat[j]),
          .rt_data(rt_sp_dat_data[j*BW+:BW]),
          .rt_addr(rt_sp_dat_addr[j*A+:A]),
          .ht_valid(ht_sp_dat_valid[j]),
          .ht_ready(ht_sp_dat_ready[j]),
          .ht_kind(ht_sp_dat_kind[j*KW+:KW]),
          .ht_tag(ht_sp_dat_tag[j*T+:T]),
          .ht_beat(ht_sp_dat_beat[j]),
          .ht_data(ht_sp_dat_data[j*BW+:BW]),
          .ht_addr(ht_sp_dat_addr[j*A+:A]),
          .rt_head_valid(lane_rt_head_valid[j]),
          .rt_head_kind(lane_rt_head_kind[j]),
          .rt_head_tag(lane_rt_head_tag[j]),
          .rt_head_addr(lane_rt_head_addr[j]),
          .rt_spare_valid(lane_rt_spare_valid[j]),
          .rt_spare_addr(lane_rt_spare_addr[j]),
          .ht_head_valid(lane_ht_head_valid[j]),
          .ht_head_kind(lane_ht_head_kind[j]),
          .ht_head_tag(lane_ht_head_tag[j]),
          .ht_head_addr(lane_ht_head_addr[j]),
          .rt_hold(lane_rt_hold[j]),
          .ht_hold(lane_ht_hold[j]),
          .run(run_reg),
          .out_valid(lane_out_valid[j]),
          .out_from_ht(lane_out_from_ht[j]),
          .out_kind(lane_out_kind[j]),
          .out_tag(lane_out_tag[j]),
          .out_addr(lane_out_addr[j]),
          .open_valid(lane_open_valid[j]),
          .open_from_ht(lane_open_from_ht[j]),
          .open_kind(lane_open_kind[j]),
          .open_tag(lane_open_tag[j]),
          .open_addr(lane_open_addr[j]),
          .m_valid(lane_m_valid[j]),
          .m_ready(lane_m_ready[j]),
          .m_kind(lane_m_kind[j]),
          .m_tag(lane_m_tag[j]),
          .m_beat(lane_m_beat[j]),
          .m_data(lane_m_data[j]),
          .m_from_ht(lane_m_from_ht[j]),
          .idle(lane_idle[j])
      );
    end
  endgenerate

  // A line that lane k holds for a transaction other than the given one
  function lane_holds;
    input [1:0] out_valid;
    input [1:0] out_from_ht;
    input [2*KW-1:0] out_kind;
    input [2*T-1:0] out_tag;
    input [2*A-1:0] out_addr;
    input open_valid;
    input open_from_ht;
    input [KW-1:0] open_kind;
    input [T-1:0] open_tag;
    input [A-1:0] open_addr;
    input [A-1:0] addr;
    input exempt_any;
    input [1:0] unit;
    input [OW-1:0] op;
    input [T-1:0] tag;
    integer n;
    begin
      lane_holds = open_valid && (open_addr == addr) &&
          !(exempt_any && same_transaction(unit, op, tag, open_from_ht, open_kind, open_tag));
      for (n = 0; n < 2; n = n + 1) begin
        if (out_valid[n] && (out_addr[n*A+:A] == addr) && !(exempt_any && same_transaction(
                unit, op, tag, out_from_ht[n], out_kind[n*KW+:KW], out_tag[n*T+:T]
            ))) begin
          lane_holds = 1'b1;
        end
      end
    end
  endfunction

  // Response sources
  wire [NRSP-1:0] rsp_src_valid = {err_snp_valid, err_req_valid, ht_rsp_valid, rt_rsp_valid};
  wire [OW-1:0] rsp_src_op[0:NRSP-1];
  wire [T-1:0] rsp_src_tag[0:NRSP-1];
  wire [A-1:0] rsp_src_addr[0:NRSP-1];
  wire [1:0] rsp_src_unit[0:NRSP-1];

  assign rsp_src_op[0]   = rt_rsp_op;
  assign rsp_src_tag[0]  = rt_rsp_tag;
  assign rsp_src_addr[0] = rt_rsp_addr;
  assign rsp_src_unit[0] = UNIT_RT;
  assign rsp_src_op[1]   = ht_rsp_op;
  assign rsp_src_tag[1]  = ht_rsp_tag;
  assign rsp_src_addr[1] = ht_rsp_addr;
  assign rsp_src_unit[1] = UNIT_HT;
  assign rsp_src_op[2]   = `GLC_MRSP_REQ_ERROR;
  assign rsp_src_tag[2]  = err_req_tag;
  assign rsp_src_addr[2] = err_req_addr;
  assign rsp_src_unit[2] = UNIT_SP;
  assign rsp_src_op[3]   = `GLC_MRSP_CONSULT_ERROR;
  assign rsp_src_tag[3]  = err_snp_tag;
  assign rsp_src_addr[3] = err_snp_addr;
  assign rsp_src_unit[3] = UNIT_SP;

  // Line order against the skids
  wire [NRSP-1:0] rsp_src_ok;
  genvar i;
  generate
    for (i = 0; i < NRSP; i = i + 1) begin : g_rsp_src
      wire snp_hit = (snp_valid[0] && (snp_addr[0] == rsp_src_addr[i])) ||
          (snp_valid[1] && (snp_addr[1] == rsp_src_addr[i]));
      wire [1:0] lane_hit;
      genvar k;
      for (k = 0; k < 2; k = k + 1) begin : g_lane
        assign lane_hit[k] = lane_holds(
            lane_out_valid[k],
            lane_out_from_ht[k],
            lane_out_kind[k],
            lane_out_tag[k],
            lane_out_addr[k],
            lane_open_valid[k],
            lane_open_from_ht[k],
            lane_open_kind[k],
            lane_open_tag[k],
            lane_open_addr[k],
            rsp_src_addr[i],
            1'b1,
            rsp_src_unit[i],
            rsp_src_op[i],
            rsp_src_tag[i]
        );
      end
      assign rsp_src_ok[i] = rsp_src_valid[i] && !snp_hit && !(|lane_hit);
    end
  endgenerate

  // Response merge
  wire [NRSP-1:0] rsp_grant;
  assign rsp_load = run_reg && rsp_skid_ready && (|rsp_src_ok);

  glc_arb_rr #(
      .N(NRSP)
  ) rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_src_ok),
      .advance(rsp_load),
      .grant(rsp_grant)
  );

  reg [OW-1:0] rsp_sel_op;
  reg [T-1:0] rsp_sel_tag;
  reg [A-1:0] rsp_sel_addr;
  reg [1:0] rsp_sel_unit;
  integer n;
  always @(*) begin
    rsp_sel_op   = {OW{1'b0}};
    rsp_sel_tag  = {T{1'b0}};
    rsp_sel_addr = {A{1'b0}};
    rsp_sel_unit = 2'd0;
    for (n = 0; n < NRSP; n = n + 1) begin
      if (rsp_grant[n]) begin
        rsp_sel_op   = rsp_sel_op | rsp_src_op[n];
        rsp_sel_tag  = rsp_sel_tag | rsp_src_tag[n];
        rsp_sel_addr = rsp_sel_addr | rsp_src_addr[n];
        rsp_sel_unit = rsp_sel_unit | rsp_src_unit[n];
      end
    end
  end

  assign rsp_in = {rsp_sel_unit, rsp_sel_op, rsp_sel_tag, rsp_sel_addr};
  assign rt_rsp_ready = rsp_load && rsp_grant[0];
  assign ht_rsp_ready = rsp_load && rsp_grant[1];
  assign err_req_ready = rsp_load && rsp_grant[2];
  assign err_snp_ready = rsp_load && rsp_grant[3];

  // Snoops, after any same-line response or beat that the RT has handed over
  wire [1:0] snp_lane_hit;
  wire [1:0] snp_rt_lane_same;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_snp_lane
      assign snp_lane_hit[j] = lane_holds(
          lane_out_valid[j],
          lane_out_from_ht[j],
          lane_out_kind[j],
          lane_out_tag[j],
          lane_out_addr[j],
          lane_open_valid[j],
          lane_open_from_ht[j],
          lane_open_kind[j],
          lane_open_tag[j],
          lane_open_addr[j],
          rt_snp_addr,
          1'b0,
          UNIT_RT,
          {OW{1'b0}},
          {T{1'b0}}
      );
      assign snp_rt_lane_same[j] = (lane_rt_head_valid[j] && (lane_rt_head_addr[j] == rt_snp_addr)) ||
          (lane_rt_spare_valid[j] && (lane_rt_spare_addr[j] == rt_snp_addr));
    end
  endgenerate

  wire snp_blocked = (rsp_valid[0] && (rsp_addr[0] == rt_snp_addr)) ||
      (rsp_valid[1] && (rsp_addr[1] == rt_snp_addr)) || (|snp_lane_hit);
  wire snp_yield = (rt_rsp_valid && (rt_rsp_addr == rt_snp_addr)) ||
      (rt_rsp_spare_valid && (rt_rsp_spare_addr == rt_snp_addr)) || (|snp_rt_lane_same);
  assign snp_load = run_reg && snp_skid_ready && rt_snp_valid && !snp_blocked && !snp_yield;

  assign rt_snp_ready = snp_load;

  // Data lanes: lane k takes RT lane k or HT lane k, one whole line at a time
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_dat
      wire [A-1:0] rt_addr = lane_rt_head_addr[j];
      wire [A-1:0] ht_addr = lane_ht_head_addr[j];
      wire [KW-1:0] rt_kind = lane_rt_head_kind[j];
      wire [KW-1:0] ht_kind = lane_ht_head_kind[j];
      wire [T-1:0] rt_tag = lane_rt_head_tag[j];
      wire [T-1:0] ht_tag = lane_ht_head_tag[j];
      wire [1:0] rt_rsp_hit;
      wire [1:0] ht_rsp_hit;

      for (e = 0; e < 2; e = e + 1) begin : g_entry
        assign rt_rsp_hit[e] = rsp_valid[e] && (rsp_addr[e] == rt_addr) && !same_transaction(
            rsp_unit[e], rsp_op[e], rsp_tag[e], 1'b0, rt_kind, rt_tag
        );
        assign ht_rsp_hit[e] = rsp_valid[e] && (rsp_addr[e] == ht_addr) && !same_transaction(
            rsp_unit[e], rsp_op[e], rsp_tag[e], 1'b1, ht_kind, ht_tag
        );
      end

      // Held back by a skid or by the other lane
      wire other_rt = lane_holds(
          lane_out_valid[1-j],
          lane_out_from_ht[1-j],
          lane_out_kind[1-j],
          lane_out_tag[1-j],
          lane_out_addr[1-j],
          lane_open_valid[1-j],
          lane_open_from_ht[1-j],
          lane_open_kind[1-j],
          lane_open_tag[1-j],
          lane_open_addr[1-j],
          rt_addr,
          1'b0,
          UNIT_RT,
          {OW{1'b0}},
          {T{1'b0}}
      );
      wire other_ht = lane_holds(
          lane_out_valid[1-j],
          lane_out_from_ht[1-j],
          lane_out_kind[1-j],
          lane_out_tag[1-j],
          lane_out_addr[1-j],
          lane_open_valid[1-j],
          lane_open_from_ht[1-j],
          lane_open_kind[1-j],
          lane_open_tag[1-j],
          lane_open_addr[1-j],
          ht_addr,
          1'b0,
          UNIT_HT,
          {OW{1'b0}},
          {T{1'b0}}
      );
      wire rt_blocked = (|rt_rsp_hit) || (snp_valid[0] && (snp_addr[0] == rt_addr)) ||
          (snp_valid[1] && (snp_addr[1] == rt_addr)) || other_rt;
      wire ht_blocked = (|ht_rsp_hit) || (snp_valid[0] && (snp_addr[0] == ht_addr)) ||
          (snp_valid[1] && (snp_addr[1] == ht_addr)) || other_ht;

      // Held back by an older-ranked message of the same unit in its stages
      wire rt_yield = (rt_rsp_valid && (rt_rsp_addr == rt_addr) && !same_transaction(
          UNIT_RT, rt_rsp_op, rt_rsp_tag, 1'b0, rt_kind, rt_tag
      )) || (rt_rsp_spare_valid && (rt_rsp_spare_addr == rt_addr) && !same_transaction(
          UNIT_RT, rt_rsp_spare_op, rt_rsp_spare_tag, 1'b0, rt_kind, rt_tag
      )) || ((j == 1) && lane_rt_head_valid[0] && (lane_rt_head_addr[0] == rt_addr));
      wire ht_yield = (ht_rsp_valid && (ht_rsp_addr == ht_addr) && !same_transaction(
          UNIT_HT, ht_rsp_op, ht_rsp_tag, 1'b1, ht_kind, ht_tag
      )) || (ht_rsp_spare_valid && (ht_rsp_spare_addr == ht_addr) && !same_transaction(
          UNIT_HT, ht_rsp_spare_op, ht_rsp_spare_tag, 1'b1, ht_kind, ht_tag
      )) || ((j == 1) && lane_ht_head_valid[0] && (lane_ht_head_addr[0] == ht_addr));

      assign lane_rt_hold[j] = rt_blocked || rt_yield;
      assign lane_ht_hold[j] = lane_ht_head_valid[j] && (ht_blocked || ht_yield);
    end
  endgenerate

  // Done strobes
  wire rsp_fire = rsp_valid[0] && m_rsp_ready;
  wire snp_fire = snp_valid[0] && m_snp_ready;
  wire req_fire = m_req_valid && m_req_ready;
  wire [1:0] dat_fire = lane_m_valid & lane_m_ready;

  reg rt_rsp_done_reg;
  reg ht_rsp_done_reg;
  reg snp_done_reg;
  reg req_done_reg;
  reg [1:0] rt_dat_done_reg;
  reg [1:0] ht_dat_done_reg;
  reg [T-1:0] rsp_done_tag_reg;
  reg [T-1:0] snp_done_tag_reg;
  reg [T-1:0] req_done_tag_reg;
  reg [2*T-1:0] dat_done_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      rt_rsp_done_reg <= 1'b0;
      ht_rsp_done_reg <= 1'b0;
      snp_done_reg <= 1'b0;
      req_done_reg <= 1'b0;
      rt_dat_done_reg <= 2'b00;
      ht_dat_done_reg <= 2'b00;
    end else begin
      run_reg <= 1'b1;
      rt_dat_done_reg <= dat_fire & lane_m_beat & ~lane_m_from_ht;
      ht_dat_done_reg <= dat_fire & lane_m_beat & lane_m_from_ht;
      rt_rsp_done_reg <= rsp_fire && (rsp_unit[0] == UNIT_RT);
      ht_rsp_done_reg <= rsp_fire && (rsp_unit[0] == UNIT_HT);
      snp_done_reg <= snp_fire;
      req_done_reg <= req_fire;
    end
  end

  always @(posedge clk) begin
    rsp_done_tag_reg <= rsp_tag[0];
    snp_done_tag_reg <= snp_entry[0][A+:T];
    req_done_tag_reg <= m_req_tag;
    dat_done_tag_reg <= {lane_m_tag[1], lane_m_tag[0]};
  end

  // Socket side
  assign m_rsp_valid = rsp_valid[0];
  assign m_rsp_op = rsp_op[0];
  assign m_rsp_tag = rsp_tag[0];
  assign m_snp_valid = snp_valid[0];
  assign {m_snp_op, m_snp_tag, m_snp_addr} = snp_entry[0];
  assign m_dat0_valid = lane_m_valid[0];
  assign m_dat0_kind = lane_m_kind[0];
  assign m_dat0_tag = lane_m_tag[0];
  assign m_dat0_beat = lane_m_beat[0];
  assign m_dat0_data = lane_m_data[0];
  assign m_dat1_valid = lane_m_valid[1];
  assign m_dat1_kind = lane_m_kind[1];
  assign m_dat1_tag = lane_m_tag[1];
  assign m_dat1_beat = lane_m_beat[1];
  assign m_dat1_data = lane_m_data[1];

  assign sp_rt_rsp_done = rt_rsp_done_reg;
  assign sp_rt_rsp_done_tag = rsp_done_tag_reg;
  assign sp_ht_rsp_done = ht_rsp_done_reg;
  assign sp_ht_rsp_done_tag = rsp_done_tag_reg;
  assign sp_rt_snp_done = snp_done_reg;
  assign sp_rt_snp_done_tag = snp_done_tag_reg;
  assign sp_ht_req_done = req_done_reg;
  assign sp_ht_req_done_tag = req_done_tag_reg;
  assign sp_rt_dat_done = rt_dat_done_reg;
  assign sp_rt_dat_done_tag = dat_done_tag_reg;
  assign sp_ht_dat_done = ht_dat_done_reg;
  assign sp_ht_dat_done_tag = dat_done_tag_reg;

  // The stages and skids fill their head first, so empty heads mean empty ones
  assign out_idle = !rt_rsp_valid && !rt_snp_valid && !ht_rsp_valid && !rsp_valid[0] &&
      !snp_valid[0] && !m_req_valid && (&lane_idle) && !rt_rsp_done_reg && !ht_rsp_done_reg &&
      !snp_done_reg && !req_done_reg && !(|rt_dat_done_reg) && !(|ht_dat_done_reg);

endmodule
