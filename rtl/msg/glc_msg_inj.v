// Outbound packing and injection onto the three local lanes.
// Each tracker channel looks up its first hop in the own route table, which
// names the lane, and the lanes arbitrate round-robin among the channels
// that fit the credit rule. A data packet is acknowledged with its first
// flit, and its upper beat waits in the lane, which stays locked for the
// cycle after so that the second flit follows at once.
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
    output wire idle
);

  // Channel order: RT REQ, RT RSP, RT DAT, HT SNP, HT RSP, HT DAT
  localparam CH_RT_DAT = 2;
  localparam CH_HT_DAT = 5;
  localparam [NCHAN*`GLC_CLASS_W-1:0] CH_CLASS = {
    `GLC_CLASS_DAT, `GLC_CLASS_RSP, `GLC_CLASS_SNP, `GLC_CLASS_DAT, `GLC_CLASS_RSP, `GLC_CLASS_REQ
  };

  function [`GLC_HDR_W-1:0] header;
    input [`GLC_SOCK_W-1:0] dest;
    input [`GLC_SOCK_W-1:0] src;
    input [`GLC_CLASS_W-1:0] msg_class;
    input [2:0] route;
    input pos;
    input [`GLC_OP_W-1:0] op;
    input [`GLC_TAG_W-1:0] tag;
    input [`GLC_LADDR_W-1:0] addr;
    input [`GLC_FLAGS_W-1:0] flags;
    begin
      header = {`GLC_HDR_W{1'b0}};
      header[`GLC_H_DEST] = dest;
      header[`GLC_H_SRC] = src;
      header[`GLC_H_CLASS] = msg_class;
      header[`GLC_H_SET] = 1'b0;
      header[`GLC_H_LA_PORT] = route[1:0];
      header[`GLC_H_LA_SET] = route[2];
      header[`GLC_H_POS] = pos;
      header[`GLC_H_OP] = op;
      header[`GLC_H_TAG] = tag;
      header[`GLC_H_ADDR] = addr;
      header[`GLC_H_FLAGS] = flags;
    end
  endfunction

  // Route lookup and first flits
  reg [NCHAN*3-1:0] route;
  reg [NCHAN*`GLC_RFLIT_W-1:0] first_flit;
  integer c;
  always @(*) begin
    for (c = 0; c < NCHAN; c = c + 1) begin
      route[c*3+:3] = cfg_route_own[ch_dest[c*`GLC_SOCK_W+:`GLC_SOCK_W]*3+:3];
      first_flit[c*`GLC_RFLIT_W+`GLC_PAYLOAD_W+:`GLC_HDR_W] = header(
        ch_dest[c*`GLC_SOCK_W+:`GLC_SOCK_W],
        strap_socket_id,
        CH_CLASS[c*`GLC_CLASS_W+:`GLC_CLASS_W],
        route[c*3+:3],
        1'b0,
        ch_op[c*`GLC_OP_W+:`GLC_OP_W],
        ch_tag[c*`GLC_TAG_W+:`GLC_TAG_W],
        ch_addr[c*`GLC_LADDR_W+:`GLC_LADDR_W],
        ch_flags[c*`GLC_FLAGS_W+:`GLC_FLAGS_W]
      );
      first_flit[c*`GLC_RFLIT_W+:`GLC_PAYLOAD_W] = {`GLC_PAYLOAD_W{1'b0}};
    end
    first_flit[CH_RT_DAT*`GLC_RFLIT_W+:`GLC_PAYLOAD_W] = rt_dat_data[`GLC_BEAT_W-1:0];
    first_flit[CH_HT_DAT*`GLC_RFLIT_W+:`GLC_PAYLOAD_W] = ht_dat_data[`GLC_BEAT_W-1:0];
  end

  // Lane state
  reg [`GLC_NLINK-1:0] lock_reg;
  reg [`GLC_NLINK-1:0] lock_next;
  reg [`GLC_NLINK*`GLC_BEAT_W-1:0] upper_reg;
  reg [`GLC_NLINK*`GLC_BEAT_W-1:0] upper_next;
  reg [`GLC_NLINK-1:0] inj_valid_reg;
  reg [`GLC_NLINK-1:0] inj_valid_next;
  reg [`GLC_NLINK*`GLC_RFLIT_W-1:0] inj_flit_reg;
  reg [`GLC_NLINK*`GLC_RFLIT_W-1:0] inj_flit_next;
  wire [`GLC_NLINK*`GLC_NCLASS-1:0] ok_one;
  wire [`GLC_NLINK*`GLC_NCLASS-1:0] ok_two;
  wire [`GLC_NLINK-1:0] credit_empty;
  reg [`GLC_NLINK*NCHAN-1:0] lane_req;
  wire [`GLC_NLINK*NCHAN-1:0] lane_grant;
  reg [`GLC_NLINK*`GLC_CLASS_W-1:0] send_class;

  // Requests per lane
  integer k;
  integer r;
  integer req_class;
  reg credit_ok;
  always @(*) begin
    for (k = 0; k < `GLC_NLINK; k = k + 1) begin
      for (r = 0; r < NCHAN; r = r + 1) begin
        req_class = {30'd0, CH_CLASS[r*`GLC_CLASS_W+:`GLC_CLASS_W]};
        if (r == CH_RT_DAT || r == CH_HT_DAT) credit_ok = ok_two[k*`GLC_NCLASS+req_class];
        else credit_ok = ok_one[k*`GLC_NCLASS+req_class];
        lane_req[k*NCHAN+r] = ch_valid[r] && !lock_reg[k] && credit_ok &&
            route[r*3+:2] == k[`GLC_PORT_W-1:0];
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < `GLC_NLINK; lane = lane + 1) begin : g_lane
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

  // Flit select, lock and channel acknowledge
  // The second flit's header is the first one's with pos set, taken back
  // from the injection register.
  integer l;
  integer s;
  reg [`GLC_HDR_W-1:0] second_header;
  always @(*) begin
    ch_ready = {NCHAN{1'b0}};
    for (l = 0; l < `GLC_NLINK; l = l + 1) begin
      inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] = {`GLC_RFLIT_W{1'b0}};
      send_class[l*`GLC_CLASS_W+:`GLC_CLASS_W] = `GLC_CLASS_DAT;
      lock_next[l] = 1'b0;
      upper_next[l*`GLC_BEAT_W+:`GLC_BEAT_W] = upper_reg[l*`GLC_BEAT_W+:`GLC_BEAT_W];
      second_header = inj_flit_reg[l*`GLC_RFLIT_W+`GLC_PAYLOAD_W+:`GLC_HDR_W];
      second_header[`GLC_H_POS] = 1'b1;

      if (lock_reg[l]) begin
        inj_valid_next[l] = 1'b1;
        inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] = {
          second_header, upper_reg[l*`GLC_BEAT_W+:`GLC_BEAT_W]
        };
      end else begin
        inj_valid_next[l] = |lane_grant[l*NCHAN+:NCHAN];
        for (s = 0; s < NCHAN; s = s + 1) begin
          if (lane_grant[l*NCHAN+s]) begin
            inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] =
                inj_flit_next[l*`GLC_RFLIT_W+:`GLC_RFLIT_W] |
                first_flit[s*`GLC_RFLIT_W+:`GLC_RFLIT_W];
            send_class[l*`GLC_CLASS_W+:`GLC_CLASS_W] = CH_CLASS[s*`GLC_CLASS_W+:`GLC_CLASS_W];
            ch_ready[s] = 1'b1;
            if (s == CH_RT_DAT) begin
              lock_next[l] = 1'b1;
              upper_next[l*`GLC_BEAT_W+:`GLC_BEAT_W] = rt_dat_data[`GLC_LINE_W-1:`GLC_BEAT_W];
            end
            if (s == CH_HT_DAT) begin
              lock_next[l] = 1'b1;
              upper_next[l*`GLC_BEAT_W+:`GLC_BEAT_W] = ht_dat_data[`GLC_LINE_W-1:`GLC_BEAT_W];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg <= {`GLC_NLINK{1'b0}};
      inj_valid_reg <= {`GLC_NLINK{1'b0}};
    end else begin
      lock_reg <= lock_next;
      inj_valid_reg <= inj_valid_next;
    end
  end

  // Flit and upper beat registers have no reset, valid and lock qualify them
  always @(posedge clk) begin
    inj_flit_reg <= inj_flit_next;
    upper_reg <= upper_next;
  end

  assign msg_rtr_inj_valid = inj_valid_reg;
  assign msg_rtr_inj_flit = inj_flit_reg;
  assign idle = ~|lock_reg && ~|inj_valid_reg && &credit_empty;

endmodule
