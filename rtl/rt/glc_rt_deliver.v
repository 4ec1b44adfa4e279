// Grant data toward the socket port: per lane a current line that leaves as
// beat 0 then beat 1, and one line behind it, so a lane can stream a line
// every two cycles. Lines come from the line buffer the cycle after the read.
`include "glc_defines.vh"

module glc_rt_deliver (
    input wire clk,
    input wire rst_n,

    input wire                     land_valid,
    input wire                     land_lane,
    input wire [`GLC_RT_IDX_W-1:0] land_index,
    input wire [ `GLC_LADDR_W-1:0] land_addr,
    input wire [  `GLC_LINE_W-1:0] land_data,

    output wire [1:0] lane_room,

    output wire [                   1:0] rt_sp_dat_valid,
    input  wire [                   1:0] rt_sp_dat_ready,
    output wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind,
    output wire [      2*`GLC_TAG_W-1:0] rt_sp_dat_tag,
    output wire [                   1:0] rt_sp_dat_beat,
    output wire [     2*`GLC_BEAT_W-1:0] rt_sp_dat_data,
    output wire [    2*`GLC_LADDR_W-1:0] rt_sp_dat_addr,

    output wire idle
);

  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam BW = `GLC_BEAT_W;
  localparam KW = `GLC_MDAT_KIND_W;

  reg [1:0] cur_valid_reg;
  reg [1:0] cur_beat_reg;
  reg [1:0] next_valid_reg;

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_lane
      reg [W-1:0] cur_index_reg;
      reg [A-1:0] cur_addr_reg;
      reg [2*BW-1:0] cur_data_reg;
      reg [W-1:0] next_index_reg;
      reg [A-1:0] next_addr_reg;
      reg [2*BW-1:0] next_data_reg;

      wire land = land_valid && (land_lane == k);
      wire fire = cur_valid_reg[k] && rt_sp_dat_ready[k];
      wire cur_free = !cur_valid_reg[k] || (fire && cur_beat_reg[k]);
      wire take_next = cur_free && next_valid_reg[k];
      wire take_land = cur_free && !next_valid_reg[k] && land;

      always @(posedge clk) begin
        if (!rst_n) begin
          cur_valid_reg[k]  <= 1'b0;
          cur_beat_reg[k]   <= 1'b0;
          next_valid_reg[k] <= 1'b0;
        end else begin
          if (take_next || take_land) begin
            cur_valid_reg[k] <= 1'b1;
            cur_beat_reg[k]  <= 1'b0;
          end else if (cur_free) begin
            cur_valid_reg[k] <= 1'b0;
          end else if (fire) begin
            cur_beat_reg[k] <= 1'b1;
          end
          if (land && !take_land) begin
            next_valid_reg[k] <= 1'b1;
          end else if (take_next) begin
            next_valid_reg[k] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (take_next) begin
          cur_index_reg <= next_index_reg;
          cur_addr_reg  <= next_addr_reg;
          cur_data_reg  <= next_data_reg;
        end else if (take_land) begin
          cur_index_reg <= land_index;
          cur_addr_reg  <= land_addr;
          cur_data_reg  <= land_data;
        end
        if (land && !take_land) begin
          next_index_reg <= land_index;
          next_addr_reg  <= land_addr;
          next_data_reg  <= land_data;
        end
      end

      assign rt_sp_dat_valid[k] = cur_valid_reg[k];
      assign rt_sp_dat_kind[k*KW+:KW] = `GLC_MDAT_RD;
      if (T > W) begin : g_pad
        assign rt_sp_dat_tag[k*T+:T] = {{(T - W) {1'b0}}, cur_index_reg};
      end else begin : g_full
        assign rt_sp_dat_tag[k*T+:T] = cur_index_reg;
      end
      assign rt_sp_dat_beat[k] = cur_beat_reg[k];
      assign rt_sp_dat_data[k*BW+:BW] = cur_beat_reg[k] ? cur_data_reg[BW+:BW] : cur_data_reg[0+:BW];
      assign rt_sp_dat_addr[k*A+:A] = cur_addr_reg;

      // A lane takes a new read only with its spare line free
      assign lane_room[k] = !next_valid_reg[k];
    end
  endgenerate

  assign idle = !(|cur_valid_reg) && !(|next_valid_reg);

endmodule
