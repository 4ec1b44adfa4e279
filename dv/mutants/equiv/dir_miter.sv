// Original and mutated directory side by side on the same inputs

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module dir_miter (
    input wire clk,
    input wire rst_n,
    input wire test_mode,
    input wire pm_dir_en,
    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire ht_dir_req_valid,
    input wire ht_dir_req_op,
    input wire [`GLC_DIR_KIND_W-1:0] ht_dir_req_kind,
    input wire [`GLC_LADDR_W-1:0] ht_dir_req_addr,
    input wire [`GLC_SOCK_W-1:0] ht_dir_req_sock,
    input wire [`GLC_SOCK_W-1:0] ht_dir_req_writer,
    input wire [`GLC_HT_IDX_W-1:0] ht_dir_req_entry,
    input wire ht_dir_req_late,
    input wire [`GLC_DIR_WAYS-1:0] ht_dir_lock_mask,
    input wire [`GLC_DIR_CONF_W-1:0] cfg_push_thresh
);

  wire dir_ht_req_ready_gold;
  wire dir_ht_req_ready_mut;
  wire dir_ht_lock_valid_gold;
  wire dir_ht_lock_valid_mut;
  wire [`GLC_DIR_SET_W-1:0] dir_ht_lock_set_gold;
  wire [`GLC_DIR_SET_W-1:0] dir_ht_lock_set_mut;
  wire dir_ht_rsp_valid_gold;
  wire dir_ht_rsp_valid_mut;
  wire [`GLC_HT_IDX_W-1:0] dir_ht_rsp_entry_gold;
  wire [`GLC_HT_IDX_W-1:0] dir_ht_rsp_entry_mut;
  wire dir_ht_rsp_wait_gold;
  wire dir_ht_rsp_wait_mut;
  wire dir_ht_rsp_hit_gold;
  wire dir_ht_rsp_hit_mut;
  wire [`GLC_DIR_WAY_W-1:0] dir_ht_rsp_way_gold;
  wire [`GLC_DIR_WAY_W-1:0] dir_ht_rsp_way_mut;
  wire dir_ht_rsp_owned_gold;
  wire dir_ht_rsp_owned_mut;
  wire [`GLC_NSOCK-1:0] dir_ht_rsp_vec_gold;
  wire [`GLC_NSOCK-1:0] dir_ht_rsp_vec_mut;
  wire dir_ht_rsp_cancel_gold;
  wire dir_ht_rsp_cancel_mut;
  wire dir_ht_rsp_late_gold;
  wire dir_ht_rsp_late_mut;
  wire [`GLC_SOCK_W-1:0] dir_ht_rsp_sock_gold;
  wire [`GLC_SOCK_W-1:0] dir_ht_rsp_sock_mut;
  wire dir_ht_rsp_victim_valid_gold;
  wire dir_ht_rsp_victim_valid_mut;
  wire [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr_gold;
  wire [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr_mut;
  wire dir_ht_rsp_victim_owned_gold;
  wire dir_ht_rsp_victim_owned_mut;
  wire [`GLC_NSOCK-1:0] dir_ht_rsp_victim_vec_gold;
  wire [`GLC_NSOCK-1:0] dir_ht_rsp_victim_vec_mut;
  wire dir_push_arm_valid_gold;
  wire dir_push_arm_valid_mut;
  wire [`GLC_LADDR_W-1:0] dir_push_arm_addr_gold;
  wire [`GLC_LADDR_W-1:0] dir_push_arm_addr_mut;
  wire [`GLC_SOCK_W-1:0] dir_push_arm_writer_gold;
  wire [`GLC_SOCK_W-1:0] dir_push_arm_writer_mut;
  wire [`GLC_SOCK_W-1:0] dir_push_arm_reader_gold;
  wire [`GLC_SOCK_W-1:0] dir_push_arm_reader_mut;
  wire dir_ht_disarm_valid_gold;
  wire dir_ht_disarm_valid_mut;
  wire [`GLC_LADDR_W-1:0] dir_ht_disarm_addr_gold;
  wire [`GLC_LADDR_W-1:0] dir_ht_disarm_addr_mut;
  wire dir_idle_gold;
  wire dir_idle_mut;

  glc_dir u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .pm_dir_en(pm_dir_en),
      .strap_socket_id(strap_socket_id),
      .ht_dir_req_valid(ht_dir_req_valid),
      .ht_dir_req_op(ht_dir_req_op),
      .ht_dir_req_kind(ht_dir_req_kind),
      .ht_dir_req_addr(ht_dir_req_addr),
      .ht_dir_req_sock(ht_dir_req_sock),
      .ht_dir_req_writer(ht_dir_req_writer),
      .ht_dir_req_entry(ht_dir_req_entry),
      .ht_dir_req_late(ht_dir_req_late),
      .ht_dir_lock_mask(ht_dir_lock_mask),
      .cfg_push_thresh(cfg_push_thresh),
      .dir_ht_req_ready(dir_ht_req_ready_gold),
      .dir_ht_lock_valid(dir_ht_lock_valid_gold),
      .dir_ht_lock_set(dir_ht_lock_set_gold),
      .dir_ht_rsp_valid(dir_ht_rsp_valid_gold),
      .dir_ht_rsp_entry(dir_ht_rsp_entry_gold),
      .dir_ht_rsp_wait(dir_ht_rsp_wait_gold),
      .dir_ht_rsp_hit(dir_ht_rsp_hit_gold),
      .dir_ht_rsp_way(dir_ht_rsp_way_gold),
      .dir_ht_rsp_owned(dir_ht_rsp_owned_gold),
      .dir_ht_rsp_vec(dir_ht_rsp_vec_gold),
      .dir_ht_rsp_cancel(dir_ht_rsp_cancel_gold),
      .dir_ht_rsp_late(dir_ht_rsp_late_gold),
      .dir_ht_rsp_sock(dir_ht_rsp_sock_gold),
      .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid_gold),
      .dir_ht_rsp_victim_addr(dir_ht_rsp_victim_addr_gold),
      .dir_ht_rsp_victim_owned(dir_ht_rsp_victim_owned_gold),
      .dir_ht_rsp_victim_vec(dir_ht_rsp_victim_vec_gold),
      .dir_push_arm_valid(dir_push_arm_valid_gold),
      .dir_push_arm_addr(dir_push_arm_addr_gold),
      .dir_push_arm_writer(dir_push_arm_writer_gold),
      .dir_push_arm_reader(dir_push_arm_reader_gold),
      .dir_ht_disarm_valid(dir_ht_disarm_valid_gold),
      .dir_ht_disarm_addr(dir_ht_disarm_addr_gold),
      .dir_idle(dir_idle_gold)
  );

  glc_dir_mut u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .pm_dir_en(pm_dir_en),
      .strap_socket_id(strap_socket_id),
      .ht_dir_req_valid(ht_dir_req_valid),
      .ht_dir_req_op(ht_dir_req_op),
      .ht_dir_req_kind(ht_dir_req_kind),
      .ht_dir_req_addr(ht_dir_req_addr),
      .ht_dir_req_sock(ht_dir_req_sock),
      .ht_dir_req_writer(ht_dir_req_writer),
      .ht_dir_req_entry(ht_dir_req_entry),
      .ht_dir_req_late(ht_dir_req_late),
      .ht_dir_lock_mask(ht_dir_lock_mask),
      .cfg_push_thresh(cfg_push_thresh),
      .dir_ht_req_ready(dir_ht_req_ready_mut),
      .dir_ht_lock_valid(dir_ht_lock_valid_mut),
      .dir_ht_lock_set(dir_ht_lock_set_mut),
      .dir_ht_rsp_valid(dir_ht_rsp_valid_mut),
      .dir_ht_rsp_entry(dir_ht_rsp_entry_mut),
      .dir_ht_rsp_wait(dir_ht_rsp_wait_mut),
      .dir_ht_rsp_hit(dir_ht_rsp_hit_mut),
      .dir_ht_rsp_way(dir_ht_rsp_way_mut),
      .dir_ht_rsp_owned(dir_ht_rsp_owned_mut),
      .dir_ht_rsp_vec(dir_ht_rsp_vec_mut),
      .dir_ht_rsp_cancel(dir_ht_rsp_cancel_mut),
      .dir_ht_rsp_late(dir_ht_rsp_late_mut),
      .dir_ht_rsp_sock(dir_ht_rsp_sock_mut),
      .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid_mut),
      .dir_ht_rsp_victim_addr(dir_ht_rsp_victim_addr_mut),
      .dir_ht_rsp_victim_owned(dir_ht_rsp_victim_owned_mut),
      .dir_ht_rsp_victim_vec(dir_ht_rsp_victim_vec_mut),
      .dir_push_arm_valid(dir_push_arm_valid_mut),
      .dir_push_arm_addr(dir_push_arm_addr_mut),
      .dir_push_arm_writer(dir_push_arm_writer_mut),
      .dir_push_arm_reader(dir_push_arm_reader_mut),
      .dir_ht_disarm_valid(dir_ht_disarm_valid_mut),
      .dir_ht_disarm_addr(dir_ht_disarm_addr_mut),
      .dir_idle(dir_idle_mut)
  );

  // Both copies start from the same arbitrary state, and reset may come at any cycle
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  // The bank gates run the wrapper's latch model on clk, and the stand-in banks ignore their clock.
  // The banks are free read data here. While the two copies hold the same
  // registers they drive their banks alike, so we let both copies read the same data.
  always @(*) begin
    assume (u_gold.bank_rdata == u_mut.bank_rdata);
    if (first) begin
      assume (u_gold.d1_valid_reg == u_mut.d1_valid_reg);
      assume (u_gold.d1_op_reg == u_mut.d1_op_reg);
      assume (u_gold.d1_kind_reg == u_mut.d1_kind_reg);
      assume (u_gold.d1_addr_reg == u_mut.d1_addr_reg);
      assume (u_gold.d1_sock_reg == u_mut.d1_sock_reg);
      assume (u_gold.d1_writer_reg == u_mut.d1_writer_reg);
      assume (u_gold.d1_entry_reg == u_mut.d1_entry_reg);
      assume (u_gold.d1_late_reg == u_mut.d1_late_reg);
      assume (u_gold.d2_valid_reg == u_mut.d2_valid_reg);
      assume (u_gold.d2_op_reg == u_mut.d2_op_reg);
      assume (u_gold.d2_kind_reg == u_mut.d2_kind_reg);
      assume (u_gold.d2_addr_reg == u_mut.d2_addr_reg);
      assume (u_gold.d2_sock_reg == u_mut.d2_sock_reg);
      assume (u_gold.d2_writer_reg == u_mut.d2_writer_reg);
      assume (u_gold.d2_entry_reg == u_mut.d2_entry_reg);
      assume (u_gold.d2_late_reg == u_mut.d2_late_reg);
      assume (u_gold.d2_lock_reg == u_mut.d2_lock_reg);
      assume (u_gold.d2_bank_sel_reg == u_mut.d2_bank_sel_reg);
      assume (u_gold.d3_valid_reg == u_mut.d3_valid_reg);
      assume (u_gold.d3_set_reg == u_mut.d3_set_reg);
      assume (u_gold.d3_row_reg == u_mut.d3_row_reg);
      assume (u_gold.d3_entry_reg == u_mut.d3_entry_reg);
      assume (u_gold.d3_wait_reg == u_mut.d3_wait_reg);
      assume (u_gold.d3_hit_reg == u_mut.d3_hit_reg);
      assume (u_gold.d3_way_reg == u_mut.d3_way_reg);
      assume (u_gold.d3_owned_reg == u_mut.d3_owned_reg);
      assume (u_gold.d3_vec_reg == u_mut.d3_vec_reg);
      assume (u_gold.d3_cancel_reg == u_mut.d3_cancel_reg);
      assume (u_gold.d3_late_reg == u_mut.d3_late_reg);
      assume (u_gold.d3_sock_reg == u_mut.d3_sock_reg);
      assume (u_gold.d3_disarm_reg == u_mut.d3_disarm_reg);
      assume (u_gold.d3_victim_valid_reg == u_mut.d3_victim_valid_reg);
      assume (u_gold.d3_victim_addr_reg == u_mut.d3_victim_addr_reg);
      assume (u_gold.d3_victim_owned_reg == u_mut.d3_victim_owned_reg);
      assume (u_gold.d3_victim_vec_reg == u_mut.d3_victim_vec_reg);
      assume (u_gold.d3_arm_reg == u_mut.d3_arm_reg);
      assume (u_gold.d3_arm_addr_reg == u_mut.d3_arm_addr_reg);
      assume (u_gold.d3_arm_writer_reg == u_mut.d3_arm_writer_reg);
      assume (u_gold.d3_arm_reader_reg == u_mut.d3_arm_reader_reg);
      assume (u_gold.sweep_reg == u_mut.sweep_reg);
      assume (u_gold.sweep_row_reg == u_mut.sweep_row_reg);
      assume (u_gold.lfsr_reg == u_mut.lfsr_reg);
    end

    // Same registers
    assert (u_gold.d1_valid_reg == u_mut.d1_valid_reg);
    assert (u_gold.d1_op_reg == u_mut.d1_op_reg);
    assert (u_gold.d1_kind_reg == u_mut.d1_kind_reg);
    assert (u_gold.d1_addr_reg == u_mut.d1_addr_reg);
    assert (u_gold.d1_sock_reg == u_mut.d1_sock_reg);
    assert (u_gold.d1_writer_reg == u_mut.d1_writer_reg);
    assert (u_gold.d1_entry_reg == u_mut.d1_entry_reg);
    assert (u_gold.d1_late_reg == u_mut.d1_late_reg);
    assert (u_gold.d2_valid_reg == u_mut.d2_valid_reg);
    assert (u_gold.d2_op_reg == u_mut.d2_op_reg);
    assert (u_gold.d2_kind_reg == u_mut.d2_kind_reg);
    assert (u_gold.d2_addr_reg == u_mut.d2_addr_reg);
    assert (u_gold.d2_sock_reg == u_mut.d2_sock_reg);
    assert (u_gold.d2_writer_reg == u_mut.d2_writer_reg);
    assert (u_gold.d2_entry_reg == u_mut.d2_entry_reg);
    assert (u_gold.d2_late_reg == u_mut.d2_late_reg);
    assert (u_gold.d2_lock_reg == u_mut.d2_lock_reg);
    assert (u_gold.d2_bank_sel_reg == u_mut.d2_bank_sel_reg);
    assert (u_gold.d3_valid_reg == u_mut.d3_valid_reg);
    assert (u_gold.d3_set_reg == u_mut.d3_set_reg);
    assert (u_gold.d3_row_reg == u_mut.d3_row_reg);
    assert (u_gold.d3_entry_reg == u_mut.d3_entry_reg);
    assert (u_gold.d3_wait_reg == u_mut.d3_wait_reg);
    assert (u_gold.d3_hit_reg == u_mut.d3_hit_reg);
    assert (u_gold.d3_way_reg == u_mut.d3_way_reg);
    assert (u_gold.d3_owned_reg == u_mut.d3_owned_reg);
    assert (u_gold.d3_vec_reg == u_mut.d3_vec_reg);
    assert (u_gold.d3_cancel_reg == u_mut.d3_cancel_reg);
    assert (u_gold.d3_late_reg == u_mut.d3_late_reg);
    assert (u_gold.d3_sock_reg == u_mut.d3_sock_reg);
    assert (u_gold.d3_disarm_reg == u_mut.d3_disarm_reg);
    assert (u_gold.d3_victim_valid_reg == u_mut.d3_victim_valid_reg);
    assert (u_gold.d3_victim_addr_reg == u_mut.d3_victim_addr_reg);
    assert (u_gold.d3_victim_owned_reg == u_mut.d3_victim_owned_reg);
    assert (u_gold.d3_victim_vec_reg == u_mut.d3_victim_vec_reg);
    assert (u_gold.d3_arm_reg == u_mut.d3_arm_reg);
    assert (u_gold.d3_arm_addr_reg == u_mut.d3_arm_addr_reg);
    assert (u_gold.d3_arm_writer_reg == u_mut.d3_arm_writer_reg);
    assert (u_gold.d3_arm_reader_reg == u_mut.d3_arm_reader_reg);
    assert (u_gold.sweep_reg == u_mut.sweep_reg);
    assert (u_gold.sweep_row_reg == u_mut.sweep_row_reg);
    assert (u_gold.lfsr_reg == u_mut.lfsr_reg);

    // Same outputs
    assert (dir_ht_req_ready_gold == dir_ht_req_ready_mut);
    assert (dir_ht_lock_valid_gold == dir_ht_lock_valid_mut);
    assert (dir_ht_lock_set_gold == dir_ht_lock_set_mut);
    assert (dir_ht_rsp_valid_gold == dir_ht_rsp_valid_mut);
    assert (dir_ht_rsp_entry_gold == dir_ht_rsp_entry_mut);
    assert (dir_ht_rsp_wait_gold == dir_ht_rsp_wait_mut);
    assert (dir_ht_rsp_hit_gold == dir_ht_rsp_hit_mut);
    assert (dir_ht_rsp_way_gold == dir_ht_rsp_way_mut);
    assert (dir_ht_rsp_owned_gold == dir_ht_rsp_owned_mut);
    assert (dir_ht_rsp_vec_gold == dir_ht_rsp_vec_mut);
    assert (dir_ht_rsp_cancel_gold == dir_ht_rsp_cancel_mut);
    assert (dir_ht_rsp_late_gold == dir_ht_rsp_late_mut);
    assert (dir_ht_rsp_sock_gold == dir_ht_rsp_sock_mut);
    assert (dir_ht_rsp_victim_valid_gold == dir_ht_rsp_victim_valid_mut);
    assert (dir_ht_rsp_victim_addr_gold == dir_ht_rsp_victim_addr_mut);
    assert (dir_ht_rsp_victim_owned_gold == dir_ht_rsp_victim_owned_mut);
    assert (dir_ht_rsp_victim_vec_gold == dir_ht_rsp_victim_vec_mut);
    assert (dir_push_arm_valid_gold == dir_push_arm_valid_mut);
    assert (dir_push_arm_addr_gold == dir_push_arm_addr_mut);
    assert (dir_push_arm_writer_gold == dir_push_arm_writer_mut);
    assert (dir_push_arm_reader_gold == dir_push_arm_reader_mut);
    assert (dir_ht_disarm_valid_gold == dir_ht_disarm_valid_mut);
    assert (dir_ht_disarm_addr_gold == dir_ht_disarm_addr_mut);
    assert (dir_idle_gold == dir_idle_mut);
  end

endmodule
