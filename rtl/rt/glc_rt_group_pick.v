// Round-robin pick among N requesters in two levels. Each of four groups of
// N/4 holds its own winner in registers, as the flat pick does, and a second
// round-robin over the four held winners gives one winner a cycle, so the
// wide pick stays out of the cycle that uses it. The second level chooses by
// the held valid flags alone. A chosen winner whose request has dropped is
// not given out in that cycle and its group picks again, so it is never used.
// With LATE set, a group does not pick again in the cycle its winner is taken.
// The taken winner's request must then drop in the next cycle, which makes it
// stale, and a skipped winner's group picks again a cycle later. The take then
// reaches only the second level, at the cost of a cycle between two winners
// of one group.
module glc_rt_group_pick #(
    parameter N = 256,
    parameter W = 8,
    parameter P = 1,
    parameter LATE = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire [    N*P-1:0] data,
    input  wire               advance,
    input  wire               skip,
    output wire               valid,
    output wire [      W-1:0] index,
    output wire [      P-1:0] picked,
    // The second level's choice and the held winners, for checks that the
    // user makes on all four before the choice
    output wire [        3:0] choice,
    output wire [    4*P-1:0] group_data,
    output wire [4*(W-2)-1:0] group_low
);

  localparam GROUPS = 4;
  localparam GN = N / GROUPS;
  localparam GW = W - 2;

  wire [GROUPS-1:0] group_valid;
  wire [GROUPS-1:0] group_live;
  wire [GROUPS-1:0] group_advance;
  wire [GROUPS-1:0] grant;
  wire [GW-1:0] group_index[0:GROUPS-1];
  wire [P-1:0] group_picked[0:GROUPS-1];

  // First level
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GN-1:0] group_req = req[g*GN+:GN];
      wire [GN-1:0] held;

      glc_rt_pick #(
          .N(GN),
          .W(GW),
          .P(P)
      ) u_pick (
          .clk(clk),
          .rst_n(rst_n),
          .req(group_req),
          .data(data[g*GN*P+:GN*P]),
          .advance(group_advance[g]),
          .valid(group_valid[g]),
          .index(group_index[g]),
          .picked(group_picked[g]),
          .held(held)
      );

      assign group_live[g] = group_valid[g] && (|(group_req & held));

      if (LATE) begin : g_late
        reg skip_reg;
        always @(posedge clk) begin
          if (!rst_n) begin
            skip_reg <= 1'b0;
          end else begin
            skip_reg <= skip && grant[g] && !group_advance[g];
          end
        end
        assign group_advance[g] = skip_reg || (group_valid[g] && !group_live[g]);
      end else begin : g_now
        assign group_advance[g] = (advance && grant[g]) || (group_valid[g] && !group_live[g]);
      end
    end
  endgenerate

  // Second level
  glc_arb_rr #(
      .N(GROUPS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(group_valid),
      .advance(advance),
      .grant(grant)
  );

  reg [GW-1:0] sel_index;
  reg [1:0] sel_group;
  reg [P-1:0] sel_picked;
  integer n;
  always @(*) begin
    sel_index  = {GW{1'b0}};
    sel_group  = 2'd0;
    sel_picked = {P{1'b0}};
    for (n = 0; n < GROUPS; n = n + 1) begin
      if (grant[n]) begin
        sel_index  = sel_index | group_index[n];
        sel_group  = sel_group | n[1:0];
        sel_picked = sel_picked | group_picked[n];
      end
    end
  end

  assign valid  = |(grant & group_live);
  assign choice = grant;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_out
      assign group_data[g*P+:P]  = group_picked[g];
      assign group_low[g*GW+:GW] = group_index[g];
    end
  endgenerate
  assign index  = {sel_group, sel_index};
  assign picked = sel_picked;

endmodule
