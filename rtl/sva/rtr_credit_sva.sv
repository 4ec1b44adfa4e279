// Downstream occupancy checks

`include "glc_defines.vh"

module glc_rtr_credit_sva #(
    parameter RESERVE = 2,
    parameter RESERVE_DAT = 2,
    parameter POOL    = 0,
    parameter CNT_W   = 8,
    parameter RET_REG = 0
) (
    input clk,
    input rst_n,
    input [`GLC_NVC-1:0] charge_one,
    input [`GLC_NVC-1:0] charge_two,
    input [`GLC_NVC-1:0] fits_one,
    input [`GLC_NVC-1:0] fits_two,
    input ret_in_valid,
    input [`GLC_VC_W-1:0] ret_in_vc,
    input [CNT_W-1:0] ret_in_num,
    input [CNT_W+3:0] shared_use,
    input ret_valid,
    input [`GLC_VC_W-1:0] ret_vc,
    input [CNT_W-1:0] ret_num,
    input [`GLC_NVC*CNT_W-1:0] occs,
    input [CNT_W+3:0] shared_reg,
    input [`GLC_NVC*CNT_W-1:0] occ_regs,
    input [`GLC_NVC*4-1:0] reserve_rooms,
    input [3:0] pool_room_reg,
    input [2*`GLC_NVC-1:0] charges
);

  localparam SUM_W = CNT_W + 4;
  localparam G_W = CNT_W + 1;

  // The charge as VC and size
  wire charge_valid = |{charge_two, charge_one};
  wire charge_wide = |charge_two;
  logic [`GLC_VC_W-1:0] charge_vc;
  always_comb begin
    charge_vc = '0;
    for (int v = 0; v < `GLC_NVC; v++) if (charge_one[v] || charge_two[v]) charge_vc = `GLC_VC_W'(v);
  end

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

  // Flits sent and not yet returned at the input, per VC. A registered
  // return is still counted in occ.
  logic [G_W-1:0] owed_reg[`GLC_NVC];
  always_ff @(posedge clk) begin
    for (int v = 0; v < `GLC_NVC; v++) begin
      if (!rst_n) owed_reg[v] <= '0;
      else owed_reg[v] <= owed_reg[v] + G_W'((charge_valid && charge_vc == v) ? (charge_wide ? 2 : 1) : 0) -
          G_W'((ret_in_valid && ret_in_vc == v) ? ret_in_num : 0);
    end
  end

  function automatic [G_W-1:0] pending(input [`GLC_VC_W-1:0] vc);
    return (RET_REG != 0 && ret_valid && ret_vc == vc) ? G_W'(ret_num) : '0;
  endfunction

  // A packet starts only where it fits, and a return carries only flits
  // that were sent
  m_charge_one :
  assume property (@(posedge clk) disable iff (!rst_n) $onehot0({charge_two, charge_one}));
  m_charge_fits :
  assume property (@(posedge clk) disable iff (!rst_n)
      charge_valid |-> (charge_wide ? fits_two[charge_vc] : fits_one[charge_vc]));
  m_return_sent :
  assume property (@(posedge clk) disable iff (!rst_n)
      ret_in_valid |-> G_W'(ret_in_num) <= owed_reg[ret_in_vc]);

  genvar g;
  generate
    for (g = 0; g < `GLC_NVC; g = g + 1) begin : g_vc
      a_occ_track :
      assert property (@(posedge clk) disable iff (!rst_n) G_W'(occs[g*CNT_W+:CNT_W]) == owed_reg[g] + pending(g));
      localparam VC_RESERVE = g % `GLC_NCLASS == `GLC_CLASS_DAT ? RESERVE_DAT : RESERVE;
      localparam LIMIT = VC_RESERVE + POOL;
      a_occ_range :
      assert property (@(posedge clk) disable iff (!rst_n) occs[g*CNT_W+:CNT_W] <= LIMIT);
      a_owed_range :
      assert property (@(posedge clk) disable iff (!rst_n) owed_reg[g] <= G_W'(LIMIT));

      // The room flags agree with the counts they were formed from
      wire [CNT_W-1:0] occ_last = occ_regs[g*CNT_W+:CNT_W];
      a_room_track :
      assert property (@(posedge clk) disable iff (!rst_n)
          reserve_rooms[g*4+:4] == {SUM_W'(occ_last) + 4 <= VC_RESERVE, SUM_W'(occ_last) + 3 <= VC_RESERVE,
                                    SUM_W'(occ_last) + 2 <= VC_RESERVE, SUM_W'(occ_last) + 1 <= VC_RESERVE});
    end
  endgenerate

  a_pool_track :
  assert property (@(posedge clk) disable iff (!rst_n) shared_use == shared);
  a_pool_room_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_room_reg == {shared_reg + 4 <= POOL, shared_reg + 3 <= POOL, shared_reg + 2 <= POOL, shared_reg + 1 <= POOL});
  a_charge_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(charges));

endmodule

bind glc_rtr_credit glc_rtr_credit_sva #(
    .RESERVE(RESERVE),
    .RESERVE_DAT(RESERVE_DAT),
    .POOL   (POOL),
    .CNT_W  (CNT_W),
    .RET_REG(RET_REG)
) u_rtr_credit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .charge_one(charge_one),
    .charge_two(charge_two),
    .fits_one(fits_one),
    .fits_two(fits_two),
    .ret_in_valid(ret_in_valid),
    .ret_in_vc(ret_in_vc),
    .ret_in_num(ret_in_num),
    .shared_use(shared_use),
    .ret_valid(ret_valid),
    .ret_vc(ret_vc),
    .ret_num(ret_num),
    .occs({occ[7], occ[6], occ[5], occ[4], occ[3], occ[2], occ[1], occ[0]}),
    .shared_reg(shared_reg),
    .occ_regs({occ_reg[7], occ_reg[6], occ_reg[5], occ_reg[4], occ_reg[3], occ_reg[2], occ_reg[1], occ_reg[0]}),
    .reserve_rooms({reserve_room_reg[7], reserve_room_reg[6], reserve_room_reg[5], reserve_room_reg[4],
                    reserve_room_reg[3], reserve_room_reg[2], reserve_room_reg[1], reserve_room_reg[0]}),
    .pool_room_reg(pool_room_reg),
    .charges({charge_two_reg, charge_one_reg})
);
