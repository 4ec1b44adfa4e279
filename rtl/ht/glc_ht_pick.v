// Two-level entry picker: a registered round-robin pick in each of the four
// entry banks (bank is the index's low two bits), then a round-robin choice
// among the banks whose held pick still asks. A bank picks again when its
// pick is taken or has gone stale. With LOWEST a bank picks its lowest
// request instead, which keeps the free entries of the upper clock banks
// unused under light load. A dropped entry is not picked in its cycle. A bank
// that holds it still offers it in that cycle and picks again in the next
// one, so the drop only reaches flops. A blocked bank keeps its pick and
// offers nothing in that cycle. The data of each held pick is read by its
// registered row, so the winner's data only passes a four-way select.

module glc_ht_pick #(
    parameter N = 256,
    parameter IDX_W = 8,
    parameter RETAKE = 0,
    parameter LATE_TAKE = 0,
    parameter STABLE = 0,
    parameter LOWEST = 0,
    parameter DATA_W = 1
) (
    input clk,
    input rst_n,
    input [N-1:0] req,
    input [N-1:0] mask,
    input [N-1:0] drop,
    input drop_valid,
    input [IDX_W-1:0] drop_index,
    input [3:0] block,
    input [N*DATA_W-1:0] data,
    input take,
    output valid,
    output [N-1:0] grant,
    output [IDX_W-1:0] index,
    output [DATA_W-1:0] pick_data,
    output [3:0] group_grant,
    output [4*DATA_W-1:0] group_data
);

  localparam BANKS = 4;
  localparam BANK_N = N / BANKS;
  localparam ROW_W = IDX_W - 2;

  // A bank's rows in eight blocks, searched block first
  localparam BLOCKS = 8;
  localparam BLOCK_N = BANK_N / BLOCKS;
  localparam LOCAL_W = ROW_W - 3;

  // Lowest set bit of a block, and of the block flags
  function [BLOCK_N-1:0] lowest_in_block;
    input [BLOCK_N-1:0] vector;
    integer bit_index;
    reg seen;
    begin
      seen = 1'b0;
      for (bit_index = 0; bit_index < BLOCK_N; bit_index = bit_index + 1) begin
        lowest_in_block[bit_index] = vector[bit_index] && !seen;
        seen = seen || vector[bit_index];
      end
    end
  endfunction

  function [BLOCKS-1:0] lowest_block;
    input [BLOCKS-1:0] vector;
    integer bit_index;
    reg seen;
    begin
      seen = 1'b0;
      for (bit_index = 0; bit_index < BLOCKS; bit_index = bit_index + 1) begin
        lowest_block[bit_index] = vector[bit_index] && !seen;
        seen = seen || vector[bit_index];
      end
    end
  endfunction

  // Rows at or above a row number
  function [BANK_N-1:0] rows_from;
    input [ROW_W-1:0] first;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < BANK_N; bit_index = bit_index + 1) begin
        rows_from[bit_index] = bit_index[ROW_W:0] >= {1'b0, first};
      end
    end
  endfunction

  // Lowest set bit of a bank's rows as a one-hot vector above its row
  // number. The block flags and every block's own lowest bit are formed side
  // by side, so the search is two short chains instead of one long one.
  function [BANK_N+ROW_W-1:0] first_row;
    input [BANK_N-1:0] vector;
    reg [BLOCKS-1:0] block_any;
    reg [BLOCKS-1:0] block_first;
    reg [BLOCK_N-1:0] local_first;
    reg [BANK_N-1:0] onehot;
    reg [2:0] block_row;
    reg [LOCAL_W-1:0] local_row;
    integer block_index;
    integer bit_index;
    begin
      for (block_index = 0; block_index < BLOCKS; block_index = block_index + 1) begin
        block_any[block_index] = |vector[block_index*BLOCK_N+:BLOCK_N];
      end
      block_first = lowest_block(block_any);
      onehot = {BANK_N{1'b0}};
      block_row = 3'd0;
      local_row = {LOCAL_W{1'b0}};
      for (block_index = 0; block_index < BLOCKS; block_index = block_index + 1) begin
        local_first = lowest_in_block(vector[block_index*BLOCK_N+:BLOCK_N]);
        if (block_first[block_index]) begin
          onehot[block_index*BLOCK_N+:BLOCK_N] = local_first;
          block_row = block_index[2:0];
        end
        for (bit_index = 0; bit_index < BLOCK_N; bit_index = bit_index + 1) begin
          if (block_first[block_index] && local_first[bit_index]) begin
            local_row = local_row | bit_index[LOCAL_W-1:0];
          end
        end
      end
      first_row = {onehot, block_row, local_row};
    end
  endfunction

  wire [N-1:0] open = req & ~mask;

  reg [N-1:0] held_reg;
  reg [BANKS-1:0] held_valid_reg;
  reg [BANKS-1:0] dropped_reg;
  reg [BANKS*ROW_W-1:0] held_row_reg;

  wire [BANKS-1:0] live;
  wire [BANKS-1:0] bank_grant;
  wire [BANKS*DATA_W-1:0] bank_data;

  // With a late take the bank learns of the take a cycle later and sits out
  // that cycle, so that the take only reaches four flops
  reg [BANKS-1:0] taken_reg;
  wire [BANKS-1:0] taken = bank_grant & {BANKS{take}};

  always @(posedge clk) begin
    if (!rst_n || LATE_TAKE == 0) taken_reg <= {BANKS{1'b0}};
    else taken_reg <= taken;
  end

  // Unless the same entry may ask again at once, a taken pick is not picked
  // in its own cycle, because its request only drops in the next one. A
  // dropped entry still asks in its cycle too.
  wire [N-1:0] candidate = (RETAKE != 0 ? open : open & ~held_reg) & ~drop;

  genvar bank;
  genvar row;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [BANK_N-1:0] bank_open;
      wire [BANK_N-1:0] bank_held;
      wire [BANK_N-1:0] bank_candidate;
      wire [BANK_N-1:0] bank_pick;
      reg [ROW_W-1:0] pick_row;

      for (row = 0; row < BANK_N; row = row + 1) begin : g_row
        assign bank_open[row] = open[row*BANKS+bank];
        assign bank_held[row] = held_reg[row*BANKS+bank];
        assign bank_candidate[row] = candidate[row*BANKS+bank];
      end

      // A stable pick stays good until it is taken. A blocked bank keeps its
      // pick for a later cycle.
      wire held_open = STABLE != 0 || |(bank_held & bank_open);
      // A held winner that is dropped is let go in the next cycle, unless the
      // bank picks again anyway. Checking it in the drop cycle would put the
      // drop in front of the second level and the field selects behind it.
      localparam [1:0] BANK_ID = bank;
      wire held_drop = drop_valid && drop_index == {held_row_reg[bank*ROW_W+:ROW_W], BANK_ID};
      wire kept = held_valid_reg[bank] && held_open && !dropped_reg[bank] && !taken_reg[bank];
      assign live[bank] = kept && !block[bank];
      wire reload = !kept || LATE_TAKE == 0 && taken[bank];

      always @(posedge clk) begin
        if (!rst_n) begin
          dropped_reg[bank] <= 1'b0;
        end else begin
          dropped_reg[bank] <= held_drop && !reload;
        end
      end

      // Round robin over the bank: the lowest candidate at or above the
      // pointer, else the lowest. The pointer is the row after the last
      // pick, and its rows at or above come straight from the register.
      reg [ROW_W-1:0] pointer_reg;
      wire [BANK_N-1:0] from_pointer = LOWEST == 0 ? rows_from(pointer_reg) : {BANK_N{1'b0}};

      wire [BANK_N-1:0] ahead = bank_candidate & from_pointer;
      wire [BANK_N+ROW_W-1:0] first_ahead = first_row(ahead);
      wire [BANK_N+ROW_W-1:0] first_any = first_row(bank_candidate);
      wire use_ahead = |ahead;
      wire any = |bank_candidate;
      assign bank_pick = use_ahead ? first_ahead[ROW_W+:BANK_N] : first_any[ROW_W+:BANK_N];

      always @(*) begin
        pick_row = use_ahead ? first_ahead[ROW_W-1:0] : first_any[ROW_W-1:0];
      end

      // Pointer update
      // Both enables come from registers and the take picks between them
      // last, because the take follows the memory request ready port late
      // in the cycle.
      wire move_kept = !kept && any;
      wire move_taken = any;
      wire move = LATE_TAKE == 0 && taken[bank] ? move_taken : move_kept;

      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg <= {ROW_W{1'b0}};
        end else if (move) begin
          pointer_reg <= pick_row + 1'b1;
        end
      end

      // Data of the held pick
      assign bank_data[bank*DATA_W+:DATA_W] =
          data[{held_row_reg[bank*ROW_W+:ROW_W], BANK_ID}*DATA_W+:DATA_W];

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
  reg [DATA_W-1:0] pick_value;
  integer bank_index;
  always @(*) begin
    pick_index = {IDX_W{1'b0}};
    pick_value = {DATA_W{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      if (bank_grant[bank_index]) begin
        pick_index = {held_row_reg[bank_index*ROW_W+:ROW_W], bank_index[1:0]};
        pick_value = bank_data[bank_index*DATA_W+:DATA_W];
      end
    end
  end
  assign pick_data = pick_value;
  assign group_grant = bank_grant;
  assign group_data = bank_data;

  assign valid = |live;
  assign index = pick_index;

endmodule
