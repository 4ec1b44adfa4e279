// Push delay per consumer and the unread-push throttle.
// Each consumer's delay register is clamped to the configured bounds when it
// is read, so a reset value of zero reads as the minimum and a change of the
// bounds applies at once. The bucket is charged by ISSUED reports, refunded
// by USED reports and drained once every cfg_throttle_leak remote reads.

`include "glc_defines.vh"

module glc_push_adapt (
    input clk,
    input rst_n,

    input                       rpt_valid,
    input [`GLC_PUSH_RPT_W-1:0] rpt_kind,
    input [    `GLC_SOCK_W-1:0] rpt_reader,
    input                       remote_read,

    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_min,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_max,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_step,
    input [                  7:0] cfg_throttle_cap,
    input [                  7:0] cfg_throttle_leak,

    input  [       `GLC_SOCK_W-1:0] arm_reader,
    output [ `GLC_PUSH_DELAY_W-1:0] arm_delay,
    output                          throttle_block,
    output [`GLC_PUSH_BUCKET_W-1:0] bucket
);

  localparam NSOCK = `GLC_NSOCK;
  localparam DW = `GLC_PUSH_DELAY_W;
  localparam BW = `GLC_PUSH_BUCKET_W;
  localparam [BW-1:0] BUCKET_MAX = {BW{1'b1}};

  reg [NSOCK*DW-1:0] delay_reg;
  reg [BW-1:0] bucket_reg;
  reg [7:0] leak_count_reg;

  // The maximum is applied first, so the minimum wins when the bounds cross
  function [DW-1:0] clamp;
    input [DW:0] value;
    input [DW-1:0] low;
    input [DW-1:0] high;
    reg [DW-1:0] below_high;
    begin
      below_high = (value > {1'b0, high}) ? high : value[DW-1:0];
      clamp = (below_high < low) ? low : below_high;
    end
  endfunction

  // Delays as read, within the bounds
  wire [NSOCK*DW-1:0] delay_eff;
  genvar c;
  generate
    for (c = 0; c < NSOCK; c = c + 1) begin : g_eff
      assign delay_eff[c*DW+:DW] = clamp(
          {1'b0, delay_reg[c*DW+:DW]}, cfg_push_delay_min, cfg_push_delay_max
      );
    end
  endgenerate

  // A zero delay would be missed by the deadline compare, so it acts as one
  wire [DW-1:0] reader_delay = delay_eff[arm_reader*DW+:DW];
  assign arm_delay = (reader_delay == {DW{1'b0}}) ? {{(DW - 1) {1'b0}}, 1'b1} : reader_delay;

  // Report decode
  wire rpt_longer = rpt_valid && ((rpt_kind == `GLC_PUSH_RPT_UNUSED) ||
                                  (rpt_kind == `GLC_PUSH_RPT_DROPPED));
  wire rpt_shorter = rpt_valid && (rpt_kind == `GLC_PUSH_RPT_LATE);
  wire charge = rpt_valid && (rpt_kind == `GLC_PUSH_RPT_ISSUED);
  wire refund = rpt_valid && (rpt_kind == `GLC_PUSH_RPT_USED);

  wire [DW-1:0] rpt_delay = delay_eff[rpt_reader*DW+:DW];
  wire [DW:0] delay_up = {1'b0, rpt_delay} + {1'b0, cfg_push_delay_step};
  wire [DW:0] delay_down = (rpt_delay > cfg_push_delay_step) ?
      {1'b0, rpt_delay - cfg_push_delay_step} : {(DW + 1) {1'b0}};
  wire [DW-1:0] delay_new = clamp(
      rpt_longer ? delay_up : delay_down, cfg_push_delay_min, cfg_push_delay_max
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg <= {NSOCK * DW{1'b0}};
    end else if (rpt_longer || rpt_shorter) begin
      delay_reg[rpt_reader*DW+:DW] <= delay_new;
    end
  end

  // Drain once every cfg_throttle_leak remote reads; zero turns it off
  wire [8:0] leak_count_inc = {1'b0, leak_count_reg} + 9'd1;
  wire leak_due = (cfg_throttle_leak != 8'd0) && (leak_count_inc >= {1'b0, cfg_throttle_leak});
  wire drain = remote_read && leak_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      leak_count_reg <= 8'd0;
    end else if (remote_read) begin
      leak_count_reg <= leak_due ? 8'd0 : leak_count_inc[7:0];
    end
  end

  // Bucket, saturating at both ends. ISSUED and USED never come together.
  wire [1:0] take_out = {1'b0, refund} + {1'b0, drain};
  reg [BW-1:0] bucket_next;
  always @(*) begin
    bucket_next = bucket_reg;
    if (charge) begin
      if (!drain && (bucket_reg != BUCKET_MAX)) bucket_next = bucket_reg + 1'b1;
    end else if (bucket_reg > {{(BW - 2) {1'b0}}, take_out}) begin
      bucket_next = bucket_reg - {{(BW - 2) {1'b0}}, take_out};
    end else begin
      bucket_next = {BW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bucket_reg <= {BW{1'b0}};
    end else begin
      bucket_reg <= bucket_next;
    end
  end

  assign throttle_block = bucket_reg > {{(BW - 8) {1'b0}}, cfg_throttle_cap};
  assign bucket = bucket_reg;

endmodule
