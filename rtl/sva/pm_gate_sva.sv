// Clock gate checks: nothing reaches a unit whose clock is off. They read the
// enables, which test_mode leaves alone, so they hold with it high as well.

`include "glc_defines.vh"

module glc_pm_gate_sva (
    input                     clk,
    input                     rst_n,
    input [`GLC_PM_UNITS-1:0] pm_unit_en,
    // Home tracker inputs
    input                     sp_ht_con_valid,
    input                     push_ht_req_valid,
    input                     sp_ht_rsp_valid,
    input [              1:0] sp_ht_dat_valid,
    input                     sp_ht_req_done,
    input                     sp_ht_rsp_done,
    input [              1:0] sp_ht_dat_done,
    input                     msg_ht_req_valid,
    input                     msg_ht_rsp_valid,
    input                     msg_ht_dat_valid,
    input                     dir_ht_lock_valid,
    input                     dir_ht_rsp_valid,
    input                     dir_ht_rsp_victim_valid,
    // Requester tracker inputs
    input                     sp_rt_req_valid,
    input                     sp_rt_rsp_valid,
    input [              1:0] sp_rt_dat_valid,
    input                     sp_rt_rsp_done,
    input [              1:0] sp_rt_dat_done,
    input                     sp_rt_snp_done,
    input                     msg_rt_snp_valid,
    input                     msg_rt_rsp_valid,
    input                     msg_rt_dat_valid,
    // Directory inputs
    input                     ht_dir_req_valid,
    // Message layer inputs
    input                     rt_msg_req_valid,
    input                     rt_msg_rsp_valid,
    input                     rt_msg_dat_valid,
    input                     ht_msg_snp_valid,
    input                     ht_msg_rsp_valid,
    input                     ht_msg_dat_valid,
    input [   `GLC_NLINK-1:0] rtr_msg_inj_free_valid,
    input [   `GLC_NLINK-1:0] rtr_msg_ej_valid,
    // Router inputs
    input [   `GLC_NLINK-1:0] link_rtr_valid,
    input [   `GLC_NLINK-1:0] link_rtr_crd_valid,
    input [   `GLC_NLINK-1:0] msg_rtr_inj_valid,
    input [   `GLC_NLINK-1:0] msg_rtr_ej_free_valid,
    // Link inputs
    input [   `GLC_NLINK-1:0] rtr_link_valid,
    input [   `GLC_NLINK-1:0] rtr_link_free_valid,
    input [   `GLC_NLINK-1:0] phy_rx_valid,
    input [   `GLC_NLINK-1:0] phy_wake_in,
    // Push engine wake terms, from its own registers on the free clock
    input [`GLC_PM_PUSH_IN_W-1:0] push_wake,
    input                     pm_quiesce,
    // Unit state
    input                     push_idle,
    input                     push_busy,
    input                     pm_inst_idle,
    input                     rt_idle,
    input                     ht_idle,
    input                     dir_idle,
    input                     msg_idle,
    input                     rtr_idle,
    input [   `GLC_NLINK-1:0] ev_link_standby,
    input [   `GLC_NLINK-1:0] link_rtr_stall,
    input [   `GLC_NLINK-1:0] cfg_link_en,
    input [   `GLC_NLINK-1:0] cfg_link_failed
);

  wire ht_en = pm_unit_en[`GLC_PM_HT];
  wire rt_en = pm_unit_en[`GLC_PM_RT];
  wire dir_en = pm_unit_en[`GLC_PM_DIR];
  wire msg_en = pm_unit_en[`GLC_PM_MSG];
  wire rtr_en = pm_unit_en[`GLC_PM_RTR];
  wire push_en = pm_unit_en[`GLC_PM_PUSH];

  // Every gate is open during reset
  a_open_in_reset :
  assert property (@(posedge clk) !rst_n |-> &pm_unit_en[`GLC_PM_GATES-1:0]);

  // A tracker bank counts only under its tracker's gate of the cycle before
  a_ht_bank_under_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && |pm_unit_en[`GLC_PM_HT_BANK0+:`GLC_TRK_BANKS] |-> $past(ht_en));
  a_rt_bank_under_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && |pm_unit_en[`GLC_PM_RT_BANK0+:`GLC_TRK_BANKS] |-> $past(rt_en));

  // Arrivals
  a_ht_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sp_ht_con_valid || sp_ht_rsp_valid || |sp_ht_dat_valid || sp_ht_req_done ||
       sp_ht_rsp_done || |sp_ht_dat_done || msg_ht_req_valid || msg_ht_rsp_valid ||
       msg_ht_dat_valid || dir_ht_lock_valid || dir_ht_rsp_valid || dir_ht_rsp_victim_valid ||
       push_ht_req_valid)
      |-> ht_en);

  a_rt_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sp_rt_req_valid || sp_rt_rsp_valid || |sp_rt_dat_valid || sp_rt_rsp_done ||
       |sp_rt_dat_done || sp_rt_snp_done || msg_rt_snp_valid || msg_rt_rsp_valid ||
       msg_rt_dat_valid) |-> rt_en);

  a_dir_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) ht_dir_req_valid |-> dir_en);

  a_msg_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rt_msg_req_valid || rt_msg_rsp_valid || rt_msg_dat_valid || ht_msg_snp_valid ||
       ht_msg_rsp_valid || ht_msg_dat_valid || |rtr_msg_inj_free_valid || |rtr_msg_ej_valid)
      |-> msg_en);

  a_rtr_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|link_rtr_valid || |link_rtr_crd_valid || |msg_rtr_inj_valid || |msg_rtr_ej_free_valid)
      |-> rtr_en);

  // The push engine takes its inputs into registers on the free clock, so
  // its gate opens for those registers, for its deadline compares and for
  // quiesce while lines are armed
  a_push_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) |push_wake |-> push_en);
  a_push_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) pm_quiesce && !push_idle |-> push_en);

  // Busy units
  a_ht_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !ht_idle |-> ht_en);
  a_rt_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !rt_idle |-> rt_en);
  a_dir_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_idle |-> dir_en);
  a_msg_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !msg_idle |-> msg_en);
  a_rtr_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !rtr_idle |-> rtr_en);
  a_push_busy :
  assert property (@(posedge clk) disable iff (!rst_n) push_busy |-> push_en);

  // A push that falls due ends the instance's idle two cycles later
  a_push_due_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) push_busy |-> ##2 !pm_inst_idle);

  // A link is gated only while it sleeps in standby or is held off
  genvar k;
  generate
    for (k = 0; k < `GLC_NLINK; k = k + 1) begin : g_link
      wire link_en = pm_unit_en[`GLC_PM_LINK0+k];

      a_link_arrival :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rtr_link_valid[k] || rtr_link_free_valid[k] || phy_rx_valid[k] || phy_wake_in[k])
          |-> link_en);

      a_link_gated :
      assert property (@(posedge clk) disable iff (!rst_n)
          !link_en |-> ev_link_standby[k] || !cfg_link_en[k] || cfg_link_failed[k]);

      // A gated link holds the router off, and has done so long enough for
      // the last flit granted under a low stall to have arrived
      a_link_gated_stalled :
      assert property (@(posedge clk) disable iff (!rst_n) !link_en |-> link_rtr_stall[k]);
      a_link_gated_settled :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n, 2) && !link_en |-> $past(link_rtr_stall[k]) && $past(link_rtr_stall[k], 2));
    end
  endgenerate

endmodule

bind glc_top glc_pm_gate_sva u_pm_gate_sva (.*);

// Directory banks: every read, write and sweep cycle finds its bank's clock on

module glc_pm_dir_bank_sva (
    input                      clk,
    input                      rst_n,
    input                      sweep_reg,
    input                      d1_valid_reg,
    input                      d3_valid_reg,
    input [`GLC_DIR_SET_W-1:0] d1_set,
    input [`GLC_DIR_SET_W-1:0] d3_set_reg,
    input [`GLC_DIR_BANKS-1:0] bank_clk_en
);

  localparam BANK_W = $clog2(`GLC_DIR_BANKS);

  a_sweep_banks :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_reg |-> &bank_clk_en);

  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      d1_valid_reg |-> bank_clk_en[d1_set[BANK_W-1:0]]);

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      d3_valid_reg |-> bank_clk_en[d3_set_reg[BANK_W-1:0]]);

  // An idle bank stays off
  a_bank_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_reg && !d1_valid_reg && !d3_valid_reg |-> bank_clk_en == '0);

endmodule

bind glc_dir glc_pm_dir_bank_sva u_pm_dir_bank_sva (.*);
