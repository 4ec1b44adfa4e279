// Outbound packing and injection onto the three local lanes.
// Each tracker channel looks up the first hop of its registered destination
// in the own route table, which names the lane, and the message goes into a
// small staging queue of that channel on that lane. A channel therefore waits
// only while its own lane's queue is full, never behind a message for another
// lane. Each lane picks round-robin among its queue heads that fit the credit
// rule, and an empty queue passes the arriving message straight through, so
// an idle lane still injects in the cycle after the accept. A data packet
// locks its lane for the cycle after its first flit.
`include "glc_defines.vh"

module glc_msg_inj #(
    parameter NCHAN = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [2*`GLC_NSOCK*3-1:0] cfg_route_own,
    input wire [NCHAN-1:0] ch_valid,
    output reg [NCHAN-1:0] ch_ready,
    input wire [NCHAN*`GLC_SOCK_W-1:0] ch_dest,
    input wire [NCHAN*`GLC_OP_W-1:0] ch_op,
    input wire [NCHAN*`GLC_TAG_W-1:0] ch_tag,
    input wire [NCHAN*`GLC_LADDR_W-1:0] ch_addr,
    input wire [NCHAN*`GLC_FLAGS_W-1:0] ch_flags,
    input wire [`GLC_LINE_W-1:0] rt_dat_data,
    input wire [`GLC_LINE_W-1:0] ht_dat_data,
    output wire [`GLC_NLINK-1:0] msg_rtr_inj_valid,
    output wire [`GLC_NLINK*`GLC_RFLIT_W-1:0] msg_rtr_inj_flit,
    input wire [`GLC_NLINK-1:0] rtr_msg_inj_free_valid,
    input wire [`GLC_NLINK*`GLC_VC_W-1:0] rtr_msg_inj_free_vc,
    output wire [`GLC_NLINK-1:0] ht_dat_sent,
    output wire idle
);

  // Channel order: RT REQ, RT RSP, RT DAT, HT SNP, HT RSP, HT DAT
  localparam CH_RT_DAT = 2;
  localparam CH_HT_DAT = 5;
  localparam [NCHAN*`GLC_CLASS_W-1:0] CH_CLASS = {
    `GLC_CLASS_DAT, `GLC_CLASS_RSP, `GLC_CLASS_SNP, `GLC_CLASS_DAT, `GLC_CLASS_RSP, `GLC_CLASS_REQ
  };
  localparam NLINK = `GLC_NLINK;
  localparam HDR_W = `GLC_HDR_W;
  localparam REC_W = HDR_W + `GLC_LINE_W;
  localparam STAGE_DEPTH = `GLC_MSG_STAGE_DEPTH;

  function [HDR_W-1:0] header;
    input [`GLC_SOCK_W-1:0] dest;
    input [`GLC_SOCK_W-1:0] src;
    input [`GLC_CLASS_W-1:0] msg_class;
    input [2:0] route;
    input [`GLC_OP_W-1:0] op;
    input [`GLC_TAG_W-1:0] tag;
    input [`GLC_LADDR_W-1:0] addr;
    input [`GLC_FLAGS_W-1:0] flags;
    begin
      header = {HDR_W{1'b0}};
      header[`GLC_H_DEST] = dest;
      header[`GLC_H_SRC] = src;
      header[`GLC_H_CLASS] = msg_class;
      header[`GLC_H_SET] = 1'b0;
      header[`GLC_H_LA_PORT] = route[1:0];
      header[`GLC_H_LA_SET] = route[2];
      header[`GLC_H_POS] = 1'b0;
      header[`GLC_H_OP] = op;
      header[`GLC_H_TAG] = tag;
      header[`GLC_H_ADDR] = addr;
      header[`GLC_H_FLAGS] = flags;
    end
  endfunction

  // Own route table copy
  // We load it on every clocked edge, reset included, to keep the register
  // block's table out of the ready path. The table changes only while the
  // instance is quiesced, and every unit is clocked after an APB write, so
  // the copy is current before a message can use it.
  reg [2*`GLC_NSOCK*3-1:0] route_own_reg;
  always @(posedge clk) begin
    route_own_reg <= cfg_route_own;
  end

  // Route lookup and arriving records
  // A record is the first flit's header with the whole line above it, and
  // control channels leave the line zero.
  reg [NCHAN*3-1:0] route;
  reg [NCHAN*REC_W-1:0] arrive_rec;
  integer c;
  always @(*) begin
    for (c = 0; c < NCHAN; c = c + 1) begin
      route[c*3+:3] = route_own_reg[ch_dest[c*`GLC_SOCK_W+:`GLC_SOCK_W]*3+:3];
      arrive_rec[c*REC_W+:HDR_W] = header(
        ch_dest[c*`GLC_SOCK_W+:`GLC_SOCK_W],
        strap_socket_id,
        CH_CLASS[c*`GLC_CLASS_W+:`GLC_CLASS_W],
        route[c*3+:3],
        ch_op[c*`GLC_OP_W+:`GLC_OP_W],
        ch_tag[c*`GLC_TAG_W+:`GLC_TAG_W],
        ch_addr[c*`GLC_LADDR_W+:`GLC_LADDR_W],
        ch_flags[c*`GLC_FLAGS_W+:`GLC_FLAGS_W]
      );
      arrive_rec[c*REC_W+HDR_W+:`GLC_LINE_W] = {`GLC_LINE_W{1'b0}};
    end
    arrive_rec[CH_RT_DAT*REC_W+HDR_W+:`GLC_LINE_W] = rt_dat_data;
    arrive_rec[CH_HT_DAT*REC_W+HDR_W+:`GLC_LINE_W] = ht_dat_data;
  end

  // Lane state
  reg [NLINK-1:0] lock_reg;
  reg [NLINK*`GLC_BEAT_W-1:0] upper_reg;
  reg [NLINK*`GLC_BEAT_W-1:0] upper_next;
  reg [NLINK-1:0] inj_valid_reg;
  reg [NLINK-1:0] inj_valid_next;
  reg [NLINK*`GLC_RFLIT_W-1:0] inj_flit_reg;
  reg [NLINK*`GLC_RFLIT_W-1:0] inj_flit_next;
  reg [NLINK-1:0] lock_next;
  wire [NLINK*`GLC_NCLASS-1:0] ok_one;
  wire [NLINK*`GLC_NCLASS-1:0] ok_two;
  wire [NLINK-1:0] credit_empty;
  reg [NLINK*`GLC_CLASS_W-1:0] send_class;

  // Staging queues, lane-major
  reg [NLINK*NCHAN-1:0] for_lane;
  reg [NLINK*NCHAN-1:0] stage_push;
  wire [NLINK*NCHAN-1:0] stage_pop;
  wire [NLINK*NCHAN-1:0] stage_valid;
  wire [NLINK*NCHAN-1:0] stage_full;
  wire [NLINK*NCHAN*REC_W-1:0] stage_rec;
  reg [NLINK*NCHAN-1:0] cand_valid;
  reg [NLINK*NCHAN*REC_W-1:0] cand_rec;
  reg [NLINK*NCHAN-1:0] lane_req;
  wire [NLINK*NCHAN-1:0] lane_grant;

  // Channel acknowledge depends only on the queue of the channel's own lane
  integer k;
  integer r;
  integer req_class;
  reg credit_ok;
  always @(*) begin
    ch_ready = {NCHAN{1'b0}};
    for (k = 0; k < NLINK; k = k + 1) begin
      for (r = 0; r < NCHAN; r = r + 1) begin
        for_lane[k*NCHAN+r] = ch_valid[r] && route[r*3+:2] == k[`GLC_PORT_W-1:0];
        if (route[r*3+:2] == k[`GLC_PORT_W-1:0] && !stage_full[k*NCHAN+r]) ch_ready[r] = 1'b1;

        cand_valid[k*NCHAN+r] = stage_valid[k*NCHAN+r] || for_lane[k*NCHAN+r];
        if (stage_valid[k*NCHAN+r])
          cand_rec[(k*NCHAN+r)*REC_W+:REC_W] = stage_rec[(k*NCHAN+r)*REC_W+:REC_W];
        else cand_rec[(k*NCHAN+r)*REC_W+:REC_W] = arrive_rec[r*REC_W+:REC_W];

        req_class = {30'd0, CH_CLASS[r*`GLC_CLASS_W+:`GLC_CLASS_W]};
        if (r == CH_RT_DAT || r == CH_HT_DAT) credit_ok = ok_two[k*`GLC_NCLASS+req_class];
        else credit_ok = ok_one[k*`GLC_NCLASS+req_class];
        lane_req[k*NCHAN+r] = cand_valid[k*NCHAN+r] && !lock_reg[k] && credit_ok;

        // An arrival that does not leave at once through an empty queue is kept
        stage_push[k*NCHAN+r] = for_lane[k*NCHAN+r] && !stage_full[k*NCHAN+r] &&
            (stage_valid[k*NCHAN+r] || !lane_grant[k*NCHAN+r]);
      end
    end
  end

  assign stage_pop = lane_grant & stage_valid;

  genvar lane;
  genvar chan;
  generate
    for (lane = 0; lane < NLINK; lane = lane + 1) begin : g_lane
      for (chan = 0; chan < NCHAN; chan = chan + 1) begin : g_chan
        localparam Q = lane * NCHAN + chan;
        if (chan == CH_RT_DAT || chan == CH_HT_DAT) begin : g_dat
          glc_msg_stage #(
              .WIDTH(REC_W),
              .DEPTH(STAGE_DEPTH),
              .PTR_W(1)
          ) u_stage (
              .clk(clk),
              .rst_n(rst_n),
              .push(stage_push[Q]),
              .push_data(arrive_rec[chan*REC_W+:REC_W]),
              .pop(stage_pop[Q]),
              .head_valid(stage_valid[Q]),
              .head_data(stage_rec[Q*REC_W+:REC_W]),
              .full(stage_full[Q])
          );
        end else begin : g_ctl
          glc_msg_stage #(
              .WIDTH(HDR_W),
              .DEPTH(STAGE_DEPTH),
              .PTR_W(1)
          ) u_stage (
              .clk(clk),
              .rst_n(rst_n),
              .push(stage_push[Q]),
              .push_data(arrive_rec[chan*REC_W+:HDR_W]),
              .pop(stage_pop[Q]),
              .head_valid(stage_valid[Q]),
              .head_data(stage_rec[Q*REC_W+:HDR_W]),
              .full(stage_full[Q])
          );
          assign stage_rec[Q*REC_W+HDR_W+:`GLC_LINE_W] = {`GLC_LINE_W{1'b0}};
        end
      end

      glc_arb_rr #(
          .N(NCHAN)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(lane_req[lane*NCHAN+:NCHAN]),
          .advance(|lane_req[lane*NCHAN+:NCHAN]),
          .grant(lane_grant[lane*NCHAN+:NCHAN])
      );

      glc_msg_credit u_credit (
          .clk(clk),
          .rst_n(rst_n),
          .send_valid(inj_valid_next[lane]),
          .send_class(send_class[lane*`GLC_CLASS_W+:`GLC_CLASS_W]),
          .free_valid(rtr_msg_inj_free_valid[lane]),
          .free_vc(rtr_msg_inj_free_vc[lane*`GLC_VC_W+:`GLC_VC_W]),
          .ok_one(ok_one[lane*`GLC_NCLASS+:`GLC_NCLASS]),
          .ok_two(ok_two[lane*`GLC_NCLASS+:`GLC_NCLASS]),
          .empty(credit_empty[lane])
      );
    end
  endgenerate

  // Flit select and lock
  // The second flit's header is the first one's with pos set, taken back
  // from the injection register.
  integer l;
  integer s;
  reg [HDR_W-1:0] second_header;
  reg [REC_W-1:0] pick_rec;
  always @(*) begin
    for (l = 0; l < NLINK; l = l + 1) begin
      inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] = {`GLC_RFLIT_W{1'b0}};
      send_class[l*`GLC_CLASS_W+:`GLC_CLASS_W] = `GLC_CLASS_DAT;
      lock_next[l] = 1'b0;
      upper_next[l*`GLC_BEAT_W+:`GLC_BEAT_W] = upper_reg[l*`GLC_BEAT_W+:`GLC_BEAT_W];
      second_header = inj_flit_reg[l*`GLC_RFLIT_W+`GLC_PAYLOAD_W+:HDR_W];
      second_header[`GLC_H_POS] = 1'b1;
      pick_rec = {REC_W{1'b0}};
      for (s = 0; s < NCHAN; s = s + 1) begin
        if (lane_grant[l*NCHAN+s]) pick_rec = pick_rec | cand_rec[(l*NCHAN+s)*REC_W+:REC_W];
      end

      if (lock_reg[l]) begin
        inj_valid_next[l] = 1'b1;
        inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] = {
          second_header, upper_reg[l*`GLC_BEAT_W+:`GLC_BEAT_W]
        };
      end else begin
        inj_valid_next[l] = |lane_grant[l*NCHAN+:NCHAN];
        inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] = {
          pick_rec[HDR_W-1:0], pick_rec[HDR_W+:`GLC_BEAT_W]
        };
        for (s = 0; s < NCHAN; s = s + 1) begin
          if (lane_grant[l*NCHAN+s]) begin
            send_class[l*`GLC_CLASS_W+:`GLC_CLASS_W] = CH_CLASS[s*`GLC_CLASS_W+:`GLC_CLASS_W];
          end
        end
        if (lane_grant[l*NCHAN+CH_RT_DAT] || lane_grant[l*NCHAN+CH_HT_DAT]) begin
          lock_next[l] = 1'b1;
          upper_next[l*`GLC_BEAT_W+:`GLC_BEAT_W] = pick_rec[HDR_W+`GLC_BEAT_W+:`GLC_BEAT_W];
        end
      end
    end
  end

  // HT data messages that left their staging queue, one flag per lane
  reg [NLINK-1:0] ht_dat_sent_reg;
  integer h;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg <= {NLINK{1'b0}};
      inj_valid_reg <= {NLINK{1'b0}};
      ht_dat_sent_reg <= {NLINK{1'b0}};
    end else begin
      lock_reg <= lock_next;
      inj_valid_reg <= inj_valid_next;
      for (h = 0; h < NLINK; h = h + 1) ht_dat_sent_reg[h] <= lane_grant[h*NCHAN+CH_HT_DAT];
    end
  end

  // Flit and upper beat registers have no reset, valid and lock qualify them
  always @(posedge clk) begin
    inj_flit_reg <= inj_flit_next;
    upper_reg <= upper_next;
  end

  assign msg_rtr_inj_valid = inj_valid_reg;
  assign msg_rtr_inj_flit = inj_flit_reg;
  assign ht_dat_sent = ht_dat_sent_reg;
  assign idle = ~|lock_reg && ~|inj_valid_reg && &credit_empty && ~|stage_valid && ~|ht_dat_sent_reg;

endmodule
