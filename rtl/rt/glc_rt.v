// Requester tracker: one entry per socket request, indexed by the request's
// tag, with at most one transaction per line and later ones queued behind it.
// A new request is matched against every entry and, when its line is free,
// goes straight into the request register toward the homes. Grants land in
// a banked line buffer and are delivered to the socket, CompAck follows once
// the socket has accepted everything, and home snoops run in their own slots.
`include "glc_defines.vh"

module glc_rt (
    input wire clk,
    input wire rst_n,

    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [           23:0] cfg_trk_timeout,

    input  wire                      sp_rt_req_valid,
    output wire                      sp_rt_req_ready,
    input  wire [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    input  wire [  `GLC_LADDR_W-1:0] sp_rt_req_addr,
    input  wire [    `GLC_TAG_W-1:0] sp_rt_req_tag,

    input  wire                      sp_rt_rsp_valid,
    output wire                      sp_rt_rsp_ready,
    input  wire [`GLC_SRSP_OP_W-1:0] sp_rt_rsp_op,
    input  wire [    `GLC_TAG_W-1:0] sp_rt_rsp_tag,

    input  wire [                   1:0] sp_rt_dat_valid,
    output wire [                   1:0] sp_rt_dat_ready,
    input  wire [2*`GLC_SDAT_KIND_W-1:0] sp_rt_dat_kind,
    input  wire [      2*`GLC_TAG_W-1:0] sp_rt_dat_tag,
    input  wire [                   1:0] sp_rt_dat_beat,
    input  wire [     2*`GLC_BEAT_W-1:0] sp_rt_dat_data,

    output wire                      rt_sp_rsp_valid,
    input  wire                      rt_sp_rsp_ready,
    output wire [`GLC_MRSP_OP_W-1:0] rt_sp_rsp_op,
    output wire [    `GLC_TAG_W-1:0] rt_sp_rsp_tag,
    output wire [  `GLC_LADDR_W-1:0] rt_sp_rsp_addr,

    output wire [                   1:0] rt_sp_dat_valid,
    input  wire [                   1:0] rt_sp_dat_ready,
    output wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind,
    output wire [      2*`GLC_TAG_W-1:0] rt_sp_dat_tag,
    output wire [                   1:0] rt_sp_dat_beat,
    output wire [     2*`GLC_BEAT_W-1:0] rt_sp_dat_data,
    output wire [    2*`GLC_LADDR_W-1:0] rt_sp_dat_addr,

    output wire                    rt_sp_snp_valid,
    input  wire                    rt_sp_snp_ready,
    output wire                    rt_sp_snp_op,
    output wire [  `GLC_TAG_W-1:0] rt_sp_snp_tag,
    output wire [`GLC_LADDR_W-1:0] rt_sp_snp_addr,

    input wire                    sp_rt_rsp_done,
    input wire [  `GLC_TAG_W-1:0] sp_rt_rsp_done_tag,
    input wire [             1:0] sp_rt_dat_done,
    input wire [2*`GLC_TAG_W-1:0] sp_rt_dat_done_tag,
    input wire                    sp_rt_snp_done,
    input wire [  `GLC_TAG_W-1:0] sp_rt_snp_done_tag,

    output wire                    rt_msg_req_valid,
    input  wire                    rt_msg_req_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_req_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_req_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_req_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_req_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_req_flags,

    output wire                    rt_msg_rsp_valid,
    input  wire                    rt_msg_rsp_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_rsp_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_rsp_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_rsp_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_rsp_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_rsp_flags,

    output wire                    rt_msg_dat_valid,
    input  wire                    rt_msg_dat_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_dat_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_dat_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_dat_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_dat_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_dat_flags,
    output wire [ `GLC_LINE_W-1:0] rt_msg_dat_data,

    input  wire                    msg_rt_snp_valid,
    output wire                    msg_rt_snp_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_snp_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_snp_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_snp_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_snp_addr,
    input  wire [`GLC_FLAGS_W-1:0] msg_rt_snp_flags,

    input  wire                    msg_rt_rsp_valid,
    output wire                    msg_rt_rsp_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_rsp_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_rsp_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_rsp_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_rsp_addr,
    input  wire [`GLC_FLAGS_W-1:0] msg_rt_rsp_flags,

    input  wire                    msg_rt_dat_valid,
    output wire                    msg_rt_dat_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_dat_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_dat_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_dat_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_dat_addr,
    input  wire [`GLC_FLAGS_W-1:0] msg_rt_dat_flags,
    input  wire [ `GLC_LINE_W-1:0] msg_rt_dat_data,

    output wire                    rt_err_valid,
    output wire [             3:0] rt_err_code,
    output wire [`GLC_LADDR_W-1:0] rt_err_addr,

    output wire rt_idle
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam KW = `GLC_SDAT_KIND_W;
  localparam LW = `GLC_LINE_W;
  localparam FW = `GLC_FLAGS_W;
  localparam HW = `GLC_SOCK_W;
  localparam BKW = `GLC_TRK_BANK_W;

  // Entry states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_SEND = 3'd2;
  localparam [2:0] ST_SENT = 3'd3;
  localparam [2:0] ST_RETRY = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_ACK = 3'd6;

  reg run_reg;

  // Entry table
  reg [2:0] state_reg[0:N-1];
  reg [2:0] state_next[0:N-1];
  reg [`GLC_SREQ_OP_W-1:0] op_reg[0:N-1];
  reg [A-1:0] addr_reg[0:N-1];
  reg [W-1:0] next_reg[0:N-1];
  reg [T-1:0] aux_reg[0:N-1];
  reg [`GLC_MRSP_OP_W-1:0] rsp_op_reg[0:N-1];
  reg [N-1:0] convert_reg;
  reg [N-1:0] convert_next;
  reg [N-1:0] has_next_reg;
  reg [N-1:0] has_next_next;
  reg [N-1:0] need_data_reg;
  reg [N-1:0] need_data_next;
  reg [N-1:0] need_ack_reg;
  reg [N-1:0] need_ack_next;
  reg [N-1:0] rsp_pend_reg;
  reg [N-1:0] rsp_pend_next;
  reg [N-1:0] dlv_pend_reg;
  reg [N-1:0] dlv_pend_next;
  reg [N-1:0] rsp_seen_reg;
  reg [N-1:0] rsp_seen_next;
  reg [N-1:0] dat_seen_reg;
  reg [N-1:0] dat_seen_next;

  reg [N-1:0] active;
  reg [N-1:0] is_wb;
  reg [N-1:0] send_req;
  reg [N-1:0] send_wb;
  reg [N-1:0] ack_due;
  reg [N-1:0] delivering;
  reg [N-1:0] upgrade_unsent;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      active[i] = state_reg[i] != ST_IDLE;
      is_wb[i] = op_reg[i] == `GLC_SREQ_WRITE_BACK;
      send_req[i] = (state_reg[i] == ST_SEND) && !is_wb[i];
      send_wb[i] = (state_reg[i] == ST_SEND) && is_wb[i];
      ack_due[i] = state_reg[i] == ST_ACK;
      delivering[i] = (state_reg[i] == ST_DONE) && need_ack_reg[i] &&
          !(rsp_seen_reg[i] && (dat_seen_reg[i] || !need_data_reg[i]));
      upgrade_unsent[i] = (op_reg[i] == `GLC_SREQ_UPGRADE) &&
          ((state_reg[i] == ST_WAIT) || (state_reg[i] == ST_SEND) || (state_reg[i] == ST_RETRY));
    end
  end

  // Entry indices as tags
  wire [W-1:0] send_index;
  wire [W-1:0] rsp_pick_index;
  wire [W-1:0] wb_index;
  wire [T-1:0] send_tag;
  wire [T-1:0] rsp_pick_tag;
  wire [T-1:0] wb_tag;

  generate
    if (T > W) begin : g_tag_pad
      assign send_tag = {{(T - W) {1'b0}}, send_index};
      assign rsp_pick_tag = {{(T - W) {1'b0}}, rsp_pick_index};
      assign wb_tag = {{(T - W) {1'b0}}, wb_index};
    end else begin : g_tag_full
      assign send_tag = send_index;
      assign rsp_pick_tag = rsp_pick_index;
      assign wb_tag = wb_index;
    end
  endgenerate

  // Snoop slots
  wire snp_match_valid;
  wire [A-1:0] snp_match_addr;
  wire snp_match_inv;
  wire snp_match_hit_wb;
  wire [W-1:0] snp_match_wb_index;
  wire snp_match_busy;
  wire [1:0] snp_beat_ready;
  wire [1:0] snp_line_valid;
  wire [1:0] snp_line_ready;
  wire [2*HW-1:0] snp_line_dest;
  wire [2*T-1:0] snp_line_tag;
  wire [2*A-1:0] snp_line_addr;
  wire [2*FW-1:0] snp_line_flags;
  wire [2*LW-1:0] snp_line_data;
  wire snp_read_valid;
  wire snp_read_grant;
  wire [W-1:0] snp_read_index;
  wire [HW-1:0] snp_read_dest;
  wire [T-1:0] snp_read_tag;
  wire [A-1:0] snp_read_addr;
  wire [FW-1:0] snp_read_flags;
  wire snp_reply_valid;
  wire snp_reply_ready;
  wire [HW-1:0] snp_reply_dest;
  wire [T-1:0] snp_reply_tag;
  wire [A-1:0] snp_reply_addr;
  wire [FW-1:0] snp_reply_flags;
  wire [`GLC_SNP_SLOTS-1:0] slot_at_socket;
  wire [`GLC_SNP_SLOTS*A-1:0] slot_addr;
  wire snp_err_valid;
  wire [A-1:0] snp_err_addr;
  wire snp_idle;

  wire [1:0] lane_is_wb;
  wire [1:0] lane_is_snp;
  assign lane_is_wb[0]  = sp_rt_dat_kind[0+:KW] == `GLC_SDAT_WB;
  assign lane_is_wb[1]  = sp_rt_dat_kind[KW+:KW] == `GLC_SDAT_WB;
  assign lane_is_snp[0] = sp_rt_dat_kind[0+:KW] == `GLC_SDAT_SNP;
  assign lane_is_snp[1] = sp_rt_dat_kind[KW+:KW] == `GLC_SDAT_SNP;

  glc_rt_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .msg_rt_snp_valid(msg_rt_snp_valid),
      .msg_rt_snp_ready(msg_rt_snp_ready),
      .msg_rt_snp_src(msg_rt_snp_src),
      .msg_rt_snp_op(msg_rt_snp_op),
      .msg_rt_snp_tag(msg_rt_snp_tag),
      .msg_rt_snp_addr(msg_rt_snp_addr),
      .match_valid(snp_match_valid),
      .match_addr(snp_match_addr),
      .match_inv(snp_match_inv),
      .match_hit_wb(snp_match_hit_wb),
      .match_wb_index(snp_match_wb_index),
      .match_busy(snp_match_busy),
      .rt_sp_snp_valid(rt_sp_snp_valid),
      .rt_sp_snp_ready(rt_sp_snp_ready),
      .rt_sp_snp_op(rt_sp_snp_op),
      .rt_sp_snp_tag(rt_sp_snp_tag),
      .rt_sp_snp_addr(rt_sp_snp_addr),
      .sp_rt_rsp_valid(sp_rt_rsp_valid),
      .sp_rt_rsp_ready(sp_rt_rsp_ready),
      .sp_rt_rsp_op(sp_rt_rsp_op),
      .sp_rt_rsp_tag(sp_rt_rsp_tag),
      .beat_valid(sp_rt_dat_valid & lane_is_snp),
      .beat_ready(snp_beat_ready),
      .beat_tag(sp_rt_dat_tag),
      .beat_beat(sp_rt_dat_beat),
      .beat_data(sp_rt_dat_data),
      .line_valid(snp_line_valid),
      .line_ready(snp_line_ready),
      .line_dest(snp_line_dest),
      .line_tag(snp_line_tag),
      .line_addr(snp_line_addr),
      .line_flags(snp_line_flags),
      .line_data(snp_line_data),
      .read_valid(snp_read_valid),
      .read_grant(snp_read_grant),
      .read_index(snp_read_index),
      .read_dest(snp_read_dest),
      .read_tag(snp_read_tag),
      .read_addr(snp_read_addr),
      .read_flags(snp_read_flags),
      .reply_valid(snp_reply_valid),
      .reply_ready(snp_reply_ready),
      .reply_dest(snp_reply_dest),
      .reply_tag(snp_reply_tag),
      .reply_addr(snp_reply_addr),
      .reply_flags(snp_reply_flags),
      .slot_at_socket(slot_at_socket),
      .slot_addr(slot_addr),
      .err_valid(snp_err_valid),
      .err_addr(snp_err_addr),
      .idle(snp_idle)
  );

  // A snoop checks the line against every entry
  reg [N-1:0] snp_hit;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      snp_hit[i] = snp_match_valid && active[i] && (addr_reg[i] == snp_match_addr);
    end
  end

  reg [W-1:0] snp_wb_index;
  always @(*) begin
    snp_wb_index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (snp_hit[i] && is_wb[i]) begin
        snp_wb_index = snp_wb_index | i[W-1:0];
      end
    end
  end

  assign snp_match_hit_wb = |(snp_hit & is_wb);
  assign snp_match_wb_index = snp_wb_index;
  assign snp_match_busy = |(snp_hit & delivering);

  // Nothing goes to the socket about a line whose snoop is still out there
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

  // Socket requests: line match and allocation
  wire [W-1:0] req_index = sp_rt_req_tag[W-1:0];
  wire req_is_wb = sp_rt_req_op == `GLC_SREQ_WRITE_BACK;
  wire alloc = sp_rt_req_valid && sp_rt_req_ready;

  assign sp_rt_req_ready = run_reg && !active[req_index];

  // Frees of this cycle, by CompAck sent or by a final response accepted
  wire free_ack;
  wire [W-1:0] free_ack_index;
  wire free_rsp;
  wire [W-1:0] free_rsp_index;

  reg [N-1:0] line_hit;
  reg [N-1:0] tail_hit;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      line_hit[i] = active[i] && (addr_reg[i] == sp_rt_req_addr);
      tail_hit[i] = line_hit[i] && !has_next_reg[i] &&
          !(free_ack && (free_ack_index == i[W-1:0])) &&
          !(free_rsp && (free_rsp_index == i[W-1:0]));
    end
  end

  reg [W-1:0] tail_index;
  always @(*) begin
    tail_index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (tail_hit[i]) begin
        tail_index = tail_index | i[W-1:0];
      end
    end
  end

  wire link = alloc && (|tail_hit);

  // An Upgrade that meets the handling of a SnpInv for its line goes as RdOwn
  reg req_convert_reg;
  wire snp_inv_here = snp_match_inv && (snp_match_addr == sp_rt_req_addr) &&
      (sp_rt_req_op == `GLC_SREQ_UPGRADE);
  wire alloc_convert = (sp_rt_req_op == `GLC_SREQ_UPGRADE) && (req_convert_reg || snp_inv_here);

  always @(posedge clk) begin
    if (!rst_n || alloc) begin
      req_convert_reg <= 1'b0;
    end else if (sp_rt_req_valid && snp_inv_here) begin
      req_convert_reg <= 1'b1;
    end
  end

  // Requests toward the homes
  reg req_out_valid_reg;
  reg [HW-1:0] req_out_dest_reg;
  reg [`GLC_OP_W-1:0] req_out_op_reg;
  reg [T-1:0] req_out_tag_reg;
  reg [A-1:0] req_out_addr_reg;

  wire req_out_free = !req_out_valid_reg || rt_msg_req_ready;
  wire send_any;
  wire send_load = send_any && req_out_free;
  // A request whose line ends this cycle waits one cycle, after the CompAck
  wire bypass = alloc && !(|line_hit) && !req_is_wb && !send_any && req_out_free;

  glc_rt_pick #(
      .N(N),
      .W(W)
  ) send_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_req),
      .advance(send_load),
      .valid(send_any),
      .index(send_index)
  );

  wire send_convert = convert_reg[send_index];
  wire [`GLC_SREQ_OP_W-1:0] send_op = op_reg[send_index];
  wire [`GLC_OP_W-1:0] send_link_op = send_convert ? `GLC_OP_RD_OWN : {1'b0, send_op};
  wire [`GLC_OP_W-1:0] bypass_link_op = alloc_convert ? `GLC_OP_RD_OWN : {1'b0, sp_rt_req_op};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_out_valid_reg <= 1'b0;
    end else if (send_load || bypass) begin
      req_out_valid_reg <= 1'b1;
    end else if (rt_msg_req_ready) begin
      req_out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send_load) begin
      req_out_dest_reg <= addr_reg[send_index][`GLC_HOME_MSB:`GLC_HOME_LSB];
      req_out_op_reg   <= send_link_op;
      req_out_tag_reg  <= send_tag;
      req_out_addr_reg <= addr_reg[send_index];
    end else if (bypass) begin
      req_out_dest_reg <= sp_rt_req_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
      req_out_op_reg   <= bypass_link_op;
      req_out_tag_reg  <= sp_rt_req_tag;
      req_out_addr_reg <= sp_rt_req_addr;
    end
  end

  assign rt_msg_req_valid = req_out_valid_reg;
  assign rt_msg_req_dest = req_out_dest_reg;
  assign rt_msg_req_op = req_out_op_reg;
  assign rt_msg_req_tag = req_out_tag_reg;
  assign rt_msg_req_addr = req_out_addr_reg;
  assign rt_msg_req_flags = {FW{1'b0}};

  // Responses from homes
  wire [W-1:0] rsp_index = msg_rt_rsp_tag[W-1:0];
  wire [2:0] rsp_state = state_reg[rsp_index];
  wire [`GLC_SREQ_OP_W-1:0] rsp_entry_op = op_reg[rsp_index];
  wire rsp_from_home = msg_rt_rsp_src == addr_reg[rsp_index][`GLC_HOME_MSB:`GLC_HOME_LSB];
  wire rsp_sent = (rsp_state == ST_SENT) && rsp_from_home;
  wire rsp_fire = msg_rt_rsp_valid && msg_rt_rsp_ready;
  wire rsp_is_upgrade = msg_rt_rsp_op == `GLC_OP_COMP_UPGRADE;
  wire rsp_is_wback = msg_rt_rsp_op == `GLC_OP_WB_ACK;
  wire rsp_is_retry = msg_rt_rsp_op == `GLC_OP_RETRY;
  wire rsp_is_credit = msg_rt_rsp_op == `GLC_OP_CREDIT_GRANT;
  wire rsp_is_error = msg_rt_rsp_op == `GLC_OP_ERR_RSP;
  wire credit_ok;
  wire [W-1:0] credit_index;

  wire upgrade_ok = rsp_fire && rsp_is_upgrade && rsp_sent &&
      (rsp_entry_op == `GLC_SREQ_UPGRADE) && !convert_reg[rsp_index];
  wire wback_ok = rsp_fire && rsp_is_wback && rsp_sent && (rsp_entry_op == `GLC_SREQ_WRITE_BACK);
  wire retry_ok = rsp_fire && rsp_is_retry && rsp_sent;
  wire credit_take = rsp_fire && rsp_is_credit && credit_ok;
  wire error_ok = rsp_fire && rsp_is_error && rsp_sent;
  wire rsp_bad = rsp_fire && !(upgrade_ok || wback_ok || retry_ok || credit_take || error_ok);

  assign msg_rt_rsp_ready = run_reg;

  wire retry_empty;

  glc_rt_retry u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .append_valid(retry_ok),
      .append_home(msg_rt_rsp_src),
      .append_index(rsp_index),
      .pop_valid(rsp_fire && rsp_is_credit),
      .pop_home(msg_rt_rsp_src),
      .pop_ok(credit_ok),
      .pop_index(credit_index),
      .empty(retry_empty)
  );

  // Grant data from homes, written to the line buffer the cycle after
  reg dat_in_valid_reg;
  reg [HW-1:0] dat_in_src_reg;
  reg [`GLC_OP_W-1:0] dat_in_op_reg;
  reg [T-1:0] dat_in_tag_reg;
  reg [A-1:0] dat_in_addr_reg;
  reg [LW-1:0] dat_in_data_reg;

  assign msg_rt_dat_ready = run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_in_valid_reg <= 1'b0;
    end else begin
      dat_in_valid_reg <= msg_rt_dat_valid && msg_rt_dat_ready;
    end
  end

  always @(posedge clk) begin
    if (msg_rt_dat_valid) begin
      dat_in_src_reg  <= msg_rt_dat_src;
      dat_in_op_reg   <= msg_rt_dat_op;
      dat_in_tag_reg  <= msg_rt_dat_tag;
      dat_in_addr_reg <= msg_rt_dat_addr;
      dat_in_data_reg <= msg_rt_dat_data;
    end
  end

  wire [W-1:0] dat_index = dat_in_tag_reg[W-1:0];
  wire [`GLC_SREQ_OP_W-1:0] dat_entry_op = op_reg[dat_index];
  wire dat_sent = (state_reg[dat_index] == ST_SENT) &&
      (dat_in_src_reg == addr_reg[dat_index][`GLC_HOME_MSB:`GLC_HOME_LSB]);
  wire dat_shared_ok = (dat_in_op_reg == `GLC_OP_DATA_S) && (dat_entry_op == `GLC_SREQ_RD_SHARED);
  wire dat_owned_ok = (dat_in_op_reg == `GLC_OP_DATA_M) &&
      ((dat_entry_op == `GLC_SREQ_RD_OWN) || (dat_entry_op == `GLC_SREQ_UPGRADE));
  wire grant_in = dat_in_valid_reg && dat_sent && (dat_shared_ok || dat_owned_ok);
  wire dat_bad = dat_in_valid_reg && !grant_in;

  // Line buffer
  wire [1:0] beat_wr_ok;
  wire [`GLC_TRK_BANKS-1:0] line_wr_bank;
  wire rd_issue;
  wire [W-1:0] rd_index;
  wire [LW-1:0] rd_data;

  glc_rt_linebuf u_linebuf (
      .clk(clk),
      .line_wr_valid(grant_in),
      .line_wr_index(dat_index),
      .line_wr_data(dat_in_data_reg),
      .beat_wr_valid(sp_rt_dat_valid & lane_is_wb),
      .beat_wr_index({sp_rt_dat_tag[T+:W], sp_rt_dat_tag[0+:W]}),
      .beat_wr_beat(sp_rt_dat_beat),
      .beat_wr_data(sp_rt_dat_data),
      .beat_wr_ok(beat_wr_ok),
      .line_wr_bank(line_wr_bank),
      .rd_valid(rd_issue),
      .rd_index(rd_index),
      .rd_data(rd_data)
  );

  // Beats of any other kind are dropped
  assign sp_rt_dat_ready = (lane_is_wb & beat_wr_ok) | (lane_is_snp & snp_beat_ready) |
      ~(lane_is_wb | lane_is_snp);

  // Completions toward the socket
  reg rsp_out_valid_reg;
  reg [`GLC_MRSP_OP_W-1:0] rsp_out_op_reg;
  reg [T-1:0] rsp_out_tag_reg;
  reg [A-1:0] rsp_out_addr_reg;

  wire rsp_pick_any;
  wire rsp_pick_held = line_at_socket(addr_reg[rsp_pick_index], slot_at_socket, slot_addr);
  wire rsp_out_free = !rsp_out_valid_reg || rt_sp_rsp_ready;
  wire rsp_out_load = rsp_pick_any && !rsp_pick_held && rsp_out_free;

  glc_rt_pick #(
      .N(N),
      .W(W)
  ) rsp_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_pend_reg),
      .advance(rsp_out_load || rsp_pick_held),
      .valid(rsp_pick_any),
      .index(rsp_pick_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_valid_reg <= 1'b0;
    end else if (rsp_out_load) begin
      rsp_out_valid_reg <= 1'b1;
    end else if (rt_sp_rsp_ready) begin
      rsp_out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsp_out_load) begin
      rsp_out_op_reg   <= rsp_op_reg[rsp_pick_index];
      rsp_out_tag_reg  <= rsp_pick_tag;
      rsp_out_addr_reg <= addr_reg[rsp_pick_index];
    end
  end

  assign rt_sp_rsp_valid = rsp_out_valid_reg;
  assign rt_sp_rsp_op = rsp_out_op_reg;
  assign rt_sp_rsp_tag = rsp_out_tag_reg;
  assign rt_sp_rsp_addr = rsp_out_addr_reg;

  // Line buffer reads: grant data for a lane, WriteBack data, or a
  // write-back copy for a snoop. One read a cycle, on a bank with no line write.
  wire dlv_any;
  wire [W-1:0] dlv_index;
  wire wb_any;
  wire [1:0] lane_room;

  reg dlv_land_valid_reg;
  reg dlv_land_lane_reg;
  reg [W-1:0] dlv_land_index_reg;
  reg [A-1:0] dlv_land_addr_reg;

  wire [1:0] lane_ok = lane_room & ~({2{dlv_land_valid_reg}} &
      {dlv_land_lane_reg, !dlv_land_lane_reg});
  wire dlv_held = line_at_socket(addr_reg[dlv_index], slot_at_socket, slot_addr);
  wire dat_read_ok;
  wire [2:0] rd_req;
  wire [2:0] rd_grant;

  assign rd_req[0] = dlv_any && !dlv_held && (|lane_ok) && !line_wr_bank[dlv_index[BKW-1:0]];
  assign rd_req[1] = wb_any && dat_read_ok && !line_wr_bank[wb_index[BKW-1:0]];
  assign rd_req[2] = snp_read_valid && dat_read_ok && !line_wr_bank[snp_read_index[BKW-1:0]];
  assign rd_issue  = |rd_req;
  assign rd_index  = rd_grant[0] ? dlv_index : rd_grant[1] ? wb_index : snp_read_index;

  glc_arb_rr #(
      .N(3)
  ) rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_req),
      .advance(rd_issue),
      .grant(rd_grant)
  );

  wire dlv_issue = rd_issue && rd_grant[0];
  wire wb_issue = rd_issue && rd_grant[1];
  assign snp_read_grant = rd_issue && rd_grant[2];

  glc_rt_pick #(
      .N(N),
      .W(W)
  ) dlv_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(dlv_pend_reg),
      .advance(dlv_issue || (dlv_any && dlv_held)),
      .valid(dlv_any),
      .index(dlv_index)
  );

  glc_rt_pick #(
      .N(N),
      .W(W)
  ) wb_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_wb),
      .advance(wb_issue),
      .valid(wb_any),
      .index(wb_index)
  );

  // Lanes alternate when both have room
  reg  lane_turn_reg;
  wire dlv_lane = lane_ok[1] && (!lane_ok[0] || lane_turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      dlv_land_valid_reg <= 1'b0;
      lane_turn_reg <= 1'b0;
    end else begin
      dlv_land_valid_reg <= dlv_issue;
      if (dlv_issue) begin
        lane_turn_reg <= !dlv_lane;
      end
    end
  end

  always @(posedge clk) begin
    if (dlv_issue) begin
      dlv_land_lane_reg  <= dlv_lane;
      dlv_land_index_reg <= dlv_index;
      dlv_land_addr_reg  <= addr_reg[dlv_index];
    end
  end

  wire deliver_idle;

  glc_rt_deliver u_deliver (
      .clk(clk),
      .rst_n(rst_n),
      .land_valid(dlv_land_valid_reg),
      .land_lane(dlv_land_lane_reg),
      .land_index(dlv_land_index_reg),
      .land_addr(dlv_land_addr_reg),
      .land_data(rd_data),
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

  // Data messages toward the homes
  wire dat_out_idle;

  glc_rt_dat_out u_dat_out (
      .clk(clk),
      .rst_n(rst_n),
      .wb_issue(wb_issue),
      .wb_dest(addr_reg[wb_index][`GLC_HOME_MSB:`GLC_HOME_LSB]),
      .wb_tag(wb_tag),
      .wb_addr(addr_reg[wb_index]),
      .snp_read_grant(snp_read_grant),
      .snp_read_dest(snp_read_dest),
      .snp_read_tag(snp_read_tag),
      .snp_read_addr(snp_read_addr),
      .snp_read_flags(snp_read_flags),
      .rd_data(rd_data),
      .snp_line_valid(snp_line_valid),
      .snp_line_ready(snp_line_ready),
      .snp_line_dest(snp_line_dest),
      .snp_line_tag(snp_line_tag),
      .snp_line_addr(snp_line_addr),
      .snp_line_flags(snp_line_flags),
      .snp_line_data(snp_line_data),
      .read_ok(dat_read_ok),
      .rt_msg_dat_valid(rt_msg_dat_valid),
      .rt_msg_dat_ready(rt_msg_dat_ready),
      .rt_msg_dat_dest(rt_msg_dat_dest),
      .rt_msg_dat_op(rt_msg_dat_op),
      .rt_msg_dat_tag(rt_msg_dat_tag),
      .rt_msg_dat_addr(rt_msg_dat_addr),
      .rt_msg_dat_flags(rt_msg_dat_flags),
      .rt_msg_dat_data(rt_msg_dat_data),
      .idle(dat_out_idle)
  );

  // CompAck and snoop answers toward the homes
  reg rsp_msg_valid_reg;
  reg [HW-1:0] rsp_msg_dest_reg;
  reg [`GLC_OP_W-1:0] rsp_msg_op_reg;
  reg [T-1:0] rsp_msg_tag_reg;
  reg [A-1:0] rsp_msg_addr_reg;
  reg [FW-1:0] rsp_msg_flags_reg;

  wire ack_any;
  wire [W-1:0] ack_index;
  wire rsp_msg_free = !rsp_msg_valid_reg || rt_msg_rsp_ready;
  wire [1:0] rsp_msg_grant;
  wire rsp_msg_load = rsp_msg_free && (ack_any || snp_reply_valid);

  glc_arb_rr #(
      .N(2)
  ) rsp_msg_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({snp_reply_valid, ack_any}),
      .advance(rsp_msg_load),
      .grant(rsp_msg_grant)
  );

  wire ack_send = rsp_msg_load && rsp_msg_grant[0];
  assign snp_reply_ready = rsp_msg_free && rsp_msg_grant[1];

  glc_rt_pick #(
      .N(N),
      .W(W)
  ) ack_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ack_due),
      .advance(ack_send),
      .valid(ack_any),
      .index(ack_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_msg_valid_reg <= 1'b0;
    end else if (rsp_msg_load) begin
      rsp_msg_valid_reg <= 1'b1;
    end else if (rt_msg_rsp_ready) begin
      rsp_msg_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ack_send) begin
      rsp_msg_dest_reg  <= addr_reg[ack_index][`GLC_HOME_MSB:`GLC_HOME_LSB];
      rsp_msg_op_reg    <= `GLC_OP_COMP_ACK;
      rsp_msg_tag_reg   <= aux_reg[ack_index];
      rsp_msg_addr_reg  <= addr_reg[ack_index];
      rsp_msg_flags_reg <= {FW{1'b0}};
    end else if (rsp_msg_load) begin
      rsp_msg_dest_reg  <= snp_reply_dest;
      rsp_msg_op_reg    <= `GLC_OP_SNP_RSP;
      rsp_msg_tag_reg   <= snp_reply_tag;
      rsp_msg_addr_reg  <= snp_reply_addr;
      rsp_msg_flags_reg <= snp_reply_flags;
    end
  end

  assign rt_msg_rsp_valid = rsp_msg_valid_reg;
  assign rt_msg_rsp_dest = rsp_msg_dest_reg;
  assign rt_msg_rsp_op = rsp_msg_op_reg;
  assign rt_msg_rsp_tag = rsp_msg_tag_reg;
  assign rt_msg_rsp_addr = rsp_msg_addr_reg;
  assign rt_msg_rsp_flags = rsp_msg_flags_reg;

  // Acceptance by the socket
  wire [W-1:0] rsp_done_index = sp_rt_rsp_done_tag[W-1:0];
  wire [W-1:0] dat_done_index0 = sp_rt_dat_done_tag[0+:W];
  wire [W-1:0] dat_done_index1 = sp_rt_dat_done_tag[T+:W];

  assign free_ack = ack_send;
  assign free_ack_index = ack_index;
  assign free_rsp = sp_rt_rsp_done && (state_reg[rsp_done_index] == ST_DONE) &&
      !need_ack_reg[rsp_done_index];
  assign free_rsp_index = rsp_done_index;

  // Entry updates
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      state_next[i] = state_reg[i];
      convert_next[i] = convert_reg[i];
      has_next_next[i] = has_next_reg[i];
      need_data_next[i] = need_data_reg[i];
      need_ack_next[i] = need_ack_reg[i];
      rsp_pend_next[i] = rsp_pend_reg[i];
      dlv_pend_next[i] = dlv_pend_reg[i];
      rsp_seen_next[i] = rsp_seen_reg[i];
      dat_seen_next[i] = dat_seen_reg[i];

      // Delivered and accepted
      if ((state_reg[i] == ST_DONE) && need_ack_reg[i] && rsp_seen_reg[i] &&
          (dat_seen_reg[i] || !need_data_reg[i])) begin
        state_next[i] = ST_ACK;
      end
      if (sp_rt_rsp_done && (rsp_done_index == i[W-1:0])) begin
        rsp_seen_next[i] = 1'b1;
      end
      if ((sp_rt_dat_done[0] && (dat_done_index0 == i[W-1:0])) ||
          (sp_rt_dat_done[1] && (dat_done_index1 == i[W-1:0]))) begin
        dat_seen_next[i] = 1'b1;
      end
      if (rsp_out_load && (rsp_pick_index == i[W-1:0])) begin
        rsp_pend_next[i] = 1'b0;
      end
      if (dlv_issue && (dlv_index == i[W-1:0])) begin
        dlv_pend_next[i] = 1'b0;
      end

      // Sent
      if ((send_load && (send_index == i[W-1:0])) || (wb_issue && (wb_index == i[W-1:0]))) begin
        state_next[i] = ST_SENT;
      end

      // Answers from the home
      if ((upgrade_ok || wback_ok || error_ok) && (rsp_index == i[W-1:0])) begin
        state_next[i] = ST_DONE;
        need_data_next[i] = 1'b0;
        need_ack_next[i] = upgrade_ok;
        rsp_pend_next[i] = 1'b1;
        rsp_seen_next[i] = 1'b0;
        dat_seen_next[i] = 1'b0;
      end
      if (retry_ok && (rsp_index == i[W-1:0])) begin
        state_next[i] = ST_RETRY;
      end
      if (credit_take && (credit_index == i[W-1:0])) begin
        state_next[i] = ST_SEND;
      end
      if (grant_in && (dat_index == i[W-1:0])) begin
        state_next[i] = ST_DONE;
        need_data_next[i] = 1'b1;
        need_ack_next[i] = 1'b1;
        rsp_pend_next[i] = 1'b1;
        dlv_pend_next[i] = 1'b1;
        rsp_seen_next[i] = 1'b0;
        dat_seen_next[i] = 1'b0;
      end

      // SnpInv handled for the line of an Upgrade not yet sent
      if (snp_match_inv && snp_hit[i] && upgrade_unsent[i]) begin
        convert_next[i] = 1'b1;
      end

      // End of the transaction, and the next one on the line
      if ((free_ack && (free_ack_index == i[W-1:0])) ||
          (free_rsp && (free_rsp_index == i[W-1:0]))) begin
        state_next[i] = ST_IDLE;
        has_next_next[i] = 1'b0;
      end
      if ((free_ack && has_next_reg[free_ack_index] && (next_reg[free_ack_index] == i[W-1:0])) ||
          (free_rsp && has_next_reg[free_rsp_index] && (next_reg[free_rsp_index] == i[W-1:0]))) begin
        state_next[i] = ST_SEND;
      end
      if (link && (tail_index == i[W-1:0])) begin
        has_next_next[i] = 1'b1;
      end

      // New request
      if (alloc && (req_index == i[W-1:0])) begin
        state_next[i] = link ? ST_WAIT : bypass ? ST_SENT : ST_SEND;
        convert_next[i] = alloc_convert;
        has_next_next[i] = 1'b0;
        rsp_pend_next[i] = 1'b0;
        dlv_pend_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i] <= ST_IDLE;
        rsp_pend_reg[i] <= 1'b0;
        dlv_pend_reg[i] <= 1'b0;
        has_next_reg[i] <= 1'b0;
      end else begin
        state_reg[i] <= state_next[i];
        rsp_pend_reg[i] <= rsp_pend_next[i];
        dlv_pend_reg[i] <= dlv_pend_next[i];
        has_next_reg[i] <= has_next_next[i];
      end
      convert_reg[i]   <= convert_next[i];
      need_data_reg[i] <= need_data_next[i];
      need_ack_reg[i]  <= need_ack_next[i];
      rsp_seen_reg[i]  <= rsp_seen_next[i];
      dat_seen_reg[i]  <= dat_seen_next[i];
    end
  end

  // Entry fields written by one event each
  always @(posedge clk) begin
    if (alloc) begin
      op_reg[req_index]   <= sp_rt_req_op;
      addr_reg[req_index] <= sp_rt_req_addr;
    end
    if (link) begin
      next_reg[tail_index] <= req_index;
    end
    if (upgrade_ok) begin
      aux_reg[rsp_index] <= msg_rt_rsp_addr[T-1:0];
      rsp_op_reg[rsp_index] <= `GLC_MRSP_UPGRADE_DONE;
    end else if (wback_ok) begin
      rsp_op_reg[rsp_index] <= `GLC_MRSP_WB_DONE;
    end else if (error_ok) begin
      rsp_op_reg[rsp_index] <= `GLC_MRSP_REQ_ERROR;
    end
    if (grant_in) begin
      aux_reg[dat_index] <= dat_in_addr_reg[T-1:0];
      rsp_op_reg[dat_index] <= dat_shared_ok ? `GLC_MRSP_GRANT_S : `GLC_MRSP_GRANT_M;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // Entry timeout
  wire timeout_valid;
  wire timeout_ready;
  wire [W-1:0] timeout_index;

  glc_rt_timeout u_timeout (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_trk_timeout(cfg_trk_timeout),
      .active(active),
      .alloc_valid(alloc),
      .alloc_index(req_index),
      .report_valid(timeout_valid),
      .report_ready(timeout_ready),
      .report_index(timeout_index)
  );

  // Error reports
  wire errlog_idle;

  glc_rt_errlog u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_bad(rsp_bad),
      .rsp_addr(msg_rt_rsp_addr),
      .dat_bad(dat_bad),
      .dat_addr(dat_in_addr_reg),
      .snp_bad(snp_err_valid),
      .snp_addr(snp_err_addr),
      .timeout_valid(timeout_valid),
      .timeout_ready(timeout_ready),
      .timeout_addr(addr_reg[timeout_index]),
      .rt_err_valid(rt_err_valid),
      .rt_err_code(rt_err_code),
      .rt_err_addr(rt_err_addr),
      .idle(errlog_idle)
  );

  assign rt_idle = !(|active) && snp_idle && deliver_idle && retry_empty && !req_out_valid_reg &&
      !rsp_out_valid_reg && !dat_in_valid_reg && !dlv_land_valid_reg && dat_out_idle &&
      !rsp_msg_valid_reg && errlog_idle;

endmodule
