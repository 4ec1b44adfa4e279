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
    input [`GLC_NVC*`GLC_BUF_IDX_W-1:0] tails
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

  // Grants and buffer use
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> req_valid);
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
