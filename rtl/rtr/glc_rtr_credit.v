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

  reg [CNT_W-1:0] occ_reg[0:NVC-1];
  reg [SUM_W-1:0] shared_use;
  reg [SUM_W-1:0] others;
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

  // Space test
  always @(*) begin
    shared_use = {SUM_W{1'b0}};
    for (v = 0; v < NVC; v = v + 1) begin
      shared_use = shared_use + excess({{(SUM_W - CNT_W) {1'b0}}, occ_reg[v]});
    end
    for (v = 0; v < NVC; v = v + 1) begin
      occ_wide = {{(SUM_W - CNT_W) {1'b0}}, occ_reg[v]};
      others = shared_use - excess(occ_wide);
      occ_zero[v] = occ_reg[v] == {CNT_W{1'b0}};
      fits_one[v] = (occ_wide + ONE <= RESERVE_S) || (others + excess(occ_wide + ONE) <= POOL_S);
      fits_two[v] = (occ_wide + TWO <= RESERVE_S) || (others + excess(occ_wide + TWO) <= POOL_S);
    end
  end

  // Occupancy
  reg [CNT_W-1:0] charge_num;

  always @(*) begin
    charge_num = charge_two ? 2 : 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < NVC; v = v + 1) begin
        occ_reg[v] <= {CNT_W{1'b0}};
      end
    end else begin
      for (v = 0; v < NVC; v = v + 1) begin
        occ_reg[v] <= occ_reg[v]
            + ((charge_valid && charge_vc == v[`GLC_VC_W-1:0]) ? charge_num : {CNT_W{1'b0}})
            - ((ret_valid && ret_vc == v[`GLC_VC_W-1:0]) ? ret_num : {CNT_W{1'b0}});
      end
    end
  end

  assign empty = &occ_zero;

endmodule
