// Router input port checks

`include "glc_defines.vh"

module glc_rtr_in_sva #(
    parameter INJECT = 0,
    parameter LANE   = 0
) (
    input clk,
    input rst_n,
    input in_valid,
    input [`GLC_RFLIT_W-1:0] in_flit,
    input req_valid,
    input grant,
    input bypass,
    input [`GLC_VC_W-1:0] pick_vc,
    input [`GLC_VC_W-1:0] in_vc,
    input [`GLC_NVC-1:0] queued,
    input [`GLC_NVC-1:0] queued_pick,
    input [`GLC_NVC-1:0] pop_reg,
    input [`GLC_BUF_IDX_W:0] free_count_reg,
    input [`GLC_BUF_IDX_W-1:0] free_head_reg,
    input [`GLC_BUF_IDX_W-1:0] free_tail_reg,
    input [`GLC_NVC*(`GLC_BUF_IDX_W+1)-1:0] counts,
    input [`GLC_NVC*`GLC_BUF_IDX_W-1:0] heads,
    input [`GLC_NVC*`GLC_BUF_IDX_W-1:0] tails,
    input in_head,
    input free_valid,
    input [`GLC_NPORT-1:0] req_to,
    input [`GLC_NVC*`GLC_NVC-1:0] older,
    input [`GLC_NVC-1:0] arrived,
    input [`GLC_NVC-1:0] arrive_reg,
    input [`GLC_NVC-1:0] arrive_advance_reg
);

  localparam CNT_W = `GLC_BUF_IDX_W + 1;
  localparam IDX_W = `GLC_BUF_IDX_W;

  wire [`GLC_HDR_W-1:0] hdr = in_flit[`GLC_FL_HDR];
  wire unload = grant && queued[pick_vc];

  // Sum of every queue and the free list
  logic [CNT_W+3:0] total;
  always_comb begin
    total = (CNT_W + 4)'(free_count_reg);
    for (int v = 0; v < `GLC_NVC; v++) total += (CNT_W + 4)'(counts[v*CNT_W+:CNT_W]);
  end

  // Data packets are two flits, head then body, on their VC
  logic [`GLC_NVC-1:0] body_due_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) body_due_reg <= '0;
    else if (in_valid) body_due_reg[in_vc] <= in_vc[`GLC_CLASS_W-1:0] == `GLC_CLASS_DAT && in_head;
  end

  // Flits that arrived and whose credit has not gone back yet
  logic [CNT_W+3:0] held_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) held_reg <= '0;
    else held_reg <= held_reg + (CNT_W + 4)'(in_valid) - (CNT_W + 4)'(free_valid);
  end

  // Whole packets in order, the sender keeps to its credits, and an output
  // grants only a request
  m_packet_order :
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_head != body_due_reg[in_vc]);
  m_credit_rule :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> held_reg - (CNT_W + 4)'(free_valid) < (CNT_W + 4)'(`GLC_BUF_FLITS));
  m_grant_req :
  assume property (@(posedge clk) disable iff (!rst_n) grant |-> req_valid);

  // Grants and buffer use
  a_held_track :
  assert property (@(posedge clk) disable iff (!rst_n) total - (CNT_W + 4)'(free_count_reg) == held_reg);
  a_req_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_to) && (req_to != '0) == req_valid);

  // The age marks order every marked VC strictly, and every VC with a flit
  // waiting is marked, so the oldest eligible VC is unique
  logic [`GLC_NVC-1:0] marked_reg;
  wire [`GLC_NVC-1:0] marked = marked_reg | arrived;
  always_ff @(posedge clk) begin
    if (!rst_n) marked_reg <= '0;
    else marked_reg <= marked;
  end

  logic order_broken;
  logic order_cycle;
  logic [`GLC_NVC-1:0] waiting;
  always_comb begin
    order_broken = 1'b0;
    order_cycle  = 1'b0;
    for (int i = 0; i < `GLC_NVC; i++) begin
      waiting[i] = counts[i*CNT_W+:CNT_W] != 0;
      for (int j = 0; j < `GLC_NVC; j++) begin
        if (i != j) begin
          if (older[i*`GLC_NVC+j] && older[j*`GLC_NVC+i]) order_broken = 1'b1;
          if (marked[i] && marked[j] && !older[i*`GLC_NVC+j] && !older[j*`GLC_NVC+i]) order_broken = 1'b1;
          for (int k = 0; k < `GLC_NVC; k++) begin
            if (k != i && k != j && marked[i] && marked[j] && marked[k] &&
                older[i*`GLC_NVC+j] && older[j*`GLC_NVC+k] && !older[i*`GLC_NVC+k])
              order_cycle = 1'b1;
          end
        end
      end
    end
  end

  a_order_strict :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken);
  a_order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) !order_cycle);
  a_waiting_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting & ~marked) == '0);
  a_body_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (body_due_reg & ~marked) == '0);
  a_arrive_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arrive_reg) && $onehot0(arrive_advance_reg));
  // An arrival takes the free head, or the slot released in the same cycle
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> free_count_reg != 0 || pop_reg != 0);
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop_reg));
  a_bypass_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> in_valid && in_vc == pick_vc && !queued[pick_vc]);
  // The queued VCs are strictly ordered by age, so the oldest is unique
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queued_pick));
  a_unload_queued :
  assert property (@(posedge clk) disable iff (!rst_n) unload |-> queued[pick_vc]);

  // List sanity
  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) total == (CNT_W + 4)'(`GLC_BUF_FLITS));
  a_free_single :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_reg == 1 |-> free_head_reg == free_tail_reg);

  genvar v;
  generate
    for (v = 0; v < `GLC_NVC; v = v + 1) begin : g_vc
      a_pop_queued :
      assert property (@(posedge clk) disable iff (!rst_n) pop_reg[v] |-> counts[v*CNT_W+:CNT_W] != 0);
      a_queue_single :
      assert property (@(posedge clk) disable iff (!rst_n)
          counts[v*CNT_W+:CNT_W] == 1 |-> heads[v*IDX_W+:IDX_W] == tails[v*IDX_W+:IDX_W]);
    end
  endgenerate

  // Injection lane k carries set-0 flits for link k only
  generate
    if (INJECT != 0) begin : g_inject
      a_inject_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid |-> hdr[`GLC_H_LA_PORT] == LANE[`GLC_PORT_W-1:0] && !hdr[`GLC_H_SET]);
    end
  endgenerate

endmodule

bind glc_rtr_in glc_rtr_in_sva #(
    .INJECT(INJECT),
    .LANE  (LANE)
) u_rtr_in_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_flit(in_flit),
    .req_valid(req_valid),
    .grant(grant),
    .bypass(bypass),
    .pick_vc(pick_vc),
    .in_vc(in_vc),
    .queued(queued),
    .queued_pick(queued_pick),
    .pop_reg(pop_reg),
    .free_count_reg(free_count_reg),
    .free_head_reg(free_head_reg),
    .free_tail_reg(free_tail_reg),
    .counts({
      count_reg[7],
      count_reg[6],
      count_reg[5],
      count_reg[4],
      count_reg[3],
      count_reg[2],
      count_reg[1],
      count_reg[0]
    }),
    .heads({
      head_reg[7],
      head_reg[6],
      head_reg[5],
      head_reg[4],
      head_reg[3],
      head_reg[2],
      head_reg[1],
      head_reg[0]
    }),
    .in_head(in_head),
    .free_valid(free_valid),
    .req_to(req_to),
    .older(u_vc_arb.older),
    .arrived(u_vc_arb.arrived),
    .arrive_reg(u_vc_arb.arrive_reg),
    .arrive_advance_reg(u_vc_arb.arrive_advance_reg),
    .tails({
      tail_reg[7],
      tail_reg[6],
      tail_reg[5],
      tail_reg[4],
      tail_reg[3],
      tail_reg[2],
      tail_reg[1],
      tail_reg[0]
    })
);
