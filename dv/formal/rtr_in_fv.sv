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
    input [`GLC_NVC*(`GLC_BUF_IDX_W+1)-1:0] counts,
    input [`GLC_NVC*`GLC_NVC-1:0] older,
    input [`GLC_NVC-1:0] arrived,
    input [`GLC_NVC-1:0] arrive_reg,
    input [`GLC_NVC-1:0] arrive_advance_reg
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

  // VCs that have had an age mark since reset
  localparam NVC = `GLC_NVC;
  reg [NVC-1:0] marked_reg;
  wire [NVC-1:0] marked = marked_reg | arrived;
  always @(posedge clk) begin
    if (!rst_n) marked_reg <= '0;
    else marked_reg <= marked;
  end

  // The age marks order every marked VC strictly, and every VC with a flit
  // waiting is marked, so the oldest eligible VC is unique
  wire [NVC*NVC-1:0] order_broken;
  wire [NVC*NVC*NVC-1:0] order_cycle;
  genvar i;
  genvar j;
  genvar k;
  generate
    for (i = 0; i < NVC; i = i + 1) begin : g_first
      for (j = 0; j < NVC; j = j + 1) begin : g_second
        if (i != j) begin : g_pair
          assign order_broken[i*NVC+j] = (older[i*NVC+j] && older[j*NVC+i]) ||
              (marked[i] && marked[j] && !older[i*NVC+j] && !older[j*NVC+i]);
        end else begin : g_self
          assign order_broken[i*NVC+j] = 1'b0;
        end
        for (k = 0; k < NVC; k = k + 1) begin : g_third
          if (i != j && j != k && i != k) begin : g_triple
            assign order_cycle[(i*NVC+j)*NVC+k] = marked[i] && marked[j] && marked[k] &&
                older[i*NVC+j] && older[j*NVC+k] && !older[i*NVC+k];
          end else begin : g_none
            assign order_cycle[(i*NVC+j)*NVC+k] = 1'b0;
          end
        end
      end
    end
  endgenerate

  wire [NVC-1:0] waiting;
  generate
    for (i = 0; i < NVC; i = i + 1) begin : g_wait
      assign waiting[i] = counts[i*CNT_W+:CNT_W] != 0;
    end
  endgenerate

  a_order_strict :
  assert property (@(posedge clk) disable iff (!rst_n) order_broken == '0);
  a_order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) order_cycle == '0);
  a_waiting_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting & ~marked) == '0);
  a_body_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (body_due_reg & ~marked) == '0);
  a_arrive_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arrive_reg & (arrive_reg - 1'b1)) == '0 && (arrive_advance_reg & (arrive_advance_reg - 1'b1)) == '0);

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
                     count_reg[3], count_reg[2], count_reg[1], count_reg[0]}),
    .older             (u_vc_arb.older),
    .arrived           (u_vc_arb.arrived),
    .arrive_reg        (u_vc_arb.arrive_reg),
    .arrive_advance_reg(u_vc_arb.arrive_advance_reg)
);
