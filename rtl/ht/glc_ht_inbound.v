// Home tracker inbound checks: snoop answers, acknowledgements, memory
// completions and done strobes, and the error report with the entry timeout.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht_inbound (
    input clk,
    input rst_n,

    input msg_ht_rsp_valid,
    output msg_ht_rsp_ready,
    input [`GLC_SOCK_W-1:0] msg_ht_rsp_src,
    input [`GLC_OP_W-1:0] msg_ht_rsp_op,
    input [`GLC_TAG_W-1:0] msg_ht_rsp_tag,
    input [`GLC_LADDR_W-1:0] msg_ht_rsp_addr,

    input sp_ht_rsp_valid,
    output sp_ht_rsp_ready,
    input [`GLC_SRSP_OP_W-1:0] sp_ht_rsp_op,
    input [`GLC_TAG_W-1:0] sp_ht_rsp_tag,
    input sp_ht_rsp_done,
    input [`GLC_TAG_W-1:0] sp_ht_rsp_done_tag,
    input sp_ht_dat_done,
    input [`GLC_TAG_W-1:0] sp_ht_dat_done_tag,

    input [`GLC_HT_ENTRIES-1:0] e_valid,
    input [`GLC_HT_ENTRIES*`GLC_DIR_KIND_W-1:0] e_kind,
    input [`GLC_HT_ENTRIES*`GLC_SOCK_W-1:0] e_sock,
    input [`GLC_HT_ENTRIES*`GLC_TAG_W-1:0] e_tag,
    input [`GLC_HT_ENTRIES*`GLC_LADDR_W-1:0] e_addr,
    input [`GLC_HT_ENTRIES*`GLC_NSOCK-1:0] e_snp_wait,
    input [`GLC_HT_ENTRIES-1:0] e_ack_wait,
    input [`GLC_HT_ENTRIES-1:0] e_mreq_wait,
    input [`GLC_HT_ENTRIES-1:0] e_spdat_consult,
    input [`GLC_HT_ENTRIES-1:0] e_err_todo,

    input order_valid,
    input [`GLC_HT_IDX_W-1:0] order_entry,
    input con_order_valid,
    input [`GLC_HT_IDX_W-1:0] con_order_entry,

    input dat_bad,
    input [1:0] lane_bad,
    input [`GLC_LADDR_W-1:0] msg_ht_dat_addr,
    input error_fire,
    input req_unknown,
    input [`GLC_LADDR_W-1:0] msg_ht_req_addr,
    input retry_fire,
    input [`GLC_LADDR_W-1:0] sel_addr,
    input remote_read,
    input [23:0] cfg_trk_timeout,

    output snp_rsp_take,
    output ack_take,
    output [`GLC_HT_IDX_W-1:0] rsp_in_entry,
    output mem_done_take,
    output [`GLC_HT_IDX_W-1:0] mem_in_entry,
    output spdat_done_take,
    output con_done_take,
    output age_tick,
    output err_sent_valid,
    output [`GLC_HT_IDX_W-1:0] err_sent_entry,

    output ev_ht_retry,
    output ev_ht_remote_read,
    output ht_err_valid,
    output [3:0] ht_err_code,
    output [`GLC_LADDR_W-1:0] ht_err_addr
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam TAG_W = `GLC_TAG_W;
  localparam KIND_W = `GLC_DIR_KIND_W;
  localparam [3:0] ERR_UNEXPECTED = 4'd4;
  localparam [3:0] ERR_TIMEOUT = 4'd6;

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

  // Network responses
  assign rsp_in_entry = msg_ht_rsp_tag[IDX_W-1:0];
  wire [KIND_W-1:0] rsp_in_kind = e_kind[rsp_in_entry*KIND_W+:KIND_W];
  wire rsp_in_from_owner = e_sock[rsp_in_entry*SOCK_W+:SOCK_W] == msg_ht_rsp_src;
  wire rsp_in_live = tag_in_range(msg_ht_rsp_tag) && e_valid[rsp_in_entry];
  wire [NSOCK-1:0] rsp_in_wait = e_snp_wait[rsp_in_entry*NSOCK+:NSOCK];
  wire snp_rsp_ok = msg_ht_rsp_op == `GLC_OP_SNP_RSP && rsp_in_live && rsp_in_wait[msg_ht_rsp_src];
  wire comp_ack_ok = msg_ht_rsp_op == `GLC_OP_COMP_ACK && rsp_in_live &&
      e_ack_wait[rsp_in_entry] && rsp_in_from_owner && rsp_in_kind != `GLC_DIR_KIND_PUSH;
  wire push_ack_ok = msg_ht_rsp_op == `GLC_OP_PUSH_ACK && rsp_in_live &&
      e_ack_wait[rsp_in_entry] && rsp_in_from_owner && rsp_in_kind == `GLC_DIR_KIND_PUSH;
  wire rsp_bad = msg_ht_rsp_valid && !snp_rsp_ok && !comp_ack_ok && !push_ack_ok;
  assign msg_ht_rsp_ready = 1'b1;
  assign snp_rsp_take = msg_ht_rsp_valid && snp_rsp_ok;
  assign ack_take = msg_ht_rsp_valid && (comp_ack_ok || push_ack_ok);

  // Memory completions
  assign mem_in_entry = sp_ht_rsp_tag[IDX_W-1:0];
  wire mem_done_ok = (sp_ht_rsp_op == `GLC_SRSP_MEM_RD_DONE ||
      sp_ht_rsp_op == `GLC_SRSP_MEM_WR_DONE) && tag_in_range(
      sp_ht_rsp_tag
  ) && e_valid[mem_in_entry] && e_mreq_wait[mem_in_entry];
  wire sp_rsp_bad = sp_ht_rsp_valid && !mem_done_ok;
  assign sp_ht_rsp_ready = 1'b1;
  assign mem_done_take   = sp_ht_rsp_valid && mem_done_ok;

  // Done strobes return in sending order, and a tag that differs from the expected one is logged
  wire [TAG_W-1:0] order_tag = {{(TAG_W - IDX_W) {1'b0}}, order_entry};
  wire [TAG_W-1:0] beat_done_expected = e_spdat_consult[order_entry] ?
      e_tag[order_entry*TAG_W+:TAG_W] : order_tag;
  wire beat_done_ok = order_valid && sp_ht_dat_done_tag == beat_done_expected;
  wire con_done_ok = con_order_valid && sp_ht_rsp_done_tag == e_tag[con_order_entry*TAG_W+:TAG_W];
  wire done_bad = sp_ht_dat_done && !beat_done_ok || sp_ht_rsp_done && !con_done_ok;
  assign spdat_done_take = sp_ht_dat_done && beat_done_ok;
  assign con_done_take   = sp_ht_rsp_done && con_done_ok;

  // Errors
  wire err_inbound = rsp_bad || dat_bad || sp_rsp_bad || |lane_bad || done_bad || error_fire ||
      req_unknown;
  wire err_pick_valid;
  wire [N-1:0] err_grant;
  wire [IDX_W-1:0] err_pick;
  wire err_timeout_sent = !err_inbound && err_pick_valid;

  wire err_pick_data_unused;
  wire [3:0] err_pick_groups_unused;
  wire [3:0] err_pick_group_data_unused;

  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W),
      .LATE_TAKE(1)
  ) u_err_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_err_todo),
      .mask ({N{1'b0}}),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (err_timeout_sent),
      .valid(err_pick_valid),
      .grant(err_grant),
      .index(err_pick),
      .pick_data(err_pick_data_unused),
      .group_grant(err_pick_groups_unused),
      .group_data(err_pick_group_data_unused)
  );

  // The entry hears of its report a cycle late, which keeps the inbound error
  // check off the entries' inputs. The late-take picker does not offer the
  // entry again in the meantime.
  reg err_sent_valid_reg;
  reg [IDX_W-1:0] err_sent_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) err_sent_valid_reg <= 1'b0;
    else err_sent_valid_reg <= err_timeout_sent;
  end

  always @(posedge clk) begin
    err_sent_entry_reg <= err_pick;
  end

  assign err_sent_valid = err_sent_valid_reg;
  assign err_sent_entry = err_sent_entry_reg;

  // Entry age tick
  glc_trk_tick u_tick (
      .clk            (clk),
      .rst_n          (rst_n),
      .busy           (|e_valid),
      .cfg_trk_timeout(cfg_trk_timeout),
      .tick           (age_tick)
  );

  reg err_valid_reg;
  reg [3:0] err_code_reg;
  reg retry_event_reg;
  reg read_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      retry_event_reg <= 1'b0;
      read_event_reg  <= 1'b0;
    end else begin
      err_valid_reg   <= err_inbound || err_timeout_sent;
      retry_event_reg <= retry_fire;
      read_event_reg  <= remote_read;
    end
  end

  // A bad RSP message decides late in the cycle, so its address is chosen
  // after the registers
  reg err_rsp_reg;
  reg [LADDR_W-1:0] err_rsp_addr_reg;

  always @(posedge clk) begin
    err_code_reg <= err_inbound ? ERR_UNEXPECTED : ERR_TIMEOUT;
    err_rsp_reg <= rsp_bad && !error_fire;
    err_rsp_addr_reg <= msg_ht_rsp_addr;
  end

  // The other error strobes also settle late, behind the allocation pick, so
  // every candidate address and its select are registered and the priority
  // is applied after the registers. The log sees the same address in the
  // same cycle as before.
  reg err_fire_reg;
  reg err_req_reg;
  reg err_dat_reg;
  reg err_zero_reg;
  reg [LADDR_W-1:0] err_sel_addr_reg;
  reg [LADDR_W-1:0] err_req_addr_reg;
  reg [LADDR_W-1:0] err_dat_addr_reg;
  reg [LADDR_W-1:0] err_pick_addr_reg;

  always @(posedge clk) begin
    err_fire_reg <= error_fire;
    err_req_reg <= req_unknown;
    err_dat_reg <= dat_bad;
    err_zero_reg <= sp_rsp_bad || |lane_bad || done_bad;
    err_sel_addr_reg <= sel_addr;
    err_req_addr_reg <= msg_ht_req_addr;
    err_dat_addr_reg <= msg_ht_dat_addr;
    err_pick_addr_reg <= e_addr[err_pick*LADDR_W+:LADDR_W];
  end

  wire [LADDR_W-1:0] err_addr = err_fire_reg ? err_sel_addr_reg :
      err_req_reg ? err_req_addr_reg : err_dat_reg ? err_dat_addr_reg :
      err_zero_reg ? {LADDR_W{1'b0}} : err_pick_addr_reg;

  assign ht_err_valid = err_valid_reg;
  assign ht_err_code = err_code_reg;
  assign ht_err_addr = err_rsp_reg ? err_rsp_addr_reg : err_addr;
  assign ev_ht_retry = retry_event_reg;
  assign ev_ht_remote_read = read_event_reg;

endmodule
