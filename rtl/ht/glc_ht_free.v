// Home tracker free stage and entry accounting.
// One finished line head is freed a cycle. The choice and its CreditGrant
// are made in one cycle and the entries act on them in the next, when the
// freed entry's successor in the line queue becomes the head.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_ht_free (
    input clk,
    input rst_n,
    input [`GLC_SOCK_W-1:0] home_sock,

    input [3:0] cfg_ht_rsv_sock,
    input [3:0] cfg_ht_rsv_push,
    input [3:0] cfg_ht_rsv_evict,
    input [8:0] cfg_ht_shared,

    input [`GLC_HT_ENTRIES-1:0] e_done,
    input [`GLC_HT_ENTRIES-1:0] e_has_next,
    input [`GLC_HT_ENTRIES*`GLC_HT_IDX_W-1:0] e_next,
    input [`GLC_HT_ENTRIES*`GLC_LADDR_W-1:0] e_addr,
    input [`GLC_HT_ENTRIES-1:0] e_way_valid,
    input [`GLC_HT_ENTRIES*`GLC_DIR_WAY_W-1:0] e_way,

    input sel_any,
    input [`GLC_LADDR_W-1:0] sel_addr,
    input [`GLC_SOCK_W-1:0] sel_sock,
    input [`GLC_SRC_W-1:0] sel_src,
    input alloc_fire,
    input use_grant,
    input take_shared,
    input retry_fire,
    input credit_ready,
    input con_wait,

    input apply_valid,
    input [`GLC_HT_IDX_W-1:0] apply_entry,
    input apply_grant,
    input [`GLC_SRC_W-1:0] apply_src,
    input apply_shared,

    output [`GLC_NSRC-1:0] reserve_room,
    output can_share,
    output grant_use,
    output home_turn,
    output [`GLC_SOCK_W-1:0] grant_sock,
    output [`GLC_HT_ENTRIES-1:0] granted,
    output [`GLC_HT_ENTRIES*`GLC_SOCK_W-1:0] granted_sock,

    output free_valid,
    output [`GLC_HT_IDX_W-1:0] free_apply_entry,
    output [`GLC_LADDR_W-1:0] free_apply_addr,
    output free_apply_grant,
    output [`GLC_SOCK_W-1:0] free_apply_sock,
    output promote_valid,
    output [`GLC_HT_IDX_W-1:0] promote_entry,
    output promote_way_valid,
    output [`GLC_DIR_WAY_W-1:0] promote_way,

    output [`GLC_NSOCK*(`GLC_HT_IDX_W+1)-1:0] owed,
    output [`GLC_NSRC*(`GLC_HT_IDX_W+1)-1:0] used,
    output [`GLC_HT_IDX_W:0] shared_used
);

  localparam N = `GLC_HT_ENTRIES;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam SRC_W = `GLC_SRC_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam WAY_W = `GLC_DIR_WAY_W;

  reg [N-1:0] pool_shared_reg;
  reg [N*SRC_W-1:0] pool_src_reg;
  reg [N-1:0] granted_reg;
  reg [N*SOCK_W-1:0] granted_sock_reg;

  reg free_valid_reg;
  reg [IDX_W-1:0] free_entry_reg;
  reg [LADDR_W-1:0] free_addr_reg;
  reg free_grant_reg;
  reg [SOCK_W-1:0] free_sock_reg;

  reg [N-1:0] freeing_onehot_reg;

  // Pick
  wire free_fire;
  wire pick_valid;
  wire [N-1:0] pick_grant;
  wire [IDX_W-1:0] pick_entry;
  wire pick_data_unused;
  wire [3:0] pick_groups_unused;
  wire [3:0] pick_group_data_unused;

  // A finished entry stays finished until it is freed, so the picks of the
  // banks are not checked against e_done again before they are used
  glc_ht_pick #(
      .N(N),
      .IDX_W(IDX_W),
      .LATE_TAKE(1),
      .STABLE(1)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (e_done),
      .mask (freeing_onehot_reg),
      .drop ({N{1'b0}}),
      .drop_valid(1'b0),
      .drop_index({IDX_W{1'b0}}),
      .block(4'b0000),
      .data ({N{1'b0}}),
      .take (free_fire),
      .valid(pick_valid),
      .grant(pick_grant),
      .index(pick_entry),
      .pick_data(pick_data_unused),
      .group_grant(pick_groups_unused),
      .group_data(pick_group_data_unused)
  );

  // An allocation on the same line this cycle links behind the entry, so the free waits
  wire [LADDR_W-1:0] pick_addr = e_addr[pick_entry*LADDR_W+:LADDR_W];
  wire free_block = sel_any && pick_addr == sel_addr;

  wire [SRC_W-1:0] pick_src = pool_src_reg[pick_entry*SRC_W+:SRC_W];
  wire pick_shared = pool_shared_reg[pick_entry];
  wire any_owed;

  // The push and eviction reserves are never handed to an owed socket, so a
  // back-invalidation always finds an entry. Nor is the home socket's own
  // reserve, which is kept for consults.
  wire [SRC_W-1:0] home_src = {1'b0, home_sock};
  wire grant_eligible = any_owed && (pick_shared || pick_src < `GLC_SRC_PUSH && pick_src != home_src);

  // A consult that has no room takes the home socket's turn. Its entry is
  // held for it like a granted one, without a message.
  wire [(1<<SRC_W)-1:0] room = {{((1 << SRC_W) - `GLC_NSRC) {1'b0}}, reserve_room};
  wire home_wait = con_wait && !room[home_src] && !can_share;
  wire home_pick = grant_sock == home_sock;
  assign free_fire = pick_valid && !free_block && (!grant_eligible || home_pick || credit_ready);
  assign grant_use = free_fire && grant_eligible && !home_pick;
  assign home_turn = free_fire && grant_eligible && home_pick;

  // A freed entry returns to its pool a cycle after the free decision, when
  // the entry itself frees. This keeps the free pick off the pool counters,
  // and the pool only looks fuller for that cycle.
  reg release_valid_reg;
  reg [SRC_W-1:0] release_src_reg;
  reg release_shared_reg;

  always @(posedge clk) begin
    if (!rst_n) release_valid_reg <= 1'b0;
    else release_valid_reg <= free_fire && !grant_eligible;
  end

  always @(posedge clk) begin
    release_src_reg <= pick_src;
    release_shared_reg <= pick_shared;
  end

  glc_ht_pool u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ht_rsv_sock(cfg_ht_rsv_sock),
      .cfg_ht_rsv_push(cfg_ht_rsv_push),
      .cfg_ht_rsv_evict(cfg_ht_rsv_evict),
      .cfg_ht_shared(cfg_ht_shared),
      .reserve_room(reserve_room),
      .can_share(can_share),
      .take_valid(alloc_fire && !use_grant),
      .take_src(sel_src),
      .take_shared(take_shared),
      .release_valid(release_valid_reg),
      .release_src(release_src_reg),
      .release_shared(release_shared_reg),
      .retry_valid(retry_fire),
      .retry_sock(sel_sock),
      .home_sock(home_sock),
      .home_wait(home_wait),
      .any_owed(any_owed),
      .grant_sock(grant_sock),
      .turn_fire(free_fire && grant_eligible),
      .grant_fire(grant_use),
      .owed(owed),
      .used(used),
      .shared_used(shared_used)
  );

  // Registered outcome
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
      freeing_onehot_reg <= {N{1'b0}};
    end else begin
      free_valid_reg <= free_fire;
      freeing_onehot_reg <= pick_grant & {N{free_fire}};
    end
  end

  always @(posedge clk) begin
    if (free_fire) begin
      free_entry_reg <= pick_entry;
      free_addr_reg  <= pick_addr;
      free_grant_reg <= grant_eligible;
      free_sock_reg  <= grant_sock;
    end
  end

  // Successor of the freed entry, read once any link to it has landed
  assign free_valid = free_valid_reg;
  assign free_apply_entry = free_entry_reg;
  assign free_apply_addr = free_addr_reg;
  assign free_apply_grant = free_grant_reg;
  assign free_apply_sock = free_sock_reg;
  assign promote_valid = free_valid_reg && e_has_next[free_entry_reg];
  assign promote_entry = e_next[free_entry_reg*IDX_W+:IDX_W];
  assign promote_way_valid = e_way_valid[free_entry_reg];
  assign promote_way = e_way[free_entry_reg*WAY_W+:WAY_W];

  // Entries held for a granted socket, and the pool of each entry
  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= {N{1'b0}};
    end else begin
      if (apply_valid && apply_grant) granted_reg[apply_entry] <= 1'b0;
      if (free_valid_reg && free_grant_reg) granted_reg[free_entry_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (apply_valid && !apply_grant) begin
      pool_shared_reg[apply_entry] <= apply_shared;
      pool_src_reg[apply_entry*SRC_W+:SRC_W] <= apply_src;
    end
    if (free_valid_reg && free_grant_reg) begin
      granted_sock_reg[free_entry_reg*SOCK_W+:SOCK_W] <= free_sock_reg;
    end
  end

  assign granted = granted_reg;
  assign granted_sock = granted_sock_reg;

endmodule
