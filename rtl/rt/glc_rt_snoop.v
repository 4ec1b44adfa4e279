// Snoop slots of the requester tracker. A home snoop first checks the
// tracker's entries for its line: a held WriteBack copy answers it at once,
// and a grant still on its way to the socket makes it wait. Otherwise it goes
// to the socket on m_snp, and the socket's answer becomes SnpRsp or, with
// data, SnpRspData. Its data beats may come before or after the answer. An
// answer without data is checked once more, because a WriteBack of the line
// may have been accepted meanwhile.
`include "glc_defines.vh"

module glc_rt_snoop (
    input wire clk,
    input wire rst_n,

    input  wire                    msg_rt_snp_valid,
    output wire                    msg_rt_snp_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_snp_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_snp_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_snp_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_snp_addr,

    output wire                     match_valid,
    output wire [ `GLC_LADDR_W-1:0] match_addr,
    output wire                     match_inv,
    input  wire                     match_hit_wb,
    input  wire [`GLC_RT_IDX_W-1:0] match_wb_index,
    input  wire                     match_busy,
    input  wire                     match_pb_hit,
    input  wire                     match_pb_used,

    output wire                    rt_sp_snp_valid,
    input  wire                    rt_sp_snp_ready,
    output wire                    rt_sp_snp_op,
    output wire [  `GLC_TAG_W-1:0] rt_sp_snp_tag,
    output wire [`GLC_LADDR_W-1:0] rt_sp_snp_addr,

    input  wire                      sp_rt_rsp_valid,
    output wire                      sp_rt_rsp_ready,
    input  wire [`GLC_SRSP_OP_W-1:0] sp_rt_rsp_op,
    input  wire [    `GLC_TAG_W-1:0] sp_rt_rsp_tag,

    input  wire [              1:0] beat_valid,
    output wire [              1:0] beat_ready,
    input  wire [ 2*`GLC_TAG_W-1:0] beat_tag,
    input  wire [              1:0] beat_beat,
    input  wire [2*`GLC_BEAT_W-1:0] beat_data,

    output wire [               1:0] line_valid,
    input  wire [               1:0] line_ready,
    output wire [ 2*`GLC_SOCK_W-1:0] line_dest,
    output wire [  2*`GLC_TAG_W-1:0] line_tag,
    output wire [2*`GLC_LADDR_W-1:0] line_addr,
    output wire [2*`GLC_FLAGS_W-1:0] line_flags,
    output wire [ 2*`GLC_LINE_W-1:0] line_data,

    output wire                     read_valid,
    input  wire                     read_grant,
    output wire [`GLC_RT_IDX_W-1:0] read_index,
    output wire [  `GLC_SOCK_W-1:0] read_dest,
    output wire [   `GLC_TAG_W-1:0] read_tag,
    output wire [ `GLC_LADDR_W-1:0] read_addr,
    output wire [ `GLC_FLAGS_W-1:0] read_flags,

    output wire                    reply_valid,
    input  wire                    reply_ready,
    output wire [ `GLC_SOCK_W-1:0] reply_dest,
    output wire [  `GLC_TAG_W-1:0] reply_tag,
    output wire [`GLC_LADDR_W-1:0] reply_addr,
    output wire [`GLC_FLAGS_W-1:0] reply_flags,

    output wire [             `GLC_SNP_SLOTS-1:0] slot_at_socket,
    output wire [             `GLC_SNP_SLOTS-1:0] slot_inv_open,
    output wire [`GLC_SNP_SLOTS*`GLC_LADDR_W-1:0] slot_addr,

    output wire                    err_valid,
    output wire [`GLC_LADDR_W-1:0] err_addr,

    output wire idle
);

  localparam S = `GLC_SNP_SLOTS;
  localparam SW = `GLC_SNP_IDX_W;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam BW = `GLC_BEAT_W;
  localparam FW = `GLC_FLAGS_W;

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_MATCH = 3'd1;
  localparam [2:0] ST_SEND = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_DATA = 3'd4;
  localparam [2:0] ST_RSP_MATCH = 3'd5;
  localparam [2:0] ST_READ = 3'd6;
  localparam [2:0] ST_REPLY = 3'd7;

  reg [2:0] state_reg[0:S-1];
  reg [2:0] state_next[0:S-1];
  reg [`GLC_SOCK_W-1:0] home_reg[0:S-1];
  reg [T-1:0] home_tag_reg[0:S-1];
  reg [A-1:0] addr_reg[0:S-1];
  reg [S-1:0] inv_reg;
  reg [S-1:0] shared_reg;
  reg [S-1:0] shared_next;
  reg [W-1:0] wb_index_reg[0:S-1];
  reg [S-1:0] pushed_reg;
  reg [S-1:0] push_used_reg;
  reg [S-1:0] pb_keep_reg;

  // Slot state vectors
  reg [S-1:0] is_free;
  reg [S-1:0] is_match;
  reg [S-1:0] is_send;
  reg [S-1:0] is_read;
  reg [S-1:0] is_reply;
  reg [S-1:0] is_socket;
  reg [S-1:0] is_inv_open;
  integer i;
  always @(*) begin
    for (i = 0; i < S; i = i + 1) begin
      is_free[i] = state_reg[i] == ST_FREE;
      is_match[i] = (state_reg[i] == ST_MATCH) || (state_reg[i] == ST_RSP_MATCH);
      is_send[i] = state_reg[i] == ST_SEND;
      is_read[i] = state_reg[i] == ST_READ;
      is_reply[i] = state_reg[i] == ST_REPLY;
      is_socket[i] = (state_reg[i] == ST_SEND) || (state_reg[i] == ST_WAIT) ||
          (state_reg[i] == ST_DATA);
      // The socket may still send an Upgrade of the line until it takes the
      // SnpInv, so the SnpInv stays open from its intake until the socket's
      // answer is in, or until its check answers it here
      is_inv_open[i] = inv_reg[i] && ((state_reg[i] == ST_MATCH) || (state_reg[i] == ST_SEND) ||
          (state_reg[i] == ST_WAIT));
    end
  end

  assign slot_at_socket = is_socket;
  assign slot_inv_open = is_inv_open;
  genvar g;
  generate
    for (g = 0; g < S; g = g + 1) begin : g_slot_addr
      assign slot_addr[g*A+:A] = addr_reg[g];
    end
  endgenerate

  // Intake into the lowest free slot
  reg [SW-1:0] free_slot;
  always @(*) begin
    free_slot = {SW{1'b0}};
    for (i = S - 1; i >= 0; i = i - 1) begin
      if (is_free[i]) begin
        free_slot = i[SW-1:0];
      end
    end
  end

  wire snp_known = (msg_rt_snp_op == `GLC_OP_SNP_SHARED) || (msg_rt_snp_op == `GLC_OP_SNP_INV);
  wire snp_take = msg_rt_snp_valid && msg_rt_snp_ready && snp_known;
  wire snp_bad = msg_rt_snp_valid && msg_rt_snp_ready && !snp_known;

  assign msg_rt_snp_ready = |is_free;

  // Entry check, one slot a cycle
  wire match_any;
  wire [SW-1:0] match_slot;

  glc_rt_pick #(
      .N(S),
      .W(SW),
      .P(A)
  ) match_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(is_match),
      .data(slot_addr),
      .advance(match_any),
      .valid(match_any),
      .index(match_slot),
      .picked(match_addr),
      .held()
  );

  wire match_first = state_reg[match_slot] == ST_MATCH;

  assign match_valid = match_any;
  assign match_inv   = match_any && match_first && inv_reg[match_slot];

  // A pushed line that the socket never read is answered here without m_snp
  wire match_go = match_any && match_first && !match_busy;
  wire match_skip = match_pb_hit && !match_pb_used;

  // Answer flags
  function [FW-1:0] answer_flags;
    input shared;
    input keep;
    input pushed;
    input used;
    begin
      answer_flags = {FW{1'b0}};
      answer_flags[`GLC_FLAG_SHARED] = shared || keep;
      answer_flags[`GLC_FLAG_PUSHED] = pushed;
      answer_flags[`GLC_FLAG_PUSH_USED] = pushed && used;
    end
  endfunction

  // Snoops toward the socket
  wire send_any;
  wire [SW-1:0] send_slot;
  wire [A-1:0] send_addr;
  reg snp_out_valid_reg;
  reg snp_out_op_reg;
  reg [SW-1:0] snp_out_slot_reg;
  reg [A-1:0] snp_out_addr_reg;
  wire snp_out_load = send_any && (!snp_out_valid_reg || rt_sp_snp_ready);

  glc_rt_pick #(
      .N(S),
      .W(SW),
      .P(A)
  ) send_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(is_send),
      .data(slot_addr),
      .advance(snp_out_load),
      .valid(send_any),
      .index(send_slot),
      .picked(send_addr),
      .held()
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_out_valid_reg <= 1'b0;
    end else if (snp_out_load) begin
      snp_out_valid_reg <= 1'b1;
    end else if (rt_sp_snp_ready) begin
      snp_out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snp_out_load) begin
      snp_out_op_reg   <= inv_reg[send_slot];
      snp_out_slot_reg <= send_slot;
      snp_out_addr_reg <= send_addr;
    end
  end


  assign rt_sp_snp_valid = snp_out_valid_reg;
  assign rt_sp_snp_op = snp_out_op_reg ? `GLC_MSNP_INV : `GLC_MSNP_SHARED;
  assign rt_sp_snp_tag = {{(T - SW) {1'b0}}, snp_out_slot_reg};
  assign rt_sp_snp_addr = snp_out_addr_reg;

  // Socket answers
  wire [SW-1:0] rsp_slot = sp_rt_rsp_tag[SW-1:0];
  wire rsp_in_range = sp_rt_rsp_tag[T-1:SW] == {(T - SW) {1'b0}};
  wire rsp_expected = rsp_in_range && (state_reg[rsp_slot] == ST_WAIT);
  wire rsp_data = (sp_rt_rsp_op == `GLC_SRSP_SNP_I_DATA) || (sp_rt_rsp_op == `GLC_SRSP_SNP_S_DATA);
  wire rsp_shared = (sp_rt_rsp_op == `GLC_SRSP_SNP_S) || (sp_rt_rsp_op == `GLC_SRSP_SNP_S_DATA);
  wire rsp_take = sp_rt_rsp_valid && rsp_expected;
  wire rsp_bad = sp_rt_rsp_valid && !rsp_expected;

  assign sp_rt_rsp_ready = 1'b1;

  // Snoop data: beat 0 waits in a lane register, and beat 1 completes the line
  // in a second one, so the line leaves from registers. Both beats are taken
  // whether or not the slot has its answer yet, and the line leaves once the
  // answer with data is in. The next beat 0 of a lane waits until the line has
  // left, which needs only that answer, and the answer path never waits.
  reg [1:0] b0_valid_reg;
  reg [1:0] full_valid_reg;
  reg [SW-1:0] b0_slot_reg[0:1];
  reg [BW-1:0] b0_data_reg[0:1];
  reg [BW-1:0] b1_data_reg[0:1];
  wire [1:0] line_done;
  wire [1:0] line_void;
  wire [1:0] beat_bad;
  wire [1:0] b0_take;
  wire [1:0] b1_take;
  wire [SW-1:0] lane_slot[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_lane
      wire [T-1:0] tag = beat_tag[g*T+:T];
      wire [SW-1:0] slot = tag[SW-1:0];
      wire in_range = tag[T-1:SW] == {(T - SW) {1'b0}};
      wire [2:0] slot_state = state_reg[slot];
      wire open_here = b0_valid_reg[g] && (b0_slot_reg[g] == slot);
      wire slot_data = (slot_state == ST_WAIT) || (slot_state == ST_DATA);
      wire first_ok = in_range && slot_data;
      wire last_ok = in_range && open_here && slot_data;
      wire is_last = beat_beat[g];
      wire [2:0] line_state = state_reg[b0_slot_reg[g]];
      wire room = !full_valid_reg[g] || line_done[g] || line_void[g];

      assign lane_slot[g] = slot;
      // A line whose slot was answered without data is dropped
      assign line_valid[g] = full_valid_reg[g] && (line_state == ST_DATA);
      assign line_void[g] = full_valid_reg[g] && (line_state != ST_DATA) && (line_state != ST_WAIT);
      assign line_done[g] = line_valid[g] && line_ready[g];
      assign b0_take[g] = beat_valid[g] && !is_last && first_ok && room;
      assign b1_take[g] = beat_valid[g] && is_last && last_ok;
      assign beat_bad[g] = (beat_valid[g] && (is_last ? !last_ok : (!first_ok && room))) ||
          line_void[g];
      assign beat_ready[g] = is_last || room;

      wire [SW-1:0] out_slot = b0_slot_reg[g];
      assign line_dest[g*`GLC_SOCK_W+:`GLC_SOCK_W] = home_reg[out_slot];
      assign line_tag[g*T+:T] = home_tag_reg[out_slot];
      assign line_addr[g*A+:A] = addr_reg[out_slot];
      assign line_flags[g*FW+:FW] = answer_flags(
          shared_reg[out_slot], pb_keep_reg[out_slot], pushed_reg[out_slot], push_used_reg[out_slot]
      );
      assign line_data[g*2*BW+:2*BW] = {b1_data_reg[g], b0_data_reg[g]};

      always @(posedge clk) begin
        if (!rst_n) begin
          b0_valid_reg[g]   <= 1'b0;
          full_valid_reg[g] <= 1'b0;
        end else begin
          if (b0_take[g]) begin
            b0_valid_reg[g] <= 1'b1;
          end else if (beat_valid[g] && is_last && open_here) begin
            b0_valid_reg[g] <= 1'b0;
          end
          if (b1_take[g]) begin
            full_valid_reg[g] <= 1'b1;
          end else if (line_done[g] || line_void[g]) begin
            full_valid_reg[g] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (b0_take[g]) begin
          b0_slot_reg[g] <= slot;
          b0_data_reg[g] <= beat_data[g*BW+:BW];
        end
        // A last beat on a lane with an open first beat may load the data
        // even when it is refused, because the line is not full then and
        // its data is not read. The enable then waits for no slot lookup.
        if (beat_valid[g] && is_last && b0_valid_reg[g]) begin
          b1_data_reg[g] <= beat_data[g*BW+:BW];
        end
      end
    end
  endgenerate

  // Answers from a held WriteBack copy
  wire read_any;
  wire [SW-1:0] read_slot;

  glc_rt_pick #(
      .N(S),
      .W(SW),
      .P(A)
  ) read_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(is_read),
      .data(slot_addr),
      .advance(read_grant),
      .valid(read_any),
      .index(read_slot),
      .picked(read_addr),
      .held()
  );

  assign read_valid = read_any;
  assign read_index = wb_index_reg[read_slot];
  assign read_dest = home_reg[read_slot];
  assign read_tag = home_tag_reg[read_slot];
  assign read_flags = answer_flags(
      shared_reg[read_slot], pb_keep_reg[read_slot], pushed_reg[read_slot], push_used_reg[read_slot]
  );

  // Answers without data
  wire reply_any;
  wire [SW-1:0] reply_slot;
  wire reply_fire = reply_any && reply_ready;

  glc_rt_pick #(
      .N(S),
      .W(SW),
      .P(A)
  ) reply_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(is_reply),
      .data(slot_addr),
      .advance(reply_fire),
      .valid(reply_any),
      .index(reply_slot),
      .picked(reply_addr),
      .held()
  );

  assign reply_valid = reply_any;
  assign reply_dest = home_reg[reply_slot];
  assign reply_tag = home_tag_reg[reply_slot];
  assign reply_flags = answer_flags(
      shared_reg[reply_slot],
      pb_keep_reg[reply_slot],
      pushed_reg[reply_slot],
      push_used_reg[reply_slot]
  );

  // Slot state
  always @(*) begin
    for (i = 0; i < S; i = i + 1) begin
      state_next[i]  = state_reg[i];
      shared_next[i] = shared_reg[i];
      if (snp_take && (free_slot == i[SW-1:0])) begin
        state_next[i]  = ST_MATCH;
        shared_next[i] = 1'b0;
      end
      if (match_any && (match_slot == i[SW-1:0])) begin
        if (match_first) begin
          if (!match_busy) begin
            state_next[i] = match_hit_wb ? ST_READ : match_skip ? ST_REPLY : ST_SEND;
          end
        end else begin
          state_next[i] = match_hit_wb ? ST_READ : ST_REPLY;
        end
      end
      if (snp_out_load && (send_slot == i[SW-1:0])) begin
        state_next[i] = ST_WAIT;
      end
      if (rsp_take && (rsp_slot == i[SW-1:0])) begin
        state_next[i]  = rsp_data ? ST_DATA : ST_RSP_MATCH;
        shared_next[i] = rsp_shared;
      end
      if ((line_done[0] && (b0_slot_reg[0] == i[SW-1:0])) ||
          (line_done[1] && (b0_slot_reg[1] == i[SW-1:0])) ||
          (read_grant && (read_slot == i[SW-1:0])) || (reply_fire && (reply_slot == i[SW-1:0]))) begin
        state_next[i] = ST_FREE;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < S; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i] <= ST_FREE;
      end else begin
        state_reg[i] <= state_next[i];
      end
      shared_reg[i] <= shared_next[i];
      if (snp_take && (free_slot == i[SW-1:0])) begin
        home_reg[i] <= msg_rt_snp_src;
        home_tag_reg[i] <= msg_rt_snp_tag;
        addr_reg[i] <= msg_rt_snp_addr;
        inv_reg[i] <= msg_rt_snp_op == `GLC_OP_SNP_INV;
      end
      if (match_any && (match_slot == i[SW-1:0])) begin
        wb_index_reg[i] <= match_wb_index;
      end
      if (snp_take && (free_slot == i[SW-1:0])) begin
        pushed_reg[i] <= 1'b0;
        push_used_reg[i] <= 1'b0;
        pb_keep_reg[i] <= 1'b0;
      end else if (match_go && (match_slot == i[SW-1:0])) begin
        pushed_reg[i] <= match_pb_hit && inv_reg[i];
        push_used_reg[i] <= match_pb_used;
        pb_keep_reg[i] <= match_pb_hit && !inv_reg[i];
      end
    end
  end

  // Unexpected messages
  reg err_valid_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= snp_bad || rsp_bad || (|beat_bad);
    end
  end

  // Every source's address is kept with its flag and chosen after the
  // register, so that the late checks only reach single flags
  reg snp_bad_reg;
  reg rsp_bad_reg;
  reg beat_bad_reg;
  reg [1:0] void_reg;
  reg [A-1:0] void0_addr_reg;
  reg [A-1:0] void1_addr_reg;
  reg [A-1:0] snp_addr_reg;
  reg [A-1:0] rsp_addr_reg;
  reg [A-1:0] lane0_addr_reg;
  reg [A-1:0] lane1_addr_reg;

  always @(posedge clk) begin
    snp_bad_reg <= snp_bad;
    rsp_bad_reg <= rsp_bad;
    beat_bad_reg <= beat_bad[0];
    void_reg <= line_void;
    snp_addr_reg <= msg_rt_snp_addr;
    rsp_addr_reg <= rsp_in_range ? addr_reg[rsp_slot] : {A{1'b0}};
    lane0_addr_reg <= addr_reg[lane_slot[0]];
    void0_addr_reg <= addr_reg[b0_slot_reg[0]];
    void1_addr_reg <= addr_reg[b0_slot_reg[1]];
    lane1_addr_reg <= addr_reg[lane_slot[1]];
  end

  assign err_valid = err_valid_reg;
  assign err_addr = snp_bad_reg ? snp_addr_reg : rsp_bad_reg ? rsp_addr_reg :
      void_reg[0] ? void0_addr_reg : void_reg[1] ? void1_addr_reg :
      beat_bad_reg ? lane0_addr_reg : lane1_addr_reg;

  assign idle = (&is_free) && !snp_out_valid_reg && !(|b0_valid_reg) && !(|full_valid_reg) &&
      !err_valid_reg;

endmodule
