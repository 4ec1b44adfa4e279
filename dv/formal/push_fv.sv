// Push engine proof: one slot per line, a valid slot under issue, the issue
// order and the throttle bucket. The clock gate stand-in passes the clock,
// so the engine's gated registers see every edge here.

`include "glc_defines.vh"

module glc_push_fv (
    input clk,
    input rst_n,
    input [`GLC_PUSH_SLOTS-1:0] valid_reg,
    input [`GLC_PUSH_SLOTS-1:0] due_reg,
    input [`GLC_PUSH_SLOTS*`GLC_LADDR_W-1:0] addr_reg,
    input [`GLC_PUSH_SLOTS*`GLC_PUSH_SLOTS-1:0] older_reg,
    input [`GLC_PUSH_SLOTS-1:0] oldest,
    input [`GLC_PUSH_SLOTS-1:0] issuing,
    input issue_valid_reg,
    input [`GLC_PUSH_SLOTS-1:0] match_reg,
    input [`GLC_PUSH_SLOTS*`GLC_PUSH_DELAY_W-1:0] deadline_reg,
    input [`GLC_PUSH_DELAY_W-1:0] now_reg,
    input [`GLC_PUSH_SLOTS-1:0] arm_new,
    input [`GLC_PUSH_SLOTS-1:0] rearm,
    input load,
    input throttle_drop,
    input [`GLC_PUSH_BUCKET_W-1:0] bucket,
    input [`GLC_PUSH_BUCKET_W+1:0] committed,
    input [`GLC_PUSH_BUCKET_W+1:0] charged,
    input [`GLC_PUSH_BUCKET_W+1:0] limit_reg,
    input [4:0] flight,
    input taken,
    input ht_push_rpt_valid,
    input [`GLC_PUSH_RPT_W-1:0] ht_push_rpt_kind,
    input [7:0] cfg_throttle_cap,
    input push_ht_req_valid,
    input push_ht_req_ready
);

  localparam S = `GLC_PUSH_SLOTS;
  localparam AW = `GLC_LADDR_W;
  localparam BW = `GLC_PUSH_BUCKET_W;
  localparam [BW-1:0] BUCKET_MAX = {BW{1'b1}};
  localparam [BW-1:0] BUCKET_NEAR_MAX = BUCKET_MAX - 2;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // Slots whose match bit does not come from a compare one cycle back
  localparam TW = `GLC_PUSH_DELAY_W;
  wire [S-1:0] match_stale;
  genvar m;
  generate
    for (m = 0; m < S; m = m + 1) begin : g_match
      assign match_stale[m] = match_reg[m] && (deadline_reg[m*TW+:TW] + 1'b1 != now_reg);
    end
  endgenerate

  // Pairs of valid slots on one line, and due pairs without an order
  wire [S*S-1:0] same_line;
  wire [S*S-1:0] order_broken;
  genvar i;
  genvar j;
  generate
    for (i = 0; i < S; i = i + 1) begin : g_row
      for (j = 0; j < S; j = j + 1) begin : g_col
        if (j > i) begin : g_pair
          assign same_line[i*S+j] = valid_reg[i] && valid_reg[j] && addr_reg[i*AW+:AW] == addr_reg[j*AW+:AW];
          assign order_broken[i*S+j] = due_reg[i] && due_reg[j] && older_reg[i*S+j] == older_reg[j*S+i];
        end else begin : g_none
          assign same_line[i*S+j] = 1'b0;
          assign order_broken[i*S+j] = 1'b0;
        end
      end
    end
  endgenerate

  // Bucket, charged count and load one cycle back
  reg [BW-1:0] bucket_last_reg;
  reg [BW+1:0] charged_last_reg;
  reg load_last_reg;
  reg checked_reg;
  always @(posedge clk) begin
    bucket_last_reg <= bucket;
    charged_last_reg <= charged;
    load_last_reg <= load;
    checked_reg <= rst_n;
  end

  // The HT ends every push that it takes with exactly one ISSUED, LATE or
  // CANCELLED report, so none comes while it holds no push
  wire settled = ht_push_rpt_valid && (ht_push_rpt_kind == `GLC_PUSH_RPT_ISSUED ||
      ht_push_rpt_kind == `GLC_PUSH_RPT_LATE || ht_push_rpt_kind == `GLC_PUSH_RPT_CANCELLED);
  always @(*) if (rst_n) m_settled_in_flight : assume (!settled || flight != 5'd0);

  a_one_slot_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) same_line == '0);
  a_due_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (due_reg & ~valid_reg) == '0);
  // A deadline compare marks only a slot that is armed, not due and not
  // under issue, so the due mark of the next cycle keeps the slot states
  a_match_armed :
  assert property (@(posedge clk) disable iff (!rst_n) (match_reg & (~valid_reg | due_reg)) == '0);
  a_match_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) match_stale == '0);
  // The issue order runs as a proof of its own
`ifdef GLC_FV_ISSUE
  a_issuing_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue_valid_reg || (issuing != '0 && (issuing & (issuing - 1'b1)) == '0 &&
      (issuing & ~valid_reg) == '0 && (issuing & due_reg) == '0));
  a_oldest_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (oldest & (oldest - 1'b1)) == '0 && (due_reg != '0) == (oldest != '0));
  a_expiry_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_broken == '0);
  a_match_not_issuing :
  assert property (@(posedge clk) disable iff (!rst_n) (match_reg & issuing) == '0);
`endif
  // The throttle runs as a proof of its own
`ifdef GLC_FV_BUCKET
  a_load_under_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !load || charged < limit_reg);
  // Only a load raises the charged count, by one, so it stays within the
  // cap plus the slot count while the cap holds, and the bucket with it
  a_charged_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !checked_reg || charged <= charged_last_reg || (load_last_reg && charged == charged_last_reg + 1'b1));
  a_bucket_in_charged :
  assert property (@(posedge clk) disable iff (!rst_n) {2'b00, bucket} <= charged && charged <= committed);
  a_bucket_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !checked_reg || (bucket >= bucket_last_reg ? bucket - bucket_last_reg <= 1 : bucket_last_reg - bucket <= 2));
  a_bucket_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !checked_reg || bucket_last_reg != BUCKET_MAX || bucket >= BUCKET_NEAR_MAX);
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      c_rearm : cover (rearm != '0 && issue_valid_reg);
      c_two_due : cover ((due_reg & (due_reg - 1'b1)) != '0);
      c_issue_taken : cover (push_ht_req_valid && push_ht_req_ready);
      c_cap_block : cover (throttle_drop && flight != 5'd0);
    end
  end

endmodule

bind glc_push glc_push_fv u_push_fv (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid_reg        (valid_reg),
    .due_reg          (due_reg),
    .addr_reg         (addr_reg),
    .older_reg        (older_reg),
    .oldest           (oldest),
    .issuing          (issuing),
    .issue_valid_reg  (issue_valid_reg),
    .match_reg        (match_reg),
    .deadline_reg     (deadline_reg),
    .now_reg          (now_reg),
    .arm_new          (arm_new),
    .rearm            (rearm),
    .load             (load),
    .throttle_drop    (throttle_drop),
    .bucket           (bucket),
    .committed        (committed),
    .charged          (charged),
    .limit_reg        (u_adapt.limit_reg),
    .flight           (flight),
    .taken            (taken),
    .ht_push_rpt_valid(rpt_valid_reg),
    .ht_push_rpt_kind (rpt_kind_reg),
    .cfg_throttle_cap (cfg_throttle_cap),
    .push_ht_req_valid(push_ht_req_valid),
    .push_ht_req_ready(push_ht_req_ready)
);
