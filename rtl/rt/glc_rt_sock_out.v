// Completions and grant data toward the socket, and the one line buffer read
// of each cycle. A read serves grant data for a lane, WriteBack data for the
// home, or a held WriteBack copy for a snoop, on a bank that no write uses in
// that cycle. Nothing goes to the socket about a line whose snoop is still
// there.
`include "glc_defines.vh"

module glc_rt_sock_out (
    input wire clk,
    input wire rst_n,

    input wire [               `GLC_RT_ENTRIES-1:0] rsp_pend,
    input wire [               `GLC_RT_ENTRIES-1:0] dlv_pend,
    input wire [               `GLC_RT_ENTRIES-1:0] send_wb,
    input wire [  `GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,
    input wire [`GLC_MRSP_OP_W*`GLC_RT_ENTRIES-1:0] entry_rsp_op,
    input wire [               `GLC_RT_ENTRIES-1:0] entry_pb,
    input wire [ `GLC_PB_IDX_W*`GLC_RT_ENTRIES-1:0] entry_slot,

    input wire [             `GLC_SNP_SLOTS-1:0] slot_at_socket,
    input wire [`GLC_SNP_SLOTS*`GLC_LADDR_W-1:0] slot_addr,

    input wire                    ack_wait_valid,
    input wire [`GLC_LADDR_W-1:0] ack_wait_addr,

    output wire                      rt_sp_rsp_valid,
    input  wire                      rt_sp_rsp_ready,
    output wire [`GLC_MRSP_OP_W-1:0] rt_sp_rsp_op,
    output wire [    `GLC_TAG_W-1:0] rt_sp_rsp_tag,
    output wire [  `GLC_LADDR_W-1:0] rt_sp_rsp_addr,

    output wire                     rsp_out_load,
    output wire [`GLC_RT_IDX_W-1:0] rsp_out_index,

    input  wire [`GLC_TRK_BANKS-1:0] bank_busy,
    input  wire [`GLC_TRK_BANKS-1:0] wb_bank_wait,
    input  wire                      snp_read_valid,
    input  wire [ `GLC_RT_IDX_W-1:0] snp_read_index,
    input  wire                      dat_read_ok,
    output wire                      snp_read_grant,

    output wire                     rd_issue,
    output wire [`GLC_RT_IDX_W-1:0] rd_index,

    output wire                     dlv_issue,
    output wire [`GLC_RT_IDX_W-1:0] dlv_index,
    output wire                     wb_issue,
    output wire [`GLC_RT_IDX_W-1:0] wb_index,
    output wire [  `GLC_SOCK_W-1:0] wb_dest,
    output wire [   `GLC_TAG_W-1:0] wb_tag,
    output wire [ `GLC_LADDR_W-1:0] wb_addr,

    input wire [`GLC_LINE_W-1:0] rd_data,

    input  wire                     pb_busy,
    output wire                     pb_rd_valid,
    output wire [`GLC_PB_IDX_W-1:0] pb_rd_slot,
    input  wire [  `GLC_LINE_W-1:0] pb_rd_data,

    output wire [                   1:0] rt_sp_dat_valid,
    input  wire [                   1:0] rt_sp_dat_ready,
    output wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind,
    output wire [      2*`GLC_TAG_W-1:0] rt_sp_dat_tag,
    output wire [                   1:0] rt_sp_dat_beat,
    output wire [     2*`GLC_BEAT_W-1:0] rt_sp_dat_data,
    output wire [    2*`GLC_LADDR_W-1:0] rt_sp_dat_addr,

    output wire idle
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam RW = `GLC_MRSP_OP_W;
  localparam BKW = `GLC_TRK_BANK_W;
  localparam PW = `GLC_PB_IDX_W;
  localparam DW = A + PW + 1;

  function line_at_socket;
    input [A-1:0] addr;
    input [`GLC_SNP_SLOTS-1:0] at_socket;
    input [`GLC_SNP_SLOTS*A-1:0] addrs;
    integer s;
    begin
      line_at_socket = 1'b0;
      for (s = 0; s < `GLC_SNP_SLOTS; s = s + 1) begin
        if (at_socket[s] && (addrs[s*A+:A] == addr)) begin
          line_at_socket = 1'b1;
        end
      end
    end
  endfunction

  function [T-1:0] as_tag;
    input [W-1:0] index;
    begin
      as_tag = {T{1'b0}};
      as_tag[W-1:0] = index;
    end
  endfunction

  // Completions, with a second entry behind the output register so that its
  // ready is a register of our own
  wire rsp_any;
  wire [W-1:0] rsp_index;
  wire [A-1:0] rsp_addr;
  wire [3:0] rsp_choice;
  wire [4*A-1:0] rsp_group_addr;
  wire [3:0] rsp_group_held;
  wire rsp_held = |(rsp_choice & rsp_group_held);
  wire rsp_out_free;
  wire rsp_load = rsp_any && !rsp_held && rsp_out_free;
  wire rsp_out_valid;

  glc_rt_group_pick #(
      .N(N),
      .W(W),
      .P(A)
  ) rsp_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_pend),
      .data(entry_addr),
      .advance(rsp_load || (rsp_any && rsp_held)),
      .skip(1'b0),
      .valid(rsp_any),
      .index(rsp_index),
      .picked(rsp_addr),
      .choice(rsp_choice),
      .group_data(rsp_group_addr),
      .group_low()
  );

  glc_rt_skid #(
      .WIDTH(RW + T + A)
  ) u_rsp_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_load),
      .in_ready(rsp_out_free),
      .in_data({entry_rsp_op[RW*rsp_index+:RW], as_tag(rsp_index), rsp_addr}),
      .out_valid(rsp_out_valid),
      .out_ready(rt_sp_rsp_ready),
      .out_data({rt_sp_rsp_op, rt_sp_rsp_tag, rt_sp_rsp_addr}),
      .spare_valid(),
      .spare_data()
  );

  assign rt_sp_rsp_valid = rsp_out_valid;
  assign rsp_out_load = rsp_load;
  assign rsp_out_index = rsp_index;

  // Line buffer reads
  wire dlv_any;
  wire [W-1:0] dlv_pick_index;
  wire wb_any;
  wire [W-1:0] wb_pick_index;
  wire [A-1:0] wb_entry_addr;

  wire [1:0] lane_room;
  reg land_valid_reg;
  reg land_pb_reg;
  reg land_lane_reg;
  reg [W-1:0] land_index_reg;
  reg [A-1:0] land_addr_reg;

  wire [1:0] lane_ok = lane_room & ~({2{land_valid_reg}} &{land_lane_reg, !land_lane_reg});
  wire [A-1:0] dlv_addr;
  wire dlv_pb;
  wire [PW-1:0] dlv_slot;
  wire [3:0] dlv_choice;
  wire [4*DW-1:0] dlv_group_data;
  wire [4*(W-2)-1:0] dlv_group_low;
  wire [3:0] dlv_group_held;
  wire [3:0] dlv_group_ok;
  wire [3:0] wb_choice;
  wire [4*A-1:0] wb_group_addr;
  wire [4*(W-2)-1:0] wb_group_low;
  wire [3:0] wb_group_ok;
  wire dlv_held = |(dlv_choice & dlv_group_held);
  wire [2:0] rd_req;
  wire [2:0] rd_grant;

  // WriteBack data and held copies also wait for their banks' input beats
  wire [`GLC_TRK_BANKS-1:0] wb_read_busy = bank_busy | wb_bank_wait;

  // The held winner of every group is checked before the second level's
  // choice, so the pick's data select stays off these compares. A push buffer
  // hit reads the push buffer instead, unless a push is written.
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_check
      wire [DW-1:0] dlv_held_data = dlv_group_data[g*DW+:DW];
      wire [A-1:0] dlv_group_addr = dlv_held_data[A-1:0];
      wire dlv_group_pb = dlv_held_data[DW-1];
      wire [BKW-1:0] dlv_bank = dlv_group_low[g*(W-2)+:BKW];
      wire [A-1:0] wb_addr_held = wb_group_addr[g*A+:A];
      wire [BKW-1:0] wb_bank = wb_group_low[g*(W-2)+:BKW];

      assign rsp_group_held[g] = line_at_socket(rsp_group_addr[g*A+:A], slot_at_socket, slot_addr);
      assign dlv_group_held[g] = line_at_socket(dlv_group_addr, slot_at_socket, slot_addr);
      assign dlv_group_ok[g] = !dlv_group_held[g] && (dlv_group_pb ? !pb_busy : !bank_busy[dlv_bank]);
      assign wb_group_ok[g] = !wb_read_busy[wb_bank] &&
          !(ack_wait_valid && (ack_wait_addr == wb_addr_held));
    end
  endgenerate

  assign rd_req[0] = dlv_any && (|(dlv_choice & dlv_group_ok)) && (|lane_ok);
  assign rd_req[1] = wb_any && dat_read_ok && (|(wb_choice & wb_group_ok));
  assign rd_req[2] = snp_read_valid && dat_read_ok && !wb_read_busy[snp_read_index[BKW-1:0]];
  wire read_any = |rd_req;
  assign rd_index = rd_grant[0] ? dlv_pick_index : rd_grant[1] ? wb_pick_index : snp_read_index;

  glc_arb_rr #(
      .N(3)
  ) rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_req),
      .advance(read_any),
      .grant(rd_grant)
  );

  wire dlv_go = read_any && rd_grant[0];
  wire wb_go = read_any && rd_grant[1];
  assign snp_read_grant = read_any && rd_grant[2];
  assign rd_issue = read_any && !(dlv_go && dlv_pb);
  assign pb_rd_valid = dlv_go && dlv_pb;
  assign pb_rd_slot = dlv_slot;

  // Delivery candidates carry their push buffer slot with the line
  reg [DW*N-1:0] dlv_data;
  integer e;
  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      dlv_data[DW*e+:DW] = {entry_pb[e], entry_slot[PW*e+:PW], entry_addr[A*e+:A]};
    end
  end

  glc_rt_group_pick #(
      .N(N),
      .W(W),
      .P(DW),
      .LATE(1)
  ) dlv_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(dlv_pend),
      .data(dlv_data),
      .advance(dlv_go || (dlv_any && dlv_held)),
      .skip(dlv_any && dlv_held),
      .valid(dlv_any),
      .index(dlv_pick_index),
      .picked({dlv_pb, dlv_slot, dlv_addr}),
      .choice(dlv_choice),
      .group_data(dlv_group_data),
      .group_low(dlv_group_low)
  );

  glc_rt_group_pick #(
      .N(N),
      .W(W),
      .P(A),
      .LATE(1)
  ) wb_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_wb),
      .data(entry_addr),
      .skip(1'b0),
      .advance(wb_go),
      .valid(wb_any),
      .index(wb_pick_index),
      .picked(wb_entry_addr),
      .choice(wb_choice),
      .group_data(wb_group_addr),
      .group_low(wb_group_low)
  );

  // Lanes alternate when both have room
  reg  lane_turn_reg;
  wire dlv_lane = lane_ok[1] && (!lane_ok[0] || lane_turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      land_valid_reg <= 1'b0;
      lane_turn_reg  <= 1'b0;
    end else begin
      land_valid_reg <= dlv_go;
      if (dlv_go) begin
        lane_turn_reg <= !dlv_lane;
      end
    end
  end

  always @(posedge clk) begin
    if (dlv_go) begin
      land_lane_reg  <= dlv_lane;
      land_pb_reg    <= dlv_pb;
      land_index_reg <= dlv_pick_index;
      land_addr_reg  <= dlv_addr;
    end
  end


  assign dlv_issue = dlv_go;
  assign dlv_index = dlv_pick_index;
  assign wb_issue = wb_go;
  assign wb_index = wb_pick_index;
  assign wb_dest = wb_entry_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
  assign wb_tag = as_tag(wb_pick_index);
  assign wb_addr = wb_entry_addr;

  // Grant data lanes
  wire deliver_idle;

  glc_rt_deliver u_deliver (
      .clk(clk),
      .rst_n(rst_n),
      .land_valid(land_valid_reg),
      .land_lane(land_lane_reg),
      .land_index(land_index_reg),
      .land_addr(land_addr_reg),
      .land_data(land_pb_reg ? pb_rd_data : rd_data),
      .lane_room(lane_room),
      .rt_sp_dat_valid(rt_sp_dat_valid),
      .rt_sp_dat_ready(rt_sp_dat_ready),
      .rt_sp_dat_kind(rt_sp_dat_kind),
      .rt_sp_dat_tag(rt_sp_dat_tag),
      .rt_sp_dat_beat(rt_sp_dat_beat),
      .rt_sp_dat_data(rt_sp_dat_data),
      .rt_sp_dat_addr(rt_sp_dat_addr),
      .idle(deliver_idle)
  );

  assign idle = !rsp_out_valid && !land_valid_reg && deliver_idle;

endmodule
