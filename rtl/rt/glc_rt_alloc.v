// Socket requests into the entry table, and the request register toward the
// homes. A new request is compared against every active entry and every open
// SnpInv in the cycle it arrives, and an Upgrade that meets an open SnpInv of
// its line is sent as RdOwn. A request whose line is free goes straight into
// the request register when no queued request wants it, and otherwise waits
// for the round-robin pick over the entries ready to send.
`include "glc_defines.vh"

module glc_rt_alloc (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire hold,

    input  wire                      sp_rt_req_valid,
    output wire                      sp_rt_req_ready,
    input  wire [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    input  wire [  `GLC_LADDR_W-1:0] sp_rt_req_addr,
    input  wire [    `GLC_TAG_W-1:0] sp_rt_req_tag,

    input wire [               `GLC_RT_ENTRIES-1:0] active,
    input wire [               `GLC_RT_ENTRIES-1:0] freeing,
    input wire [               `GLC_RT_ENTRIES-1:0] has_next,
    input wire [               `GLC_RT_ENTRIES-1:0] send_req,
    input wire [               `GLC_RT_ENTRIES-1:0] convert,
    input wire [`GLC_SREQ_OP_W*`GLC_RT_ENTRIES-1:0] entry_op,
    input wire [  `GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,

    input wire                    snp_match_inv,
    input wire [`GLC_LADDR_W-1:0] snp_match_addr,

    input wire [             `GLC_SNP_SLOTS-1:0] slot_inv_open,
    input wire [`GLC_SNP_SLOTS*`GLC_LADDR_W-1:0] slot_addr,

    input wire                    ack_wait_valid,
    input wire [`GLC_LADDR_W-1:0] ack_wait_addr,

    input  wire pb_hit,
    output wire pb_read,
    output wire pb_take,
    output wire pb_kill,
    output wire pb_drop,

    output wire                       alloc_valid,
    output wire                       alloc_open,
    output wire [  `GLC_RT_IDX_W-1:0] alloc_index,
    output wire [                2:0] alloc_state,
    output wire                       alloc_convert,
    output wire                       alloc_local,
    output wire                       alloc_pb,
    output wire                       link_valid,
    output wire [`GLC_RT_ENTRIES-1:0] tail_hit,
    output wire                       bypass,

    output wire                     send_load,
    output wire [`GLC_RT_IDX_W-1:0] send_index,

    output wire                    rt_msg_req_valid,
    input  wire                    rt_msg_req_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_req_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_req_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_req_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_req_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_req_flags
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam OW = `GLC_SREQ_OP_W;
  localparam HW = `GLC_SOCK_W;
  localparam FW = `GLC_FLAGS_W;
  localparam S = `GLC_SNP_SLOTS;

  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_SEND = 3'd2;
  localparam [2:0] ST_SENT = 3'd3;
  localparam [2:0] ST_DONE = 3'd5;

  wire [W-1:0] req_index = sp_rt_req_tag[W-1:0];
  wire req_is_wb = sp_rt_req_op == `GLC_SREQ_WRITE_BACK;
  wire alloc = sp_rt_req_valid && sp_rt_req_ready;

  // Held while a PushData is compared and decided, so the decision sees every
  // entry
  assign sp_rt_req_ready = run && !hold && !active[req_index];

  // Line match
  reg [N-1:0] line_hit;
  reg [N-1:0] tail;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      line_hit[i] = active[i] && (entry_addr[A*i+:A] == sp_rt_req_addr);
      tail[i] = line_hit[i] && !has_next[i] && !freeing[i];
    end
  end

  wire link = alloc && (|tail);

  // Open SnpInv of the line. The socket's copy is gone once it takes the
  // SnpInv, so an Upgrade sent before that goes as RdOwn.
  reg inv_open;
  integer s;
  always @(*) begin
    inv_open = 1'b0;
    for (s = 0; s < S; s = s + 1) begin
      if (slot_inv_open[s] && (slot_addr[A*s+:A] == sp_rt_req_addr)) begin
        inv_open = 1'b1;
      end
    end
  end

  // Push buffer hit. A read in the cycle in which a SnpInv of its line is
  // checked goes to the home, so the socket never installs a line that the
  // snoop has just invalidated. An Upgrade with a SnpInv of its line open
  // drops the line like an RdOwn.
  wire req_is_read = sp_rt_req_op == `GLC_SREQ_RD_SHARED;
  wire req_is_upgrade = sp_rt_req_op == `GLC_SREQ_UPGRADE;
  wire snp_inv_line = snp_match_inv && (snp_match_addr == sp_rt_req_addr);
  wire pb_use = alloc && pb_hit && !(|line_hit);
  wire hit_local = pb_use && req_is_read && !snp_inv_line;
  wire hit_take = pb_use && req_is_upgrade && !inv_open;
  wire hit_kill = alloc && pb_hit && !req_is_read && !hit_take;
  // An Upgrade queued behind its line cannot take the line, so it asks for data
  wire hit_convert = req_is_upgrade && pb_hit && (|line_hit);
  wire req_convert = req_is_upgrade && inv_open;

  // Request register, with a second entry behind it so that its ready is a
  // register of our own
  wire req_out_free;
  wire send_any;
  wire [A-1:0] send_addr;
  // A request waits while the CompAck that ended the last transaction on its
  // line is still queued behind another message toward the homes, so the
  // CompAck always leaves first. The held winner of every group of the send
  // pick is checked before the pick's second level chooses.
  wire [3:0] send_choice;
  wire [4*A-1:0] send_group_addr;
  wire [3:0] send_group_wait;
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_send_wait
      assign send_group_wait[g] = ack_wait_valid && (ack_wait_addr == send_group_addr[g*A+:A]);
    end
  endgenerate
  wire send_after_ack = |(send_choice & send_group_wait);
  wire now_after_ack = ack_wait_valid && (ack_wait_addr == sp_rt_req_addr);
  wire send_go = send_any && req_out_free && !send_after_ack;
  // A request whose line ends this cycle waits one cycle, after the CompAck
  wire go_now = alloc && !(|line_hit) && !req_is_wb && !hit_local && !send_any && req_out_free &&
      !now_after_ack;

  glc_rt_group_pick #(
      .N(N),
      .W(W),
      .P(A)
  ) send_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_req),
      .data(entry_addr),
      .advance(send_go),
      .skip(1'b0),
      .valid(send_any),
      .index(send_index),
      .picked(send_addr),
      .choice(send_choice),
      .group_data(send_group_addr),
      .group_low()
  );

  wire [T-1:0] send_tag;
  generate
    if (T > W) begin : g_tag_pad
      assign send_tag = {{(T - W) {1'b0}}, send_index};
    end else begin : g_tag_full
      assign send_tag = send_index;
    end
  endgenerate

  wire [OW-1:0] send_op = entry_op[OW*send_index+:OW];
  // The SnpInv checked in the cycle of the send converts it too
  wire send_convert = convert[send_index] ||
      (snp_match_inv && (snp_match_addr == send_addr) && (send_op == `GLC_SREQ_UPGRADE));
  wire [`GLC_OP_W-1:0] send_link_op = send_convert ? `GLC_OP_RD_OWN : {1'b0, send_op};
  wire [`GLC_OP_W-1:0] now_link_op = req_convert ? `GLC_OP_RD_OWN : {1'b0, sp_rt_req_op};

  wire [HW-1:0] out_dest = send_go ? send_addr[`GLC_HOME_MSB:`GLC_HOME_LSB] :
      sp_rt_req_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
  wire [`GLC_OP_W-1:0] out_op = send_go ? send_link_op : now_link_op;
  wire [T-1:0] out_tag = send_go ? send_tag : sp_rt_req_tag;
  wire [A-1:0] out_addr = send_go ? send_addr : sp_rt_req_addr;

  glc_rt_skid #(
      .WIDTH(HW + `GLC_OP_W + T + A)
  ) u_req_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(send_go || go_now),
      .in_ready(req_out_free),
      .in_data({out_dest, out_op, out_tag, out_addr}),
      .out_valid(rt_msg_req_valid),
      .out_ready(rt_msg_req_ready),
      .out_data({rt_msg_req_dest, rt_msg_req_op, rt_msg_req_tag, rt_msg_req_addr}),
      .spare_valid(),
      .spare_data()
  );

  assign rt_msg_req_flags = {FW{1'b0}};

  assign alloc_valid = alloc;
  assign alloc_open = sp_rt_req_valid && run && !hold;
  assign alloc_index = req_index;
  assign alloc_state = link ? ST_WAIT : hit_local ? ST_DONE : go_now ? ST_SENT : ST_SEND;
  assign alloc_convert = req_convert || hit_convert;
  assign alloc_local = hit_local;
  assign alloc_pb = hit_local || hit_take;
  assign pb_read = hit_local;
  assign pb_take = hit_take;
  assign pb_kill = hit_kill;
  // The slot goes on every hit but a read's, taken or not
  assign pb_drop = alloc && pb_hit && !req_is_read;
  assign link_valid = link;
  assign tail_hit = tail;
  assign bypass = go_now;
  assign send_load = send_go;

endmodule
