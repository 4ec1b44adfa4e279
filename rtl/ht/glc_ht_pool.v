// Home tracker entry accounting: reserve use per source, shared pool use,
// and the per-socket counts of Retry still owed a CreditGrant.
// A waiting consult asks for a freed entry in the home socket's own turn.

`include "glc_defines.vh"

module glc_ht_pool (
    input clk,
    input rst_n,
    input [3:0] cfg_ht_rsv_sock,
    input [3:0] cfg_ht_rsv_push,
    input [3:0] cfg_ht_rsv_evict,
    input [8:0] cfg_ht_shared,

    output [`GLC_NSRC-1:0] reserve_room,
    output can_share,

    input take_valid,
    input [`GLC_SRC_W-1:0] take_src,
    input take_shared,
    input release_valid,
    input [`GLC_SRC_W-1:0] release_src,
    input release_shared,

    input retry_valid,
    input [`GLC_SOCK_W-1:0] retry_sock,
    input [`GLC_SOCK_W-1:0] home_sock,
    input home_wait,
    output any_owed,
    output [`GLC_SOCK_W-1:0] grant_sock,
    input turn_fire,
    input grant_fire,

    output [`GLC_NSOCK*(`GLC_HT_IDX_W+1)-1:0] owed,
    output [`GLC_NSRC*(`GLC_HT_IDX_W+1)-1:0] used,
    output [`GLC_HT_IDX_W:0] shared_used
);

  localparam NSRC = `GLC_NSRC;
  localparam NSOCK = `GLC_NSOCK;
  localparam CNT_W = `GLC_HT_IDX_W + 1;

  reg [CNT_W-1:0] used_reg[0:NSRC-1];
  reg [CNT_W-1:0] owed_reg[0:NSOCK-1];
  reg [CNT_W-1:0] shared_used_reg;

  // Reserve size of a source
  function [3:0] reserve_of;
    input [`GLC_SRC_W-1:0] src;
    input [3:0] rsv_sock;
    input [3:0] rsv_push;
    input [3:0] rsv_evict;
    begin
      if (src == `GLC_SRC_PUSH) reserve_of = rsv_push;
      else if (src == `GLC_SRC_EVICT) reserve_of = rsv_evict;
      else reserve_of = rsv_sock;
    end
  endfunction

  // Room flags are registered from the next counts, so that a take in one
  // cycle is already seen by the allocation in the next
  reg [NSRC-1:0] reserve_room_reg;
  reg can_share_reg;

  genvar src;
  generate
    for (src = 0; src < NSRC; src = src + 1) begin : g_room
      localparam [`GLC_SRC_W-1:0] SRC_ID = src;
      wire [CNT_W:0] limit = {
        {(CNT_W - 3) {1'b0}}, reserve_of(SRC_ID, cfg_ht_rsv_sock, cfg_ht_rsv_push, cfg_ht_rsv_evict)
      };
      wire [CNT_W:0] count = {1'b0, used_reg[src]};
      wire take_here = take_valid && !take_shared && take_src == SRC_ID;
      wire release_here = release_valid && !release_shared && release_src == SRC_ID;
      reg room_next;
      always @(*) begin
        room_next = count < limit;
        if (take_here && !release_here) room_next = count + 1'b1 < limit;
        if (release_here && !take_here) room_next = count < limit + 1'b1;
      end
      always @(posedge clk) begin
        if (!rst_n) reserve_room_reg[src] <= 1'b0;
        else reserve_room_reg[src] <= room_next;
      end
    end
  endgenerate

  wire [9:0] share_limit = {1'b0, cfg_ht_shared};
  wire [9:0] share_count = {{(10 - CNT_W) {1'b0}}, shared_used_reg};
  wire share_take = take_valid && take_shared;
  wire share_release = release_valid && release_shared;
  reg share_next;
  always @(*) begin
    share_next = share_count < share_limit;
    if (share_take && !share_release) share_next = share_count + 1'b1 < share_limit;
    if (share_release && !share_take) share_next = share_count < share_limit + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) can_share_reg <= 1'b0;
    else can_share_reg <= share_next;
  end

  assign reserve_room = reserve_room_reg;
  assign can_share = can_share_reg;

  // Round-robin among owed sockets and a waiting consult
  wire [NSOCK-1:0] owed_any;
  wire [NSOCK-1:0] grant_onehot;
  genvar sock;
  generate
    for (sock = 0; sock < NSOCK; sock = sock + 1) begin : g_owed
      localparam [`GLC_SOCK_W-1:0] SOCK_ID = sock;
      assign owed_any[sock] = owed_reg[sock] != {CNT_W{1'b0}} || home_wait && home_sock == SOCK_ID;
      assign owed[sock*CNT_W+:CNT_W] = owed_reg[sock];
    end
  endgenerate

  glc_arb_rr #(
      .N(NSOCK)
  ) u_grant_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(owed_any),
      .advance(turn_fire),
      .grant(grant_onehot)
  );

  reg [`GLC_SOCK_W-1:0] grant_index;
  integer pick;
  always @(*) begin
    grant_index = {`GLC_SOCK_W{1'b0}};
    for (pick = 0; pick < NSOCK; pick = pick + 1) begin
      if (grant_onehot[pick]) grant_index = pick[`GLC_SOCK_W-1:0];
    end
  end

  assign any_owed   = |owed_any;
  assign grant_sock = grant_index;

  // Counters
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < NSRC; index = index + 1) used_reg[index] <= {CNT_W{1'b0}};
      for (index = 0; index < NSOCK; index = index + 1) owed_reg[index] <= {CNT_W{1'b0}};
      shared_used_reg <= {CNT_W{1'b0}};
    end else begin
      for (index = 0; index < NSRC; index = index + 1) begin
        used_reg[index] <= used_reg[index] +
            {{(CNT_W - 1) {1'b0}}, take_valid && !take_shared && take_src == index[`GLC_SRC_W-1:0]} -
            {{(CNT_W - 1) {1'b0}}, release_valid && !release_shared && release_src == index[`GLC_SRC_W-1:0]};
      end
      shared_used_reg <= shared_used_reg + {{(CNT_W - 1) {1'b0}}, take_valid && take_shared} -
          {{(CNT_W - 1) {1'b0}}, release_valid && release_shared};
      for (index = 0; index < NSOCK; index = index + 1) begin
        owed_reg[index] <= owed_reg[index] +
            {{(CNT_W - 1) {1'b0}}, retry_valid && retry_sock == index[`GLC_SOCK_W-1:0]} -
            {{(CNT_W - 1) {1'b0}}, grant_fire && grant_index == index[`GLC_SOCK_W-1:0]};
      end
    end
  end

  generate
    for (sock = 0; sock < NSRC; sock = sock + 1) begin : g_used
      assign used[sock*CNT_W+:CNT_W] = used_reg[sock];
    end
  endgenerate
  assign shared_used = shared_used_reg;

endmodule
