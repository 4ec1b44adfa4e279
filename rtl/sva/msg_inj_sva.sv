// Outbound channel and injection lane checks

`include "glc_defines.vh"

module glc_msg_inj_sva #(
    parameter NCHAN = 6
) (
    input clk,
    input rst_n,
    input [NCHAN-1:0] ch_valid,
    input [NCHAN-1:0] ch_ready,
    input [NCHAN*3-1:0] route,
    input [`GLC_NLINK*NCHAN-1:0] stage_push,
    input [`GLC_NLINK*NCHAN-1:0] stage_pop,
    input [`GLC_NLINK*NCHAN-1:0] stage_valid,
    input [`GLC_NLINK*NCHAN-1:0] stage_full,
    input [`GLC_NLINK*NCHAN-1:0] lane_grant,
    input [`GLC_NLINK-1:0] msg_rtr_inj_valid,
    input [`GLC_NLINK*`GLC_RFLIT_W-1:0] msg_rtr_inj_flit
);

  genvar c;
  generate
    for (c = 0; c < NCHAN; c = c + 1) begin : g_chan
      // Senders hold a message until it is taken
      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_valid[c] && !ch_ready[c] |=> ch_valid[c]);

      // Own-socket messages never reach the network
      a_not_local :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_valid[c] |-> route[c*3+:2] != `GLC_PORT_LOCAL);
    end
  endgenerate

  // Staging queues neither overflow nor underflow, and an arrival leaves
  // at once only through an empty queue
  genvar q;
  generate
    for (q = 0; q < `GLC_NLINK * NCHAN; q = q + 1) begin : g_stage
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) stage_push[q] |-> !stage_full[q]);
      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) stage_pop[q] |-> stage_valid[q]);
      a_queue_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_grant[q] && stage_valid[q] |-> stage_pop[q]);
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < `GLC_NLINK; k = k + 1) begin : g_lane
      wire valid = msg_rtr_inj_valid[k];
      wire [`GLC_HDR_W-1:0] header = msg_rtr_inj_flit[k*`GLC_RFLIT_W+`GLC_PAYLOAD_W+:`GLC_HDR_W];
      wire is_dat = header[`GLC_H_CLASS] == `GLC_CLASS_DAT;
      wire pos = header[`GLC_H_POS];
      wire [`GLC_HDR_W-1:0] header_first = header & ~(64'd1 << 12);

      a_control_single :
      assert property (@(posedge clk) disable iff (!rst_n) valid && !is_dat |-> !pos);

      a_set0 :
      assert property (@(posedge clk) disable iff (!rst_n) valid |-> !header[`GLC_H_SET]);

      a_lane :
      assert property (@(posedge clk) disable iff (!rst_n) valid |-> header[`GLC_H_LA_PORT] == k);

      // Data packets go out whole, second flit right behind the first
      reg open_reg;
      reg [`GLC_HDR_W-1:0] first_reg;

      always @(posedge clk) begin
        if (!rst_n) open_reg <= 1'b0;
        else open_reg <= valid && is_dat && !pos;
        first_reg <= header;
      end

      a_data_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_reg |-> valid && is_dat && pos && header_first == (first_reg & ~(64'd1 << 12)));

      a_data_second :
      assert property (@(posedge clk) disable iff (!rst_n) valid && pos |-> open_reg);
    end
  endgenerate

endmodule

bind glc_msg_inj glc_msg_inj_sva #(
    .NCHAN(NCHAN)
) u_msg_inj_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ch_valid(ch_valid),
    .ch_ready(ch_ready),
    .route(route),
    .stage_push(stage_push),
    .stage_pop(stage_pop),
    .stage_valid(stage_valid),
    .stage_full(stage_full),
    .lane_grant(lane_grant),
    .msg_rtr_inj_valid(msg_rtr_inj_valid),
    .msg_rtr_inj_flit(msg_rtr_inj_flit)
);
