// Home tracker pool proof: reserve and shared counts under a split that can
// change in any cycle, and the counts of owed CreditGrants

`include "glc_defines.vh"

module glc_ht_pool_fv (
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
  localparam [CNT_W:0] RT_ENTRIES = `GLC_RT_ENTRIES;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // The split one and two cycles back, the reset one cycle back and the
  // counts one cycle back
  reg [20:0] split_reg;
  reg [20:0] split_older_reg;
  reg rst_n_last_reg;
  reg [CNT_W-1:0] shared_last_reg;
  wire [20:0] split = {cfg_ht_rsv_sock, cfg_ht_rsv_push, cfg_ht_rsv_evict, cfg_ht_shared};
  always @(posedge clk) begin
    rst_n_last_reg <= rst_n;
    split_reg <= split;
    split_older_reg <= split_reg;
    shared_last_reg <= shared_used;
  end

  // Entries taken and not released, per source and in the pool
  wire [NSRC*CNT_W-1:0] taken;
  reg [CNT_W-1:0] shared_taken_reg;
  wire [NSOCK*CNT_W-1:0] owed_count;
  genvar g;
  generate
    for (g = 0; g < NSRC; g = g + 1) begin : g_src
      reg [CNT_W-1:0] taken_reg;
      reg [CNT_W-1:0] used_last_reg;
      localparam RESERVE_LSB = (g == `GLC_SRC_PUSH) ? 13 : (g == `GLC_SRC_EVICT) ? 9 : 17;
      wire [3:0] reserve_last = split_reg[RESERVE_LSB+:4];
      wire [3:0] reserve_older = split_older_reg[RESERVE_LSB+:4];
      always @(posedge clk) begin
        if (!rst_n) taken_reg <= '0;
        else taken_reg <= taken_reg + (take_valid && !take_shared && take_src == g) -
            (release_valid && !release_shared && release_src == g);
      end
      always @(posedge clk) used_last_reg <= used[g*CNT_W+:CNT_W];
      assign taken[g*CNT_W+:CNT_W] = taken_reg;

      // A room flag compares with the split of the cycle before, and a count
      // that rises took its entry against the split two cycles back
      a_used_track :
      assert property (@(posedge clk) disable iff (!rst_n) used[g*CNT_W+:CNT_W] == taken_reg);
      a_room_track :
      assert property (@(posedge clk) disable iff (!rst_n)
          !rst_n_last_reg || reserve_room[g] == (used[g*CNT_W+:CNT_W] < reserve_last));
      a_reserve_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          used[g*CNT_W+:CNT_W] <= used_last_reg || used[g*CNT_W+:CNT_W] <= reserve_older);

      // A count that was above a lowered reserve and is back within it
      if (g == 0) begin : g_cover
        always @(posedge clk) begin
          if (rst_n) begin
            c_reserve_regained : cover (rst_n_last_reg && used_last_reg > reserve_older &&
                used[CNT_W-1:0] <= reserve_last && reserve_last == reserve_older);
          end
        end
      end
    end

    for (g = 0; g < NSOCK; g = g + 1) begin : g_sock
      reg [CNT_W:0] owed_reg;
      always @(posedge clk) begin
        if (!rst_n) owed_reg <= '0;
        else owed_reg <= owed_reg + (retry_valid && retry_sock == g) - (grant_fire && grant_sock == g);
      end
      assign owed_count[g*CNT_W+:CNT_W] = owed_reg[CNT_W-1:0];

      a_owed_track :
      assert property (@(posedge clk) disable iff (!rst_n) {1'b0, owed[g*CNT_W+:CNT_W]} == owed_reg);
      a_owed_bound :
      assert property (@(posedge clk) disable iff (!rst_n) owed_reg <= RT_ENTRIES);
    end
  endgenerate

  // Entries in use over all sources and the pool
  localparam [CNT_W+3:0] ENTRIES = `GLC_HT_ENTRIES;
  reg [CNT_W+3:0] in_use;
  integer s;
  always @(*) begin
    in_use = shared_taken_reg;
    for (s = 0; s < NSRC; s = s + 1) in_use = in_use + taken[s*CNT_W+:CNT_W];
  end

  always @(posedge clk) begin
    if (!rst_n) shared_taken_reg <= '0;
    else shared_taken_reg <= shared_taken_reg + (take_valid && take_shared) - (release_valid && release_shared);
  end

  // Interface rules: the allocation takes only where there is room, an entry
  // is released once after its take, a socket never has more Retries owed
  // than its requester tracker has entries, and a grant goes to the picked
  // socket, never to the home socket's turn. An entry is taken only while
  // one is free. The split is free to change in any cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      m_entry_free : assume (!take_valid || in_use < ENTRIES);
      m_take_room : assume (!take_valid || (take_shared ? can_share : take_src < NSRC && reserve_room[take_src]));
      m_release_taken : assume (!release_valid ||
          (release_shared ? shared_taken_reg != '0 : release_src < NSRC && taken[release_src*CNT_W+:CNT_W] != '0));
      m_retry_bound : assume (!retry_valid || {1'b0, owed_count[retry_sock*CNT_W+:CNT_W]} < RT_ENTRIES);
      m_grant_turn : assume (!grant_fire || (turn_fire && any_owed && grant_sock != home_sock));
    end
  end

  a_reset_flags :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_last_reg || (reserve_room == '0 && !can_share));
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= ENTRIES);
  a_shared_track :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used == shared_taken_reg);
  a_share_track :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_last_reg || can_share == (shared_used < split_reg[8:0]));
  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_used <= shared_last_reg || shared_used <= split_older_reg[8:0]);
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_onehot & (grant_onehot - 1'b1)) == '0 && (grant_onehot & ~owed_any) == '0);
  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) owed_any == '0 || grant_onehot != '0);

  always @(posedge clk) begin
    if (rst_n) begin
      c_reserve_full : cover (used[CNT_W-1:0] == cfg_ht_rsv_sock && cfg_ht_rsv_sock != 0);
      c_shared_full : cover (shared_used == cfg_ht_shared && cfg_ht_shared != 0);
      c_grant : cover (grant_fire);
      c_shared_regained : cover (rst_n_last_reg && shared_last_reg > split_older_reg[8:0] &&
          shared_used <= split_reg[8:0] && split_reg[8:0] == split_older_reg[8:0]);
    end
  end

endmodule

bind glc_ht_pool glc_ht_pool_fv u_ht_pool_fv (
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
