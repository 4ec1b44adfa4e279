// Entry age in coarse ticks and a scan that reports each old entry once.
// An entry is old at the fifth tick of glc_trk_tick, so it is reported no
// earlier than cfg_trk_timeout cycles after allocation and no later than
// 1.25 times that plus a few cycles and one full scan of the entries. The
// tick and the scan move only while an entry is busy, so that an edge that
// test_mode adds changes nothing.
`include "glc_defines.vh"

module glc_rt_timeout (
    input wire clk,
    input wire rst_n,
    input wire [`GLC_TRK_BANKS-1:0] bank_clk,

    input wire [               23:0] cfg_trk_timeout,
    input wire [`GLC_RT_ENTRIES-1:0] active,

    output wire                     report_valid,
    input  wire                     report_ready,
    output wire [`GLC_RT_IDX_W-1:0] report_index
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam [2:0] AGE_OLD = 3'd5;
  localparam BANKS = `GLC_TRK_BANKS;
  localparam BANK_N = N / BANKS;

  reg [W-1:0] scan_reg;
  wire [3*N-1:0] age;
  reg [N-1:0] reported_reg;
  reg report_valid_reg;
  reg [W-1:0] report_index_reg;

  wire enabled = cfg_trk_timeout != 24'd0;
  wire busy = |active;
  wire tick;

  glc_trk_tick u_tick (
      .clk            (clk),
      .rst_n          (rst_n),
      .busy           (busy),
      .cfg_trk_timeout(cfg_trk_timeout),
      .tick           (tick)
  );

  // Ages, clocked with their entries. An idle entry's age is held at zero,
  // which its bank's clock allows because the bank runs for a cycle after
  // its last entry frees, so no allocation needs to clear it.
  genvar bank;
  genvar entry;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam LO = bank * BANK_N;
      reg [2:0] age_reg[0:BANK_N-1];
      integer e;

      always @(posedge bank_clk[bank]) begin
        for (e = LO; e < LO + BANK_N; e = e + 1) begin
          if (!rst_n || !active[e]) begin
            age_reg[e-LO] <= 3'd0;
          end else if (tick && active[e] && (age_reg[e-LO] != AGE_OLD)) begin
            age_reg[e-LO] <= age_reg[e-LO] + 3'd1;
          end
        end
      end

      for (entry = 0; entry < BANK_N; entry = entry + 1) begin : g_age
        assign age[3*(LO+entry)+:3] = age_reg[entry];
      end
    end
  endgenerate

  // Scan
  integer i;
  wire scan_hit = enabled && active[scan_reg] && (age[3*scan_reg+:3] == AGE_OLD) &&
      !reported_reg[scan_reg];
  wire scan_take = scan_hit && (!report_valid_reg || report_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg <= {W{1'b0}};
      reported_reg <= {N{1'b0}};
      report_valid_reg <= 1'b0;
    end else begin
      if (busy && (!scan_hit || scan_take)) begin
        scan_reg <= scan_reg + 1'b1;
      end
      if (scan_take) begin
        report_valid_reg <= 1'b1;
        report_index_reg <= scan_reg;
      end else if (report_ready) begin
        report_valid_reg <= 1'b0;
      end
      for (i = 0; i < N; i = i + 1) begin
        if (!active[i]) begin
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
