// Line buffer: one line slot per entry in four banks, each bank a pair of
// single-port RAMs holding beat 0 and beat 1. WriteBack beats wait one cycle
// in a lane register, which keeps the socket's inputs off the RAM pins. A
// whole-line write goes first, then the staged beats, lane 0 ahead of lane 1,
// and the one line read of the cycle takes a bank that neither writes.
`include "glc_defines.vh"

module glc_rt_linebuf (
    input wire clk,
    input wire rst_n,
    input wire test_mode,

    input wire                     line_wr_valid,
    input wire [`GLC_RT_IDX_W-1:0] line_wr_index,
    input wire [`GLC_TRK_BANKS-1:0] line_wr_bank,
    input wire [  `GLC_LINE_W-1:0] line_wr_data,

    input  wire [                1:0] beat_wr_valid,
    input  wire [2*`GLC_RT_IDX_W-1:0] beat_wr_index,
    input  wire [                1:0] beat_wr_beat,
    input  wire [  2*`GLC_BEAT_W-1:0] beat_wr_data,
    output wire [                1:0] beat_wr_ok,

    output wire [`GLC_TRK_BANKS-1:0] bank_busy,

    input  wire                     rd_valid,
    input  wire [`GLC_RT_IDX_W-1:0] rd_index,
    output wire [  `GLC_LINE_W-1:0] rd_data,

    output wire idle
);

  localparam W = `GLC_RT_IDX_W;
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BW = `GLC_BEAT_W;
  localparam ROW_W = W - `GLC_TRK_BANK_W;
  localparam DEPTH = `GLC_RT_ENTRIES / BANKS;

  wire [`GLC_TRK_BANK_W-1:0] line_wr_b = line_wr_index[`GLC_TRK_BANK_W-1:0];
  wire [`GLC_TRK_BANK_W-1:0] rd_b = rd_index[`GLC_TRK_BANK_W-1:0];

  // Beat stages
  reg [1:0] stage_valid_reg;
  reg [W-1:0] stage_index_reg[0:1];
  reg [1:0] stage_beat_reg;
  reg [BW-1:0] stage_data_reg[0:1];
  wire [`GLC_TRK_BANK_W-1:0] beat_b[0:1];

  assign beat_b[0] = stage_index_reg[0][`GLC_TRK_BANK_W-1:0];
  assign beat_b[1] = stage_index_reg[1][`GLC_TRK_BANK_W-1:0];

  // The bank checks read the registered bank of the line write, which
  // matches line_wr_valid and line_wr_index, and not the write's own select
  wire [1:0] stage_blocked;
  assign stage_blocked[0] = line_wr_bank[beat_b[0]];
  assign stage_blocked[1] = line_wr_bank[beat_b[1]] ||
      (stage_valid_reg[0] && !stage_blocked[0] && (beat_b[0] == beat_b[1]) &&
       (stage_beat_reg[0] == stage_beat_reg[1]));
  wire [1:0] stage_write = stage_valid_reg & ~stage_blocked;

  assign beat_wr_ok = ~stage_valid_reg | stage_write;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_stage
      wire take = beat_wr_valid[b] && beat_wr_ok[b];

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg[b] <= 1'b0;
        end else if (take) begin
          stage_valid_reg[b] <= 1'b1;
        end else if (stage_write[b]) begin
          stage_valid_reg[b] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (take) begin
          stage_index_reg[b] <= beat_wr_index[b*W+:W];
          stage_beat_reg[b]  <= beat_wr_beat[b];
          stage_data_reg[b]  <= beat_wr_data[b*BW+:BW];
        end
      end
    end
  endgenerate

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank_busy
      assign bank_busy[b] = line_wr_bank[b] ||
          (stage_write[0] && (beat_b[0] == b)) || (stage_write[1] && (beat_b[1] == b));
    end
  endgenerate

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
        wire beat0_hit = stage_write[0] && (beat_b[0] == b) && (stage_beat_reg[0] == m);
        wire beat1_hit = stage_write[1] && (beat_b[1] == b) && (stage_beat_reg[1] == m);
        wire we = line_hit || beat0_hit || beat1_hit;
        wire [ROW_W-1:0] addr = line_hit ? line_wr_index[W-1:`GLC_TRK_BANK_W] :
            read_hit ? rd_index[W-1:`GLC_TRK_BANK_W] :
            beat0_hit ? stage_index_reg[0][W-1:`GLC_TRK_BANK_W] :
            stage_index_reg[1][W-1:`GLC_TRK_BANK_W];
        wire [BW-1:0] wdata = line_hit ? line_wr_data[m*BW+:BW] :
            beat0_hit ? stage_data_reg[0] : stage_data_reg[1];

        // Clocked only in a cycle that writes or reads this RAM
        wire ram_clk_en = we || read_hit;
        wire ram_clk;

        glc_clock_gate u_gate (
            .clk    (clk),
            .en     (ram_clk_en),
            .test_en(test_mode),
            .gclk   (ram_clk)
        );

        glc_ram_1rw #(
            .DEPTH(DEPTH),
            .WIDTH(BW)
        ) ram (
            .clk(ram_clk),
            .ce(ram_clk_en),
            .we(we),
            .addr(addr),
            .wdata(wdata),
            .rdata(bank_rdata[b][m*BW+:BW])
        );
      end
    end
  endgenerate

  assign rd_data = bank_rdata[rd_bank_reg];
  assign idle = !(|stage_valid_reg);

endmodule
