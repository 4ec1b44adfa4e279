// Directory pipeline checks

`include "glc_defines.vh"

module glc_dir_pipe_sva (
    input clk,
    input rst_n,
    input d1_valid_reg,
    input d2_valid_reg,
    input d3_valid_reg,
    input [`GLC_DIR_SET_W-1:0] d1_set,
    input [`GLC_DIR_SET_W-1:0] d2_set,
    input [`GLC_DIR_SET_W-1:0] d3_set_reg,
    input [`GLC_DIR_WAYS*`GLC_DIR_ENTRY_W-1:0] d3_row_reg,
    input dir_ht_rsp_valid,
    input dir_ht_rsp_wait,
    input dir_ht_rsp_victim_valid,
    input sweep_reg,
    input dir_ht_req_ready
);

  localparam ENTRY_W = `GLC_DIR_ENTRY_W;

  // One operation per set
  a_set_d1_d2 :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_reg && d2_valid_reg |-> d1_set != d2_set);
  a_set_d1_d3 :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_reg && d3_valid_reg |-> d1_set != d3_set_reg);
  a_set_d2_d3 :
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid_reg && d3_valid_reg |-> d2_set != d3_set_reg);

  // Read and write never meet on one bank
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      d1_valid_reg && d3_valid_reg |-> d1_set[1:0] != d3_set_reg[1:0]);

  // Nothing issues during the reset sweep
  a_sweep_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_reg |-> !dir_ht_req_ready);

  // A waiting operation replaces nothing
  a_wait_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_ht_rsp_valid && dir_ht_rsp_wait |-> !dir_ht_rsp_victim_valid);

  // An owned way holds exactly one socket (owned with none marks an invalid way)
  genvar way;
  generate
    for (way = 0; way < `GLC_DIR_WAYS; way = way + 1) begin : g_way
      wire owned = d3_row_reg[way*ENTRY_W+`GLC_DE_OWNED_BIT];
      wire [`GLC_NSOCK-1:0] vec = d3_row_reg[way*ENTRY_W+`GLC_DE_VEC_LSB+:`GLC_NSOCK];
      a_owned_one_hot :
      assert property (@(posedge clk) disable iff (!rst_n) d3_valid_reg && owned |-> $onehot0(vec));
    end
  endgenerate

endmodule

bind glc_dir glc_dir_pipe_sva u_dir_pipe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .d1_valid_reg(d1_valid_reg),
    .d2_valid_reg(d2_valid_reg),
    .d3_valid_reg(d3_valid_reg),
    .d1_set(d1_set),
    .d2_set(d2_set),
    .d3_set_reg(d3_set_reg),
    .d3_row_reg(d3_row_reg),
    .dir_ht_rsp_valid(dir_ht_rsp_valid),
    .dir_ht_rsp_wait(dir_ht_rsp_wait),
    .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid),
    .sweep_reg(sweep_reg),
    .dir_ht_req_ready(dir_ht_req_ready)
);
