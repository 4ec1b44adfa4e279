// Socket port outbound side: one output register per channel and lane, the
// merge of RT, HT and error traffic, and the done strobes. A message about a
// line is held back while an older message about that line from another
// transaction still sits in an output register or half way through a lane,
// so the socket accepts one line's messages in the order we loaded them. A
// grant or consult result and its own data beats are exempt from that wait.
// The RT's responses and snoops and the HT's responses pass an input stage
// first, so that the line compares and the response merge start from
// registers.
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

  // Output registers
  reg rsp_valid_reg;
  reg [OW-1:0] rsp_op_reg;
  reg [T-1:0] rsp_tag_reg;
  reg [A-1:0] rsp_addr_reg;
  reg [1:0] rsp_unit_reg;

  reg snp_valid_reg;
  reg snp_op_reg;
  reg [T-1:0] snp_tag_reg;
  reg [A-1:0] snp_addr_reg;

  reg req_valid_reg;
  reg [`GLC_MREQ_OP_W-1:0] req_op_reg;
  reg [T-1:0] req_tag_reg;
  reg [A-1:0] req_addr_reg;

  reg [1:0] dat_valid_reg;
  reg [1:0] dat_mid_reg;
  reg [1:0] dat_from_ht_reg;
  reg [KW-1:0] dat_kind_reg[0:1];
  reg [T-1:0] dat_tag_reg[0:1];
  reg [1:0] dat_beat_reg;
  reg [BW-1:0] dat_data_reg[0:1];
  reg [A-1:0] dat_addr_reg[0:1];

  wire [1:0] lane_busy = dat_valid_reg | dat_mid_reg;
  wire [1:0] lane_ready = {m_dat1_ready, m_dat0_ready};

  // RT input stages
  // A snoop is not taken while the RT offers a response that its stage
  // refuses, so a snoop never gets ahead of a response offered before or
  // with it. Both stages are then compared entry by entry.
  wire rt_rsp_valid;
  wire rt_rsp_ready;
  wire [OW-1:0] rt_rsp_op;
  wire [T-1:0] rt_rsp_tag;
  wire [A-1:0] rt_rsp_addr;
  wire rt_rsp_spare_valid;
  wire [OW-1:0] rt_rsp_spare_op;
  wire [T-1:0] rt_rsp_spare_tag;
  wire [A-1:0] rt_rsp_spare_addr;
  wire rt_rsp_in_ready;

  glc_sp_stage #(
      .WIDTH(OW + T + A)
  ) u_rt_rsp_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rt_sp_rsp_valid),
      .in_ready(rt_rsp_in_ready),
      .in_data({rt_sp_rsp_op, rt_sp_rsp_tag, rt_sp_rsp_addr}),
      .out_valid(rt_rsp_valid),
      .out_ready(rt_rsp_ready),
      .out_data({rt_rsp_op, rt_rsp_tag, rt_rsp_addr}),
      .spare_valid(rt_rsp_spare_valid),
      .spare_data({rt_rsp_spare_op, rt_rsp_spare_tag, rt_rsp_spare_addr})
  );

  assign rt_sp_rsp_ready = rt_rsp_in_ready;

  wire rt_snp_valid;
  wire rt_snp_ready;
  wire rt_snp_op;
  wire [T-1:0] rt_snp_tag;
  wire [A-1:0] rt_snp_addr;
  wire rt_snp_in_ready;
  wire rt_snp_in_valid = rt_sp_snp_valid && !(rt_sp_rsp_valid && !rt_rsp_in_ready);

  glc_sp_skid #(
      .WIDTH(1 + T + A)
  ) u_rt_snp_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rt_snp_in_valid),
      .in_ready(rt_snp_in_ready),
      .in_data({rt_sp_snp_op, rt_sp_snp_tag, rt_sp_snp_addr}),
      .out_valid(rt_snp_valid),
      .out_ready(rt_snp_ready),
      .out_data({rt_snp_op, rt_snp_tag, rt_snp_addr})
  );

  assign rt_sp_snp_ready = rt_snp_in_ready && !(rt_sp_rsp_valid && !rt_rsp_in_ready);

  // HT input stage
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

  // Line order against the output registers
  wire [NRSP-1:0] rsp_src_ok;
  genvar i;
  generate
    for (i = 0; i < NRSP; i = i + 1) begin : g_rsp_src
      wire snp_hit = snp_valid_reg && (snp_addr_reg == rsp_src_addr[i]);
      wire [1:0] lane_hit;
      genvar k;
      for (k = 0; k < 2; k = k + 1) begin : g_lane
        assign lane_hit[k] = lane_busy[k] && (dat_addr_reg[k] == rsp_src_addr[i]) &&
            !same_transaction(
            rsp_src_unit[i],
            rsp_src_op[i],
            rsp_src_tag[i],
            dat_from_ht_reg[k],
            dat_kind_reg[k],
            dat_tag_reg[k]
        );
      end
      assign rsp_src_ok[i] = rsp_src_valid[i] && !snp_hit && !(|lane_hit);
    end
  endgenerate

  // Response merge
  wire [NRSP-1:0] rsp_grant;
  wire rsp_free = !rsp_valid_reg || m_rsp_ready;
  wire rsp_load = run_reg && rsp_free && (|rsp_src_ok);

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

  assign rt_rsp_ready  = rsp_load && rsp_grant[0];
  assign ht_rsp_ready  = rsp_load && rsp_grant[1];
  assign err_req_ready = rsp_load && rsp_grant[2];
  assign err_snp_ready = rsp_load && rsp_grant[3];

  // Snoops, after any same-line response or beat that the RT offers now
  wire [1:0] snp_lane_hit;
  wire [1:0] snp_rt_lane_same;
  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_snp_lane
      assign snp_lane_hit[j] = lane_busy[j] && (dat_addr_reg[j] == rt_snp_addr);
      assign snp_rt_lane_same[j] = rt_sp_dat_valid[j] && (rt_sp_dat_addr[j*A+:A] == rt_snp_addr);
    end
  endgenerate

  wire snp_blocked = (rsp_valid_reg && (rsp_addr_reg == rt_snp_addr)) || (|snp_lane_hit);
  wire snp_yield = (rt_rsp_valid && (rt_rsp_addr == rt_snp_addr)) ||
      (rt_rsp_spare_valid && (rt_rsp_spare_addr == rt_snp_addr)) || (|snp_rt_lane_same);
  wire snp_free = !snp_valid_reg || m_snp_ready;
  wire snp_load = run_reg && snp_free && rt_snp_valid && !snp_blocked && !snp_yield;

  assign rt_snp_ready = snp_load;

  // Memory requests are ordered by the HT itself
  wire req_free = !req_valid_reg || m_req_ready;
  wire req_load = run_reg && req_free && ht_sp_req_valid;

  assign ht_sp_req_ready = req_load;

  // Data lanes: lane k takes RT lane k or HT lane k, one whole line at a time
  wire [1:0] dat_load;
  wire [1:0] dat_sel_ht;
  wire [1:0] rt_dat_take;
  wire [1:0] ht_dat_take;

  generate
    for (j = 0; j < 2; j = j + 1) begin : g_dat
      wire [A-1:0] rt_addr = rt_sp_dat_addr[j*A+:A];
      wire [A-1:0] ht_addr = ht_sp_dat_addr[j*A+:A];
      wire [KW-1:0] rt_kind = rt_sp_dat_kind[j*KW+:KW];
      wire [KW-1:0] ht_kind = ht_sp_dat_kind[j*KW+:KW];
      wire [T-1:0] rt_tag = rt_sp_dat_tag[j*T+:T];
      wire [T-1:0] ht_tag = ht_sp_dat_tag[j*T+:T];
      wire other_busy = lane_busy[1-j];
      wire [A-1:0] other_addr = dat_addr_reg[1-j];

      // Held back by an output register
      wire rt_blocked = (rsp_valid_reg && (rsp_addr_reg == rt_addr) && !same_transaction(
          rsp_unit_reg, rsp_op_reg, rsp_tag_reg, 1'b0, rt_kind, rt_tag
      )) || (snp_valid_reg && (snp_addr_reg == rt_addr)) || (other_busy && (other_addr == rt_addr));
      wire ht_blocked = (rsp_valid_reg && (rsp_addr_reg == ht_addr) && !same_transaction(
          rsp_unit_reg, rsp_op_reg, rsp_tag_reg, 1'b1, ht_kind, ht_tag
      )) || (snp_valid_reg && (snp_addr_reg == ht_addr)) || (other_busy && (other_addr == ht_addr));

      // Held back by an older-ranked offer of the same unit in this cycle
      wire rt_yield = (rt_rsp_valid && (rt_rsp_addr == rt_addr) && !same_transaction(
          UNIT_RT, rt_rsp_op, rt_rsp_tag, 1'b0, rt_kind, rt_tag
      )) || (rt_rsp_spare_valid && (rt_rsp_spare_addr == rt_addr) && !same_transaction(
          UNIT_RT, rt_rsp_spare_op, rt_rsp_spare_tag, 1'b0, rt_kind, rt_tag
      )) || ((j == 1) && rt_sp_dat_valid[0] && (rt_sp_dat_addr[0+:A] == rt_addr));
      wire ht_yield = (ht_rsp_valid && (ht_rsp_addr == ht_addr) && !same_transaction(
          UNIT_HT, ht_rsp_op, ht_rsp_tag, 1'b1, ht_kind, ht_tag
      )) || (ht_rsp_spare_valid && (ht_rsp_spare_addr == ht_addr) && !same_transaction(
          UNIT_HT, ht_rsp_spare_op, ht_rsp_spare_tag, 1'b1, ht_kind, ht_tag
      )) || ((j == 1) && ht_sp_dat_valid[0] && (ht_sp_dat_addr[0+:A] == ht_addr));

      wire [1:0] start_ok = {
        ht_sp_dat_valid[j] && !ht_blocked && !ht_yield,
        rt_sp_dat_valid[j] && !rt_blocked && !rt_yield
      };
      wire [1:0] start_grant;
      wire lane_free = !dat_valid_reg[j] || lane_ready[j];

      glc_arb_rr #(
          .N(2)
      ) lane_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(start_ok & {2{!dat_mid_reg[j]}}),
          .advance(dat_load[j] && !dat_mid_reg[j]),
          .grant(start_grant)
      );

      // The second beat of a line follows its first without a check
      wire cont_ok = dat_from_ht_reg[j] ? ht_sp_dat_valid[j] : rt_sp_dat_valid[j];

      assign dat_sel_ht[j] = dat_mid_reg[j] ? dat_from_ht_reg[j] : start_grant[1];
      assign dat_load[j] = run_reg && lane_free && (dat_mid_reg[j] ? cont_ok : (|start_grant));
      assign rt_dat_take[j] = dat_load[j] && !dat_sel_ht[j];
      assign ht_dat_take[j] = dat_load[j] && dat_sel_ht[j];
    end
  endgenerate

  assign rt_sp_dat_ready = rt_dat_take;
  assign ht_sp_dat_ready = ht_dat_take;

  // Register updates
  wire rsp_fire = rsp_valid_reg && m_rsp_ready;
  wire snp_fire = snp_valid_reg && m_snp_ready;
  wire req_fire = req_valid_reg && m_req_ready;
  wire [1:0] dat_fire = dat_valid_reg & lane_ready;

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

  integer lane;
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      snp_valid_reg <= 1'b0;
      req_valid_reg <= 1'b0;
      dat_valid_reg <= 2'b00;
      dat_mid_reg <= 2'b00;
      rt_rsp_done_reg <= 1'b0;
      ht_rsp_done_reg <= 1'b0;
      snp_done_reg <= 1'b0;
      req_done_reg <= 1'b0;
      rt_dat_done_reg <= 2'b00;
      ht_dat_done_reg <= 2'b00;
    end else begin
      run_reg <= 1'b1;
      if (rsp_load) begin
        rsp_valid_reg <= 1'b1;
      end else if (rsp_fire) begin
        rsp_valid_reg <= 1'b0;
      end
      if (snp_load) begin
        snp_valid_reg <= 1'b1;
      end else if (snp_fire) begin
        snp_valid_reg <= 1'b0;
      end
      if (req_load) begin
        req_valid_reg <= 1'b1;
      end else if (req_fire) begin
        req_valid_reg <= 1'b0;
      end
      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (dat_load[lane]) begin
          dat_valid_reg[lane] <= 1'b1;
          dat_mid_reg[lane]   <= dat_sel_ht[lane] ? !ht_sp_dat_beat[lane] : !rt_sp_dat_beat[lane];
        end else if (dat_fire[lane]) begin
          dat_valid_reg[lane] <= 1'b0;
        end
        rt_dat_done_reg[lane] <= dat_fire[lane] && dat_beat_reg[lane] && !dat_from_ht_reg[lane];
        ht_dat_done_reg[lane] <= dat_fire[lane] && dat_beat_reg[lane] && dat_from_ht_reg[lane];
      end
      rt_rsp_done_reg <= rsp_fire && (rsp_unit_reg == UNIT_RT);
      ht_rsp_done_reg <= rsp_fire && (rsp_unit_reg == UNIT_HT);
      snp_done_reg <= snp_fire;
      req_done_reg <= req_fire;
    end
  end

  always @(posedge clk) begin
    if (rsp_load) begin
      rsp_op_reg   <= rsp_sel_op;
      rsp_tag_reg  <= rsp_sel_tag;
      rsp_addr_reg <= rsp_sel_addr;
      rsp_unit_reg <= rsp_sel_unit;
    end
    if (snp_load) begin
      snp_op_reg   <= rt_snp_op;
      snp_tag_reg  <= rt_snp_tag;
      snp_addr_reg <= rt_snp_addr;
    end
    if (req_load) begin
      req_op_reg   <= ht_sp_req_op;
      req_tag_reg  <= ht_sp_req_tag;
      req_addr_reg <= ht_sp_req_addr;
    end
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (dat_load[lane]) begin
        dat_from_ht_reg[lane] <= dat_sel_ht[lane];
        if (dat_sel_ht[lane]) begin
          dat_kind_reg[lane] <= ht_sp_dat_kind[lane*KW+:KW];
          dat_tag_reg[lane]  <= ht_sp_dat_tag[lane*T+:T];
          dat_beat_reg[lane] <= ht_sp_dat_beat[lane];
          dat_data_reg[lane] <= ht_sp_dat_data[lane*BW+:BW];
          dat_addr_reg[lane] <= ht_sp_dat_addr[lane*A+:A];
        end else begin
          dat_kind_reg[lane] <= rt_sp_dat_kind[lane*KW+:KW];
          dat_tag_reg[lane]  <= rt_sp_dat_tag[lane*T+:T];
          dat_beat_reg[lane] <= rt_sp_dat_beat[lane];
          dat_data_reg[lane] <= rt_sp_dat_data[lane*BW+:BW];
          dat_addr_reg[lane] <= rt_sp_dat_addr[lane*A+:A];
        end
      end
    end
    rsp_done_tag_reg <= rsp_tag_reg;
    snp_done_tag_reg <= snp_tag_reg;
    req_done_tag_reg <= req_tag_reg;
    dat_done_tag_reg <= {dat_tag_reg[1], dat_tag_reg[0]};
  end

  // Socket side
  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_op = rsp_op_reg;
  assign m_rsp_tag = rsp_tag_reg;
  assign m_snp_valid = snp_valid_reg;
  assign m_snp_op = snp_op_reg;
  assign m_snp_addr = snp_addr_reg;
  assign m_snp_tag = snp_tag_reg;
  assign m_req_valid = req_valid_reg;
  assign m_req_op = req_op_reg;
  assign m_req_addr = req_addr_reg;
  assign m_req_tag = req_tag_reg;
  assign m_dat0_valid = dat_valid_reg[0];
  assign m_dat0_kind = dat_kind_reg[0];
  assign m_dat0_tag = dat_tag_reg[0];
  assign m_dat0_beat = dat_beat_reg[0];
  assign m_dat0_data = dat_data_reg[0];
  assign m_dat1_valid = dat_valid_reg[1];
  assign m_dat1_kind = dat_kind_reg[1];
  assign m_dat1_tag = dat_tag_reg[1];
  assign m_dat1_beat = dat_beat_reg[1];
  assign m_dat1_data = dat_data_reg[1];

  // Done strobes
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

  assign out_idle = !rt_rsp_valid && !rt_snp_valid && !ht_rsp_valid && !rsp_valid_reg && !snp_valid_reg && !req_valid_reg && !(|dat_valid_reg) &&
      !(|dat_mid_reg) && !rt_rsp_done_reg && !ht_rsp_done_reg && !snp_done_reg && !req_done_reg &&
      !(|rt_dat_done_reg) && !(|ht_dat_done_reg);

endmodule
