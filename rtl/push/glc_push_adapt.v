// Push delay per consumer and the unread-push throttle.
// The delay bounds and step are copied into registers here, together with
// the thresholds at which the step add saturates, so the add runs beside
// the compare that decides its clamp. Each consumer's stored delay reads as
// its value clamped to the copied bounds. An UNUSED report lengthens the
// delay by the step, or to the time from the arm of the consumer's earliest
// unreported push to the report if that is longer. The bucket is charged by
// ISSUED reports, refunded by USED and SERVED_LATE reports and drained once
// every cfg_throttle_leak remote reads. A due push may enter the issue
// register only while the bucket, the pushes taken by the HT but not yet
// reported and the issue register stay below the cap plus the slot count.

`include "glc_defines.vh"

module glc_push_adapt (
    input clk,
    input gated_clk,
    input rst_n,

    input                       rpt_valid,
    input [`GLC_PUSH_RPT_W-1:0] rpt_kind,
    input [    `GLC_SOCK_W-1:0] rpt_reader,
    input                       remote_read,
    input                       taken,
    input [    `GLC_SOCK_W-1:0] taken_reader,
    input [`GLC_PUSH_DELAY_W-1:0] now,
    input [    `GLC_SOCK_W-1:0] arm_reader,
    input                       late_kill_valid,
    input [    `GLC_SOCK_W-1:0] late_kill_reader,
    input [  `GLC_PUSH_SLOT_W+1:0] armed_count,
    input                       issue_valid,

    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_min,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_max,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_step,
    input [                  7:0] cfg_throttle_cap,
    input [                  7:0] cfg_throttle_leak,

    output [`GLC_PUSH_DELAY_W-1:0] arm_deadline,
    output                                    throttle_block,
    output [          `GLC_PUSH_BUCKET_W-1:0] bucket,
    output [        `GLC_PUSH_BUCKET_W+1:0] committed,
    output [        `GLC_PUSH_BUCKET_W+1:0] charged,
    output [                             4:0] flight
);

  localparam NSOCK = `GLC_NSOCK;
  localparam DW = `GLC_PUSH_DELAY_W;
  localparam BW = `GLC_PUSH_BUCKET_W;
  localparam [BW-1:0] BUCKET_MAX = {BW{1'b1}};
  localparam FW = 5;
  localparam [FW-1:0] FLIGHT_MAX = {FW{1'b1}};
  localparam CW = BW + 2;
  localparam [CW-1:0] SLOTS = `GLC_PUSH_SLOTS;

  reg [NSOCK*DW-1:0] delay_reg;
  reg [BW-1:0] bucket_reg;
  reg [7:0] leak_count_reg;

  // Bounds, step and saturation thresholds, one cycle behind the registers
  reg [DW-1:0] bound_min_reg;
  reg [DW-1:0] bound_max_reg;
  reg [DW-1:0] step_reg;
  reg crossed_reg;
  reg up_over_always_reg;
  reg [DW-1:0] up_limit_reg;
  reg [DW:0] down_limit_reg;

  // These follow the register block in every clocked cycle and need no
  // reset. A configuration write opens the gate, so they are current a
  // cycle after it.
  reg [CW-1:0] limit_reg;

  always @(posedge gated_clk) begin
    bound_min_reg <= cfg_push_delay_min;
    bound_max_reg <= cfg_push_delay_max;
    step_reg <= cfg_push_delay_step;
    crossed_reg <= cfg_push_delay_min > cfg_push_delay_max;
    up_over_always_reg <= cfg_push_delay_step > cfg_push_delay_max;
    up_limit_reg <= cfg_push_delay_max - cfg_push_delay_step;
    down_limit_reg <= {1'b0, cfg_push_delay_min} + {1'b0, cfg_push_delay_step};
    limit_reg <= {{(CW - 8) {1'b0}}, cfg_throttle_cap} + SLOTS;
  end

  // Delays as read. The maximum is applied first, so the minimum wins when
  // the bounds cross.
  wire [NSOCK*DW-1:0] delay_read;
  genvar c;
  generate
    for (c = 0; c < NSOCK; c = c + 1) begin : g_read
      wire [DW-1:0] stored = delay_reg[c*DW+:DW];
      wire over = stored > bound_max_reg;
      wire under = stored < bound_min_reg;
      wire to_min = over ? crossed_reg : under;
      assign delay_read[c*DW+:DW] = to_min ? bound_min_reg : over ? bound_max_reg : stored;
    end
  endgenerate

  // Deadline of an arm, the count plus the arming consumer's delay as read.
  // A zero delay would be missed by the deadline compare, so it acts as one.
  // The count is added to each bound and to the stored delay beside the
  // clamp compares, which then only pick a sum.
  localparam [DW-1:0] ONE = {{(DW - 1) {1'b0}}, 1'b1};
  wire [DW-1:0] arm_stored = delay_reg[arm_reader*DW+:DW];
  wire arm_over = arm_stored > bound_max_reg;
  wire arm_under = arm_stored < bound_min_reg;
  wire arm_to_min = arm_over ? crossed_reg : arm_under;
  wire [DW-1:0] arm_min = (bound_min_reg == {DW{1'b0}}) ? ONE : bound_min_reg;
  wire [DW-1:0] arm_max = (bound_max_reg == {DW{1'b0}}) ? ONE : bound_max_reg;
  wire [DW-1:0] at_min = now + arm_min;
  wire [DW-1:0] at_max = now + arm_max;
  wire [DW-1:0] at_one = now + ONE;
  wire [DW-1:0] at_stored = now + arm_stored;
  wire stored_zero = arm_stored == {DW{1'b0}};
  assign arm_deadline = arm_to_min ? at_min : arm_over ? at_max : stored_zero ? at_one : at_stored;

  // Report decode
  wire rpt_longer = rpt_valid && ((rpt_kind == `GLC_PUSH_RPT_UNUSED) ||
                                  (rpt_kind == `GLC_PUSH_RPT_DROPPED));
  wire rpt_shorter = rpt_valid && ((rpt_kind == `GLC_PUSH_RPT_LATE) ||
                                   (rpt_kind == `GLC_PUSH_RPT_SERVED_LATE));
  wire charge = rpt_valid && (rpt_kind == `GLC_PUSH_RPT_ISSUED);
  wire refund = rpt_valid && ((rpt_kind == `GLC_PUSH_RPT_USED) ||
                              (rpt_kind == `GLC_PUSH_RPT_SERVED_LATE));

  // Step add and subtract, each beside the compare that decides its clamp.
  // The delay as read is already inside the copied bounds, so a longer delay
  // can only pass the maximum and a shorter one only drop below the minimum.
  // Crossed bounds read as the minimum and keep it.
  wire [DW-1:0] rpt_delay = delay_read[rpt_reader*DW+:DW];
  wire [DW-1:0] delay_up = rpt_delay + step_reg;
  wire [DW-1:0] delay_down = rpt_delay - step_reg;

  wire up_over = up_over_always_reg || (rpt_delay > up_limit_reg);
  wire [DW-1:0] up_bound = crossed_reg ? bound_min_reg : bound_max_reg;
  wire [DW-1:0] up_clamped = up_over ? up_bound : delay_up;

  wire down_under = crossed_reg || ({1'b0, rpt_delay} < down_limit_reg);
  wire [DW-1:0] down_clamped = down_under ? bound_min_reg : delay_down;

  // Each consumer's earliest push taken since its last report, kept as the
  // estimated arm time, the count at the take less the delay as read. The
  // record closes on a report other than ISSUED or UNUSED, on a late kill,
  // and before the count wraps onto it. The open flags run on the free
  // clock with the count, so a record also closes while the gate is shut.
  reg [NSOCK-1:0] open_reg;
  reg [NSOCK*DW-1:0] armed_at_reg;
  wire [NSOCK*DW-1:0] age;
  generate
    for (c = 0; c < NSOCK; c = c + 1) begin : g_record
      localparam [`GLC_SOCK_W-1:0] SOCK = c;
      wire [DW-1:0] armed_at = armed_at_reg[c*DW+:DW];
      wire opens = taken && (taken_reader == SOCK) && !open_reg[c];
      wire reported = rpt_valid && (rpt_reader == SOCK) && (rpt_kind != `GLC_PUSH_RPT_ISSUED) &&
          (rpt_kind != `GLC_PUSH_RPT_UNUSED);
      wire late = late_kill_valid && (late_kill_reader == SOCK);
      wire wraps = open_reg[c] && (armed_at == now + 1'b1);
      assign age[c*DW+:DW] = now - armed_at;

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[c] <= 1'b0;
        end else if (reported || late || wraps) begin
          open_reg[c] <= 1'b0;
        end else if (opens) begin
          open_reg[c] <= 1'b1;
        end
      end

      // The stamp loads while the issue register offers a push to a closed
      // record, taken or not, so that the late take decode only sets the
      // open flag. The load in the cycle of the take is the one that stays.
      wire offered = issue_valid && (taken_reader == SOCK) && !open_reg[c];

      always @(posedge gated_clk) begin
        if (offered) armed_at_reg[c*DW+:DW] <= now - delay_read[c*DW+:DW];
      end
    end
  endgenerate

  // An UNUSED push of an open record was written again by its producer, or
  // left unread, that long after its arm. A delay as long as that age would
  // have kept it armed, so the delay takes the age at once.
  // The age is compared with the step's sum as the age less the step
  // against the delay, beside the saturation compare rather than after it.
  wire rpt_unused = rpt_valid && (rpt_kind == `GLC_PUSH_RPT_UNUSED);
  wire [DW-1:0] rpt_age = age[rpt_reader*DW+:DW];
  wire [DW:0] age_less_step = {1'b0, rpt_age} - {1'b0, step_reg};
  wire age_past_sum = !age_less_step[DW] && (age_less_step[DW-1:0] > rpt_delay);
  wire age_past_bound = rpt_age > bound_max_reg;
  wire learn = rpt_unused && open_reg[rpt_reader] && !crossed_reg &&
      (up_over ? age_past_bound : age_past_sum);
  wire [DW-1:0] learned = (rpt_age > bound_max_reg) ? bound_max_reg : rpt_age;

  wire [DW-1:0] delay_new = !rpt_longer ? down_clamped : learn ? learned : up_clamped;

  // A late kill in the same cycle shortens its own consumer's delay, unless
  // a report changes that delay, which then wins
  wire [DW-1:0] late_delay = delay_read[late_kill_reader*DW+:DW];
  wire late_under = crossed_reg || ({1'b0, late_delay} < down_limit_reg);
  wire [DW-1:0] late_clamped = late_under ? bound_min_reg : late_delay - step_reg;

  generate
    for (c = 0; c < NSOCK; c = c + 1) begin : g_delay
      localparam [`GLC_SOCK_W-1:0] SOCK = c;
      always @(posedge gated_clk) begin
        if (!rst_n) begin
          delay_reg[c*DW+:DW] <= {DW{1'b0}};
        end else if ((rpt_longer || rpt_shorter) && rpt_reader == SOCK) begin
          delay_reg[c*DW+:DW] <= delay_new;
        end else if (late_kill_valid && late_kill_reader == SOCK) begin
          delay_reg[c*DW+:DW] <= late_clamped;
        end
      end
    end
  endgenerate

  // Drain once every cfg_throttle_leak remote reads; zero turns it off
  wire [8:0] leak_count_inc = {1'b0, leak_count_reg} + 9'd1;
  wire leak_due = (cfg_throttle_leak != 8'd0) && (leak_count_inc >= {1'b0, cfg_throttle_leak});
  wire drain = remote_read && leak_due;

  always @(posedge gated_clk) begin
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

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      bucket_reg <= {BW{1'b0}};
    end else begin
      bucket_reg <= bucket_next;
    end
  end

  // Pushes taken by the HT and not yet reported ISSUED, LATE or CANCELLED.
  // Each taken push ends in exactly one of these.
  reg [FW-1:0] flight_reg;
  wire settled = rpt_valid && ((rpt_kind == `GLC_PUSH_RPT_ISSUED) || (rpt_kind == `GLC_PUSH_RPT_LATE) ||
                               (rpt_kind == `GLC_PUSH_RPT_CANCELLED));

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      flight_reg <= {FW{1'b0}};
    end else if (taken && !settled) begin
      if (flight_reg != FLIGHT_MAX) flight_reg <= flight_reg + 1'b1;
    end else if (settled && !taken) begin
      if (flight_reg != {FW{1'b0}}) flight_reg <= flight_reg - 1'b1;
    end
  end

  // Throttle at issue, on the pushes that are charged or will be once the
  // HT sends them. The committed count adds the armed slots, every push
  // that may still be charged, and is kept for the checkers.
  assign charged = {2'b00, bucket_reg} + {{(CW - FW) {1'b0}}, flight_reg} +
      {{(CW - 1) {1'b0}}, issue_valid};
  assign committed = {2'b00, bucket_reg} + {{(CW - FW) {1'b0}}, flight_reg} +
      {{(CW - `GLC_PUSH_SLOT_W - 2) {1'b0}}, armed_count};
  assign throttle_block = charged >= limit_reg;
  assign bucket = bucket_reg;
  assign flight = flight_reg;

endmodule
