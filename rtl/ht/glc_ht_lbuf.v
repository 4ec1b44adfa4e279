// Home tracker line buffer.
// One 512-bit slot per entry in four banks (bank is the entry's low two
// bits), each bank two single-port RAMs that hold beat 0 and beat 1. Every
// write source has a staging register, writes go before reads, and a read
// that meets a busy RAM is simply not granted and asks again.

`include "glc_defines.vh"

module glc_ht_lbuf (
    input clk,
    input rst_n,
    input test_mode,

    input msg_wr_valid,
    output msg_wr_ready,
    input [`GLC_HT_IDX_W-1:0] msg_wr_entry,
    input [`GLC_LINE_W-1:0] msg_wr_data,
    output msg_wr_done,
    output [`GLC_HT_IDX_W-1:0] msg_wr_done_entry,

    input [1:0] lane_wr_valid,
    output [1:0] lane_wr_ready,
    input [2*`GLC_HT_IDX_W-1:0] lane_wr_entry,
    input [1:0] lane_wr_beat,
    input [2*`GLC_BEAT_W-1:0] lane_wr_data,
    output [1:0] lane_wr_done,
    output [2*`GLC_HT_IDX_W-1:0] lane_wr_done_entry,

    input line_rd_valid,
    input [`GLC_HT_IDX_W-1:0] line_rd_entry,
    output line_rd_grant,
    output [3:0] line_busy,
    output line_rd_data_valid,
    output [`GLC_LINE_W-1:0] line_rd_data,

    input beat_rd_valid,
    input [`GLC_HT_IDX_W-1:0] beat_rd_entry,
    input beat_rd_beat,
    output beat_rd_grant,
    output beat_rd_data_valid,
    output [`GLC_BEAT_W-1:0] beat_rd_data,

    output idle
);

  localparam IDX_W = `GLC_HT_IDX_W;
  localparam ROW_W = IDX_W - 2;
  localparam DEPTH = `GLC_HT_ENTRIES / 4;
  localparam BEAT_W = `GLC_BEAT_W;
  localparam RAMS = 8;

  // Staging registers
  reg msg_stage_valid_reg;
  reg [IDX_W-1:0] msg_stage_entry_reg;
  reg [`GLC_LINE_W-1:0] msg_stage_data_reg;
  reg [1:0] lane_stage_valid_reg;
  reg [2*IDX_W-1:0] lane_stage_entry_reg;
  reg [1:0] lane_stage_beat_reg;
  reg [2*BEAT_W-1:0] lane_stage_data_reg;
  reg msg_first_reg;

  reg line_rd_data_valid_reg;
  reg [1:0] line_rd_bank_reg;
  reg beat_rd_data_valid_reg;
  reg [2:0] beat_rd_ram_reg;

  wire [IDX_W-1:0] lane0_entry = lane_stage_entry_reg[0+:IDX_W];
  wire [IDX_W-1:0] lane1_entry = lane_stage_entry_reg[IDX_W+:IDX_W];
  wire [2:0] lane0_ram = {lane0_entry[1:0], lane_stage_beat_reg[0]};
  wire [2:0] lane1_ram = {lane1_entry[1:0], lane_stage_beat_reg[1]};
  wire [1:0] msg_bank = msg_stage_entry_reg[1:0];

  // Write grants, the message write and the lanes take turns at first place
  wire msg_clash0 = lane_stage_valid_reg[0] && lane0_entry[1:0] == msg_bank;
  wire msg_clash1 = lane_stage_valid_reg[1] && lane1_entry[1:0] == msg_bank;
  wire lanes_clash = lane_stage_valid_reg[0] && lane0_ram == lane1_ram;

  wire msg_go = msg_stage_valid_reg && (msg_first_reg || (!msg_clash0 && !msg_clash1));
  wire lane0_go = lane_stage_valid_reg[0] && !(msg_first_reg && msg_stage_valid_reg && msg_clash0);
  wire lane1_go = lane_stage_valid_reg[1] && !lanes_clash &&
      !(msg_first_reg && msg_stage_valid_reg && msg_clash1);

  reg [RAMS-1:0] write_busy;
  integer ram_index;
  always @(*) begin
    write_busy = {RAMS{1'b0}};
    for (ram_index = 0; ram_index < RAMS; ram_index = ram_index + 1) begin
      if (msg_go && msg_bank == ram_index[2:1]) write_busy[ram_index] = 1'b1;
      if (lane0_go && lane0_ram == ram_index[2:0]) write_busy[ram_index] = 1'b1;
      if (lane1_go && lane1_ram == ram_index[2:0]) write_busy[ram_index] = 1'b1;
    end
  end

  // Read grants
  // The line reader only asks for a bank that no write holds, from the busy
  // flags below, so its request is its grant
  wire [1:0] line_bank = line_rd_entry[1:0];
  wire [2:0] beat_ram = {beat_rd_entry[1:0], beat_rd_beat};
  assign line_rd_grant = line_rd_valid;

  genvar busy_bank;
  generate
    for (busy_bank = 0; busy_bank < 4; busy_bank = busy_bank + 1) begin : g_busy
      assign line_busy[busy_bank] = write_busy[2*busy_bank] || write_busy[2*busy_bank+1];
    end
  endgenerate
  assign beat_rd_grant = beat_rd_valid && !write_busy[beat_ram] &&
      !(line_rd_grant && line_bank == beat_ram[2:1]);

  // Staging
  assign msg_wr_ready = !msg_stage_valid_reg || msg_go;
  assign lane_wr_ready = ~lane_stage_valid_reg | {lane1_go, lane0_go};

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_stage_valid_reg <= 1'b0;
      lane_stage_valid_reg <= 2'b00;
      msg_first_reg <= 1'b0;
      line_rd_data_valid_reg <= 1'b0;
      beat_rd_data_valid_reg <= 1'b0;
    end else begin
      if (msg_stage_valid_reg) msg_first_reg <= !msg_first_reg;
      msg_stage_valid_reg <= msg_wr_valid && msg_wr_ready || msg_stage_valid_reg && !msg_go;
      lane_stage_valid_reg[0] <= lane_wr_valid[0] && lane_wr_ready[0] ||
          lane_stage_valid_reg[0] && !lane0_go;
      lane_stage_valid_reg[1] <= lane_wr_valid[1] && lane_wr_ready[1] ||
          lane_stage_valid_reg[1] && !lane1_go;
      line_rd_data_valid_reg <= line_rd_grant;
      beat_rd_data_valid_reg <= beat_rd_grant;
    end
  end

  always @(posedge clk) begin
    // Loaded whenever the stage is free, so only the valid waits for the
    // write decision
    if (msg_wr_ready) begin
      msg_stage_entry_reg <= msg_wr_entry;
      msg_stage_data_reg  <= msg_wr_data;
    end
    if (lane_wr_valid[0] && lane_wr_ready[0]) begin
      lane_stage_entry_reg[0+:IDX_W] <= lane_wr_entry[0+:IDX_W];
      lane_stage_beat_reg[0] <= lane_wr_beat[0];
      lane_stage_data_reg[0+:BEAT_W] <= lane_wr_data[0+:BEAT_W];
    end
    if (lane_wr_valid[1] && lane_wr_ready[1]) begin
      lane_stage_entry_reg[IDX_W+:IDX_W] <= lane_wr_entry[IDX_W+:IDX_W];
      lane_stage_beat_reg[1] <= lane_wr_beat[1];
      lane_stage_data_reg[BEAT_W+:BEAT_W] <= lane_wr_data[BEAT_W+:BEAT_W];
    end
    if (line_rd_grant) line_rd_bank_reg <= line_bank;
    if (beat_rd_grant) beat_rd_ram_reg <= beat_ram;
  end

  // RAMs, index {bank, beat}
  wire [RAMS*BEAT_W-1:0] ram_rdata;

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      localparam [2:0] RAM_ID = ram;
      wire msg_here = msg_go && msg_bank == RAM_ID[2:1];
      wire lane0_here = lane0_go && lane0_ram == RAM_ID;
      wire lane1_here = lane1_go && lane1_ram == RAM_ID;
      wire line_here = line_rd_grant && line_bank == RAM_ID[2:1];
      wire beat_here = beat_rd_grant && beat_ram == RAM_ID;
      wire write_here = msg_here || lane0_here || lane1_here;

      reg [ROW_W-1:0] row;
      reg [BEAT_W-1:0] wdata;
      always @(*) begin
        row   = beat_rd_entry[IDX_W-1:2];
        wdata = lane_stage_data_reg[0+:BEAT_W];
        if (line_here) row = line_rd_entry[IDX_W-1:2];
        if (lane1_here) begin
          row   = lane1_entry[IDX_W-1:2];
          wdata = lane_stage_data_reg[BEAT_W+:BEAT_W];
        end
        if (lane0_here) begin
          row   = lane0_entry[IDX_W-1:2];
          wdata = lane_stage_data_reg[0+:BEAT_W];
        end
        if (msg_here) begin
          row   = msg_stage_entry_reg[IDX_W-1:2];
          wdata = msg_stage_data_reg[(ram%2)*BEAT_W+:BEAT_W];
        end
      end

      // Clocked only in a cycle that writes or reads this RAM
      wire ram_clk_en = write_here || line_here || beat_here;
      wire ram_clk;

      glc_clock_gate u_gate (
          .clk    (clk),
          .en     (ram_clk_en),
          .test_en(test_mode),
          .gclk   (ram_clk)
      );

      glc_ram_1rw #(
          .DEPTH(DEPTH),
          .WIDTH(BEAT_W)
      ) u_ram (
          .clk(ram_clk),
          .ce(ram_clk_en),
          .we(write_here),
          .addr(row),
          .wdata(wdata),
          .rdata(ram_rdata[ram*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // Outputs
  assign line_rd_data_valid = line_rd_data_valid_reg;
  assign line_rd_data = ram_rdata[line_rd_bank_reg*2*BEAT_W+:2*BEAT_W];
  assign beat_rd_data_valid = beat_rd_data_valid_reg;
  assign beat_rd_data = ram_rdata[beat_rd_ram_reg*BEAT_W+:BEAT_W];

  assign msg_wr_done = msg_go;
  assign msg_wr_done_entry = msg_stage_entry_reg;
  assign lane_wr_done = {lane1_go && lane_stage_beat_reg[1], lane0_go && lane_stage_beat_reg[0]};
  assign lane_wr_done_entry = lane_stage_entry_reg;

  assign idle = !msg_stage_valid_reg && lane_stage_valid_reg == 2'b00;

endmodule
