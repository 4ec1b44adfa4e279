// Socket port inbound side: skid registers, address checks and steering.
// Address checks are made before the skid so that the request leaves the skid
// with its error code already known. WriteBack beats go to the RT as soon as
// they arrive, and the WriteBack request itself waits in its skid until both
// of its beats have gone. The RT therefore never sees a WriteBack without its
// data, and beats that reach us after the request failed a check are dropped.
// A snoop answer without data that must let an earlier request reach the RT
// first waits in a register of its snoop slot, so the answers behind it go on.
`include "glc_defines.vh"

module glc_sp_inbound (
    input wire clk,
    input wire rst_n,

    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [ `GLC_DIM_W-1:0] strap_dim,
    input wire                   strap_half,
    input wire                   pm_quiesce,

    input wire [`GLC_RT_ENTRIES-1:0] rt_tag_busy,

    input wire                    snp_inv_taken,
    input wire [`GLC_LADDR_W-1:0] snp_inv_addr,

    input  wire                      s_req_valid,
    output wire                      s_req_ready,
    input  wire [`GLC_SREQ_OP_W-1:0] s_req_op,
    input  wire [  `GLC_LADDR_W-1:0] s_req_addr,
    input  wire [    `GLC_TAG_W-1:0] s_req_tag,

    input  wire                    s_snp_valid,
    output wire                    s_snp_ready,
    input  wire                    s_snp_op,
    input  wire [`GLC_LADDR_W-1:0] s_snp_addr,
    input  wire [  `GLC_TAG_W-1:0] s_snp_tag,

    input  wire                      s_rsp_valid,
    output wire                      s_rsp_ready,
    input  wire [`GLC_SRSP_OP_W-1:0] s_rsp_op,
    input  wire [    `GLC_TAG_W-1:0] s_rsp_tag,

    input  wire                        s_dat0_valid,
    output wire                        s_dat0_ready,
    input  wire [`GLC_SDAT_KIND_W-1:0] s_dat0_kind,
    input  wire [      `GLC_TAG_W-1:0] s_dat0_tag,
    input  wire                        s_dat0_beat,
    input  wire [     `GLC_BEAT_W-1:0] s_dat0_data,

    input  wire                        s_dat1_valid,
    output wire                        s_dat1_ready,
    input  wire [`GLC_SDAT_KIND_W-1:0] s_dat1_kind,
    input  wire [      `GLC_TAG_W-1:0] s_dat1_tag,
    input  wire                        s_dat1_beat,
    input  wire [     `GLC_BEAT_W-1:0] s_dat1_data,

    output wire                      sp_rt_req_valid,
    input  wire                      sp_rt_req_ready,
    output wire [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    output wire [  `GLC_LADDR_W-1:0] sp_rt_req_addr,
    output wire [    `GLC_TAG_W-1:0] sp_rt_req_tag,

    output wire                      sp_rt_rsp_valid,
    input  wire                      sp_rt_rsp_ready,
    output wire [`GLC_SRSP_OP_W-1:0] sp_rt_rsp_op,
    output wire [    `GLC_TAG_W-1:0] sp_rt_rsp_tag,

    output wire [                   1:0] sp_rt_dat_valid,
    input  wire [                   1:0] sp_rt_dat_ready,
    output wire [2*`GLC_SDAT_KIND_W-1:0] sp_rt_dat_kind,
    output wire [      2*`GLC_TAG_W-1:0] sp_rt_dat_tag,
    output wire [                   1:0] sp_rt_dat_beat,
    output wire [     2*`GLC_BEAT_W-1:0] sp_rt_dat_data,

    output wire                    sp_ht_con_valid,
    input  wire                    sp_ht_con_ready,
    output wire                    sp_ht_con_op,
    output wire [`GLC_LADDR_W-1:0] sp_ht_con_addr,
    output wire [  `GLC_TAG_W-1:0] sp_ht_con_tag,

    output wire                      sp_ht_rsp_valid,
    input  wire                      sp_ht_rsp_ready,
    output wire [`GLC_SRSP_OP_W-1:0] sp_ht_rsp_op,
    output wire [    `GLC_TAG_W-1:0] sp_ht_rsp_tag,

    output wire [                   1:0] sp_ht_dat_valid,
    input  wire [                   1:0] sp_ht_dat_ready,
    output wire [2*`GLC_SDAT_KIND_W-1:0] sp_ht_dat_kind,
    output wire [      2*`GLC_TAG_W-1:0] sp_ht_dat_tag,
    output wire [                   1:0] sp_ht_dat_beat,
    output wire [     2*`GLC_BEAT_W-1:0] sp_ht_dat_data,

    output wire                    err_req_valid,
    input  wire                    err_req_ready,
    output wire [  `GLC_TAG_W-1:0] err_req_tag,
    output wire [`GLC_LADDR_W-1:0] err_req_addr,

    output wire                    err_snp_valid,
    input  wire                    err_snp_ready,
    output wire [  `GLC_TAG_W-1:0] err_snp_tag,
    output wire [`GLC_LADDR_W-1:0] err_snp_addr,

    output wire                    sp_err_valid,
    output wire [             3:0] sp_err_code,
    output wire [`GLC_LADDR_W-1:0] sp_err_addr,

    output wire in_idle
);

  localparam A = `GLC_LADDR_W;
  localparam T = `GLC_TAG_W;
  localparam KW = `GLC_SDAT_KIND_W;
  localparam BW = `GLC_BEAT_W;
  localparam ENTRIES = `GLC_RT_ENTRIES;
  localparam IDX_W = `GLC_RT_IDX_W;
  localparam SLOTS = `GLC_SNP_SLOTS;
  localparam SLOT_W = `GLC_SNP_IDX_W;

  localparam [3:0] ERR_NONE = 4'd0;
  localparam [3:0] ERR_REQ_HALF = 4'd1;
  localparam [3:0] ERR_HOME_PLANE = 4'd2;
  localparam [3:0] ERR_CON_HALF = 4'd3;
  localparam [3:0] ERR_REQ_OWN_HOME = 4'd11;
  localparam [3:0] ERR_CON_REMOTE_HOME = 4'd12;

  localparam REQ_W = `GLC_SREQ_OP_W + A + T + 4;
  localparam SNP_W = 1 + A + T + 4;
  localparam RSP_W = `GLC_SRSP_OP_W + T;
  localparam DAT_W = KW + T + 1 + BW;

  // Address checks
  function home_in_plane;
    input [`GLC_SOCK_W-1:0] home;
    input [`GLC_DIM_W-1:0] dim;
    begin
      case (dim)
        2'd0: home_in_plane = (home == 3'd0);
        2'd1: home_in_plane = (home[2:1] == 2'd0);
        2'd2: home_in_plane = !home[2];
        default: home_in_plane = 1'b1;
      endcase
    end
  endfunction

  wire req_half_ok = (^s_req_addr) == strap_half;
  wire req_plane_ok = home_in_plane(s_req_addr[`GLC_HOME_MSB:`GLC_HOME_LSB], strap_dim);
  wire req_own_home = s_req_addr[`GLC_HOME_MSB:`GLC_HOME_LSB] == strap_socket_id;
  wire [3:0] req_code = !req_half_ok ? ERR_REQ_HALF :
                        !req_plane_ok ? ERR_HOME_PLANE :
                        req_own_home ? ERR_REQ_OWN_HOME : ERR_NONE;

  wire snp_half_ok = (^s_snp_addr) == strap_half;
  wire snp_plane_ok = home_in_plane(s_snp_addr[`GLC_HOME_MSB:`GLC_HOME_LSB], strap_dim);
  wire snp_own_home = s_snp_addr[`GLC_HOME_MSB:`GLC_HOME_LSB] == strap_socket_id;
  wire [3:0] snp_code = !snp_half_ok ? ERR_CON_HALF :
                        !snp_plane_ok ? ERR_HOME_PLANE :
                        !snp_own_home ? ERR_CON_REMOTE_HOME : ERR_NONE;

  // Skid registers
  wire req_skid_ready;
  wire req_head_valid;
  wire req_head_ready;
  wire [REQ_W-1:0] req_head;

  wire snp_skid_ready;
  wire snp_head_valid;
  wire snp_head_ready;
  wire [SNP_W-1:0] snp_head;

  wire rsp_head_valid;
  wire rsp_head_ready;
  wire [RSP_W-1:0] rsp_head;

  wire [1:0] dat_head_valid;
  wire [1:0] dat_head_ready;
  wire [DAT_W-1:0] dat_head[0:1];

  // Quiesce holds back new requests and consults only
  // It is registered here, so a request or consult can still be taken in
  // the first cycle of pm_quiesce. The power manager samples sp_idle from
  // the second cycle on to cover it.
  reg quiesce_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_reg <= 1'b0;
    end else begin
      quiesce_reg <= pm_quiesce;
    end
  end

  // A tag whose RT entry is still in use, for example by a read that a push
  // has served, is refused until the entry frees
  wire req_tag_free = !rt_tag_busy[s_req_tag[IDX_W-1:0]];
  wire req_open = !quiesce_reg && req_tag_free;

  // Every ready is low from the first cycle of reset
  wire rsp_skid_ready;
  wire [1:0] dat_skid_ready;

  assign s_req_ready  = rst_n && req_skid_ready && req_open;
  assign s_snp_ready  = rst_n && snp_skid_ready && !quiesce_reg;
  assign s_rsp_ready  = rst_n && rsp_skid_ready;
  assign s_dat0_ready = rst_n && dat_skid_ready[0];
  assign s_dat1_ready = rst_n && dat_skid_ready[1];

  // Upgrade refused across a SnpInv of its line
  // The socket can take a SnpInv from m_snp while its Upgrade of the line
  // waits on s_req_ready, for a busy tag or under quiesce. We mark such an
  // Upgrade and pass it on as RdOwn, because it may be taken long after the
  // snoop answer, when neither the answer count nor the RT can convert it.
  reg upgrade_lost_reg;
  wire upgrade_lost_now = snp_inv_taken && (snp_inv_addr == s_req_addr) &&
      (s_req_op == `GLC_SREQ_UPGRADE);

  always @(posedge clk) begin
    if (!rst_n) begin
      upgrade_lost_reg <= 1'b0;
    end else begin
      upgrade_lost_reg <= s_req_valid && !s_req_ready && (upgrade_lost_reg || upgrade_lost_now);
    end
  end

  wire [`GLC_SREQ_OP_W-1:0] req_in_op = upgrade_lost_reg ? `GLC_SREQ_RD_OWN : s_req_op;

  glc_sp_skid #(
      .WIDTH(REQ_W)
  ) req_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_req_valid && req_open),
      .in_ready(req_skid_ready),
      .in_data({req_in_op, s_req_addr, s_req_tag, req_code}),
      .out_valid(req_head_valid),
      .out_ready(req_head_ready),
      .out_data(req_head)
  );

  glc_sp_skid #(
      .WIDTH(SNP_W)
  ) snp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_snp_valid && !quiesce_reg),
      .in_ready(snp_skid_ready),
      .in_data({s_snp_op, s_snp_addr, s_snp_tag, snp_code}),
      .out_valid(snp_head_valid),
      .out_ready(snp_head_ready),
      .out_data(snp_head)
  );

  glc_sp_skid #(
      .WIDTH(RSP_W)
  ) rsp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_rsp_valid),
      .in_ready(rsp_skid_ready),
      .in_data({s_rsp_op, s_rsp_tag}),
      .out_valid(rsp_head_valid),
      .out_ready(rsp_head_ready),
      .out_data(rsp_head)
  );

  glc_sp_skid #(
      .WIDTH(DAT_W)
  ) dat0_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_dat0_valid),
      .in_ready(dat_skid_ready[0]),
      .in_data({s_dat0_kind, s_dat0_tag, s_dat0_beat, s_dat0_data}),
      .out_valid(dat_head_valid[0]),
      .out_ready(dat_head_ready[0]),
      .out_data(dat_head[0])
  );

  glc_sp_skid #(
      .WIDTH(DAT_W)
  ) dat1_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_dat1_valid),
      .in_ready(dat_skid_ready[1]),
      .in_data({s_dat1_kind, s_dat1_tag, s_dat1_beat, s_dat1_data}),
      .out_valid(dat_head_valid[1]),
      .out_ready(dat_head_ready[1]),
      .out_data(dat_head[1])
  );

  // WriteBack tags whose beats are in the RT, and tags whose beats we drop
  reg [ENTRIES-1:0] wb_in_reg;
  reg [ENTRIES-1:0] wb_in_next;
  reg [ENTRIES-1:0] wb_drop_reg;
  reg [ENTRIES-1:0] wb_drop_next;

  // Request head
  wire [`GLC_SREQ_OP_W-1:0] req_op = req_head[REQ_W-1-:`GLC_SREQ_OP_W];
  wire [A-1:0] req_addr = req_head[T+4+:A];
  wire [T-1:0] req_tag = req_head[4+:T];
  wire [3:0] req_err = req_head[3:0];
  wire req_is_wb = req_op == `GLC_SREQ_WRITE_BACK;
  wire [IDX_W-1:0] req_index = req_tag[IDX_W-1:0];
  wire req_data_in;

  reg err_req_valid_reg;
  reg [T-1:0] err_req_tag_reg;
  reg [A-1:0] err_req_addr_reg;
  // An error completion is loaded only into an empty register, so the merge
  // onto m_rsp stays out of the skids' pop
  wire err_req_free = !err_req_valid_reg;
  wire req_err_pop = req_head_valid && (req_err != ERR_NONE) && err_req_free;
  wire req_fwd = sp_rt_req_valid && sp_rt_req_ready;

  assign sp_rt_req_valid = req_head_valid && (req_err == ERR_NONE) && req_data_in;
  assign sp_rt_req_op = req_op;
  assign sp_rt_req_addr = req_addr;
  assign sp_rt_req_tag = req_tag;
  assign req_head_ready = req_fwd || req_err_pop;

  // Requests accepted from the socket and still in the skid
  reg [1:0] req_held_reg;
  wire req_accept = s_req_valid && s_req_ready;
  wire req_leave = req_head_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_held_reg <= 2'd0;
    end else if (req_accept && !req_leave) begin
      req_held_reg <= req_held_reg + 2'd1;
    end else if (!req_accept && req_leave) begin
      req_held_reg <= req_held_reg - 2'd1;
    end
  end

  assign req_data_in = !req_is_wb || wb_in_reg[req_index];

  // Consult head
  wire snp_op = snp_head[SNP_W-1];
  wire [A-1:0] snp_addr = snp_head[T+4+:A];
  wire [T-1:0] snp_tag = snp_head[4+:T];
  wire [3:0] snp_err = snp_head[3:0];

  reg err_snp_valid_reg;
  reg [T-1:0] err_snp_tag_reg;
  reg [A-1:0] err_snp_addr_reg;
  wire err_snp_free = !err_snp_valid_reg;

  // One error report a cycle, the request side first
  wire snp_err_pop = snp_head_valid && (snp_err != ERR_NONE) && err_snp_free && !req_err_pop;

  assign sp_ht_con_valid = snp_head_valid && (snp_err == ERR_NONE);
  assign sp_ht_con_op = snp_op;
  assign sp_ht_con_addr = snp_addr;
  assign sp_ht_con_tag = snp_tag;
  assign snp_head_ready = (sp_ht_con_valid && sp_ht_con_ready) || snp_err_pop;

  // Error completions and report
  reg sp_err_valid_reg;
  reg [3:0] sp_err_code_reg;
  reg [A-1:0] sp_err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_req_valid_reg <= 1'b0;
      err_snp_valid_reg <= 1'b0;
      sp_err_valid_reg  <= 1'b0;
    end else begin
      if (req_err_pop) begin
        err_req_valid_reg <= 1'b1;
      end else if (err_req_ready) begin
        err_req_valid_reg <= 1'b0;
      end
      if (snp_err_pop) begin
        err_snp_valid_reg <= 1'b1;
      end else if (err_snp_ready) begin
        err_snp_valid_reg <= 1'b0;
      end
      sp_err_valid_reg <= req_err_pop || snp_err_pop;
    end
  end

  always @(posedge clk) begin
    if (req_err_pop) begin
      err_req_tag_reg  <= req_tag;
      err_req_addr_reg <= req_addr;
    end
    if (snp_err_pop) begin
      err_snp_tag_reg  <= snp_tag;
      err_snp_addr_reg <= snp_addr;
    end
    sp_err_code_reg <= req_err_pop ? req_err : snp_err;
    sp_err_addr_reg <= req_err_pop ? req_addr : snp_addr;
  end

  assign err_req_valid = err_req_valid_reg;
  assign err_req_tag   = err_req_tag_reg;
  assign err_req_addr  = err_req_addr_reg;
  assign err_snp_valid = err_snp_valid_reg;
  assign err_snp_tag   = err_snp_tag_reg;
  assign err_snp_addr  = err_snp_addr_reg;
  assign sp_err_valid  = sp_err_valid_reg;
  assign sp_err_code   = sp_err_code_reg;
  assign sp_err_addr   = sp_err_addr_reg;

  // Socket responses by opcode
  wire [`GLC_SRSP_OP_W-1:0] rsp_op = rsp_head[RSP_W-1-:`GLC_SRSP_OP_W];
  wire [T-1:0] rsp_tag = rsp_head[T-1:0];
  wire rsp_to_rt = rsp_op <= `GLC_SRSP_SNP_S_DATA;
  wire rsp_to_ht = (rsp_op == `GLC_SRSP_MEM_WR_DONE) || (rsp_op == `GLC_SRSP_MEM_RD_DONE);
  wire rsp_no_data = (rsp_op == `GLC_SRSP_SNP_I) || (rsp_op == `GLC_SRSP_SNP_S);
  wire [SLOT_W-1:0] rsp_slot = rsp_tag[SLOT_W-1:0];
  wire rsp_in_range = rsp_tag[T-1:SLOT_W] == {(T - SLOT_W) {1'b0}};

  // Requests ahead of each snoop answer without data
  // A snoop answer without data may reach the RT only after every request
  // that the socket sent before it. The RT can then still answer the home
  // from a WriteBack's copy, and it sends as RdOwn an Upgrade whose copy the
  // snoop took. The answer takes the number of requests in the request skid
  // when it is accepted, one accepted in the same cycle included, and the
  // number falls as each leaves for the RT or as an error. An answer that
  // reaches the head of its skid with a count left waits in its slot's
  // register instead, so it never holds up the answers behind it.
  wire s_rsp_fire = s_rsp_valid && s_rsp_ready;
  wire s_rsp_wait = ((s_rsp_op == `GLC_SRSP_SNP_I) || (s_rsp_op == `GLC_SRSP_SNP_S)) &&
      (s_rsp_tag[T-1:SLOT_W] == {(T - SLOT_W) {1'b0}});
  wire [1:0] req_ahead_load = req_held_reg + {1'b0, req_accept};

  // The slot counts fall a cycle after a request leaves, which keeps
  // sp_rt_req_ready off their loads. An answer waits one cycle longer for it.
  reg req_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_left_reg <= 1'b0;
    end else begin
      req_left_reg <= req_leave;
    end
  end

  reg [1:0] req_ahead_reg[0:SLOTS-1];
  reg [SLOTS-1:0] park_valid_reg;
  reg [SLOTS-1:0] park_shared_reg;
  reg release_valid_reg;
  reg release_shared_reg;
  reg [SLOT_W-1:0] release_slot_reg;

  integer n;
  reg [SLOTS-1:0] req_ahead_zero;
  always @(*) begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      req_ahead_zero[n] = req_ahead_reg[n] == 2'd0;
    end
  end

  wire head_rt = rsp_head_valid && rsp_to_rt;
  wire head_park = head_rt && rsp_no_data && rsp_in_range && !req_ahead_zero[rsp_slot];
  wire release_fire = release_valid_reg && sp_rt_rsp_ready;
  wire head_fire = head_rt && !head_park && !release_valid_reg && sp_rt_rsp_ready;

  always @(posedge clk) begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      if (!rst_n) begin
        req_ahead_reg[n] <= 2'd0;
      end else if (s_rsp_fire && s_rsp_wait && (s_rsp_tag[SLOT_W-1:0] == n[SLOT_W-1:0])) begin
        req_ahead_reg[n] <= req_ahead_load;
      end else if (req_left_reg && (req_ahead_reg[n] != 2'd0)) begin
        req_ahead_reg[n] <= req_ahead_reg[n] - 2'd1;
      end
    end
  end

  // Parked answers whose requests have gone, lowest slot first
  reg [SLOTS-1:0] park_go;
  reg release_any;
  reg [SLOT_W-1:0] release_pick;
  always @(*) begin
    release_any  = 1'b0;
    release_pick = {SLOT_W{1'b0}};
    for (n = SLOTS - 1; n >= 0; n = n - 1) begin
      park_go[n] = park_valid_reg[n] && req_ahead_zero[n];
      if (park_go[n]) begin
        release_any  = 1'b1;
        release_pick = n[SLOT_W-1:0];
      end
    end
  end

  wire release_load = release_any && (!release_valid_reg || release_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      park_valid_reg <= {SLOTS{1'b0}};
      release_valid_reg <= 1'b0;
    end else begin
      for (n = 0; n < SLOTS; n = n + 1) begin
        if (head_park && (rsp_slot == n[SLOT_W-1:0])) begin
          park_valid_reg[n] <= 1'b1;
        end else if (release_load && (release_pick == n[SLOT_W-1:0])) begin
          park_valid_reg[n] <= 1'b0;
        end
      end
      if (release_load) begin
        release_valid_reg <= 1'b1;
      end else if (release_fire) begin
        release_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      if (head_park && (rsp_slot == n[SLOT_W-1:0])) begin
        park_shared_reg[n] <= rsp_op == `GLC_SRSP_SNP_S;
      end
    end
    if (release_load) begin
      release_slot_reg   <= release_pick;
      release_shared_reg <= park_shared_reg[release_pick];
    end
  end

  // A released answer goes first, and an opcode outside the table is dropped
  assign sp_rt_rsp_valid = release_valid_reg || (head_rt && !head_park);
  assign sp_rt_rsp_op = release_valid_reg ?
      (release_shared_reg ? `GLC_SRSP_SNP_S : `GLC_SRSP_SNP_I) : rsp_op;
  assign sp_rt_rsp_tag = release_valid_reg ? {{(T - SLOT_W) {1'b0}}, release_slot_reg} : rsp_tag;
  assign sp_ht_rsp_valid = rsp_head_valid && rsp_to_ht;
  assign sp_ht_rsp_op = rsp_op;
  assign sp_ht_rsp_tag = rsp_tag;
  assign rsp_head_ready = head_fire || head_park || (rsp_to_ht && sp_ht_rsp_ready) ||
      (!rsp_to_rt && !rsp_to_ht);

  wire [1:0] lane_wb_last;
  wire [1:0] lane_drop_last;
  wire [IDX_W-1:0] lane_index[0:1];

  // Data lanes by kind
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_lane
      wire [KW-1:0] kind = dat_head[k][DAT_W-1-:KW];
      wire [T-1:0] tag = dat_head[k][BW+1+:T];
      wire beat = dat_head[k][BW];
      wire [BW-1:0] data = dat_head[k][BW-1:0];
      wire is_wb = kind == `GLC_SDAT_WB;
      wire is_snp = kind == `GLC_SDAT_SNP;
      wire is_mem = kind == `GLC_SDAT_MEM;
      wire wb_drop = is_wb && wb_drop_reg[lane_index[k]];
      wire to_rt = is_snp || (is_wb && !wb_drop);
      wire drop = wb_drop || (!is_wb && !is_snp && !is_mem);
      wire rt_fire = sp_rt_dat_valid[k] && sp_rt_dat_ready[k];

      assign lane_index[k] = tag[IDX_W-1:0];
      assign sp_rt_dat_valid[k] = dat_head_valid[k] && to_rt;
      assign sp_rt_dat_kind[k*KW+:KW] = kind;
      assign sp_rt_dat_tag[k*T+:T] = tag;
      assign sp_rt_dat_beat[k] = beat;
      assign sp_rt_dat_data[k*BW+:BW] = data;
      assign sp_ht_dat_valid[k] = dat_head_valid[k] && is_mem;
      assign sp_ht_dat_kind[k*KW+:KW] = kind;
      assign sp_ht_dat_tag[k*T+:T] = tag;
      assign sp_ht_dat_beat[k] = beat;
      assign sp_ht_dat_data[k*BW+:BW] = data;
      assign dat_head_ready[k] = rt_fire || (is_mem && sp_ht_dat_ready[k]) || drop;
      assign lane_wb_last[k] = rt_fire && is_wb && beat;
      assign lane_drop_last[k] = dat_head_valid[k] && wb_drop && beat;
    end
  endgenerate

  // A failed WriteBack whose last beat has gone, or goes now, needs no drop
  integer i;
  reg req_last_now;
  always @(*) begin
    wb_in_next   = wb_in_reg;
    wb_drop_next = wb_drop_reg;
    req_last_now = 1'b0;
    for (i = 0; i < 2; i = i + 1) begin
      if (lane_wb_last[i]) begin
        wb_in_next[lane_index[i]] = 1'b1;
      end
      if (lane_drop_last[i]) begin
        wb_drop_next[lane_index[i]] = 1'b0;
      end
      if (lane_wb_last[i] && (lane_index[i] == req_index)) begin
        req_last_now = 1'b1;
      end
    end
    if ((req_fwd || req_err_pop) && req_is_wb) begin
      wb_in_next[req_index] = 1'b0;
    end
    if (req_err_pop && req_is_wb && !wb_in_reg[req_index] && !req_last_now) begin
      wb_drop_next[req_index] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_in_reg   <= {ENTRIES{1'b0}};
      wb_drop_reg <= {ENTRIES{1'b0}};
    end else begin
      wb_in_reg   <= wb_in_next;
      wb_drop_reg <= wb_drop_next;
    end
  end

  assign in_idle = !req_head_valid && !snp_head_valid && !rsp_head_valid && !(|dat_head_valid) &&
      !err_req_valid_reg && !err_snp_valid_reg && !sp_err_valid_reg && !(|wb_in_reg) &&
      !(|wb_drop_reg) && (req_held_reg == 2'd0) && !(|park_valid_reg) && !release_valid_reg;

endmodule
