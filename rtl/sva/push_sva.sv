// Push engine checks

`include "glc_defines.vh"

module glc_push_sva #(
    parameter GATED_W = 1
) (
    input clk,
    input rst_n,
    input pm_quiesce,
    input quiesce_seen_reg,
    input push_ht_req_valid,
    input push_ht_req_ready,
    input [`GLC_LADDR_W-1:0] push_ht_req_addr,
    input [`GLC_SOCK_W-1:0] push_ht_req_writer,
    input [`GLC_SOCK_W-1:0] push_ht_req_reader,
    input [`GLC_PUSH_SLOTS-1:0] valid_reg,
    input [`GLC_PUSH_SLOTS-1:0] due_reg,
    input [`GLC_PUSH_SLOTS-1:0] issuing,
    input [`GLC_PUSH_SLOTS-1:0] oldest,
    input [`GLC_PUSH_SLOTS*`GLC_PUSH_SLOTS-1:0] older_reg,
    input [`GLC_PUSH_SLOTS*`GLC_LADDR_W-1:0] addr_reg,
    input issue_valid_reg,
    input [`GLC_PUSH_SLOTS-1:0] arm_new,
    input [`GLC_PUSH_SLOTS-1:0] rearm,
    input [`GLC_PUSH_SLOTS-1:0] kill,
    input taken,
    input load,
    input throttle_drop,
    input [`GLC_PUSH_SLOT_W+1:0] drop_pending_reg,
    input [`GLC_PUSH_BUCKET_W-1:0] bucket,
    input [`GLC_PUSH_BUCKET_W+1:0] committed,
    input [`GLC_PUSH_BUCKET_W+1:0] charged,
    input push_idle,
    input push_busy,
    input [`GLC_PM_PUSH_IN_W-1:0] push_wake,
    input [`GLC_PUSH_SLOTS-1:0] match_reg,
    input late_kill_valid_reg,
    input orphan_issued,
    input pm_push_en,
    input test_mode,
    input [GATED_W-1:0] gated_state,
    input [7:0] cfg_throttle_cap
);

  localparam S = `GLC_PUSH_SLOTS;
  localparam AW = `GLC_LADDR_W;
  localparam BW = `GLC_PUSH_BUCKET_W;
  localparam [BW-1:0] BUCKET_MAX = {BW{1'b1}};
  localparam [BW-1:0] BUCKET_NEAR_MAX = BUCKET_MAX - 2;

  // Pairs of valid slots that hold the same line, and pairs of due slots
  // whose expiry order is not exactly one way round
  wire [S*S-1:0] same_line;
  wire [S*S-1:0] order_broken;
  genvar i;
  genvar j;
  generate
    for (i = 0; i < S; i = i + 1) begin : g_row
      for (j = 0; j < S; j = j + 1) begin : g_col
        if (j > i) begin : g_pair
          assign same_line[i*S+j] = valid_reg[i] && valid_reg[j] &&
              (addr_reg[i*AW+:AW] == addr_reg[j*AW+:AW]);
          assign order_broken[i*S+j] = due_reg[i] && due_reg[j] &&
              (older_reg[i*S+j] == older_reg[j*S+i]);
        end else begin : g_none
          assign same_line[i*S+j] = 1'b0;
          assign order_broken[i*S+j] = 1'b0;
        end
      end
    end
  endgenerate

  a_one_slot_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) same_line == {S * S{1'b0}});

  a_expiry_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_broken == {S * S{1'b0}});

  // The expiry order is transitive among due slots, so it has no cycle
  logic order_cycle;
  always_comb begin
    order_cycle = 1'b0;
    for (int i = 0; i < S; i++)
      for (int j = 0; j < S; j++)
        for (int k = 0; k < S; k++)
          if (i != j && j != k && i != k && due_reg[i] && due_reg[j] && due_reg[k] &&
              older_reg[i*S+j] && older_reg[j*S+k] && !older_reg[i*S+k])
            order_cycle = 1'b1;
  end

  a_order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) !order_cycle);

  a_oldest_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      oldest
  ) && ((due_reg != {S{1'b0}}) == (oldest != {S{1'b0}})));

  // An offer holds until taken, unless quiesce withdraws it
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_ht_req_valid && !push_ht_req_ready |=>
      pm_quiesce || (push_ht_req_valid && $stable(
      push_ht_req_addr
  ) && $stable(
      push_ht_req_writer
  ) && $stable(
      push_ht_req_reader
  )));

  a_no_issue_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) pm_quiesce |-> !push_ht_req_valid);

  // An arm that arrives while quiesce is high is never taken
  a_no_arm_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce_seen_reg |-> arm_new == {S{1'b0}} && rearm == {S{1'b0}});

  // Quiesce leaves no slot behind from the end of the cycle after it, and
  // holds the offer off in that cycle too
  a_drop_all :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce_seen_reg |=> valid_reg == {S{1'b0}});
  a_no_issue_after_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce_seen_reg |-> !push_ht_req_valid);

  // An armed line leaves its slot only by a kill, by the tracker taking its
  // push, by the throttle at its deadline, or by quiesce
  wire [S-1:0] kept = valid_reg & ~kill & ~(issuing & {S{taken}}) & ~(oldest & {S{throttle_drop}}) &
      {S{!quiesce_seen_reg}};

  a_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (valid_reg & $past(kept)) == $past(kept));

  // Slot states
  a_due_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (due_reg & ~valid_reg) == {S{1'b0}});

  a_issuing_valid :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_reg |-> $onehot(
      issuing
  ) && (issuing & ~valid_reg) == {S{1'b0}} && (issuing & due_reg) == {S{1'b0}});

  // A push enters the issue register only while the bucket, the pushes in
  // the tracker and the issue register stay below the copied cap plus the
  // slot count, and only a load raises that sum, by one
  a_load_under_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && load |-> charged < {3'b000, $past(cfg_throttle_cap)} + S);

  // The HT reports ISSUED only for a push it took, but a bench may send one
  // with nothing in flight, which then charges the bucket from nothing
  a_charged_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(orphan_issued) |->
      charged <= $past(charged) || ($past(load) && charged == $past(charged) + 1'b1));

  a_bucket_in_charged :
  assert property (@(posedge clk) disable iff (!rst_n) {2'b00, bucket} <= charged && charged <= committed);

  a_arm_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arm_new | rearm));

  // The bucket saturates instead of wrapping, and moves by at most two
  reg [BW-1:0] bucket_last;
  reg checked_last;
  always @(posedge clk) begin
    bucket_last  <= bucket;
    checked_last <= rst_n;
  end

  wire [BW-1:0] bucket_rise = bucket - bucket_last;
  wire [BW-1:0] bucket_fall = bucket_last - bucket;

  a_bucket_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_last |-> (bucket >= bucket_last) ? (bucket_rise <= 1) : (bucket_fall <= 2));

  a_bucket_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_last && bucket_last == BUCKET_MAX |-> bucket >= BUCKET_NEAR_MAX);

  // Every waiting drop was a slot, and slots are armed one a cycle while
  // drops are counted one a cycle, so they never outnumber the table
  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drop_pending_reg <= S);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_idle |-> valid_reg == {S{1'b0}} && !issue_valid_reg);

  // A due push is always an armed line
  a_busy_armed :
  assert property (@(posedge clk) disable iff (!rst_n) push_busy |-> !push_idle);

  // A deadline compare marks a slot that stays armed and not yet due, and
  // an armed or re-armed slot starts timing again
  a_match_armed :
  assert property (@(posedge clk) disable iff (!rst_n) (match_reg & ~(valid_reg & ~due_reg)) == '0);

  a_armed_not_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (due_reg & $past(arm_new | rearm)) == '0);

  // The gate is open whenever the engine needs it: a wake term, busy, or
  // quiesce with armed lines. The power manager gives that.
  wire needs_clock = (|push_wake) || push_busy || ((pm_quiesce || quiesce_seen_reg) && !push_idle);

  a_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) needs_clock |-> pm_push_en || test_mode);

  // Without a wake term, busy, quiesce or the late-kill tail nothing behind
  // the gate changes, so closing it is invisible at the ports
  a_quiet_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !needs_clock && !late_kill_valid_reg |=> $stable(gated_state));

endmodule

bind glc_push glc_push_sva #(
    .GATED_W(`GLC_PUSH_SLOTS * (2 + `GLC_LADDR_W + 2 * `GLC_SOCK_W + `GLC_PUSH_DELAY_W + `GLC_PUSH_SLOTS) +
             1 + `GLC_PUSH_SLOT_W + `GLC_LADDR_W + 2 * `GLC_SOCK_W + `GLC_PUSH_SLOT_W + 2 +
             `GLC_NSOCK * 2 * `GLC_PUSH_DELAY_W + `GLC_PUSH_BUCKET_W + 8 + 5)
) u_push_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pm_quiesce(pm_quiesce),
    .quiesce_seen_reg(quiesce_seen_reg),
    .push_ht_req_valid(push_ht_req_valid),
    .push_ht_req_ready(push_ht_req_ready),
    .push_ht_req_addr(push_ht_req_addr),
    .push_ht_req_writer(push_ht_req_writer),
    .push_ht_req_reader(push_ht_req_reader),
    .valid_reg(valid_reg),
    .due_reg(due_reg),
    .issuing(issuing),
    .oldest(oldest),
    .older_reg(older_reg),
    .addr_reg(addr_reg),
    .issue_valid_reg(issue_valid_reg),
    .arm_new(arm_new),
    .rearm(rearm),
    .kill(kill),
    .taken(taken),
    .load(load),
    .throttle_drop(throttle_drop),
    .drop_pending_reg(drop_pending_reg),
    .bucket(bucket),
    .committed(committed),
    .charged(charged),
    .push_idle(push_idle),
    .push_busy(push_busy),
    .push_wake(push_wake),
    .match_reg(match_reg),
    .late_kill_valid_reg(late_kill_valid_reg),
    .orphan_issued(u_adapt.charge && u_adapt.flight_reg == 5'd0),
    .pm_push_en(pm_push_en),
    .test_mode(test_mode),
    .gated_state({
      valid_reg,
      due_reg,
      addr_reg,
      writer_reg,
      reader_reg,
      deadline_reg,
      older_reg,
      issue_valid_reg,
      issue_slot_reg,
      issue_addr_reg,
      issue_writer_reg,
      issue_reader_reg,
      drop_pending_reg,
      u_adapt.delay_reg,
      u_adapt.armed_at_reg,
      u_adapt.bucket_reg,
      u_adapt.leak_count_reg,
      u_adapt.flight_reg
    }),
    .cfg_throttle_cap(cfg_throttle_cap)
);
