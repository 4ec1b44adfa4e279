// Per-VC occupancy of one downstream buffer and the whole-packet space test
`include "glc_defines.vh"

module glc_rtr_credit #(
    parameter RESERVE = `GLC_VC_RESERVE,
    parameter RESERVE_DAT = RESERVE,
    parameter POOL    = `GLC_BUF_FLITS - `GLC_NVC * `GLC_VC_RESERVE,
    parameter CNT_W   = `GLC_CRD_W,
    parameter RET_REG = 0
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // a packet of one or two flits starts on a VC, charged whole
    input  wire [ `GLC_NVC-1:0] charge_one,
    input  wire [ `GLC_NVC-1:0] charge_two,
    // flits freed downstream
    input  wire                 ret_in_valid,
    input  wire [`GLC_VC_W-1:0] ret_in_vc,
    input  wire [    CNT_W-1:0] ret_in_num,
    // space for a packet of one or two flits
    output reg  [ `GLC_NVC-1:0] fits_one,
    output reg  [ `GLC_NVC-1:0] fits_two,
    output wire                 empty
);

  localparam NVC = `GLC_NVC;
  localparam SUM_W = CNT_W + 4;
  localparam ROOM_N = 4;
  localparam [SUM_W-1:0] RESERVE_S = RESERVE[SUM_W-1:0];
  localparam [SUM_W-1:0] RESERVE_DAT_S = RESERVE_DAT[SUM_W-1:0];
  localparam [SUM_W-1:0] POOL_S = POOL[SUM_W-1:0];

  integer v;
  integer m;

  // Returns from a link are registered first, because they come from the
  // link's receive stage and the pool update behind them is long. A return
  // used a cycle late only holds flits back, it never lets one overrun.
  wire ret_valid;
  wire [`GLC_VC_W-1:0] ret_vc;
  wire [CNT_W-1:0] ret_num;

  generate
    if (RET_REG != 0) begin : g_ret_reg
      reg ret_valid_reg;
      reg [`GLC_VC_W-1:0] ret_vc_reg;
      reg [CNT_W-1:0] ret_num_reg;

      always @(posedge clk) begin
        if (!rst_n) ret_valid_reg <= 1'b0;
        else ret_valid_reg <= ret_in_valid;
      end

      always @(posedge clk) begin
        ret_vc_reg  <= ret_in_vc;
        ret_num_reg <= ret_in_num;
      end

      assign ret_valid = ret_valid_reg;
      assign ret_vc = ret_vc_reg;
      assign ret_num = ret_num_reg;
    end else begin : g_ret_direct
      assign ret_valid = ret_in_valid;
      assign ret_vc = ret_in_vc;
      assign ret_num = ret_in_num;
    end
  endgenerate

  // The charge of a grant is registered and added in the next cycle, because
  // the grant settles too late for the counters. occ holds the counts with
  // that charge included. The space tests do not add it up: they shift flags
  // registered in the cycle before, where bit m-1 of reserve_room_reg[v] tells
  // that VC v has m more flits of reserve and bit k-1 of pool_room_reg that
  // the pool takes k more flits. A charge moves the flags by at most two.
  // The charge comes decoded, one flag per VC and size, and is registered as
  // it is, so that no register fans out to every VC's space test and the
  // grant meets no VC compare on its way in.
  reg [NVC-1:0] charge_one_reg;
  reg [NVC-1:0] charge_two_reg;
  reg [CNT_W-1:0] occ_reg[0:NVC-1];
  reg [CNT_W-1:0] occ[0:NVC-1];
  reg [CNT_W-1:0] occ_next[0:NVC-1];
  reg [ROOM_N-1:0] reserve_room_reg[0:NVC-1];
  reg [ROOM_N-1:0] reserve_room_next[0:NVC-1];
  reg [SUM_W-1:0] shared_reg;
  reg [SUM_W-1:0] shared_next;
  reg [SUM_W-1:0] shared_use;
  reg [ROOM_N-1:0] pool_room_reg;
  reg [ROOM_N-1:0] pool_room_next;
  reg [NVC-1:0] occ_zero;

  // Reserve of a VC, which the DAT VCs may have larger
  function [SUM_W-1:0] reserve_of;
    input integer vc;
    begin
      if (vc % `GLC_NCLASS == {30'd0, `GLC_CLASS_DAT}) reserve_of = RESERVE_DAT_S;
      else reserve_of = RESERVE_S;
    end
  endfunction

  // Excess over the reserve
  function [SUM_W-1:0] excess;
    input [SUM_W-1:0] occupancy;
    input [SUM_W-1:0] reserve;
    begin
      if (occupancy > reserve) excess = occupancy - reserve;
      else excess = {SUM_W{1'b0}};
    end
  endfunction

  // Charge
  // A charge takes from the pool the flits that do not fit in the reserve of
  // its VC, one or two, which is read from the charged VC's flags.
  reg excess_one;
  reg excess_two;
  reg [1:0] charge_excess;

  always @(*) begin
    excess_one = 1'b0;
    excess_two = 1'b0;
    for (v = 0; v < NVC; v = v + 1) begin
      excess_one = excess_one | (charge_one_reg[v] & ~reserve_room_reg[v][0]) |
          (charge_two_reg[v] & reserve_room_reg[v][0] & ~reserve_room_reg[v][1]);
      excess_two = excess_two | (charge_two_reg[v] & ~reserve_room_reg[v][0]);
    end
    charge_excess = {excess_two, excess_one};

    for (v = 0; v < NVC; v = v + 1) begin
      occ[v] = occ_reg[v] + {{(CNT_W - 2) {1'b0}}, charge_two_reg[v], charge_one_reg[v]};
      occ_zero[v] = occ[v] == {CNT_W{1'b0}};
    end
    shared_use = shared_reg + {{(SUM_W - 2) {1'b0}}, charge_excess};
  end

  // Return
  // A return of n flits on a VC frees min(n, its excess) flits of the pool.
  // The returned number arrives late, so the excess of every VC is formed
  // before it and only selected here.
  reg [SUM_W-1:0] occ_excess [0:NVC-1];
  reg [SUM_W-1:0] ret_excess;
  reg [SUM_W-1:0] ret_wide;

  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      occ_excess[v] = excess({{(SUM_W - CNT_W) {1'b0}}, occ[v]}, reserve_of(v));
    end
    ret_wide   = {{(SUM_W - CNT_W) {1'b0}}, ret_num};
    ret_excess = {SUM_W{1'b0}};
    if (ret_valid) begin
      if (ret_wide < occ_excess[ret_vc]) ret_excess = ret_wide;
      else ret_excess = occ_excess[ret_vc];
    end
    shared_next = shared_use - ret_excess;

    for (m = 0; m < ROOM_N; m = m + 1) begin
      pool_room_next[m] = shared_next + m[SUM_W-1:0] + 1'b1 <= POOL_S;
    end
    for (v = 0; v < NVC; v = v + 1) begin
      occ_next[v] = occ[v];
      if (ret_valid && ret_vc == v[`GLC_VC_W-1:0]) occ_next[v] = occ_next[v] - ret_num;
      for (m = 0; m < ROOM_N; m = m + 1) begin
        reserve_room_next[v][m] =
            {{(SUM_W - CNT_W) {1'b0}}, occ_next[v]} + m[SUM_W-1:0] + 1'b1 <= reserve_of(v);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      charge_one_reg <= {NVC{1'b0}};
      charge_two_reg <= {NVC{1'b0}};
      shared_reg <= {SUM_W{1'b0}};
      for (m = 0; m < ROOM_N; m = m + 1) begin
        pool_room_reg[m] <= m + 1 <= POOL;
      end
      for (v = 0; v < NVC; v = v + 1) begin
        occ_reg[v] <= {CNT_W{1'b0}};
        for (m = 0; m < ROOM_N; m = m + 1) begin
          reserve_room_reg[v][m] <= m + 1 <= reserve_of(v);
        end
      end
    end else begin
      charge_one_reg <= charge_one;
      charge_two_reg <= charge_two;
      shared_reg <= shared_next;
      pool_room_reg <= pool_room_next;
      for (v = 0; v < NVC; v = v + 1) begin
        occ_reg[v] <= occ_next[v];
        reserve_room_reg[v] <= reserve_room_next[v];
      end
    end
  end

  // Space test
  // A packet takes from the pool only the flits that lift its VC above the
  // reserve.
  reg [ROOM_N-1:0] room;
  reg reserve_one;
  reg reserve_two;
  reg pool_one;
  reg pool_two;

  always @(*) begin
    case (charge_excess)
      2'd1: begin
        pool_one = pool_room_reg[1];
        pool_two = pool_room_reg[2];
      end
      2'd2: begin
        pool_one = pool_room_reg[2];
        pool_two = pool_room_reg[3];
      end
      default: begin
        pool_one = pool_room_reg[0];
        pool_two = pool_room_reg[1];
      end
    endcase
    for (v = 0; v < NVC; v = v + 1) begin
      room = reserve_room_reg[v];
      if (charge_two_reg[v]) room = room >> 2;
      else if (charge_one_reg[v]) room = room >> 1;
      reserve_one = room[0];
      reserve_two = room[1];
      fits_one[v] = reserve_one | pool_one;
      fits_two[v] = reserve_two | (reserve_one & pool_one) | (~reserve_one & pool_two);
    end
  end

  assign empty = &occ_zero;

endmodule
