// Message layer between the trackers and the router's local port.
// Outbound, every tracker message becomes one control flit or two data flits
// with its first hop taken from the own route table, and goes straight into
// the injection register of the lane that hop names. Inbound, the ejection
// lanes fill per-VC queues that merge round-robin onto the tracker channels,
// with RSP and DAT steered to the RT or the HT by opcode.
`include "glc_defines.vh"

module glc_msg (
    input wire clk,
    input wire rst_n,
    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [2*`GLC_NSOCK*3-1:0] cfg_route_own,
    input wire rt_msg_req_valid,
    output wire rt_msg_req_ready,
    input wire [`GLC_SOCK_W-1:0] rt_msg_req_dest,
    input wire [`GLC_OP_W-1:0] rt_msg_req_op,
    input wire [`GLC_TAG_W-1:0] rt_msg_req_tag,
    input wire [`GLC_LADDR_W-1:0] rt_msg_req_addr,
    input wire [`GLC_FLAGS_W-1:0] rt_msg_req_flags,
    input wire rt_msg_rsp_valid,
    output wire rt_msg_rsp_ready,
    input wire [`GLC_SOCK_W-1:0] rt_msg_rsp_dest,
    input wire [`GLC_OP_W-1:0] rt_msg_rsp_op,
    input wire [`GLC_TAG_W-1:0] rt_msg_rsp_tag,
    input wire [`GLC_LADDR_W-1:0] rt_msg_rsp_addr,
    input wire [`GLC_FLAGS_W-1:0] rt_msg_rsp_flags,
    input wire rt_msg_dat_valid,
    output wire rt_msg_dat_ready,
    input wire [`GLC_SOCK_W-1:0] rt_msg_dat_dest,
    input wire [`GLC_OP_W-1:0] rt_msg_dat_op,
    input wire [`GLC_TAG_W-1:0] rt_msg_dat_tag,
    input wire [`GLC_LADDR_W-1:0] rt_msg_dat_addr,
    input wire [`GLC_FLAGS_W-1:0] rt_msg_dat_flags,
    input wire [`GLC_LINE_W-1:0] rt_msg_dat_data,
    input wire ht_msg_snp_valid,
    output wire ht_msg_snp_ready,
    input wire [`GLC_SOCK_W-1:0] ht_msg_snp_dest,
    input wire [`GLC_OP_W-1:0] ht_msg_snp_op,
    input wire [`GLC_TAG_W-1:0] ht_msg_snp_tag,
    input wire [`GLC_LADDR_W-1:0] ht_msg_snp_addr,
    input wire [`GLC_FLAGS_W-1:0] ht_msg_snp_flags,
    input wire ht_msg_rsp_valid,
    output wire ht_msg_rsp_ready,
    input wire [`GLC_SOCK_W-1:0] ht_msg_rsp_dest,
    input wire [`GLC_OP_W-1:0] ht_msg_rsp_op,
    input wire [`GLC_TAG_W-1:0] ht_msg_rsp_tag,
    input wire [`GLC_LADDR_W-1:0] ht_msg_rsp_addr,
    input wire [`GLC_FLAGS_W-1:0] ht_msg_rsp_flags,
    input wire ht_msg_dat_valid,
    output wire ht_msg_dat_ready,
    input wire [`GLC_SOCK_W-1:0] ht_msg_dat_dest,
    input wire [`GLC_OP_W-1:0] ht_msg_dat_op,
    input wire [`GLC_TAG_W-1:0] ht_msg_dat_tag,
    input wire [`GLC_LADDR_W-1:0] ht_msg_dat_addr,
    input wire [`GLC_FLAGS_W-1:0] ht_msg_dat_flags,
    input wire [`GLC_LINE_W-1:0] ht_msg_dat_data,
    output wire msg_rt_snp_valid,
    input wire msg_rt_snp_ready,
    output wire [`GLC_SOCK_W-1:0] msg_rt_snp_src,
    output wire [`GLC_OP_W-1:0] msg_rt_snp_op,
    output wire [`GLC_TAG_W-1:0] msg_rt_snp_tag,
    output wire [`GLC_LADDR_W-1:0] msg_rt_snp_addr,
    output wire [`GLC_FLAGS_W-1:0] msg_rt_snp_flags,
    output wire msg_rt_rsp_valid,
    input wire msg_rt_rsp_ready,
    output wire [`GLC_SOCK_W-1:0] msg_rt_rsp_src,
    output wire [`GLC_OP_W-1:0] msg_rt_rsp_op,
    output wire [`GLC_TAG_W-1:0] msg_rt_rsp_tag,
    output wire [`GLC_LADDR_W-1:0] msg_rt_rsp_addr,
    output wire [`GLC_FLAGS_W-1:0] msg_rt_rsp_flags,
    output wire msg_rt_dat_valid,
    input wire msg_rt_dat_ready,
    output wire [`GLC_SOCK_W-1:0] msg_rt_dat_src,
    output wire [`GLC_OP_W-1:0] msg_rt_dat_op,
    output wire [`GLC_TAG_W-1:0] msg_rt_dat_tag,
    output wire [`GLC_LADDR_W-1:0] msg_rt_dat_addr,
    output wire [`GLC_FLAGS_W-1:0] msg_rt_dat_flags,
    output wire [`GLC_LINE_W-1:0] msg_rt_dat_data,
    output wire msg_ht_req_valid,
    input wire msg_ht_req_ready,
    output wire [`GLC_SOCK_W-1:0] msg_ht_req_src,
    output wire [`GLC_OP_W-1:0] msg_ht_req_op,
    output wire [`GLC_TAG_W-1:0] msg_ht_req_tag,
    output wire [`GLC_LADDR_W-1:0] msg_ht_req_addr,
    output wire [`GLC_FLAGS_W-1:0] msg_ht_req_flags,
    output wire msg_ht_rsp_valid,
    input wire msg_ht_rsp_ready,
    output wire [`GLC_SOCK_W-1:0] msg_ht_rsp_src,
    output wire [`GLC_OP_W-1:0] msg_ht_rsp_op,
    output wire [`GLC_TAG_W-1:0] msg_ht_rsp_tag,
    output wire [`GLC_LADDR_W-1:0] msg_ht_rsp_addr,
    output wire [`GLC_FLAGS_W-1:0] msg_ht_rsp_flags,
    output wire msg_ht_dat_valid,
    input wire msg_ht_dat_ready,
    output wire [`GLC_SOCK_W-1:0] msg_ht_dat_src,
    output wire [`GLC_OP_W-1:0] msg_ht_dat_op,
    output wire [`GLC_TAG_W-1:0] msg_ht_dat_tag,
    output wire [`GLC_LADDR_W-1:0] msg_ht_dat_addr,
    output wire [`GLC_FLAGS_W-1:0] msg_ht_dat_flags,
    output wire [`GLC_LINE_W-1:0] msg_ht_dat_data,
    output wire [`GLC_NLINK-1:0] msg_rtr_inj_valid,
    output wire [`GLC_NLINK*`GLC_RFLIT_W-1:0] msg_rtr_inj_flit,
    input wire [`GLC_NLINK-1:0] rtr_msg_inj_free_valid,
    input wire [`GLC_NLINK*`GLC_VC_W-1:0] rtr_msg_inj_free_vc,
    input wire [`GLC_NLINK-1:0] rtr_msg_ej_valid,
    input wire [`GLC_NLINK*`GLC_RFLIT_W-1:0] rtr_msg_ej_flit,
    output wire [`GLC_NLINK-1:0] msg_rtr_ej_free_valid,
    output wire [`GLC_NLINK*`GLC_VC_W-1:0] msg_rtr_ej_free_vc,
    output wire [`GLC_NLINK-1:0] msg_ht_dat_sent,
    output wire msg_idle
);

  localparam NCHAN = 6;
  localparam MSG_W = `GLC_SOCK_W + `GLC_OP_W + `GLC_TAG_W + `GLC_LADDR_W + `GLC_FLAGS_W;
  localparam DAT_W = MSG_W + `GLC_LINE_W;
  localparam NCAND = 2 * `GLC_NLINK;
  localparam integer REQ = {30'd0, `GLC_CLASS_REQ};
  localparam integer SNP = {30'd0, `GLC_CLASS_SNP};
  localparam integer RSP = {30'd0, `GLC_CLASS_RSP};
  localparam integer DAT = {30'd0, `GLC_CLASS_DAT};

  // Outbound
  wire inj_idle;

  glc_msg_inj #(
      .NCHAN(NCHAN)
  ) u_inj (
      .clk(clk),
      .rst_n(rst_n),
      .strap_socket_id(strap_socket_id),
      .cfg_route_own(cfg_route_own),
      .ch_valid({
        ht_msg_dat_valid,
        ht_msg_rsp_valid,
        ht_msg_snp_valid,
        rt_msg_dat_valid,
        rt_msg_rsp_valid,
        rt_msg_req_valid
      }),
      .ch_ready({
        ht_msg_dat_ready,
        ht_msg_rsp_ready,
        ht_msg_snp_ready,
        rt_msg_dat_ready,
        rt_msg_rsp_ready,
        rt_msg_req_ready
      }),
      .ch_dest({
        ht_msg_dat_dest,
        ht_msg_rsp_dest,
        ht_msg_snp_dest,
        rt_msg_dat_dest,
        rt_msg_rsp_dest,
        rt_msg_req_dest
      }),
      .ch_op({
        ht_msg_dat_op, ht_msg_rsp_op, ht_msg_snp_op, rt_msg_dat_op, rt_msg_rsp_op, rt_msg_req_op
      }),
      .ch_tag({
        ht_msg_dat_tag,
        ht_msg_rsp_tag,
        ht_msg_snp_tag,
        rt_msg_dat_tag,
        rt_msg_rsp_tag,
        rt_msg_req_tag
      }),
      .ch_addr({
        ht_msg_dat_addr,
        ht_msg_rsp_addr,
        ht_msg_snp_addr,
        rt_msg_dat_addr,
        rt_msg_rsp_addr,
        rt_msg_req_addr
      }),
      .ch_flags({
        ht_msg_dat_flags,
        ht_msg_rsp_flags,
        ht_msg_snp_flags,
        rt_msg_dat_flags,
        rt_msg_rsp_flags,
        rt_msg_req_flags
      }),
      .rt_dat_data(rt_msg_dat_data),
      .ht_dat_data(ht_msg_dat_data),
      .msg_rtr_inj_valid(msg_rtr_inj_valid),
      .msg_rtr_inj_flit(msg_rtr_inj_flit),
      .rtr_msg_inj_free_valid(rtr_msg_inj_free_valid),
      .rtr_msg_inj_free_vc(rtr_msg_inj_free_vc),
      .ht_dat_sent(msg_ht_dat_sent),
      .idle(inj_idle)
  );

  // Ejection lanes
  wire [`GLC_NLINK*`GLC_NVC-1:0] head_valid;
  wire [`GLC_NLINK*`GLC_NVC*MSG_W-1:0] head_msg;
  wire [`GLC_NLINK*2*`GLC_LINE_W-1:0] head_data;
  wire [`GLC_NLINK*`GLC_NVC-1:0] lane_pop;
  wire [`GLC_NLINK-1:0] lane_empty;

  genvar lane;
  generate
    for (lane = 0; lane < `GLC_NLINK; lane = lane + 1) begin : g_lane
      glc_msg_ej_lane #(
          .MSG_W(MSG_W)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(rtr_msg_ej_valid[lane]),
          .in_flit(rtr_msg_ej_flit[lane*`GLC_RFLIT_W+:`GLC_RFLIT_W]),
          .pop(lane_pop[lane*`GLC_NVC+:`GLC_NVC]),
          .head_valid(head_valid[lane*`GLC_NVC+:`GLC_NVC]),
          .head_msg(head_msg[lane*`GLC_NVC*MSG_W+:`GLC_NVC*MSG_W]),
          .head_data(head_data[lane*2*`GLC_LINE_W+:2*`GLC_LINE_W]),
          .free_valid(msg_rtr_ej_free_valid[lane]),
          .free_vc(msg_rtr_ej_free_vc[lane*`GLC_VC_W+:`GLC_VC_W]),
          .empty(lane_empty[lane])
      );
    end
  endgenerate

  // Candidates per inbound channel, lane-major with the route set below
  reg [NCAND-1:0] snp_cand;
  reg [NCAND-1:0] req_cand;
  reg [NCAND-1:0] rt_rsp_cand;
  reg [NCAND-1:0] ht_rsp_cand;
  reg [NCAND-1:0] rt_dat_cand;
  reg [NCAND-1:0] ht_dat_cand;
  reg [NCAND*MSG_W-1:0] snp_msg;
  reg [NCAND*MSG_W-1:0] req_msg;
  reg [NCAND*MSG_W-1:0] rsp_msg;
  reg [NCAND*DAT_W-1:0] dat_msg;
  wire [NCAND-1:0] snp_pop;
  wire [NCAND-1:0] req_pop;
  wire [NCAND-1:0] rt_rsp_pop;
  wire [NCAND-1:0] ht_rsp_pop;
  wire [NCAND-1:0] rt_dat_pop;
  wire [NCAND-1:0] ht_dat_pop;
  reg [`GLC_NLINK*`GLC_NVC-1:0] pop_map;

  integer k;
  integer s;
  integer j;
  integer base;
  reg [`GLC_OP_W-1:0] rsp_op;
  reg [`GLC_OP_W-1:0] dat_op;
  reg rsp_to_ht;
  reg dat_to_ht;
  always @(*) begin
    for (k = 0; k < `GLC_NLINK; k = k + 1) begin
      for (s = 0; s < 2; s = s + 1) begin
        j = k * 2 + s;
        base = k * `GLC_NVC + s * `GLC_NCLASS;
        rsp_op = head_msg[(base+RSP)*MSG_W+`GLC_SOCK_W+:`GLC_OP_W];
        dat_op = head_msg[(base+DAT)*MSG_W+`GLC_SOCK_W+:`GLC_OP_W];
        rsp_to_ht = rsp_op == `GLC_OP_SNP_RSP || rsp_op == `GLC_OP_COMP_ACK ||
            rsp_op == `GLC_OP_PUSH_ACK;
        dat_to_ht = dat_op == `GLC_OP_SNP_RSP_DATA || dat_op == `GLC_OP_WRITE_BACK;

        req_cand[j] = head_valid[base+REQ];
        snp_cand[j] = head_valid[base+SNP];
        rt_rsp_cand[j] = head_valid[base+RSP] && !rsp_to_ht;
        ht_rsp_cand[j] = head_valid[base+RSP] && rsp_to_ht;
        rt_dat_cand[j] = head_valid[base+DAT] && !dat_to_ht;
        ht_dat_cand[j] = head_valid[base+DAT] && dat_to_ht;

        req_msg[j*MSG_W+:MSG_W] = head_msg[(base+REQ)*MSG_W+:MSG_W];
        snp_msg[j*MSG_W+:MSG_W] = head_msg[(base+SNP)*MSG_W+:MSG_W];
        rsp_msg[j*MSG_W+:MSG_W] = head_msg[(base+RSP)*MSG_W+:MSG_W];
        dat_msg[j*DAT_W+:DAT_W] = {
          head_data[(k*2+s)*`GLC_LINE_W+:`GLC_LINE_W], head_msg[(base+DAT)*MSG_W+:MSG_W]
        };

        pop_map[base+REQ] = req_pop[j];
        pop_map[base+SNP] = snp_pop[j];
        pop_map[base+RSP] = rt_rsp_pop[j] || ht_rsp_pop[j];
        pop_map[base+DAT] = rt_dat_pop[j] || ht_dat_pop[j];
      end
    end
  end

  assign lane_pop = pop_map;

  // Inbound channels

  glc_msg_ej_chan #(
      .N(NCAND),
      .WIDTH(MSG_W)
  ) u_rt_snp (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(snp_cand),
      .cand_msg(snp_msg),
      .pop(snp_pop),
      .out_valid(msg_rt_snp_valid),
      .out_ready(msg_rt_snp_ready),
      .out_msg({msg_rt_snp_flags, msg_rt_snp_addr, msg_rt_snp_tag, msg_rt_snp_op, msg_rt_snp_src})
  );

  glc_msg_ej_chan #(
      .N(NCAND),
      .WIDTH(MSG_W)
  ) u_rt_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(rt_rsp_cand),
      .cand_msg(rsp_msg),
      .pop(rt_rsp_pop),
      .out_valid(msg_rt_rsp_valid),
      .out_ready(msg_rt_rsp_ready),
      .out_msg({msg_rt_rsp_flags, msg_rt_rsp_addr, msg_rt_rsp_tag, msg_rt_rsp_op, msg_rt_rsp_src})
  );

  glc_msg_ej_chan #(
      .N(NCAND),
      .WIDTH(DAT_W)
  ) u_rt_dat (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(rt_dat_cand),
      .cand_msg(dat_msg),
      .pop(rt_dat_pop),
      .out_valid(msg_rt_dat_valid),
      .out_ready(msg_rt_dat_ready),
      .out_msg({
        msg_rt_dat_data,
        msg_rt_dat_flags,
        msg_rt_dat_addr,
        msg_rt_dat_tag,
        msg_rt_dat_op,
        msg_rt_dat_src
      })
  );

  glc_msg_ej_chan #(
      .N(NCAND),
      .WIDTH(MSG_W)
  ) u_ht_req (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(req_cand),
      .cand_msg(req_msg),
      .pop(req_pop),
      .out_valid(msg_ht_req_valid),
      .out_ready(msg_ht_req_ready),
      .out_msg({msg_ht_req_flags, msg_ht_req_addr, msg_ht_req_tag, msg_ht_req_op, msg_ht_req_src})
  );

  glc_msg_ej_chan #(
      .N(NCAND),
      .WIDTH(MSG_W)
  ) u_ht_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(ht_rsp_cand),
      .cand_msg(rsp_msg),
      .pop(ht_rsp_pop),
      .out_valid(msg_ht_rsp_valid),
      .out_ready(msg_ht_rsp_ready),
      .out_msg({msg_ht_rsp_flags, msg_ht_rsp_addr, msg_ht_rsp_tag, msg_ht_rsp_op, msg_ht_rsp_src})
  );

  glc_msg_ej_chan #(
      .N(NCAND),
      .WIDTH(DAT_W)
  ) u_ht_dat (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(ht_dat_cand),
      .cand_msg(dat_msg),
      .pop(ht_dat_pop),
      .out_valid(msg_ht_dat_valid),
      .out_ready(msg_ht_dat_ready),
      .out_msg({
        msg_ht_dat_data,
        msg_ht_dat_flags,
        msg_ht_dat_addr,
        msg_ht_dat_tag,
        msg_ht_dat_op,
        msg_ht_dat_src
      })
  );

  assign msg_idle = inj_idle && &lane_empty && !msg_rt_snp_valid && !msg_rt_rsp_valid &&
      !msg_rt_dat_valid && !msg_ht_req_valid && !msg_ht_rsp_valid && !msg_ht_dat_valid;

endmodule
