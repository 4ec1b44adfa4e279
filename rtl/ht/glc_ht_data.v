// Home tracker data paths: inbound snoop data, WriteBack data and memory read
// beats into the line buffer, grant data out to the network, and memory
// write and consult data out to the socket on lane 0. Grant data is picked
// only for a destination whose injection lane can take it, counting the
// lines already on their way to that lane's staging queue, so the one output
// queue never waits on a full lane while the other lanes starve.

`include "glc_defines.vh"

module glc_ht_data (
    input clk,
    input rst_n,
    input test_mode,

    input [2*`GLC_NSOCK*3-1:0] cfg_route_own,
    input [`GLC_NLINK-1:0] msg_ht_dat_sent,

    input [`GLC_HT_ENTRIES-1:0] e_valid,
    input [`GLC_HT_ENTRIES*`GLC_SOCK_W-1:0] e_sock,
    input [`GLC_HT_ENTRIES*`GLC_TAG_W-1:0] e_tag,
    input [`GLC_HT_ENTRIES*`GLC_LADDR_W-1:0] e_addr,
    input [`GLC_HT_ENTRIES-1:0] e_want_dat,
    input [`GLC_HT_ENTRIES-1:0] e_dat_exclusive,
    input [`GLC_HT_ENTRIES-1:0] e_dat_push,
    input [`GLC_HT_ENTRIES-1:0] e_want_spdat,
    input [`GLC_HT_ENTRIES-1:0] e_spdat_consult,
    input [`GLC_HT_ENTRIES*`GLC_NSOCK-1:0] e_snp_wait,
    input [`GLC_HT_ENTRIES-1:0] e_owner_snoop,
    input [`GLC_HT_ENTRIES-1:0] e_mem_data_wait,

    input msg_ht_dat_valid,
    output msg_ht_dat_ready,
    input [`GLC_SOCK_W-1:0] msg_ht_dat_src,
    input [`GLC_OP_W-1:0] msg_ht_dat_op,
    input [`GLC_TAG_W-1:0] msg_ht_dat_tag,
    input [`GLC_LINE_W-1:0] msg_ht_dat_data,
    input wb_alloc,
    input wb_taken,
    input [`GLC_HT_IDX_W-1:0] wb_entry,
    output msg_wr_ready,

    input [1:0] sp_ht_dat_valid,
    output [1:0] sp_ht_dat_ready,
    input [2*`GLC_SDAT_KIND_W-1:0] sp_ht_dat_kind,
    input [2*`GLC_TAG_W-1:0] sp_ht_dat_tag,
    input [1:0] sp_ht_dat_beat,
    input [2*`GLC_BEAT_W-1:0] sp_ht_dat_data,

    output ht_msg_dat_valid,
    input ht_msg_dat_ready,
    output [`GLC_SOCK_W-1:0] ht_msg_dat_dest,
    output [`GLC_OP_W-1:0] ht_msg_dat_op,
    output [`GLC_TAG_W-1:0] ht_msg_dat_tag,
    output [`GLC_LADDR_W-1:0] ht_msg_dat_addr,
    output [`GLC_FLAGS_W-1:0] ht_msg_dat_flags,
    output [`GLC_LINE_W-1:0] ht_msg_dat_data,

    output [1:0] ht_sp_dat_valid,
    input [1:0] ht_sp_dat_ready,
    output [2*`GLC_MDAT_KIND_W-1:0] ht_sp_dat_kind,
    output [2*`GLC_TAG_W-1:0] ht_sp_dat_tag,
    output [1:0] ht_sp_dat_beat,
    output [2*`GLC_BEAT_W-1:0] ht_sp_dat_data,
    output [2*`GLC_LADDR_W-1:0] ht_sp_dat_addr,

    output snp_data_take,
    output [`GLC_HT_IDX_W-1:0] dat_in_entry,
    output dat_bad,
    output [1:0] lane_bad,
    output msg_wr_done,
    output [`GLC_HT_IDX_W-1:0] msg_wr_done_entry,
    output [1:0] lane_wr_done,
    output [2*`GLC_HT_IDX_W-1:0] lane_wr_done_entry,
    output [`GLC_HT_ENTRIES-1:0] dat_sent,
    output remote_read,
    output [`GLC_HT_ENTRIES-1:0] spdat_sent,
    output order_valid,
    output [`GLC_HT_IDX_W-1:0] order_entry,
    input spdat_done,
    output line_rd_data_valid,
    output dat_fifo_in_ready,
    output beat_rd_data_valid,
    output beat_fifo_in_ready,
    output idle
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam TAG_W = `GLC_TAG_W;
  localparam BEAT_W = `GLC_BEAT_W;
  localparam LINE_W = `GLC_LINE_W;
  localparam DAT_HDR_W = SOCK_W + `GLC_OP_W + TAG_W + LADDR_W;
  localparam BEAT_HDR_W = `GLC_MDAT_KIND_W + TAG_W + 1 + LADDR_W;
  localparam NLINK = `GLC_NLINK;
  localparam PORT_W = `GLC_PORT_W;
  localparam LANE_LIMIT = `GLC_MSG_STAGE_DEPTH;
  localparam LANE_CNT_W = 2;

  // Entry index as a tag
  function [TAG_W-1:0] entry_tag;
    input [IDX_W-1:0] entry;
    begin
      entry_tag = {TAG_W{1'b0}};
      entry_tag[IDX_W-1:0] = entry;
    end
  endfunction

  // Line address with the home tracker entry in its low eight bits
  function [LADDR_W-1:0] with_aux;
    input [LADDR_W-1:0] line;
    input [IDX_W-1:0] entry;
    begin
      with_aux = line;
      with_aux[TAG_W-1:0] = entry_tag(entry);
    end
  endfunction

  // Tag that names an existing entry
  function tag_in_range;
    input [TAG_W-1:0] tag;
    integer bit_index;
    begin
      tag_in_range = 1'b1;
      for (bit_index = IDX_W; bit_index < TAG_W; bit_index = bit_index + 1) begin
        if (tag[bit_index]) tag_in_range = 1'b0;
      end
    end
  endfunction

  wire [2:0] dat_fifo_count;
  wire dat_fifo_out_valid;
  wire [DAT_HDR_W+LINE_W-1:0] dat_fifo_out;
  wire line_rd_grant;
  wire [3:0] line_busy;
  wire [LINE_W-1:0] line_rd_data;

  wire [2:0] beat_fifo_count;
  wire beat_fifo_out_valid;
  wire [BEAT_HDR_W+BEAT_W-1:0] beat_fifo_out;
  wire beat_rd_grant;
  wire [BEAT_W-1:0] beat_rd_data;

  wire msg_wr_valid;
  wire [1:0] lane_wr_valid;
  wire [1:0] lane_wr_ready;
  wire lbuf_idle;

  reg beat_active_reg;
  reg [IDX_W-1:0] beat_entry_reg;
  reg beat_second_reg;
  reg [BEAT_HDR_W-1:0] beat_hdr_reg;

  // Inbound data checks
  assign dat_in_entry = msg_ht_dat_tag[IDX_W-1:0];
  wire [NSOCK-1:0] dat_in_wait = e_snp_wait[dat_in_entry*NSOCK+:NSOCK];
  wire snp_data_ok = msg_ht_dat_valid && msg_ht_dat_op == `GLC_OP_SNP_RSP_DATA && tag_in_range(
      msg_ht_dat_tag
  ) && e_valid[dat_in_entry] && dat_in_wait[msg_ht_dat_src];
  wire snp_data_write = snp_data_ok && e_owner_snoop[dat_in_entry];
  assign snp_data_take = snp_data_ok && (!snp_data_write || msg_wr_ready);
  assign dat_bad = msg_ht_dat_valid && msg_ht_dat_op != `GLC_OP_WRITE_BACK && !snp_data_ok;

  assign msg_wr_valid = snp_data_write && msg_wr_ready || wb_alloc;
  assign msg_ht_dat_ready = wb_taken || snp_data_take || dat_bad;

  wire [1:0] lane_ok;
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [TAG_W-1:0] lane_tag = sp_ht_dat_tag[lane*TAG_W+:TAG_W];
      wire [IDX_W-1:0] lane_entry = lane_tag[IDX_W-1:0];
      assign lane_ok[lane] = sp_ht_dat_kind[lane*`GLC_SDAT_KIND_W+:`GLC_SDAT_KIND_W] ==
          `GLC_SDAT_MEM && tag_in_range(
          lane_tag
      ) && e_valid[lane_entry] && e_mem_data_wait[lane_entry];
    end
  endgenerate
  assign lane_wr_valid = sp_ht_dat_valid & lane_ok;
  // A lane's ready is its staging register's alone, so the tag check stays
  // off the ready. A bad beat is dropped, and reported, when it is taken.
  assign sp_ht_dat_ready = lane_wr_ready;
  assign lane_bad = sp_ht_dat_valid & ~lane_ok & lane_wr_ready;

  // Grant data: one line read a cycle while the output queue has room
  wire dat_pick_valid;
  wire [N-1:0] dat_grant;
  wire [IDX_W-1:0] dat_pick;
  wire dat_room = {1'b0, dat_fifo_count} + {3'd0, line_rd_data_valid} < 4'd3;
  reg [DAT_HDR_W-1:0] dat_hdr_reg;

  // Lines per injection lane between the pick and the lane's staging queue.
  // The lane of a destination is the first hop of the own route table in
  // set 0, exactly as the message layer looks it up.
  reg [NLINK*LANE_CNT_W-1:0] lane_count_reg;
  reg [NLINK*LANE_CNT_W-1:0] lane_count_next;
  reg [NSOCK-1:0] sock_room_reg;
  reg [NSOCK-1:0] sock_room_next;
  reg [N-1:0] dat_mask;
  // Fields of the winner, read by the picker from its registered row
  localparam DAT_DATA_W = 2 + TAG_W + LADDR_W + SOCK_W;
  wire [N*DAT_DATA_W-1:0] dat_data;
  wire [DAT_DATA_W-1:0] dat_pick_data;
  wire dat_pick_push = dat_pick_data[DAT_DATA_W-1];
  wire dat_pick_exclusive = dat_pick_data[DAT_DATA_W-2];
  wire [TAG_W-1:0] dat_pick_tag = dat_pick_data[SOCK_W+LADDR_W+:TAG_W];
  wire [LADDR_W-1:0] dat_pick_addr = dat_pick_data[SOCK_W+:LADDR_W];
  wire [SOCK_W-1:0] dat_pick_sock = dat_pick_data[0+:SOCK_W];
  wire [3:0] dat_group_grant;
  wire [4*DAT_DATA_W-1:0] dat_group_data;

  genvar data_entry;
  generate
    for (data_entry = 0; data_entry < N; data_entry = data_entry + 1) begin : g_dat_data
      assign dat_data[data_entry*DAT_DATA_W+:DAT_DATA_W] = {
        e_dat_push[data_entry],
        e_dat_exclusive[data_entry],
        e_tag[data_entry*TAG_W+:TAG_W],
        e_addr[data_entry*LADDR_W+:LADDR_W],
        e_sock[data_entry*SOCK_W+:SOCK_W]
      };
    end
  endgenerate
  integer lane_index;
  integer sock_index;
  integer entry_index;
  integer group_index;

  // The lane of every group's held winner is looked up before the groups
  // are chosen between, and each lane's room is formed both with and
  // without the line now read, so the choice only selects
  reg [NLINK-1:0] lane_read;
  reg [PORT_W-1:0] group_lane;
  reg [LANE_CNT_W-1:0] lane_left;
  reg [NLINK-1:0] room_if_read;
  reg [NLINK-1:0] room_if_not;
  reg [NLINK-1:0] lane_room_next;
  reg [NLINK:0] port_room;

  always @(*) begin
    lane_read = {NLINK{1'b0}};
    for (group_index = 0; group_index < 4; group_index = group_index + 1) begin
      group_lane = cfg_route_own[dat_group_data[group_index*DAT_DATA_W+:SOCK_W]*3+:PORT_W];
      for (lane_index = 0; lane_index < NLINK; lane_index = lane_index + 1) begin
        if (dat_group_grant[group_index] && group_lane == lane_index[PORT_W-1:0]) begin
          lane_read[lane_index] = line_rd_grant;
        end
      end
    end
    for (lane_index = 0; lane_index < NLINK; lane_index = lane_index + 1) begin
      lane_left = lane_count_reg[lane_index*LANE_CNT_W+:LANE_CNT_W] -
          {{(LANE_CNT_W - 1) {1'b0}}, msg_ht_dat_sent[lane_index]};
      room_if_read[lane_index] = {1'b0, lane_left} + 1'b1 < LANE_LIMIT[LANE_CNT_W:0];
      room_if_not[lane_index] = lane_left < LANE_LIMIT[LANE_CNT_W-1:0];
      lane_room_next[lane_index] = lane_read[lane_index] ? room_if_read[lane_index] :
          room_if_not[lane_index];
      lane_count_next[lane_index*LANE_CNT_W+:LANE_CNT_W] =
          lane_left + {{(LANE_CNT_W - 1) {1'b0}}, lane_read[lane_index]};
    end
    // Port 3 names the home's own socket, which no lane carries, so it never
    // waits for lane room
    port_room = {1'b1, lane_room_next};
    for (sock_index = 0; sock_index < NSOCK; sock_index = sock_index + 1) begin
      sock_room_next[sock_index] = port_room[cfg_route_own[sock_index*3+:PORT_W]];
    end
    for (entry_index = 0; entry_index < N; entry_index = entry_index + 1) begin
      dat_mask[entry_index] = !sock_room_reg[e_sock[entry_index*SOCK_W+:SOCK_W]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_count_reg <= {(NLINK * LANE_CNT_W) {1'b0}};
      sock_room_reg  <= {NSOCK{1'b1}};
    end else begin
      lane_count_reg <= lane_count_next;
      sock_room_reg  <= sock_room_next;
    end
  end

  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W),
      .DATA_W(DAT_DATA_W)
  ) u_dat_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_want_dat),
      .mask (dat_mask),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(line_busy),
      .data (dat_data),
      .take (line_rd_grant),
      .valid(dat_pick_valid),
      .grant(dat_grant),
      .index(dat_pick),
      .pick_data(dat_pick_data),
      .group_grant(dat_group_grant),
      .group_data(dat_group_data)
  );

  // Memory write and consult data: both beats of a line back to back
  wire order_in_ready;
  wire [3:0] order_count;
  wire spdat_pick_valid;
  wire [N-1:0] spdat_grant;
  wire [IDX_W-1:0] spdat_pick;
  wire spdat_pick_data_unused;
  wire [3:0] spdat_pick_groups_unused;
  wire [3:0] spdat_pick_group_data_unused;
  wire spdat_load = !beat_active_reg && spdat_pick_valid && order_in_ready;
  wire beat_room = {1'b0, beat_fifo_count} + {3'd0, beat_rd_data_valid} < 4'd3;
  wire beat_consult = e_spdat_consult[beat_entry_reg];

  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_spdat_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_want_spdat),
      .mask ({N{1'b0}}),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (spdat_load),
      .valid(spdat_pick_valid),
      .grant(spdat_grant),
      .index(spdat_pick),
      .pick_data(spdat_pick_data_unused),
      .group_grant(spdat_pick_groups_unused),
      .group_data(spdat_pick_group_data_unused)
  );

  glc_ht_lbuf u_lbuf (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .msg_wr_valid(msg_wr_valid),
      .msg_wr_ready(msg_wr_ready),
      .msg_wr_entry(msg_ht_dat_op == `GLC_OP_WRITE_BACK ? wb_entry : dat_in_entry),
      .msg_wr_data(msg_ht_dat_data),
      .msg_wr_done(msg_wr_done),
      .msg_wr_done_entry(msg_wr_done_entry),
      .lane_wr_valid(lane_wr_valid),
      .lane_wr_ready(lane_wr_ready),
      .lane_wr_entry({sp_ht_dat_tag[TAG_W+:IDX_W], sp_ht_dat_tag[0+:IDX_W]}),
      .lane_wr_beat(sp_ht_dat_beat),
      .lane_wr_data(sp_ht_dat_data),
      .lane_wr_done(lane_wr_done),
      .lane_wr_done_entry(lane_wr_done_entry),
      .line_rd_valid(dat_pick_valid && dat_room),
      .line_rd_entry(dat_pick),
      .line_rd_grant(line_rd_grant),
      .line_busy(line_busy),
      .line_rd_data_valid(line_rd_data_valid),
      .line_rd_data(line_rd_data),
      .beat_rd_valid(beat_active_reg && beat_room),
      .beat_rd_entry(beat_entry_reg),
      .beat_rd_beat(beat_second_reg),
      .beat_rd_grant(beat_rd_grant),
      .beat_rd_data_valid(beat_rd_data_valid),
      .beat_rd_data(beat_rd_data),
      .idle(lbuf_idle)
  );

  // Grant data out. PushData starts a transaction, so it carries the entry
  // in its tag and a plain line address.
  always @(posedge clk) begin
    if (line_rd_grant) begin
      dat_hdr_reg <= {
        dat_pick_sock,
        dat_pick_push ? `GLC_OP_PUSH_DATA : dat_pick_exclusive ? `GLC_OP_DATA_M : `GLC_OP_DATA_S,
        dat_pick_push ? entry_tag(dat_pick) : dat_pick_tag,
        dat_pick_push ? dat_pick_addr : with_aux(dat_pick_addr, dat_pick)
      };
    end
  end

  glc_fifo #(
      .DEPTH(4),
      .WIDTH(DAT_HDR_W + LINE_W)
  ) u_dat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(line_rd_data_valid),
      .in_ready(dat_fifo_in_ready),
      .in_data({dat_hdr_reg, line_rd_data}),
      .out_valid(dat_fifo_out_valid),
      .out_ready(ht_msg_dat_ready),
      .out_data(dat_fifo_out),
      .count(dat_fifo_count)
  );

  assign ht_msg_dat_valid = dat_fifo_out_valid;
  assign ht_msg_dat_data = dat_fifo_out[LINE_W-1:0];
  assign ht_msg_dat_addr = dat_fifo_out[LINE_W+:LADDR_W];
  assign ht_msg_dat_tag = dat_fifo_out[LINE_W+LADDR_W+:TAG_W];
  assign ht_msg_dat_op = dat_fifo_out[LINE_W+LADDR_W+TAG_W+:`GLC_OP_W];
  assign ht_msg_dat_dest = dat_fifo_out[LINE_W+LADDR_W+TAG_W+`GLC_OP_W+:SOCK_W];
  assign ht_msg_dat_flags = {`GLC_FLAGS_W{1'b0}};
  assign dat_sent = dat_grant & {N{line_rd_grant}};
  assign remote_read = line_rd_grant && !dat_pick_exclusive && !dat_pick_push;

  // Beats out
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_active_reg <= 1'b0;
    end else if (spdat_load) begin
      beat_active_reg <= 1'b1;
    end else if (beat_rd_grant && beat_second_reg) begin
      beat_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spdat_load) begin
      beat_entry_reg  <= spdat_pick;
      beat_second_reg <= 1'b0;
    end else if (beat_rd_grant) begin
      beat_second_reg <= 1'b1;
    end
    if (beat_rd_grant) begin
      beat_hdr_reg <= {
        beat_consult ? `GLC_MDAT_CONSULT : `GLC_MDAT_MEM_WR,
        beat_consult ? e_tag[beat_entry_reg*TAG_W+:TAG_W] : entry_tag(beat_entry_reg),
        beat_second_reg,
        e_addr[beat_entry_reg*LADDR_W+:LADDR_W]
      };
    end
  end

  // Done strobes for the last beat come back in sending order
  glc_fifo #(
      .DEPTH(8),
      .WIDTH(IDX_W)
  ) u_beat_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(spdat_load),
      .in_ready(order_in_ready),
      .in_data(spdat_pick),
      .out_valid(order_valid),
      .out_ready(spdat_done),
      .out_data(order_entry),
      .count(order_count)
  );

  glc_fifo #(
      .DEPTH(4),
      .WIDTH(BEAT_HDR_W + BEAT_W)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_rd_data_valid),
      .in_ready(beat_fifo_in_ready),
      .in_data({beat_hdr_reg, beat_rd_data}),
      .out_valid(beat_fifo_out_valid),
      .out_ready(ht_sp_dat_ready[0]),
      .out_data(beat_fifo_out),
      .count(beat_fifo_count)
  );

  // Lane 1 stays idle: the tracker's own socket traffic is well under half a line a cycle
  assign ht_sp_dat_valid = {1'b0, beat_fifo_out_valid};
  assign ht_sp_dat_data = {{BEAT_W{1'b0}}, beat_fifo_out[BEAT_W-1:0]};
  assign ht_sp_dat_addr = {{LADDR_W{1'b0}}, beat_fifo_out[BEAT_W+:LADDR_W]};
  assign ht_sp_dat_beat = {1'b0, beat_fifo_out[BEAT_W+LADDR_W]};
  assign ht_sp_dat_tag = {{TAG_W{1'b0}}, beat_fifo_out[BEAT_W+LADDR_W+1+:TAG_W]};
  assign ht_sp_dat_kind = {
    {`GLC_MDAT_KIND_W{1'b0}}, beat_fifo_out[BEAT_W+LADDR_W+1+TAG_W+:`GLC_MDAT_KIND_W]
  };
  assign spdat_sent = spdat_grant & {N{spdat_load}};

  assign idle = !dat_fifo_out_valid && !beat_fifo_out_valid && !beat_active_reg && lbuf_idle &&
      !line_rd_data_valid && lane_count_reg == {(NLINK * LANE_CNT_W) {1'b0}};

endmodule
