// Two-level entry picker: a registered round-robin pick in each of the four
// entry banks (bank is the index's low two bits), then a round-robin choice
// among the banks whose held pick still asks. A bank picks again when its
// pick is taken or has gone stale. With LOWEST a bank picks its lowest
// request instead, which keeps the free entries of the upper clock banks
// unused under light load.

module glc_ht_pick #(
    parameter N = 256,
    parameter IDX_W = 8,
    parameter RETAKE = 0,
    parameter LATE_TAKE = 0,
    parameter STABLE = 0,
    parameter LOWEST = 0
) (
    input clk,
    input rst_n,
    input [N-1:0] req,
    input [N-1:0] mask,
    input take,
    output valid,
    output [N-1:0] grant,
    output [IDX_W-1:0] index
);

  localparam BANKS = 4;
  localparam BANK_N = N / BANKS;
  localparam ROW_W = IDX_W - 2;

  // Every bit at or above the lowest set bit
  function [BANK_N-1:0] prefix_or;
    input [BANK_N-1:0] vector;
    integer step;
    begin
      prefix_or = vector;
      for (step = 1; step < BANK_N; step = step * 2) begin
        prefix_or = prefix_or | (prefix_or << step);
      end
    end
  endfunction

  wire [N-1:0] open = req & ~mask;

  reg [N-1:0] held_reg;
  reg [BANKS-1:0] held_valid_reg;
  reg [BANKS*ROW_W-1:0] held_row_reg;

  wire [BANKS-1:0] live;
  wire [BANKS-1:0] bank_grant;

  // With a late take the bank learns of the take a cycle later and sits out
  // that cycle, so that the take only reaches four flops
  reg [BANKS-1:0] taken_reg;
  wire [BANKS-1:0] taken = bank_grant & {BANKS{take}};

  always @(posedge clk) begin
    if (!rst_n || LATE_TAKE == 0) taken_reg <= {BANKS{1'b0}};
    else taken_reg <= taken;
  end

  // Unless the same entry may ask again at once, a taken pick is not picked
  // in its own cycle, because its request only drops in the next one
  wire [N-1:0] candidate = RETAKE != 0 ? open : open & ~held_reg;

  genvar bank;
  genvar row;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [BANK_N-1:0] bank_open;
      wire [BANK_N-1:0] bank_held;
      wire [BANK_N-1:0] bank_candidate;
      wire [BANK_N-1:0] bank_pick;
      reg [ROW_W-1:0] pick_row;
      integer row_index;

      for (row = 0; row < BANK_N; row = row + 1) begin : g_row
        assign bank_open[row] = open[row*BANKS+bank];
        assign bank_held[row] = held_reg[row*BANKS+bank];
        assign bank_candidate[row] = candidate[row*BANKS+bank];
      end

      // A stable pick stays good until it is taken
      wire held_open = STABLE != 0 || |(bank_held & bank_open);
      assign live[bank] = held_valid_reg[bank] && held_open && !taken_reg[bank];
      wire reload = !live[bank] || LATE_TAKE == 0 && taken[bank];

      // Round robin over the bank: the lowest candidate at or above the
      // pointer, else the lowest. One prefix OR gives both the pick and the
      // next pointer, which keeps the chain short.
      reg [BANK_N-1:0] pointer_reg;
      wire [BANK_N-1:0] above = prefix_or(bank_candidate & pointer_reg);
      wire [BANK_N-1:0] any = prefix_or(bank_candidate);
      wire [BANK_N-1:0] reach = LOWEST == 0 && above[BANK_N-1] ? above : any;
      assign bank_pick = reach & ~(reach << 1);

      // Pointer update
      // Both enables come from registers and the take picks between them
      // last, because the take follows the memory request ready port late
      // in the cycle.
      wire move_kept = !live[bank] && any[BANK_N-1];
      wire move_taken = any[BANK_N-1];
      wire move = LATE_TAKE == 0 && taken[bank] ? move_taken : move_kept;

      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg <= {BANK_N{1'b1}};
        end else if (move) begin
          pointer_reg <= reach << 1;
        end
      end

      always @(*) begin
        pick_row = {ROW_W{1'b0}};
        for (row_index = 0; row_index < BANK_N; row_index = row_index + 1) begin
          pick_row = pick_row | ({ROW_W{bank_pick[row_index]}} & row_index[ROW_W-1:0]);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          held_valid_reg[bank] <= 1'b0;
        end else if (reload) begin
          held_valid_reg[bank] <= |bank_candidate;
        end
      end

      for (row = 0; row < BANK_N; row = row + 1) begin : g_held
        always @(posedge clk) begin
          if (!rst_n) begin
            held_reg[row*BANKS+bank] <= 1'b0;
          end else if (reload) begin
            held_reg[row*BANKS+bank] <= bank_pick[row];
          end
        end
        assign grant[row*BANKS+bank] = held_reg[row*BANKS+bank] && bank_grant[bank];
      end

      always @(posedge clk) begin
        if (reload) held_row_reg[bank*ROW_W+:ROW_W] <= pick_row;
      end
    end
  endgenerate

  glc_arb_rr #(
      .N(BANKS)
  ) u_bank_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(live),
      .advance(take),
      .grant(bank_grant)
  );

  reg [IDX_W-1:0] pick_index;
  integer bank_index;
  always @(*) begin
    pick_index = {IDX_W{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      if (bank_grant[bank_index]) begin
        pick_index = {held_row_reg[bank_index*ROW_W+:ROW_W], bank_index[1:0]};
      end
    end
  end

  assign valid = |live;
  assign index = pick_index;

endmodule
