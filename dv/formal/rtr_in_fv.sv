// Router input proof: buffer slots, list counts and the VC pick

`include "glc_defines.vh"

module glc_rtr_in_fv (
    input clk,
    input rst_n,
    input in_valid,
    input [`GLC_VC_W-1:0] in_vc,
    input in_head,
    input req_valid,
    input [`GLC_NPORT-1:0] req_to,
    input grant,
    input free_valid,
    input [`GLC_NVC-1:0] queued_pick,
    input [`GLC_NVC-1:0] pop_reg,
    input [`GLC_BUF_IDX_W:0] free_count_reg,
    input [`GLC_NVC*(`GLC_BUF_IDX_W+1)-1:0] counts
);

  localparam CNT_W = `GLC_BUF_IDX_W + 1;
  localparam SUM_W = CNT_W + 4;
  localparam [SUM_W-1:0] DEPTH = `GLC_BUF_FLITS;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) m_reset_first : assume (!rst_n);

  // Flits that arrived and whose credit has not gone back yet
  reg [SUM_W-1:0] held_reg;
  always @(posedge clk) begin
    if (!rst_n) held_reg <= '0;
    else held_reg <= held_reg + in_valid - free_valid;
  end

  reg [SUM_W-1:0] queued_total;
  integer v;
  always @(*) begin
    queued_total = '0;
    for (v = 0; v < `GLC_NVC; v = v + 1) queued_total = queued_total + counts[v*CNT_W+:CNT_W];
  end

  // Data packets are two flits, head then body, on their VC
  reg [`GLC_NVC-1:0] body_due_reg;
  wire in_data = in_vc[`GLC_CLASS_W-1:0] == `GLC_CLASS_DAT;
  always @(posedge clk) begin
    if (!rst_n) body_due_reg <= '0;
    else if (in_valid) body_due_reg[in_vc] <= in_data && in_head;
  end

  // Interface rules: whole packets in order, the sender keeps to its
  // credits, and an output grants only a request
  always @(posedge clk) begin
    if (rst_n) begin
      m_packet_order : assume (!in_valid || in_head != body_due_reg[in_vc]);
      m_credit_rule : assume (!in_valid || held_reg - free_valid < DEPTH);
      m_grant_req : assume (!grant || req_valid);
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || free_count_reg != 0 || pop_reg != 0);
  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total + free_count_reg == DEPTH);
  a_held_track :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total == held_reg);
  a_req_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) (req_to & (req_to - 1'b1)) == '0 && (req_to != '0) == req_valid);
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_reg & (pop_reg - 1'b1)) == '0);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (queued_pick & (queued_pick - 1'b1)) == '0);

  genvar g;
  generate
    for (g = 0; g < `GLC_NVC; g = g + 1) begin : g_vc
      a_pop_queued :
      assert property (@(posedge clk) disable iff (!rst_n) !pop_reg[g] || counts[g*CNT_W+:CNT_W] != 0);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      c_full : cover (free_count_reg == 0 && in_valid);
      c_two_queued : cover ((counts[CNT_W-1:0] != 0) && (counts[2*CNT_W+:CNT_W] != 0) && grant);
    end
  end

endmodule

bind glc_rtr_in glc_rtr_in_fv u_rtr_in_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_vc         (in_vc),
    .in_head       (in_head),
    .req_valid     (req_valid),
    .req_to        (req_to),
    .grant         (grant),
    .free_valid    (free_valid),
    .queued_pick   (queued_pick),
    .pop_reg       (pop_reg),
    .free_count_reg(free_count_reg),
    .counts        ({count_reg[7], count_reg[6], count_reg[5], count_reg[4],
                     count_reg[3], count_reg[2], count_reg[1], count_reg[0]})
);
