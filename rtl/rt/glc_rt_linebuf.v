// Line buffer: one line slot per entry in four banks, each bank a pair of
// single-port RAMs holding beat 0 and beat 1. A whole-line write goes first,
// then the one line read of the cycle, then WriteBack beats, lane 0 ahead of
// lane 1. A beat that loses stays in the socket port's skid register, which
// serves as its staging register.
`include "glc_defines.vh"

module glc_rt_linebuf (
    input wire clk,

    input wire                     line_wr_valid,
    input wire [`GLC_RT_IDX_W-1:0] line_wr_index,
    input wire [  `GLC_LINE_W-1:0] line_wr_data,

    input  wire [                1:0] beat_wr_valid,
    input  wire [2*`GLC_RT_IDX_W-1:0] beat_wr_index,
    input  wire [                1:0] beat_wr_beat,
    input  wire [  2*`GLC_BEAT_W-1:0] beat_wr_data,
    output wire [                1:0] beat_wr_ok,

    output wire [`GLC_TRK_BANKS-1:0] line_wr_bank,

    input  wire                     rd_valid,
    input  wire [`GLC_RT_IDX_W-1:0] rd_index,
    output wire [  `GLC_LINE_W-1:0] rd_data
);

  localparam W = `GLC_RT_IDX_W;
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BW = `GLC_BEAT_W;
  localparam ROW_W = W - `GLC_TRK_BANK_W;
  localparam DEPTH = `GLC_RT_ENTRIES / BANKS;

  wire [`GLC_TRK_BANK_W-1:0] line_wr_b = line_wr_index[`GLC_TRK_BANK_W-1:0];
  wire [`GLC_TRK_BANK_W-1:0] rd_b = rd_index[`GLC_TRK_BANK_W-1:0];
  wire [W-1:0] beat_index[0:1];
  wire [`GLC_TRK_BANK_W-1:0] beat_b[0:1];

  assign beat_index[0] = beat_wr_index[0+:W];
  assign beat_index[1] = beat_wr_index[W+:W];
  assign beat_b[0] = beat_index[0][`GLC_TRK_BANK_W-1:0];
  assign beat_b[1] = beat_index[1][`GLC_TRK_BANK_W-1:0];

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank_busy
      assign line_wr_bank[b] = line_wr_valid && (line_wr_b == b);
    end
  endgenerate

  // Beat writes lose to the line write and the read of their bank
  wire [1:0] beat_blocked;
  assign beat_blocked[0] = (line_wr_valid && (line_wr_b == beat_b[0])) ||
      (rd_valid && (rd_b == beat_b[0]));
  assign beat_blocked[1] = (line_wr_valid && (line_wr_b == beat_b[1])) ||
      (rd_valid && (rd_b == beat_b[1])) ||
      (beat_wr_valid[0] && !beat_blocked[0] && (beat_b[0] == beat_b[1]) &&
       (beat_wr_beat[0] == beat_wr_beat[1]));
  assign beat_wr_ok = beat_wr_valid & ~beat_blocked;

  reg [`GLC_TRK_BANK_W-1:0] rd_bank_reg;
  always @(posedge clk) begin
    if (rd_valid) begin
      rd_bank_reg <= rd_b;
    end
  end

  wire [2*BW-1:0] bank_rdata[0:BANKS-1];

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      genvar m;
      for (m = 0; m < 2; m = m + 1) begin : g_macro
        wire line_hit = line_wr_valid && (line_wr_b == b);
        wire read_hit = rd_valid && (rd_b == b);
        wire beat0_hit = beat_wr_ok[0] && (beat_b[0] == b) && (beat_wr_beat[0] == m);
        wire beat1_hit = beat_wr_ok[1] && (beat_b[1] == b) && (beat_wr_beat[1] == m);
        wire we = line_hit || beat0_hit || beat1_hit;
        wire [ROW_W-1:0] addr = line_hit ? line_wr_index[W-1:`GLC_TRK_BANK_W] :
            read_hit ? rd_index[W-1:`GLC_TRK_BANK_W] :
            beat0_hit ? beat_index[0][W-1:`GLC_TRK_BANK_W] : beat_index[1][W-1:`GLC_TRK_BANK_W];
        wire [BW-1:0] wdata = line_hit ? line_wr_data[m*BW+:BW] :
            beat0_hit ? beat_wr_data[0+:BW] : beat_wr_data[BW+:BW];

        glc_ram_1rw #(
            .DEPTH(DEPTH),
            .WIDTH(BW)
        ) ram (
            .clk(clk),
            .ce(we || read_hit),
            .we(we),
            .addr(addr),
            .wdata(wdata),
            .rdata(bank_rdata[b][m*BW+:BW])
        );
      end
    end
  endgenerate

  assign rd_data = bank_rdata[rd_bank_reg];

endmodule
