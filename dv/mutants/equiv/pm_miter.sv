// Original and mutated power manager side by side on the same inputs

`include "glc_defines.vh"

module pm_miter (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    cfg_quiesce,
    input wire                                    cfg_pm_gate_en,
    input wire                                    cfg_pm_stby_en,
    input wire [                             7:0] cfg_pm_hold,
    input wire [                            15:0] cfg_pm_idle,
    input wire [                            15:0] cfg_pm_link_idle,
    input wire                                    cfg_write,
    input wire [                  `GLC_NLINK-1:0] cfg_link_en,
    input wire [                  `GLC_NLINK-1:0] cfg_link_failed,
    input wire [                             7:0] unit_idle,
    input wire [                  `GLC_NLINK-1:0] link_idle,
    input wire [                  `GLC_NLINK-1:0] link_standby,
    input wire [                  `GLC_NLINK-1:0] link_stall,
    input wire [             `GLC_PM_HT_IN_W-1:0] ht_arrive,
    input wire [             `GLC_PM_RT_IN_W-1:0] rt_arrive,
    input wire [            `GLC_PM_DIR_IN_W-1:0] dir_arrive,
    input wire [            `GLC_PM_MSG_IN_W-1:0] msg_arrive,
    input wire [            `GLC_PM_RTR_IN_W-1:0] rtr_arrive,
    input wire [`GLC_NLINK*`GLC_PM_LINK_IN_W-1:0] link_arrive,
    input wire [           `GLC_PM_PUSH_IN_W-1:0] push_arrive,
    input wire [              `GLC_TRK_BANKS-1:0] ht_bank_en,
    input wire [              `GLC_TRK_BANKS-1:0] rt_bank_en
);

  localparam OUT_W = `GLC_PM_UNITS + `GLC_NLINK + 3 + `GLC_PM_IDLE_W;

  wire [OUT_W-1:0] out_gold;
  wire [OUT_W-1:0] out_mut;

  glc_pm u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_quiesce       (cfg_quiesce),
      .cfg_pm_gate_en    (cfg_pm_gate_en),
      .cfg_pm_stby_en    (cfg_pm_stby_en),
      .cfg_pm_hold       (cfg_pm_hold),
      .cfg_pm_idle       (cfg_pm_idle),
      .cfg_pm_link_idle  (cfg_pm_link_idle),
      .cfg_write         (cfg_write),
      .cfg_link_en       (cfg_link_en),
      .cfg_link_failed   (cfg_link_failed),
      .sp_idle           (unit_idle[0]),
      .rt_idle           (unit_idle[1]),
      .ht_idle           (unit_idle[2]),
      .dir_idle          (unit_idle[3]),
      .msg_idle          (unit_idle[4]),
      .rtr_idle          (unit_idle[5]),
      .link_idle         (link_idle),
      .push_idle         (unit_idle[6]),
      .push_busy         (unit_idle[7]),
      .link_standby      (link_standby),
      .link_stall        (link_stall),
      .ht_arrive         (ht_arrive),
      .rt_arrive         (rt_arrive),
      .dir_arrive        (dir_arrive),
      .msg_arrive        (msg_arrive),
      .rtr_arrive        (rtr_arrive),
      .link_arrive       (link_arrive),
      .push_arrive       (push_arrive),
      .ht_bank_en        (ht_bank_en),
      .rt_bank_en        (rt_bank_en),
      .pm_unit_en        (out_gold[0+:`GLC_PM_UNITS]),
      .pm_link_stby_allow(out_gold[`GLC_PM_UNITS+:`GLC_NLINK]),
      .pm_quiesce        (out_gold[`GLC_PM_UNITS+`GLC_NLINK]),
      .pm_quiesced       (out_gold[`GLC_PM_UNITS+`GLC_NLINK+1]),
      .pm_inst_idle      (out_gold[`GLC_PM_UNITS+`GLC_NLINK+2]),
      .pm_unit_idle      (out_gold[`GLC_PM_UNITS+`GLC_NLINK+3+:`GLC_PM_IDLE_W])
  );

  glc_pm_mut u_mut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_quiesce       (cfg_quiesce),
      .cfg_pm_gate_en    (cfg_pm_gate_en),
      .cfg_pm_stby_en    (cfg_pm_stby_en),
      .cfg_pm_hold       (cfg_pm_hold),
      .cfg_pm_idle       (cfg_pm_idle),
      .cfg_pm_link_idle  (cfg_pm_link_idle),
      .cfg_write         (cfg_write),
      .cfg_link_en       (cfg_link_en),
      .cfg_link_failed   (cfg_link_failed),
      .sp_idle           (unit_idle[0]),
      .rt_idle           (unit_idle[1]),
      .ht_idle           (unit_idle[2]),
      .dir_idle          (unit_idle[3]),
      .msg_idle          (unit_idle[4]),
      .rtr_idle          (unit_idle[5]),
      .link_idle         (link_idle),
      .push_idle         (unit_idle[6]),
      .push_busy         (unit_idle[7]),
      .link_standby      (link_standby),
      .link_stall        (link_stall),
      .ht_arrive         (ht_arrive),
      .rt_arrive         (rt_arrive),
      .dir_arrive        (dir_arrive),
      .msg_arrive        (msg_arrive),
      .rtr_arrive        (rtr_arrive),
      .link_arrive       (link_arrive),
      .push_arrive       (push_arrive),
      .ht_bank_en        (ht_bank_en),
      .rt_bank_en        (rt_bank_en),
      .pm_unit_en        (out_mut[0+:`GLC_PM_UNITS]),
      .pm_link_stby_allow(out_mut[`GLC_PM_UNITS+:`GLC_NLINK]),
      .pm_quiesce        (out_mut[`GLC_PM_UNITS+`GLC_NLINK]),
      .pm_quiesced       (out_mut[`GLC_PM_UNITS+`GLC_NLINK+1]),
      .pm_inst_idle      (out_mut[`GLC_PM_UNITS+`GLC_NLINK+2]),
      .pm_unit_idle      (out_mut[`GLC_PM_UNITS+`GLC_NLINK+3+:`GLC_PM_IDLE_W])
  );

  // Both copies start from any state and see one reset edge first, and
  // reset may come again at any cycle
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
    if (!first) assert (out_gold == out_mut);
  end

endmodule
