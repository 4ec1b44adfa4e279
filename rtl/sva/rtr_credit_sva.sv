// Downstream occupancy checks

`include "glc_defines.vh"

module glc_rtr_credit_sva #(
    parameter RESERVE = 2,
    parameter RESERVE_DAT = 2,
    parameter POOL    = 0,
    parameter CNT_W   = 8
) (
    input clk,
    input rst_n,
    input charge_valid,
    input [`GLC_VC_W-1:0] charge_vc,
    input ret_valid,
    input [`GLC_VC_W-1:0] ret_vc,
    input [CNT_W-1:0] ret_num,
    input [`GLC_NVC*CNT_W-1:0] occs
);

  localparam SUM_W = CNT_W + 4;

  logic [SUM_W-1:0] total;
  logic [SUM_W-1:0] shared;
  logic [SUM_W-1:0] reserve;
  always_comb begin
    total  = '0;
    shared = '0;
    for (int v = 0; v < `GLC_NVC; v++) begin
      reserve = v % `GLC_NCLASS == {30'd0, `GLC_CLASS_DAT} ? SUM_W'(RESERVE_DAT) : SUM_W'(RESERVE);
      total += SUM_W'(occs[v*CNT_W+:CNT_W]);
      if (SUM_W'(occs[v*CNT_W+:CNT_W]) > reserve) shared += SUM_W'(occs[v*CNT_W+:CNT_W]) - reserve;
    end
  end

  wire [CNT_W-1:0] ret_occ = occs[ret_vc*CNT_W+:CNT_W];

  // A return never exceeds what was sent, and the pool never overfills
  a_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> ret_num <= ret_occ + ((charge_valid && charge_vc == ret_vc) ? 2 : 0));
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shared <= SUM_W'(POOL));
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      total <= SUM_W'(POOL + (`GLC_NVC - 2) * RESERVE + 2 * RESERVE_DAT));

endmodule

bind glc_rtr_credit glc_rtr_credit_sva #(
    .RESERVE(RESERVE),
    .RESERVE_DAT(RESERVE_DAT),
    .POOL   (POOL),
    .CNT_W  (CNT_W)
) u_rtr_credit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .charge_valid(charge_valid),
    .charge_vc(charge_vc),
    .ret_valid(ret_valid),
    .ret_vc(ret_vc),
    .ret_num(ret_num),
    .occs({occ[7], occ[6], occ[5], occ[4], occ[3], occ[2], occ[1], occ[0]})
);
