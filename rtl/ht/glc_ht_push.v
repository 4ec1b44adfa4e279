// Home tracker reports to the push engine.
// Push outcomes arrive from four places (PushData leaving, the directory's
// cancel, the RSP channel and the DAT channel), each registered into its own
// small queue, and one report a cycle leaves by round robin. Disarm requests
// from back-invalidations and from ownership grants merge the same way.

`include "glc_defines.vh"

module glc_ht_push (
    input clk,
    input rst_n,

    input issued_valid,
    input [`GLC_SOCK_W-1:0] issued_reader,
    input cancel_valid,
    input cancel_late,
    input [`GLC_SOCK_W-1:0] cancel_reader,
    input rsp_valid,
    input [`GLC_PUSH_RPT_W-1:0] rsp_kind,
    input [`GLC_SOCK_W-1:0] rsp_reader,
    input dat_valid,
    input [`GLC_PUSH_RPT_W-1:0] dat_kind,
    input [`GLC_SOCK_W-1:0] dat_reader,

    input victim_valid,
    input [`GLC_LADDR_W-1:0] victim_addr,
    input disarm_valid,
    input [`GLC_LADDR_W-1:0] disarm_addr,
    input disarm_late,

    output ht_push_rpt_valid,
    output [`GLC_PUSH_RPT_W-1:0] ht_push_rpt_kind,
    output [`GLC_SOCK_W-1:0] ht_push_rpt_reader,
    output ht_push_kill_valid,
    output [`GLC_LADDR_W-1:0] ht_push_kill_addr,
    output ht_push_kill_late,
    output ev_push_issued,
    output idle
);

  localparam SOCK_W = `GLC_SOCK_W;
  localparam RPT_W = `GLC_PUSH_RPT_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam EVENT_W = RPT_W + SOCK_W;
  localparam SOURCES = 4;
  localparam KILL_W = LADDR_W + 1;

  // Events, registered as they arrive
  reg [SOURCES-1:0] event_valid_reg;
  reg [SOURCES*EVENT_W-1:0] event_reg;
  reg [1:0] kill_valid_in_reg;
  reg [2*KILL_W-1:0] kill_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg   <= {SOURCES{1'b0}};
      kill_valid_in_reg <= 2'b00;
    end else begin
      event_valid_reg   <= {dat_valid, rsp_valid, cancel_valid, issued_valid};
      kill_valid_in_reg <= {disarm_valid, victim_valid};
    end
  end

  always @(posedge clk) begin
    event_reg <= {
      dat_kind,
      dat_reader,
      rsp_kind,
      rsp_reader,
      cancel_late ? `GLC_PUSH_RPT_LATE : `GLC_PUSH_RPT_CANCELLED,
      cancel_reader,
      `GLC_PUSH_RPT_ISSUED,
      issued_reader
    };
    kill_in_reg <= {disarm_late, disarm_addr, 1'b0, victim_addr};
  end

  // One queue per source
  wire [SOURCES-1:0] queue_in_ready;
  wire [SOURCES-1:0] queue_valid;
  wire [SOURCES*EVENT_W-1:0] queue_data;
  wire [SOURCES-1:0] queue_grant;
  wire [SOURCES*2-1:0] queue_count;

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_queue
      glc_fifo #(
          .DEPTH(2),
          .WIDTH(EVENT_W)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(event_valid_reg[source]),
          .in_ready(queue_in_ready[source]),
          .in_data(event_reg[source*EVENT_W+:EVENT_W]),
          .out_valid(queue_valid[source]),
          .out_ready(queue_grant[source]),
          .out_data(queue_data[source*EVENT_W+:EVENT_W]),
          .count(queue_count[source*2+:2])
      );
    end
  endgenerate

  glc_arb_rr #(
      .N(SOURCES)
  ) u_report_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(queue_valid),
      .advance(|queue_valid),
      .grant(queue_grant)
  );

  reg [EVENT_W-1:0] report_pick;
  integer pick_index;
  always @(*) begin
    report_pick = {EVENT_W{1'b0}};
    for (pick_index = 0; pick_index < SOURCES; pick_index = pick_index + 1) begin
      if (queue_grant[pick_index]) report_pick = queue_data[pick_index*EVENT_W+:EVENT_W];
    end
  end

  reg report_valid_reg;
  reg [EVENT_W-1:0] report_reg;

  always @(posedge clk) begin
    if (!rst_n) report_valid_reg <= 1'b0;
    else report_valid_reg <= |queue_valid;
  end

  always @(posedge clk) begin
    if (|queue_valid) report_reg <= report_pick;
  end

  assign ht_push_rpt_valid = report_valid_reg;
  assign ht_push_rpt_kind = report_reg[SOCK_W+:RPT_W];
  assign ht_push_rpt_reader = report_reg[0+:SOCK_W];

  // PushData sent
  assign ev_push_issued = event_valid_reg[0];

  // Disarm requests
  wire [1:0] kill_in_ready;
  wire [1:0] kill_queue_valid;
  wire [2*KILL_W-1:0] kill_queue_data;
  wire [1:0] kill_grant;
  wire [3:0] kill_count;

  genvar kill_source;
  generate
    for (kill_source = 0; kill_source < 2; kill_source = kill_source + 1) begin : g_kill
      glc_fifo #(
          .DEPTH(2),
          .WIDTH(KILL_W)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(kill_valid_in_reg[kill_source]),
          .in_ready(kill_in_ready[kill_source]),
          .in_data(kill_in_reg[kill_source*KILL_W+:KILL_W]),
          .out_valid(kill_queue_valid[kill_source]),
          .out_ready(kill_grant[kill_source]),
          .out_data(kill_queue_data[kill_source*KILL_W+:KILL_W]),
          .count(kill_count[kill_source*2+:2])
      );
    end
  endgenerate

  glc_arb_rr #(
      .N(2)
  ) u_kill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(kill_queue_valid),
      .advance(|kill_queue_valid),
      .grant(kill_grant)
  );

  reg kill_valid_reg;
  reg [LADDR_W-1:0] kill_addr_reg;
  reg kill_late_reg;

  always @(posedge clk) begin
    if (!rst_n) kill_valid_reg <= 1'b0;
    else kill_valid_reg <= |kill_queue_valid;
  end

  always @(posedge clk) begin
    if (|kill_queue_valid) begin
      {kill_late_reg, kill_addr_reg} <= kill_grant[1] ? kill_queue_data[KILL_W+:KILL_W] :
          kill_queue_data[0+:KILL_W];
    end
  end

  assign ht_push_kill_valid = kill_valid_reg;
  assign ht_push_kill_addr = kill_addr_reg;
  assign ht_push_kill_late = kill_late_reg;

  assign idle = !(|event_valid_reg) && !(|queue_valid) && !report_valid_reg &&
      !(|kill_valid_in_reg) && !(|kill_queue_valid) && !kill_valid_reg;

endmodule
