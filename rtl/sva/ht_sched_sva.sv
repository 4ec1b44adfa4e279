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
    input [`GLC_HT_ENTRIES-1:0] apply_front_onehot
);

  localparam N = `GLC_HT_ENTRIES;

  // The held one-hot names exactly the entry in the output register
  a_hold_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_hold_reg == (dir_valid_reg ? {{(N - 1) {1'b0}}, 1'b1} << dir_entry_reg : {N{1'b0}}));

  // The demoted head's one-hot names the head's index
  a_front_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      demoting |-> apply_front_onehot == {{(N - 1) {1'b0}}, 1'b1} << apply_front);

endmodule

bind glc_ht_sched glc_ht_sched_sva u_ht_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dir_valid_reg(dir_valid_reg),
    .dir_entry_reg(dir_entry_reg),
    .dir_hold_reg(dir_hold_reg),
    .demoting(demoting),
    .apply_front(apply_front),
    .apply_front_onehot(apply_front_onehot)
);
