// Router credit proof: downstream occupancy per VC and in the shared pool

`include "glc_defines.vh"

module glc_rtr_credit_fv #(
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
    input ret_valid,
    input [`GLC_VC_W-1:0] ret_vc,
    input [CNT_W-1:0] ret_num,
    input [`GLC_NVC*CNT_W-1:0] occs,
    input [CNT_W+3:0] shared_use,
    input [CNT_W+3:0] shared_reg,
    input [`GLC_NVC*CNT_W-1:0] occ_regs,
    input [`GLC_NVC*4-1:0] reserve_rooms,
    input [3:0] pool_room_reg,
    input [2*`GLC_NVC-1:0] charges
);

  localparam NVC = `GLC_NVC;
  localparam SUM_W = CNT_W + 4;
  localparam G_W = CNT_W + 1;

  // The charge as VC and size
  wire charge_valid = |{charge_two, charge_one};
  wire charge_wide = |charge_two;
  reg [`GLC_VC_W-1:0] charge_vc;
  integer c;
  always @(*) begin
    charge_vc = '0;
    for (c = 0; c < NVC; c = c + 1) if (charge_one[c] || charge_two[c]) charge_vc = c;
  end

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // Flits sent and not yet returned at the input, per VC
  wire [NVC*G_W-1:0] owed;
  reg [SUM_W-1:0] total;
  reg [SUM_W-1:0] shared;

  // Reserve of a VC, larger on the DAT VCs of an ejection lane
  function integer reserve_of(input integer vc);
    reserve_of = vc % `GLC_NCLASS == `GLC_CLASS_DAT ? RESERVE_DAT : RESERVE;
  endfunction

  integer v;
  always @(*) begin
    total  = '0;
    shared = '0;
    for (v = 0; v < NVC; v = v + 1) begin
      total = total + occs[v*CNT_W+:CNT_W];
      if (occs[v*CNT_W+:CNT_W] > reserve_of(v)) shared = shared + occs[v*CNT_W+:CNT_W] - reserve_of(v);
    end
  end

  genvar g;
  generate
    for (g = 0; g < NVC; g = g + 1) begin : g_vc
      reg [G_W-1:0] owed_reg;
      wire charged = charge_valid && charge_vc == g;
      wire returned = ret_in_valid && ret_in_vc == g;
      always @(posedge clk) begin
        if (!rst_n) owed_reg <= '0;
        else owed_reg <= owed_reg + (charged ? (charge_wide ? 2 : 1) : 0) - (returned ? ret_in_num : 0);
      end
      assign owed[g*G_W+:G_W] = owed_reg;
      localparam LIMIT = reserve_of(g) + POOL;

      // A registered return is still counted in occ
      wire [G_W-1:0] pending = (RET_REG != 0 && ret_valid && ret_vc == g) ? ret_num : '0;
      wire [CNT_W-1:0] occ = occs[g*CNT_W+:CNT_W];

      a_occ_track :
      assert property (@(posedge clk) disable iff (!rst_n) {1'b0, occ} == owed_reg + pending);
      // The room flags agree with the counts they were formed from
      wire [CNT_W-1:0] occ_last = occ_regs[g*CNT_W+:CNT_W];
      wire [3:0] room = reserve_rooms[g*4+:4];
      a_room_track :
      assert property (@(posedge clk) disable iff (!rst_n)
          room == {occ_last + 4 <= reserve_of(g), occ_last + 3 <= reserve_of(g), occ_last + 2 <= reserve_of(g), occ_last + 1 <= reserve_of(g)});
      a_occ_range :
      assert property (@(posedge clk) disable iff (!rst_n) occ <= LIMIT);
      // Also bounds the flits owed, which the induction needs
      a_owed_range :
      assert property (@(posedge clk) disable iff (!rst_n) owed_reg <= LIMIT);
    end
  endgenerate

  // Interface rules: a packet starts only where it fits, and a return
  // carries only flits that were sent
  wire [G_W-1:0] ret_owed = owed[ret_in_vc*G_W+:G_W];
  always @(posedge clk) begin
    if (rst_n) begin
      m_charge_one : assume ((({charge_two, charge_one}) & ({charge_two, charge_one} - 1'b1)) == '0);
      m_charge_fits : assume (!charge_valid || (charge_wide ? fits_two[charge_vc] : fits_one[charge_vc]));
      m_return_sent : assume (!ret_in_valid || {1'b0, ret_in_num} <= ret_owed);
    end
  end

  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shared <= POOL);
  a_pool_track :
  assert property (@(posedge clk) disable iff (!rst_n) shared_use == shared);
  a_charge_one :
  assert property (@(posedge clk) disable iff (!rst_n) (charges & (charges - 1'b1)) == '0);
  a_pool_room_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_room_reg == {shared_reg + 4 <= POOL, shared_reg + 3 <= POOL, shared_reg + 2 <= POOL, shared_reg + 1 <= POOL});
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) total <= POOL + (NVC - 2) * RESERVE + 2 * RESERVE_DAT);

  always @(posedge clk) begin
    if (rst_n) begin
      c_pool_full : cover (POOL != 0 && shared == POOL);
      c_reserve_full : cover (occs[CNT_W-1:0] == RESERVE);
      c_reserve_dat_full : cover (occs[`GLC_CLASS_DAT*CNT_W+:CNT_W] == RESERVE_DAT);
    end
  end

endmodule

bind glc_rtr_credit glc_rtr_credit_fv #(
    .RESERVE(RESERVE),
    .RESERVE_DAT(RESERVE_DAT),
    .POOL   (POOL),
    .CNT_W  (CNT_W),
    .RET_REG(RET_REG)
) u_rtr_credit_fv (
    .clk         (clk),
    .rst_n       (rst_n),
    .charge_one  (charge_one),
    .charge_two  (charge_two),
    .fits_one    (fits_one),
    .fits_two    (fits_two),
    .ret_in_valid(ret_in_valid),
    .ret_in_vc   (ret_in_vc),
    .ret_in_num  (ret_in_num),
    .ret_valid   (ret_valid),
    .ret_vc      (ret_vc),
    .ret_num     (ret_num),
    .occs        ({occ[7], occ[6], occ[5], occ[4], occ[3], occ[2], occ[1], occ[0]}),
    .shared_use  (shared_use),
    .shared_reg  (shared_reg),
    .occ_regs    ({occ_reg[7], occ_reg[6], occ_reg[5], occ_reg[4], occ_reg[3], occ_reg[2], occ_reg[1], occ_reg[0]}),
    .reserve_rooms({reserve_room_reg[7], reserve_room_reg[6], reserve_room_reg[5], reserve_room_reg[4],
                    reserve_room_reg[3], reserve_room_reg[2], reserve_room_reg[1], reserve_room_reg[0]}),
    .pool_room_reg(pool_room_reg),
    .charges     ({charge_two_reg, charge_one_reg})
);

