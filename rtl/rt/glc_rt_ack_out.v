// CompAck, PushAck and snoop answers without data toward the homes, sharing
// one output register in round-robin order. A push buffer hit ends here too,
// without a message. An entry's PushAck is owed for a push that served the
// socket's own RdShared, so it carries LATE as well as KEPT, while PushAcks
// from the push buffer's queue never do.
`include "glc_defines.vh"

module glc_rt_ack_out (
    input wire clk,
    input wire rst_n,

    input wire [             `GLC_RT_ENTRIES-1:0] ack_due,
    input wire [`GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,
    input wire [  `GLC_TAG_W*`GLC_RT_ENTRIES-1:0] entry_aux,
    input wire [             `GLC_RT_ENTRIES-1:0] entry_local,
    input wire [             `GLC_RT_ENTRIES-1:0] pack_owed,

    output wire                     ack_send,
    output wire [`GLC_RT_IDX_W-1:0] ack_index,
    output wire                     pack_send,

    output wire                    ack_wait_valid,
    output wire [`GLC_LADDR_W-1:0] ack_wait_addr,

    input  wire                    pack_valid,
    output wire                    pack_ready,
    input  wire [ `GLC_SOCK_W-1:0] pack_dest,
    input  wire [  `GLC_TAG_W-1:0] pack_tag,
    input  wire [`GLC_LADDR_W-1:0] pack_addr,
    input  wire                    pack_kept,

    input  wire                    snp_reply_valid,
    output wire                    snp_reply_ready,
    input  wire [ `GLC_SOCK_W-1:0] snp_reply_dest,
    input  wire [  `GLC_TAG_W-1:0] snp_reply_tag,
    input  wire [`GLC_LADDR_W-1:0] snp_reply_addr,
    input  wire [`GLC_FLAGS_W-1:0] snp_reply_flags,

    output wire                    rt_msg_rsp_valid,
    input  wire                    rt_msg_rsp_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_rsp_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_rsp_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_rsp_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_rsp_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_rsp_flags
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam HW = `GLC_SOCK_W;
  localparam FW = `GLC_FLAGS_W;
  localparam DW = 2;

  wire ack_any;
  wire [W-1:0] ack_pick_index;
  // The winner's line is read by its index when it is used, which keeps the
  // wide field out of the pick's data registers
  wire [A-1:0] ack_addr = entry_addr[A*ack_pick_index+:A];
  wire ack_pack;
  wire ack_local;
  wire out_free;
  wire [2:0] grant;
  wire load = out_free && (ack_any || snp_reply_valid || pack_valid);

  glc_arb_rr #(
      .N(3)
  ) arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({pack_valid, snp_reply_valid, ack_any}),
      .advance(load),
      .grant(grant)
  );

  wire ack_go = load && grant[0];
  wire quiet = ack_go && ack_local && !ack_pack;
  assign snp_reply_ready = out_free && grant[1];
  assign pack_ready = out_free && grant[2];

  localparam [FW-1:0] KEPT_FLAGS = {{(FW - 1) {1'b0}}, 1'b1} << `GLC_FLAG_KEPT;
  localparam [FW-1:0] LATE_FLAGS = {{(FW - 1) {1'b0}}, 1'b1} << `GLC_FLAG_LATE;
  localparam [FW-1:0] SERVED_FLAGS = KEPT_FLAGS | LATE_FLAGS;

  reg [DW*N-1:0] ack_data;
  integer e;
  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      ack_data[DW*e+:DW] = {pack_owed[e], entry_local[e]};
    end
  end

  glc_rt_group_pick #(
      .N(N),
      .W(W),
      .P(DW)
  ) ack_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ack_due),
      .data(ack_data),
      .advance(ack_go),
      .skip(1'b0),
      .valid(ack_any),
      .index(ack_pick_index),
      .picked({ack_pack, ack_local}),
      .choice(),
      .group_data(),
      .group_low()
  );


  // Output register, with a second entry behind it so that its ready is a
  // register of our own
  reg [HW-1:0] out_dest;
  reg [`GLC_OP_W-1:0] out_op;
  reg [T-1:0] out_tag;
  reg [A-1:0] out_addr;
  reg [FW-1:0] out_flags;

  always @(*) begin
    if (grant[0]) begin
      out_dest  = ack_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
      out_op    = ack_pack ? `GLC_OP_PUSH_ACK : `GLC_OP_COMP_ACK;
      out_tag   = entry_aux[T*ack_pick_index+:T];
      out_addr  = ack_addr;
      out_flags = ack_pack ? SERVED_FLAGS : {FW{1'b0}};
    end else if (grant[2]) begin
      out_dest  = pack_dest;
      out_op    = `GLC_OP_PUSH_ACK;
      out_tag   = pack_tag;
      out_addr  = pack_addr;
      out_flags = pack_kept ? KEPT_FLAGS : {FW{1'b0}};
    end else begin
      out_dest  = snp_reply_dest;
      out_op    = `GLC_OP_SNP_RSP;
      out_tag   = snp_reply_tag;
      out_addr  = snp_reply_addr;
      out_flags = snp_reply_flags;
    end
  end

  wire spare_valid;
  wire [HW+`GLC_OP_W+T+A+FW-1:0] spare;

  glc_rt_skid #(
      .WIDTH(HW + `GLC_OP_W + T + A + FW)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(load && !quiet),
      .in_ready(out_free),
      .in_data({out_dest, out_op, out_tag, out_addr, out_flags}),
      .out_valid(rt_msg_rsp_valid),
      .out_ready(rt_msg_rsp_ready),
      .out_data({
        rt_msg_rsp_dest, rt_msg_rsp_op, rt_msg_rsp_tag, rt_msg_rsp_addr, rt_msg_rsp_flags
      }),
      .spare_valid(spare_valid),
      .spare_data(spare)
  );

  // A CompAck that waits behind another message
  assign ack_wait_valid = spare_valid && (spare[FW+A+T+:`GLC_OP_W] == `GLC_OP_COMP_ACK);
  assign ack_wait_addr = spare[FW+:A];

  assign ack_send = ack_go && !ack_pack;
  assign pack_send = ack_go && ack_pack;
  assign ack_index = ack_pick_index;

endmodule
