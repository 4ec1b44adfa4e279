// Entry age in coarse ticks and a scan that reports each old entry once.
// A tick comes every (cfg_trk_timeout / 4) + 1 cycles and an entry is old at
// its fifth tick, so it is reported no earlier than cfg_trk_timeout cycles
// after allocation and no later than 1.25 times that plus a few cycles and
// one full scan of the entries.
`include "glc_defines.vh"

module glc_rt_timeout (
    input wire clk,
    input wire rst_n,

    input wire [               23:0] cfg_trk_timeout,
    input wire [`GLC_RT_ENTRIES-1:0] active,
    input wire                       alloc_valid,
    input wire [  `GLC_RT_IDX_W-1:0] alloc_index,

    output wire                     report_valid,
    input  wire                     report_ready,
    output wire [`GLC_RT_IDX_W-1:0] report_index
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam [2:0] AGE_OLD = 3'd5;

  reg [23:0] tick_count_reg;
  reg [W-1:0] scan_reg;
  reg [2:0] age_reg[0:N-1];
  reg [N-1:0] reported_reg;
  reg report_valid_reg;
  reg [W-1:0] report_index_reg;

  wire enabled = cfg_trk_timeout != 24'd0;
  wire tick = enabled && (tick_count_reg >= {2'b00, cfg_trk_timeout[23:2]});

  always @(posedge clk) begin
    if (!rst_n || !enabled || tick) begin
      tick_count_reg <= 24'd0;
    end else begin
      tick_count_reg <= tick_count_reg + 24'd1;
    end
  end

  // Ages
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n || (alloc_valid && (alloc_index == i[W-1:0]))) begin
        age_reg[i] <= 3'd0;
      end else if (tick && active[i] && (age_reg[i] != AGE_OLD)) begin
        age_reg[i] <= age_reg[i] + 3'd1;
      end
    end
  end

  // Scan
  wire scan_hit = enabled && active[scan_reg] && (age_reg[scan_reg] == AGE_OLD) &&
      !reported_reg[scan_reg];
  wire scan_take = scan_hit && (!report_valid_reg || report_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg <= {W{1'b0}};
      reported_reg <= {N{1'b0}};
      report_valid_reg <= 1'b0;
    end else begin
      if (!scan_hit || scan_take) begin
        scan_reg <= scan_reg + 1'b1;
      end
      if (scan_take) begin
        report_valid_reg <= 1'b1;
        report_index_reg <= scan_reg;
      end else if (report_ready) begin
        report_valid_reg <= 1'b0;
      end
      for (i = 0; i < N; i = i + 1) begin
        if (alloc_valid && (alloc_index == i[W-1:0])) begin
          reported_reg[i] <= 1'b0;
        end else if (scan_take && (scan_reg == i[W-1:0])) begin
          reported_reg[i] <= 1'b1;
        end
      end
    end
  end

  assign report_valid = report_valid_reg;
  assign report_index = report_index_reg;

endmodule
