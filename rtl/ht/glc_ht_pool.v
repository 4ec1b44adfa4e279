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

  // The take, Retry and grant strobes are decided late in the cycle, so they
  // reach the counters a cycle later through registers. Each count as of now
  // is its register plus the strobes in flight, formed from registers alone,
  // and the room flags add this cycle's take only at the last compare.
  reg take_valid_reg;
  reg [`GLC_SRC_W-1:0] take_src_reg;
  reg take_shared_reg;
  reg retry_valid_reg;
  reg [`GLC_SOCK_W-1:0] retry_sock_reg;
  reg grant_valid_reg;
  reg [`GLC_SOCK_W-1:0] grant_sock_reg;
  wire [`GLC_SOCK_W-1:0] grant_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_valid_reg  <= 1'b0;
      retry_valid_reg <= 1'b0;
      grant_valid_reg <= 1'b0;
    end else begin
      take_valid_reg  <= take_valid;
      retry_valid_reg <= retry_valid;
      grant_valid_reg <= grant_fire;
    end
  end

  always @(posedge clk) begin
    take_src_reg <= take_src;
    take_shared_reg <= take_shared;
    retry_sock_reg <= retry_sock;
    grant_sock_reg <= grant_index;
  end

  wire [CNT_W-1:0] used_now[0:NSRC-1];
  wire [CNT_W-1:0] used_next[0:NSRC-1];
  wire [CNT_W-1:0] owed_now[0:NSOCK-1];
  wire [CNT_W-1:0] shared_next;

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
      wire took = take_valid_reg && !take_shared_reg && take_src_reg == SRC_ID;
      wire released = release_valid && !release_shared && release_src == SRC_ID;
      assign used_now[src]  = used_reg[src] + {{(CNT_W - 1) {1'b0}}, took};
      assign used_next[src] = used_now[src] - {{(CNT_W - 1) {1'b0}}, released};
      wire [CNT_W:0] count = {1'b0, used_next[src]};
      wire room_if_take = count + 1'b1 < limit;
      wire room_if_not = count < limit;
      wire take_here = take_valid && !take_shared && take_src == SRC_ID;
      always @(posedge clk) begin
        if (!rst_n) reserve_room_reg[src] <= 1'b0;
        else reserve_room_reg[src] <= take_here ? room_if_take : room_if_not;
      end
    end
  endgenerate

  wire share_took = take_valid_reg && take_shared_reg;
  wire share_released = release_valid && release_shared;
  wire [CNT_W-1:0] shared_now = shared_used_reg + {{(CNT_W - 1) {1'b0}}, share_took};
  assign shared_next = shared_now - {{(CNT_W - 1) {1'b0}}, share_released};
  wire [9:0] share_limit = {1'b0, cfg_ht_shared};
  wire [9:0] share_count = {{(10 - CNT_W) {1'b0}}, shared_next};
  wire share_if_take = share_count + 1'b1 < share_limit;
  wire share_if_not = share_count < share_limit;

  always @(posedge clk) begin
    if (!rst_n) can_share_reg <= 1'b0;
    else can_share_reg <= take_valid && take_shared ? share_if_take : share_if_not;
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
      wire retried = retry_valid_reg && retry_sock_reg == SOCK_ID;
      wire granted = grant_valid_reg && grant_sock_reg == SOCK_ID;
      assign owed_now[sock] = owed_reg[sock] + {{(CNT_W - 1) {1'b0}}, retried} -
          {{(CNT_W - 1) {1'b0}}, granted};
      assign owed_any[sock] = owed_now[sock] != {CNT_W{1'b0}} || home_wait && home_sock == SOCK_ID;
      assign owed[sock*CNT_W+:CNT_W] = owed_now[sock];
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

  reg [`GLC_SOCK_W-1:0] grant_pick;
  integer pick;
  always @(*) begin
    grant_pick = {`GLC_SOCK_W{1'b0}};
    for (pick = 0; pick < NSOCK; pick = pick + 1) begin
      if (grant_onehot[pick]) grant_pick = pick[`GLC_SOCK_W-1:0];
    end
  end
  assign grant_index = grant_pick;

  assign any_owed = |owed_any;
  assign grant_sock = grant_index;

  // Counters
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < NSRC; index = index + 1) used_reg[index] <= {CNT_W{1'b0}};
      for (index = 0; index < NSOCK; index = index + 1) owed_reg[index] <= {CNT_W{1'b0}};
      shared_used_reg <= {CNT_W{1'b0}};
    end else begin
      for (index = 0; index < NSRC; index = index + 1) used_reg[index] <= used_next[index];
      for (index = 0; index < NSOCK; index = index + 1) owed_reg[index] <= owed_now[index];
      shared_used_reg <= shared_next;
    end
  end

  generate
    for (sock = 0; sock < NSRC; sock = sock + 1) begin : g_used
      assign used[sock*CNT_W+:CNT_W] = used_now[sock];
    end
  endgenerate
  assign shared_used = shared_now;

endmodule
