// Home tracker directory issue checks

`include "glc_defines.vh"

module glc_ht_sched_sva (
    input clk,
    input rst_n,
    input dir_valid_reg,
    input [`GLC_HT_IDX_W-1:0] dir_entry_reg,
    input [`GLC_HT_ENTRIES-1:0] dir_hold_reg,
    input demoting,
    input [`GLC_HT_IDX_W-1:0] apply_front,
    input [`GLC_HT_ENTRIES-1:0] apply_front_onehot,
    input [`GLC_HT_ENTRIES-1:0] e_head,
    input dir_lookup,
    input dir_ht_lock_valid,
    input dir_fire
);

  localparam N = `GLC_HT_ENTRIES;

  // The held one-hot names exactly the entry in the output register
  a_hold_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_hold_reg == (dir_valid_reg ? {{(N - 1) {1'b0}}, 1'b1} << dir_entry_reg : {N{1'b0}}));

  // The demoted head's one-hot names the head's index, and is zero without a
  // demotion
  a_front_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_front_onehot == (demoting ? {{(N - 1) {1'b0}}, 1'b1} << apply_front : {N{1'b0}}));

  // A lookup issues only from a line head. A demoted head may be loaded in the
  // cycle of its demotion, and must then leave without issuing.
  a_lookup_from_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_fire && dir_lookup |-> e_head[dir_entry_reg]);

  // In the demotion cycle the head is still a head, and the victim hold keeps
  // every lookup back
  a_no_lookup_at_demotion :
  assert property (@(posedge clk) disable iff (!rst_n) dir_fire && dir_lookup |-> !demoting);

  // The lock mask is formed in the cycle in which the operation issues
  a_lock_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ht_lock_valid == dir_fire);

endmodule

bind glc_ht_sched glc_ht_sched_sva u_ht_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dir_valid_reg(dir_valid_reg),
    .dir_entry_reg(dir_entry_reg),
    .dir_hold_reg(dir_hold_reg),
    .demoting(demoting),
    .apply_front(apply_front),
    .apply_front_onehot(apply_front_onehot),
    .e_head(e_head),
    .dir_lookup(dir_lookup),
    .dir_ht_lock_valid(dir_ht_lock_valid),
    .dir_fire(dir_fire)
);
