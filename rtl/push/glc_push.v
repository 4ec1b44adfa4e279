// Push engine: 32 armed lines, each waiting for its consumer's delay before
// it enters a push into the home tracker. Slots are matched on their
// registered line tags, timed against a free-running cycle count with one
// registered deadline each, and issued oldest expiry first through an
// age matrix. The slots sit behind the engine's own clock gate, while the
// input registers, the count and the deadline compares run on the free
// clock, so an armed line needs the gate only for the cycle in which it
// falls due.

`include "glc_defines.vh"

module glc_push (
    input clk,
    input rst_n,
    input test_mode,
    input pm_push_en,

    // Arm requests from the directory, D3
    input                    dir_push_arm_valid,
    input [`GLC_LADDR_W-1:0] dir_push_arm_addr,
    input [ `GLC_SOCK_W-1:0] dir_push_arm_writer,
    input [ `GLC_SOCK_W-1:0] dir_push_arm_reader,

    // Kills from the home tracker
    input                    ht_push_kill_valid,
    input [`GLC_LADDR_W-1:0] ht_push_kill_addr,
    input                    ht_push_kill_late,

    // Pushes into the home tracker
    output                    push_ht_req_valid,
    input                     push_ht_req_ready,
    output [`GLC_LADDR_W-1:0] push_ht_req_addr,
    output [ `GLC_SOCK_W-1:0] push_ht_req_writer,
    output [ `GLC_SOCK_W-1:0] push_ht_req_reader,

    // Push outcomes and remote reads from the home tracker
    input                       ht_push_rpt_valid,
    input [`GLC_PUSH_RPT_W-1:0] ht_push_rpt_kind,
    input [    `GLC_SOCK_W-1:0] ht_push_rpt_reader,
    input                       ev_ht_remote_read,

    input pm_quiesce,

    input                         cfg_push_en,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_min,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_max,
    input [`GLC_PUSH_DELAY_W-1:0] cfg_push_delay_step,
    input [                  7:0] cfg_throttle_cap,
    input [                  7:0] cfg_throttle_leak,

    output                         ev_push_dropped,
    output                         ev_push_arm_lost,
    output                         push_idle,
    output                         push_busy,
    output [`GLC_PM_PUSH_IN_W-1:0] push_wake
);

  localparam S = `GLC_PUSH_SLOTS;
  localparam SW = `GLC_PUSH_SLOT_W;
  localparam AW = `GLC_LADDR_W;
  localparam KW = `GLC_SOCK_W;
  localparam TW = `GLC_PUSH_DELAY_W;
  localparam BW = `GLC_PUSH_BUCKET_W;
  localparam PW = SW + 2;

  // Input registers, on the free clock
  reg arm_valid_reg;
  reg [AW-1:0] arm_addr_reg;
  reg [KW-1:0] arm_writer_reg;
  reg [KW-1:0] arm_reader_reg;
  reg kill_valid_reg;
  reg [AW-1:0] kill_addr_reg;
  reg kill_late_reg;
  reg rpt_valid_reg;
  reg [`GLC_PUSH_RPT_W-1:0] rpt_kind_reg;
  reg [KW-1:0] rpt_reader_reg;
  reg remote_read_reg;

  // Count, deadline compares, lost event and quiesce, on the free clock
  reg [TW-1:0] now_reg;
  reg quiesce_seen_reg;
  reg [S-1:0] match_reg;
  reg arm_lost_reg;

  // Slot state, behind the gate
  reg [S-1:0] valid_reg;
  reg [S-1:0] due_reg;
  reg [S*AW-1:0] addr_reg;
  reg [S*KW-1:0] writer_reg;
  reg [S*KW-1:0] reader_reg;
  reg [S*TW-1:0] deadline_reg;
  reg [S*S-1:0] older_reg;

  // Issue register
  reg issue_valid_reg;
  reg [SW-1:0] issue_slot_reg;
  reg [AW-1:0] issue_addr_reg;
  reg [KW-1:0] issue_writer_reg;
  reg [KW-1:0] issue_reader_reg;

  reg [PW-1:0] drop_pending_reg;
  reg late_kill_valid_reg;
  reg [KW-1:0] late_kill_reader_reg;

  wire [TW-1:0] deadline_new;
  wire [PW-1:0] valid_count;
  wire taken;
  wire throttle_block;
  wire [BW-1:0] bucket;
  wire [BW+1:0] committed;
  wire [BW+1:0] charged;
  wire [4:0] flight;

  // Gate
  wire gated_clk;

  glc_clock_gate u_gate (
      .clk    (clk),
      .en     (pm_push_en),
      .test_en(test_mode),
      .gclk   (gated_clk)
  );

  // Input registers. An arm is taken only if push is enabled and quiesce is
  // low in the cycle in which it arrives.
  always @(posedge clk) begin
    if (!rst_n) begin
      arm_valid_reg   <= 1'b0;
      kill_valid_reg  <= 1'b0;
      rpt_valid_reg   <= 1'b0;
      remote_read_reg <= 1'b0;
    end else begin
      arm_valid_reg   <= dir_push_arm_valid && cfg_push_en && !pm_quiesce;
      kill_valid_reg  <= ht_push_kill_valid;
      rpt_valid_reg   <= ht_push_rpt_valid;
      remote_read_reg <= ev_ht_remote_read;
    end
  end

  always @(posedge clk) begin
    if (dir_push_arm_valid) begin
      arm_addr_reg   <= dir_push_arm_addr;
      arm_writer_reg <= dir_push_arm_writer;
      arm_reader_reg <= dir_push_arm_reader;
    end
    if (ht_push_kill_valid) begin
      kill_addr_reg <= ht_push_kill_addr;
      kill_late_reg <= ht_push_kill_late;
    end
    if (ht_push_rpt_valid) begin
      rpt_kind_reg   <= ht_push_rpt_kind;
      rpt_reader_reg <= ht_push_rpt_reader;
    end
  end

  glc_push_adapt u_adapt (
      .clk                (clk),
      .gated_clk          (gated_clk),
      .rst_n              (rst_n),
      .rpt_valid          (rpt_valid_reg),
      .rpt_kind           (rpt_kind_reg),
      .rpt_reader         (rpt_reader_reg),
      .remote_read        (remote_read_reg),
      .taken              (taken),
      .taken_reader       (issue_reader_reg),
      .now                (now_reg),
      .arm_reader         (arm_reader_reg),
      .late_kill_valid    (late_kill_valid_reg),
      .late_kill_reader   (late_kill_reader_reg),
      .armed_count        (valid_count),
      .issue_valid        (issue_valid_reg),
      .cfg_push_delay_min (cfg_push_delay_min),
      .cfg_push_delay_max (cfg_push_delay_max),
      .cfg_push_delay_step(cfg_push_delay_step),
      .cfg_throttle_cap   (cfg_throttle_cap),
      .cfg_throttle_leak  (cfg_throttle_leak),
      .arm_deadline       (deadline_new),
      .throttle_block     (throttle_block),
      .bucket             (bucket),
      .committed          (committed),
      .charged            (charged),
      .flight             (flight)
  );

  // Handshake. Quiesce arrives late from the power manager, so it only
  // holds the offer off at once and drops every slot at the end of the
  // next cycle, which also clears whatever the issue register took meanwhile.
  wire drop_all = quiesce_seen_reg;
  assign push_ht_req_valid = issue_valid_reg && !pm_quiesce && !drop_all;
  assign taken = push_ht_req_valid && push_ht_req_ready;

  // Tag and deadline compares, and the slot under issue
  wire [S-1:0] issuing;
  wire [S-1:0] arm_hit;
  wire [S-1:0] kill_hit;
  wire [S-1:0] deadline_hit;
  genvar i;
  genvar j;
  generate
    for (i = 0; i < S; i = i + 1) begin : g_cmp
      localparam [SW-1:0] SLOT = i;
      assign issuing[i] = issue_valid_reg && (issue_slot_reg == SLOT);
      assign arm_hit[i] = valid_reg[i] && (addr_reg[i*AW+:AW] == arm_addr_reg);
      assign kill_hit[i] = valid_reg[i] && (addr_reg[i*AW+:AW] == kill_addr_reg);
      assign deadline_hit[i] = valid_reg[i] && !due_reg[i] && !issuing[i] &&
          (deadline_reg[i*TW+:TW] == now_reg);
    end
  endgenerate

  // Arm: re-arm the slot holding the line, else take the lowest free slot
  wire arm_request = arm_valid_reg;
  wire arm_take = arm_request && !drop_all;
  wire arm_match = |arm_hit;
  wire [S-1:0] free_slots = ~valid_reg;
  wire [S-1:0] free_first = free_slots & ~(free_slots - 1'b1);
  wire [S-1:0] rearm_slot = {S{arm_request}} & arm_hit & ~issuing;
  wire [S-1:0] kill_slot = {S{kill_valid_reg}} & kill_hit & ~issuing & ~rearm_slot;
  wire [S-1:0] arm_slot = {S{arm_request && !arm_match}} & free_first;
  wire [S-1:0] rearm = rearm_slot & {S{!drop_all}};
  wire [S-1:0] arm_new = arm_slot & {S{!drop_all}};
  wire [S-1:0] kill = kill_slot & {S{!drop_all}};
  wire arm_lost = arm_take && !arm_match && !(|free_slots);

  // Oldest due slot, from registered state only
  wire [ S-1:0] oldest;
  generate
    for (i = 0; i < S; i = i + 1) begin : g_oldest
      wire [S-1:0] ahead;
      for (j = 0; j < S; j = j + 1) begin : g_ahead
        if (j == i) begin : g_self
          assign ahead[j] = 1'b0;
        end else begin : g_other
          assign ahead[j] = due_reg[j] && older_reg[j*S+i];
        end
      end
      assign oldest[i] = due_reg[i] && !(|ahead);
    end
  endgenerate

  // Issue decision. The oldest due slot goes into the issue register while
  // the throttle has room, and is dropped otherwise once the issue register
  // is empty, so that the tracker's ready does not reach the drop count. A
  // pick that is killed or re-armed in the same cycle waits. The register
  // counts as free on the tracker's ready alone: under quiesce a load can
  // then replace an offer that was held off, and both slots are dropped in
  // the next cycle.
  wire issue_free = !issue_valid_reg || push_ht_req_ready;
  wire pick_free = (|oldest) && !(|(oldest & (rearm_slot | kill_slot)));
  wire load = pick_free && issue_free && !drop_all && !throttle_block;
  wire throttle_slot = pick_free && !issue_valid_reg && throttle_block;
  wire throttle_drop = throttle_slot && !drop_all;

  // A slot falls due in the cycle after its compare, unless it is re-armed,
  // killed or dropped in that cycle
  wire [S-1:0] new_due = match_reg & ~rearm & ~kill & {S{!drop_all}};

  // Compares of this cycle, for slots that nothing writes or frees now
  wire [S-1:0] match_next = deadline_hit & ~rearm & ~arm_new & ~kill_slot & {S{!drop_all}};

  reg [SW-1:0] pick_slot;
  reg [AW-1:0] pick_addr;
  reg [KW-1:0] pick_writer;
  reg [KW-1:0] pick_reader;
  integer k;
  always @(*) begin
    pick_slot   = {SW{1'b0}};
    pick_addr   = {AW{1'b0}};
    pick_writer = {KW{1'b0}};
    pick_reader = {KW{1'b0}};
    for (k = 0; k < S; k = k + 1) begin
      pick_slot   = pick_slot | ({SW{oldest[k]}} & k[SW-1:0]);
      pick_addr   = pick_addr | ({AW{oldest[k]}} & addr_reg[k*AW+:AW]);
      pick_writer = pick_writer | ({KW{oldest[k]}} & writer_reg[k*KW+:KW]);
      pick_reader = pick_reader | ({KW{oldest[k]}} & reader_reg[k*KW+:KW]);
    end
  end

  // A late kill shortens its consumer's delay as a LATE report would. A slot
  // that has already fallen due met its deadline before the read, so its
  // kill leaves the delay alone.
  wire [S-1:0] late_kill = kill & ~due_reg & {S{kill_late_reg}};

  reg [KW-1:0] kill_reader;
  always @(*) begin
    kill_reader = {KW{1'b0}};
    for (k = 0; k < S; k = k + 1) kill_reader = kill_reader | ({KW{kill[k]}} & reader_reg[k*KW+:KW]);
  end

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      late_kill_valid_reg <= 1'b0;
    end else begin
      late_kill_valid_reg <= |late_kill;
    end
  end

  always @(posedge gated_clk) begin
    late_kill_reader_reg <= kill_reader;
  end

  // Slots
  generate
    for (i = 0; i < S; i = i + 1) begin : g_slot
      always @(posedge gated_clk) begin
        if (!rst_n) begin
          valid_reg[i] <= 1'b0;
          due_reg[i]   <= 1'b0;
        end else if (drop_all) begin
          valid_reg[i] <= 1'b0;
          due_reg[i]   <= 1'b0;
        end else if (arm_new[i]) begin
          valid_reg[i] <= 1'b1;
          due_reg[i]   <= 1'b0;
        end else if (rearm[i]) begin
          due_reg[i] <= 1'b0;
        end else if (kill[i] || (issuing[i] && taken) || (throttle_drop && oldest[i])) begin
          valid_reg[i] <= 1'b0;
          due_reg[i]   <= 1'b0;
        end else if (load && oldest[i]) begin
          due_reg[i] <= 1'b0;
        end else if (new_due[i]) begin
          due_reg[i] <= 1'b1;
        end
      end

      // Payload needs no reset, valid_reg guards it
      always @(posedge gated_clk) begin
        if (arm_new[i]) begin
          addr_reg[i*AW+:AW] <= arm_addr_reg;
        end
        if (arm_new[i] || rearm[i]) begin
          writer_reg[i*KW+:KW]   <= arm_writer_reg;
          reader_reg[i*KW+:KW]   <= arm_reader_reg;
          deadline_reg[i*TW+:TW] <= deadline_new;
        end
      end

      // Expiry order: a slot that falls due is behind every slot already
      // due, and ahead of higher-numbered slots due in the same cycle
      for (j = 0; j < S; j = j + 1) begin : g_age
        if (j != i) begin : g_pair
          always @(posedge gated_clk) begin
            if (!rst_n) begin
              older_reg[i*S+j] <= 1'b0;
            end else if (new_due[j]) begin
              older_reg[i*S+j] <= due_reg[i] || (new_due[i] && (i < j));
            end else if (new_due[i]) begin
              older_reg[i*S+j] <= 1'b0;
            end
          end
        end else begin : g_diag
          always @(posedge gated_clk) begin
            older_reg[i*S+j] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Count and compares run while the gate is closed. A compare result
  // opens the gate in the next cycle, in which its slot falls due.
  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg          <= {TW{1'b0}};
      match_reg        <= {S{1'b0}};
      arm_lost_reg     <= 1'b0;
      quiesce_seen_reg <= 1'b0;
    end else begin
      now_reg          <= now_reg + 1'b1;
      match_reg        <= match_next;
      arm_lost_reg     <= arm_lost;
      quiesce_seen_reg <= pm_quiesce;
    end
  end

  // Issue register
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else if (drop_all) begin
      issue_valid_reg <= 1'b0;
    end else if (load) begin
      issue_valid_reg <= 1'b1;
    end else if (taken) begin
      issue_valid_reg <= 1'b0;
    end
  end

  always @(posedge gated_clk) begin
    if (load) begin
      issue_slot_reg   <= pick_slot;
      issue_addr_reg   <= pick_addr;
      issue_writer_reg <= pick_writer;
      issue_reader_reg <= pick_reader;
    end
  end

  assign push_ht_req_addr   = issue_addr_reg;
  assign push_ht_req_writer = issue_writer_reg;
  assign push_ht_req_reader = issue_reader_reg;

  // Drop count, one event a cycle. Quiesce can free every slot at once, so
  // the drops wait in a counter and are reported over the next cycles.
  glc_push_count #(
      .N (S),
      .CW(PW)
  ) u_count (
      .bits (valid_reg),
      .count(valid_count)
  );

  // Both sums are formed before quiesce picks one, so that quiesce only
  // drives the last multiplexer
  wire report_drop = drop_pending_reg != {PW{1'b0}};
  wire [PW-1:0] pending_left = drop_pending_reg - {{(PW - 1) {1'b0}}, report_drop};
  wire [PW-1:0] pending_quiesce = pending_left + valid_count;
  wire [PW-1:0] pending_run = pending_left + {{(PW - 1) {1'b0}}, |kill_slot} +
      {{(PW - 1) {1'b0}}, throttle_slot};

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      drop_pending_reg <= {PW{1'b0}};
    end else if (drop_all) begin
      drop_pending_reg <= pending_quiesce;
    end else begin
      drop_pending_reg <= pending_run;
    end
  end

  assign ev_push_dropped = report_drop;
  assign ev_push_arm_lost = arm_lost_reg;
  assign push_idle = !(|valid_reg) && !report_drop;
  assign push_busy = (|due_reg) || issue_valid_reg || report_drop;
  // The quiesce drop comes a cycle after pm_quiesce, so the engine asks for
  // that cycle itself when a one-cycle quiesce has already ended
  assign push_wake = {
    arm_valid_reg,
    kill_valid_reg,
    rpt_valid_reg || remote_read_reg,
    (|match_reg) || (drop_all && !push_idle)
  };

endmodule
