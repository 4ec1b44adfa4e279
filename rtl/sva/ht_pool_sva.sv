// Home tracker pool checks

`include "glc_defines.vh"

module glc_ht_pool_sva (
    input clk,
    input rst_n,
    input [3:0] cfg_ht_rsv_sock,
    input [3:0] cfg_ht_rsv_push,
    input [3:0] cfg_ht_rsv_evict,
    input [8:0] cfg_ht_shared,
    input [`GLC_NSRC-1:0] reserve_room,
    input can_share,
    input take_valid,
    input [`GLC_SRC_W-1:0] take_src,
    input take_shared,
    input release_valid,
    input [`GLC_SRC_W-1:0] release_src,
    input release_shared,
    input retry_valid,
    input [`GLC_SOCK_W-1:0] retry_sock,
    input [`GLC_SOCK_W-1:0] home_sock,
    input any_owed,
    input [`GLC_SOCK_W-1:0] grant_sock,
    input [`GLC_NSOCK-1:0] owed_any,
    input [`GLC_NSOCK-1:0] grant_onehot,
    input turn_fire,
    input grant_fire,
    input [`GLC_NSOCK*(`GLC_HT_IDX_W+1)-1:0] owed,
    input [`GLC_NSRC*(`GLC_HT_IDX_W+1)-1:0] used,
    input [`GLC_HT_IDX_W:0] shared_used
);

  localparam NSRC = `GLC_NSRC;
  localparam NSOCK = `GLC_NSOCK;
  localparam CNT_W = `GLC_HT_IDX_W + 1;
  localparam SUM_W = CNT_W + 4;

  // Reserve of a source in a packed split {SOCK, PUSH, EVICT, SHARED}
  localparam SPLIT_W = 21;
  function automatic [3:0] reserve_in(input [SPLIT_W-1:0] split_value, input int src);
    if (src == `GLC_SRC_PUSH) return split_value[16:13];
    if (src == `GLC_SRC_EVICT) return split_value[12:9];
    return split_value[20:17];
  endfunction

  // The split one and two cycles back, and the counts one cycle back. The
  // room flags compare with the split of the cycle before, and a count
  // includes the take of the cycle before.
  wire [SPLIT_W-1:0] split = {cfg_ht_rsv_sock, cfg_ht_rsv_push, cfg_ht_rsv_evict, cfg_ht_shared};
  logic rst_n_last_reg;
  logic [SPLIT_W-1:0] split_last_reg;
  logic [SPLIT_W-1:0] split_older_reg;
  logic [CNT_W-1:0] used_last_reg[NSRC];
  logic [CNT_W-1:0] shared_last_reg;
  always_ff @(posedge clk) begin
    rst_n_last_reg <= rst_n;
    split_last_reg <= split;
    split_older_reg <= split_last_reg;
    for (int s = 0; s < NSRC; s++) used_last_reg[s] <= used[s*CNT_W+:CNT_W];
    shared_last_reg <= shared_used;
  end

  // Entries taken and not released, and Retries not yet granted
  logic [CNT_W-1:0] taken_reg[NSRC];
  logic [CNT_W-1:0] shared_taken_reg;
  logic [CNT_W:0] owed_reg[NSOCK];
  logic [SUM_W-1:0] in_use;
  always_comb begin
    in_use = SUM_W'(shared_taken_reg);
    for (int s = 0; s < NSRC; s++) in_use += SUM_W'(taken_reg[s]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NSRC; s++) taken_reg[s] <= '0;
      for (int s = 0; s < NSOCK; s++) owed_reg[s] <= '0;
      shared_taken_reg <= '0;
    end else begin
      for (int s = 0; s < NSRC; s++)
        taken_reg[s] <= taken_reg[s] + CNT_W'(take_valid && !take_shared && take_src == s) -
            CNT_W'(release_valid && !release_shared && release_src == s);
      for (int s = 0; s < NSOCK; s++)
        owed_reg[s] <= owed_reg[s] + (CNT_W + 1)'(retry_valid && retry_sock == s) -
            (CNT_W + 1)'(grant_fire && grant_sock == s);
      shared_taken_reg <= shared_taken_reg + CNT_W'(take_valid && take_shared) -
          CNT_W'(release_valid && release_shared);
    end
  end

  // The allocation takes only a free entry where there is room, an entry is
  // released once after its take, a socket has at most its requester
  // tracker's entries waiting for a CreditGrant, and a grant goes to the
  // picked socket, never to the home socket's turn. The split may change in
  // any cycle.
  m_entry_free :
  assume property (@(posedge clk) disable iff (!rst_n) take_valid |-> in_use < SUM_W'(`GLC_HT_ENTRIES));
  m_take_room :
  assume property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> (take_shared ? can_share : take_src < NSRC && reserve_room[take_src]));
  m_release_taken :
  assume property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (release_shared ? shared_taken_reg != '0 : release_src < NSRC && taken_reg[release_src] != '0));
  m_retry_bound :
  assume property (@(posedge clk) disable iff (!rst_n)
      retry_valid |-> owed_reg[retry_sock] < (CNT_W + 1)'(`GLC_RT_ENTRIES));
  m_grant_turn :
  assume property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> turn_fire && any_owed && grant_sock != home_sock);

  // Counts follow the takes, releases, Retries and grants. The room flags
  // follow the counts against the split of the cycle before. A count rises
  // only to within the split that its take was decided against, so a count
  // left above a lowered split never rises and is within it again once
  // enough of its entries have freed.
  genvar g;
  generate
    for (g = 0; g < NSRC; g = g + 1) begin : g_src
      a_used_track :
      assert property (@(posedge clk) disable iff (!rst_n) used[g*CNT_W+:CNT_W] == taken_reg[g]);
      a_reserve_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          used[g*CNT_W+:CNT_W] > used_last_reg[g] |-> used[g*CNT_W+:CNT_W] <= CNT_W'(reserve_in(split_older_reg, g)));
      a_room_track :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n_last_reg |-> reserve_room[g] == (used[g*CNT_W+:CNT_W] < CNT_W'(reserve_in(split_last_reg, g))));
      c_reserve_regained :
      cover property (@(posedge clk) disable iff (!rst_n)
          rst_n_last_reg && used_last_reg[g] > CNT_W'(reserve_in(split_older_reg, g)) &&
          used[g*CNT_W+:CNT_W] <= CNT_W'(reserve_in(split_last_reg, g)) &&
          reserve_in(split_last_reg, g) == reserve_in(split_older_reg, g));
    end
    for (g = 0; g < NSOCK; g = g + 1) begin : g_sock
      a_owed_track :
      assert property (@(posedge clk) disable iff (!rst_n) {1'b0, owed[g*CNT_W+:CNT_W]} == owed_reg[g]);
      a_owed_bound :
      assert property (@(posedge clk) disable iff (!rst_n) owed_reg[g] <= (CNT_W + 1)'(`GLC_RT_ENTRIES));
    end
  endgenerate

  a_reset_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> reserve_room == '0 && !can_share);
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= SUM_W'(`GLC_HT_ENTRIES));
  a_shared_track :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used == shared_taken_reg);
  a_share_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last_reg |-> can_share == ({1'b0, shared_used} < {1'b0, split_last_reg[8:0]}));
  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_used > shared_last_reg |-> {1'b0, shared_used} <= {1'b0, split_older_reg[8:0]});
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_onehot) && (grant_onehot & ~owed_any) == '0);
  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) owed_any != '0 |-> grant_onehot != '0);

  c_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_fire);
  c_shared_regained :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n_last_reg && {1'b0, shared_last_reg} > {1'b0, split_older_reg[8:0]} &&
      {1'b0, shared_used} <= {1'b0, split_last_reg[8:0]} && split_last_reg[8:0] == split_older_reg[8:0]);

endmodule

bind glc_ht_pool glc_ht_pool_sva u_ht_pool_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_ht_rsv_sock (cfg_ht_rsv_sock),
    .cfg_ht_rsv_push (cfg_ht_rsv_push),
    .cfg_ht_rsv_evict(cfg_ht_rsv_evict),
    .cfg_ht_shared   (cfg_ht_shared),
    .reserve_room    (reserve_room),
    .can_share       (can_share),
    .take_valid      (take_valid),
    .take_src        (take_src),
    .take_shared     (take_shared),
    .release_valid   (release_valid),
    .release_src     (release_src),
    .release_shared  (release_shared),
    .retry_valid     (retry_valid),
    .retry_sock      (retry_sock),
    .home_sock       (home_sock),
    .any_owed        (any_owed),
    .grant_sock      (grant_sock),
    .owed_any        (owed_any),
    .grant_onehot    (grant_onehot),
    .turn_fire       (turn_fire),
    .grant_fire      (grant_fire),
    .owed            (owed),
    .used            (used),
    .shared_used     (shared_used)
);
