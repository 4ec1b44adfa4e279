// Router allocation checks

`include "glc_defines.vh"

module glc_rtr_sva (
    input clk,
    input rst_n,
    input [`GLC_NLINK*`GLC_NPORT-1:0] link_gnt,
    input [`GLC_NLINK-1:0] ej_gnt,
    input [2*`GLC_NLINK-1:0] in_grant,
    input [2*`GLC_NLINK-1:0] win_valid,
    input [2*`GLC_NLINK-1:0] req_head,
    input [2*`GLC_NLINK-1:0] req_tail,
    input [2*`GLC_NLINK-1:0] req_two,
    input [2*`GLC_NLINK*`GLC_VC_W-1:0] req_out_vc,
    input [2*`GLC_NLINK*`GLC_NVC-1:0] out_held,
    input [2*`GLC_NLINK*`GLC_NVC-1:0] out_fits_one,
    input [2*`GLC_NLINK*`GLC_NVC-1:0] out_fits_two,
    input [`GLC_NLINK-1:0] link_rtr_stall,
    input [`GLC_NLINK-1:0] rtr_link_valid,
    input [`GLC_NLINK-1:0] rtr_msg_ej_valid,
    input [2*`GLC_NLINK-1:0] out_valid_reg,
    input rtr_idle
);

  localparam NLINK = `GLC_NLINK;
  localparam NVC = `GLC_NVC;
  localparam VC_W = `GLC_VC_W;
  localparam NPORT = `GLC_NPORT;

  // Winner fields, selected from the requests by the grants
  logic [2*NLINK-1:0] win_head;
  logic [2*NLINK-1:0] win_tail;
  logic [2*NLINK-1:0] win_two;
  logic [2*NLINK*VC_W-1:0] win_out_vc;

  always_comb begin
    win_head = '0;
    win_tail = '0;
    win_two = '0;
    win_out_vc = '0;
    for (int o = 0; o < NLINK; o++) begin
      for (int s = 0; s < NPORT; s++) begin
        automatic int src = s < NLINK ? s : NLINK + o;
        if (link_gnt[o*NPORT+s]) begin
          win_head[o] |= req_head[src];
          win_tail[o] |= req_tail[src];
          win_two[o] |= req_two[src];
          win_out_vc[o*VC_W+:VC_W] |= req_out_vc[src*VC_W+:VC_W];
        end
      end
      win_head[NLINK+o] = req_head[o];
      win_tail[NLINK+o] = req_tail[o];
      win_two[NLINK+o] = req_two[o];
      win_out_vc[(NLINK+o)*VC_W+:VC_W] = req_out_vc[o*VC_W+:VC_W];
    end
  end

  genvar j;
  generate
    for (j = 0; j < NLINK; j = j + 1) begin : g_link
      // One grant per output, one output per input, nothing toward a link whose
      // stall was high in the cycle before
      a_one_grant :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          link_gnt[j*`GLC_NPORT+:`GLC_NPORT]
      ));
      a_one_output :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {link_gnt[2*`GLC_NPORT+j], link_gnt[`GLC_NPORT+j], link_gnt[j], ej_gnt[j]}
      ));
      a_stall :
      assert property (@(posedge clk) disable iff (!rst_n) link_rtr_stall[j] |-> !win_valid[j]);
    end

    for (j = 0; j < 2 * NLINK; j = j + 1) begin : g_out
      wire [VC_W-1:0] vc = win_out_vc[j*VC_W+:VC_W];
      wire held = out_held[j*NVC+vc];
      logic [VC_W-1:0] vc_last;

      always_ff @(posedge clk) vc_last <= vc;

      // A head needs a free VC and room for the whole packet, a body needs its held VC
      a_head_free_vc :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid[j] && win_head[j] |-> !held);
      a_head_space :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_valid[j] && win_head[j] |-> (win_two[j] ? out_fits_two[j*NVC+vc] : out_fits_one[j*NVC+vc]));
      a_body_held :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid[j] && !win_head[j] |-> held);

      // The VC stays held from head to tail
      a_hold_until_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_valid[j] && win_head[j] && !win_tail[j] |=> out_held[j*NVC+vc_last]);
      a_release_at_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_valid[j] && !win_head[j] && win_tail[j] |=> !out_held[j*NVC+vc_last]);

      // Every winner reaches its output register two cycles later
      a_output_timing :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid[j] |-> ##2 out_valid_reg[j]);
    end
  endgenerate

  // Idle means no output activity
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rtr_idle |-> !(|rtr_link_valid) && !(|rtr_msg_ej_valid));
  a_grant_sources :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      in_grant
  ) == $countones(
      win_valid
  ));

endmodule

bind glc_rtr glc_rtr_sva u_rtr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .link_gnt(link_gnt),
    .ej_gnt(ej_gnt),
    .in_grant(in_grant),
    .win_valid(win_valid),
    .req_head(req_head),
    .req_tail(req_tail),
    .req_two(req_two),
    .req_out_vc(req_out_vc),
    .out_held(out_held),
    .out_fits_one(out_fits_one),
    .out_fits_two(out_fits_two),
    .link_rtr_stall(link_rtr_stall),
    .rtr_link_valid(rtr_link_valid),
    .rtr_msg_ej_valid(rtr_msg_ej_valid),
    .out_valid_reg(out_valid_reg),
    .rtr_idle(rtr_idle)
);
