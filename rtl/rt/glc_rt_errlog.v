// Error reports of the requester tracker, one a cycle. Each source holds one
// report, and a report that finds its source still holding an earlier one is
// lost, which only a burst of protocol faults can cause.
`include "glc_defines.vh"

module glc_rt_errlog (
    input wire clk,
    input wire rst_n,

    input wire                    rsp_bad,
    input wire [`GLC_LADDR_W-1:0] rsp_addr,
    input wire                    dat_bad,
    input wire [`GLC_LADDR_W-1:0] dat_addr,
    input wire                    snp_bad,
    input wire [`GLC_LADDR_W-1:0] snp_addr,

    input  wire                    timeout_valid,
    output wire                    timeout_ready,
    input  wire [`GLC_LADDR_W-1:0] timeout_addr,

    output wire                    rt_err_valid,
    output wire [             3:0] rt_err_code,
    output wire [`GLC_LADDR_W-1:0] rt_err_addr,

    output wire idle
);

  localparam A = `GLC_LADDR_W;
  localparam [3:0] ERR_UNEXPECTED = 4'd5;
  localparam [3:0] ERR_TIMEOUT = 4'd7;

  reg rsp_hold_reg;
  reg [A-1:0] rsp_addr_reg;
  reg dat_hold_reg;
  reg [A-1:0] dat_addr_reg;
  reg snp_hold_reg;
  reg [A-1:0] snp_addr_reg;
  reg err_valid_reg;
  reg [3:0] err_code_reg;
  reg [A-1:0] err_addr_reg;

  wire report_rsp = rsp_hold_reg;
  wire report_dat = dat_hold_reg && !rsp_hold_reg;
  wire report_snp = snp_hold_reg && !rsp_hold_reg && !dat_hold_reg;
  wire report_timeout = timeout_valid && !rsp_hold_reg && !dat_hold_reg && !snp_hold_reg;

  assign timeout_ready = report_timeout;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_hold_reg  <= 1'b0;
      dat_hold_reg  <= 1'b0;
      snp_hold_reg  <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      rsp_hold_reg  <= rsp_bad || (rsp_hold_reg && !report_rsp);
      dat_hold_reg  <= dat_bad || (dat_hold_reg && !report_dat);
      snp_hold_reg  <= snp_bad || (snp_hold_reg && !report_snp);
      err_valid_reg <= report_rsp || report_dat || report_snp || report_timeout;
    end
  end

  always @(posedge clk) begin
    if (rsp_bad && !rsp_hold_reg) begin
      rsp_addr_reg <= rsp_addr;
    end
    if (dat_bad && !dat_hold_reg) begin
      dat_addr_reg <= dat_addr;
    end
    if (snp_bad && !snp_hold_reg) begin
      snp_addr_reg <= snp_addr;
    end
    err_code_reg <= report_timeout ? ERR_TIMEOUT : ERR_UNEXPECTED;
    err_addr_reg <= report_rsp ? rsp_addr_reg : report_dat ? dat_addr_reg :
        report_snp ? snp_addr_reg : timeout_addr;
  end

  assign rt_err_valid = err_valid_reg;
  assign rt_err_code = err_code_reg;
  assign rt_err_addr = err_addr_reg;

  assign idle = !rsp_hold_reg && !dat_hold_reg && !snp_hold_reg && !err_valid_reg && !timeout_valid;

endmodule
