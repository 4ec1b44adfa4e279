// Per-VC occupancy of one downstream buffer and the whole-packet space test
`include "glc_defines.vh"

module glc_rtr_credit #(
    parameter RESERVE = `GLC_VC_RESERVE,
    parameter POOL    = `GLC_BUF_FLITS - `GLC_NVC * `GLC_VC_RESERVE,
    parameter CNT_W   = `GLC_CRD_W
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // a packet starts, charged whole
    input  wire                 charge_valid,
    input  wire [`GLC_VC_W-1:0] charge_vc,
    input  wire                 charge_two,
    // flits freed downstream
    input  wire                 ret_valid,
    input  wire [`GLC_VC_W-1:0] ret_vc,
    input  wire [    CNT_W-1:0] ret_num,
    // space for a packet of one or two flits
    output reg  [ `GLC_NVC-1:0] fits_one,
    output reg  [ `GLC_NVC-1:0] fits_two,
    output wire                 empty
);

  localparam NVC = `GLC_NVC;
  localparam SUM_W = CNT_W + 4;
  localparam [SUM_W-1:0] RESERVE_S = RESERVE[SUM_W-1:0];
  localparam [SUM_W-1:0] POOL_S = POOL[SUM_W-1:0];
  localparam [SUM_W-1:0] ONE = 1;
  localparam [SUM_W-1:0] TWO = 2;

  integer v;

  // The charge of a grant is registered and added in the next cycle, because
  // the grant settles too late for the counters. occ holds the counts with
  // that charge included, and every test uses it. The pool use is kept in a
  // register as well, and the pending charge adds at most two flits to it.
  reg charge_valid_reg;
  reg [`GLC_VC_W-1:0] charge_vc_reg;
  reg charge_two_reg;
  reg [CNT_W-1:0] occ_reg[0:NVC-1];
  reg [CNT_W-1:0] occ[0:NVC-1];
  reg [CNT_W-1:0] occ_next[0:NVC-1];
  reg [SUM_W-1:0] shared_reg;
  reg [SUM_W-1:0] shared_next;
  reg [SUM_W-1:0] shared_use;
  reg [SUM_W-1:0] charge_excess;
  reg [SUM_W-1:0] occ_wide;
  reg [NVC-1:0] occ_zero;

  // Excess over the reserve
  function [SUM_W-1:0] excess;
    input [SUM_W-1:0] occupancy;
    begin
      if (occupancy > RESERVE_S) excess = occupancy - RESERVE_S;
      else excess = {SUM_W{1'b0}};
    end
  endfunction

  // Occupancy
  always @(*) begin
    charge_excess = {SUM_W{1'b0}};
    shared_next   = {SUM_W{1'b0}};
    for (v = 0; v < NVC; v = v + 1) begin
      occ[v] = occ_reg[v];
      if (charge_valid_reg && charge_vc_reg == v[`GLC_VC_W-1:0]) begin
        occ[v] = occ[v] + (charge_two_reg ? 2 : 1);
        charge_excess = excess({{(SUM_W - CNT_W) {1'b0}}, occ[v]}) -
            excess({{(SUM_W - CNT_W) {1'b0}}, occ_reg[v]});
      end
      occ_next[v] = occ[v];
      if (ret_valid && ret_vc == v[`GLC_VC_W-1:0]) occ_next[v] = occ_next[v] - ret_num;
      shared_next = shared_next + excess({{(SUM_W - CNT_W) {1'b0}}, occ_next[v]});
    end
    shared_use = shared_reg + charge_excess;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      charge_valid_reg <= 1'b0;
      charge_vc_reg <= {`GLC_VC_W{1'b0}};
      charge_two_reg <= 1'b0;
      shared_reg <= {SUM_W{1'b0}};
      for (v = 0; v < NVC; v = v + 1) begin
        occ_reg[v] <= {CNT_W{1'b0}};
      end
    end else begin
      charge_valid_reg <= charge_valid;
      charge_vc_reg <= charge_vc;
      charge_two_reg <= charge_two;
      shared_reg <= shared_next;
      for (v = 0; v < NVC; v = v + 1) begin
        occ_reg[v] <= occ_next[v];
      end
    end
  end

  // Space test
  // A packet takes from the pool only the flits that lift its VC above the
  // reserve, so the test compares the counts and the pool use with constants.
  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      occ_wide = {{(SUM_W - CNT_W) {1'b0}}, occ[v]};
      occ_zero[v] = occ[v] == {CNT_W{1'b0}};
      fits_one[v] = (occ_wide + ONE <= RESERVE_S) || (shared_use + ONE <= POOL_S);
      fits_two[v] = (occ_wide + TWO <= RESERVE_S) ||
          (occ_wide + ONE == RESERVE_S && shared_use + ONE <= POOL_S) ||
          (occ_wide >= RESERVE_S && shared_use + TWO <= POOL_S);
    end
  end

  assign empty = &occ_zero;

endmodule
