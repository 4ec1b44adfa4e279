// CompAck, PushAck and snoop answers without data toward the homes, sharing
// one output register in round-robin order. A push buffer hit ends here too,
// without a message.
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
  localparam DW = A + 2;

  reg out_valid_reg;
  reg [HW-1:0] out_dest_reg;
  reg [`GLC_OP_W-1:0] out_op_reg;
  reg [T-1:0] out_tag_reg;
  reg [A-1:0] out_addr_reg;
  reg [FW-1:0] out_flags_reg;

  wire ack_any;
  wire [W-1:0] ack_pick_index;
  wire [A-1:0] ack_addr;
  wire ack_pack;
  wire ack_local;
  wire out_free = !out_valid_reg || rt_msg_rsp_ready;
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

  reg [DW*N-1:0] ack_data;
  integer e;
  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      ack_data[DW*e+:DW] = {pack_owed[e], entry_local[e], entry_addr[A*e+:A]};
    end
  end

  glc_rt_pick #(
      .N(N),
      .W(W),
      .P(DW)
  ) ack_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ack_due),
      .data(ack_data),
      .advance(ack_go),
      .valid(ack_any),
      .index(ack_pick_index),
      .picked({ack_pack, ack_local, ack_addr})
  );


  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (load && !quiet) begin
      out_valid_reg <= 1'b1;
    end else if (load || rt_msg_rsp_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ack_go) begin
      out_dest_reg  <= ack_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
      out_op_reg    <= ack_pack ? `GLC_OP_PUSH_ACK : `GLC_OP_COMP_ACK;
      out_tag_reg   <= entry_aux[T*ack_pick_index+:T];
      out_addr_reg  <= ack_addr;
      out_flags_reg <= ack_pack ? KEPT_FLAGS : {FW{1'b0}};
    end else if (load && grant[2]) begin
      out_dest_reg  <= pack_dest;
      out_op_reg    <= `GLC_OP_PUSH_ACK;
      out_tag_reg   <= pack_tag;
      out_addr_reg  <= pack_addr;
      out_flags_reg <= pack_kept ? KEPT_FLAGS : {FW{1'b0}};
    end else if (load) begin
      out_dest_reg  <= snp_reply_dest;
      out_op_reg    <= `GLC_OP_SNP_RSP;
      out_tag_reg   <= snp_reply_tag;
      out_addr_reg  <= snp_reply_addr;
      out_flags_reg <= snp_reply_flags;
    end
  end

  assign ack_send = ack_go && !ack_pack;
  assign pack_send = ack_go && ack_pack;
  assign ack_index = ack_pick_index;
  assign rt_msg_rsp_valid = out_valid_reg;
  assign rt_msg_rsp_dest = out_dest_reg;
  assign rt_msg_rsp_op = out_op_reg;
  assign rt_msg_rsp_tag = out_tag_reg;
  assign rt_msg_rsp_addr = out_addr_reg;
  assign rt_msg_rsp_flags = out_flags_reg;

endmodule
