// Home tracker checks: line heads, pools, owed counts and queue space

`include "glc_defines.vh"

module glc_ht_track_sva (
    input clk,
    input rst_n,
    input [`GLC_HT_ENTRIES-1:0] e_valid,
    input [`GLC_HT_ENTRIES-1:0] e_head,
    input [`GLC_HT_ENTRIES-1:0] granted_reg,
    input [`GLC_HT_ENTRIES*`GLC_SOCK_W-1:0] granted_sock,
    input [`GLC_SOCK_W-1:0] home_sock_reg,
    input [`GLC_HT_ENTRIES-1:0] e_way_valid,
    input alloc_fire,
    input alloc_head,
    input victim_first,
    input [`GLC_HT_ENTRIES-1:0] head_match,
    input [`GLC_HT_IDX_W-1:0] head_entry,
    input [`GLC_HT_ENTRIES-1:0] apply_onehot,
    input free_valid,
    input free_apply_grant,
    input [`GLC_HT_IDX_W-1:0] free_apply_entry,
    input promote_valid,
    input [`GLC_HT_IDX_W-1:0] promote_entry,
    input [`GLC_HT_ENTRIES*`GLC_LADDR_W-1:0] e_addr,
    input retry_fire,
    input [`GLC_SOCK_W-1:0] sel_sock,
    input grant_use,
    input [`GLC_SOCK_W-1:0] grant_sock,
    input [`GLC_NSOCK*(`GLC_HT_IDX_W+1)-1:0] owed,
    input [`GLC_NSRC*(`GLC_HT_IDX_W+1)-1:0] used,
    input [`GLC_HT_IDX_W:0] shared_used,
    input dir_ht_rsp_victim_valid,
    input [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr,
    input victim_in_ready,
    input line_rd_data_valid,
    input dat_fifo_in_ready,
    input beat_rd_data_valid,
    input beat_fifo_in_ready,
    input age_tick
);

  localparam CNT_W = `GLC_HT_IDX_W + 1;
  localparam LADDR_W = `GLC_LADDR_W;

  // One head per line: a new head finds none, a promoted entry is on the freed head's line.
  // A victim's head is active and has not looked up, or is the allocation in flight.
  a_new_head_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_head && !victim_first |-> head_match == '0);
  a_victim_head_unlooked :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire && victim_first |-> $onehot(
      head_match
  ) && !e_way_valid[head_entry] || head_match == '0 && apply_onehot[head_entry]);
  // The lock mask keeps every way whose line head knows it, so the directory
  // never chooses such a line as a victim
  logic [`GLC_HT_ENTRIES-1:0] victim_looked_up;
  always_comb begin
    for (int e = 0; e < `GLC_HT_ENTRIES; e++) begin
      victim_looked_up[e] = e_valid[e] && e_head[e] && e_way_valid[e] &&
          e_addr[e*LADDR_W+:LADDR_W] == dir_ht_rsp_victim_addr;
    end
  end
  a_victim_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_ht_rsp_victim_valid |-> victim_looked_up == '0);

  a_promote_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      promote_valid |->
      e_addr[promote_entry*LADDR_W+:LADDR_W] == e_addr[free_apply_entry*LADDR_W+:LADDR_W] &&
      e_valid[promote_entry]);

  // Owed counts equal Retry sent less CreditGrant sent, per socket
  logic [31:0] retries[`GLC_NSOCK];
  logic [31:0] grants [`GLC_NSOCK];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < `GLC_NSOCK; s++) begin
        retries[s] <= 0;
        grants[s]  <= 0;
      end
    end else begin
      if (retry_fire) retries[sel_sock] <= retries[sel_sock] + 1;
      if (grant_use) grants[grant_sock] <= grants[grant_sock] + 1;
    end
  end

  for (genvar s = 0; s < `GLC_NSOCK; s++) begin : g_owed
    a_owed_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(owed[s*CNT_W+:CNT_W]) == retries[s] - grants[s] && grants[s] <= retries[s]);
  end

  // Entry conservation: every counted slot is an active or a granted entry. The
  // counts change when an allocation is decided, a cycle before the entry, and
  // when a free is applied, together with the entry.

  function automatic int slots_counted();
    int total = int'(shared_used);
    for (int s = 0; s < `GLC_NSRC; s++) total += int'(used[s*CNT_W+:CNT_W]);
    return total;
  endfunction

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) slots_counted() == $countones(
      e_valid | granted_reg | apply_onehot
  ));
  a_granted_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (e_valid & granted_reg) == '0);

  // One waiting consult never has two entries held for it
  logic [`GLC_HT_ENTRIES-1:0] held_home;
  always_comb begin
    for (int e = 0; e < `GLC_HT_ENTRIES; e++) begin
      held_home[e] = granted_reg[e] && granted_sock[e*`GLC_SOCK_W+:`GLC_SOCK_W] == home_sock_reg;
    end
  end
  a_home_hold_single :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(held_home) <= 1);

  // Queues never overflow
  a_victim_room :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ht_rsp_victim_valid |-> victim_in_ready);
  a_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_rd_data_valid |-> dat_fifo_in_ready);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_rd_data_valid |-> beat_fifo_in_ready);

  // The timeout tick follows a cycle in which an entry was valid, so an edge
  // that only test_mode delivers never moves it
  a_tick_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n) age_tick |-> $past(|e_valid));

endmodule

bind glc_ht glc_ht_track_sva u_ht_track_sva (
    .clk(clk),
    .rst_n(rst_n),
    .e_valid(e_valid),
    .e_head(e_head),
    .granted_reg(granted_reg),
    .granted_sock(granted_sock),
    .home_sock_reg(home_sock_reg),
    .e_way_valid(e_way_valid),
    .alloc_fire(alloc_fire),
    .alloc_head(alloc_head),
    .victim_first(victim_first),
    .head_match(head_match),
    .head_entry(head_entry),
    .apply_onehot(apply_onehot),
    .free_valid(free_valid),
    .free_apply_grant(free_apply_grant),
    .free_apply_entry(free_apply_entry),
    .promote_valid(promote_valid),
    .promote_entry(promote_entry),
    .e_addr(e_addr),
    .retry_fire(retry_fire),
    .sel_sock(sel_sock),
    .grant_use(grant_use),
    .grant_sock(grant_sock),
    .owed(owed),
    .used(used),
    .shared_used(shared_used),
    .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid),
    .dir_ht_rsp_victim_addr(dir_ht_rsp_victim_addr),
    .victim_in_ready(victim_in_ready),
    .line_rd_data_valid(line_rd_data_valid),
    .dat_fifo_in_ready(dat_fifo_in_ready),
    .beat_rd_data_valid(beat_rd_data_valid),
    .beat_fifo_in_ready(beat_fifo_in_ready),
    .age_tick(age_tick)
);
