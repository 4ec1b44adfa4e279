// Data messages toward the homes: WriteBack and SnpRspData from the line
// buffer, which land the cycle after their read, and SnpRspData assembled
// from the socket's snoop beats. A line buffer read is started only when the
// output register will be free for it.
`include "glc_defines.vh"

module glc_rt_dat_out (
    input wire clk,
    input wire rst_n,

    input wire                    wb_issue,
    input wire [ `GLC_SOCK_W-1:0] wb_dest,
    input wire [  `GLC_TAG_W-1:0] wb_tag,
    input wire [`GLC_LADDR_W-1:0] wb_addr,

    input wire                    snp_read_grant,
    input wire [ `GLC_SOCK_W-1:0] snp_read_dest,
    input wire [  `GLC_TAG_W-1:0] snp_read_tag,
    input wire [`GLC_LADDR_W-1:0] snp_read_addr,
    input wire [`GLC_FLAGS_W-1:0] snp_read_flags,

    input wire [`GLC_LINE_W-1:0] rd_data,

    input  wire [               1:0] snp_line_valid,
    output wire [               1:0] snp_line_ready,
    input  wire [ 2*`GLC_SOCK_W-1:0] snp_line_dest,
    input  wire [  2*`GLC_TAG_W-1:0] snp_line_tag,
    input  wire [2*`GLC_LADDR_W-1:0] snp_line_addr,
    input  wire [2*`GLC_FLAGS_W-1:0] snp_line_flags,
    input  wire [ 2*`GLC_LINE_W-1:0] snp_line_data,

    output wire read_ok,

    output wire                    rt_msg_dat_valid,
    input  wire                    rt_msg_dat_ready,
    output wire [ `GLC_SOCK_W-1:0] rt_msg_dat_dest,
    output wire [   `GLC_OP_W-1:0] rt_msg_dat_op,
    output wire [  `GLC_TAG_W-1:0] rt_msg_dat_tag,
    output wire [`GLC_LADDR_W-1:0] rt_msg_dat_addr,
    output wire [`GLC_FLAGS_W-1:0] rt_msg_dat_flags,
    output wire [ `GLC_LINE_W-1:0] rt_msg_dat_data,

    output wire idle
);

  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam LW = `GLC_LINE_W;
  localparam FW = `GLC_FLAGS_W;
  localparam HW = `GLC_SOCK_W;

  reg land_valid_reg;
  reg land_snoop_reg;
  reg [HW-1:0] land_dest_reg;
  reg [T-1:0] land_tag_reg;
  reg [A-1:0] land_addr_reg;
  reg [FW-1:0] land_flags_reg;
  reg out_valid_reg;
  reg [HW-1:0] out_dest_reg;
  reg [`GLC_OP_W-1:0] out_op_reg;
  reg [T-1:0] out_tag_reg;
  reg [A-1:0] out_addr_reg;
  reg [FW-1:0] out_flags_reg;
  reg [LW-1:0] out_data_reg;

  // Snoop lines go first, a read only into an empty register. A snoop line
  // also waits for an empty register, so that the message layer's ready only
  // clears it.
  wire lane_ok = !out_valid_reg && !land_valid_reg;

  assign read_ok = !out_valid_reg && !land_valid_reg && !(|snp_line_valid);
  assign snp_line_ready[0] = lane_ok;
  assign snp_line_ready[1] = lane_ok && !snp_line_valid[0];

  wire [1:0] line_take = snp_line_valid & snp_line_ready;
  wire pick = line_take[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      land_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      land_valid_reg <= wb_issue || snp_read_grant;
      if (land_valid_reg || (|line_take)) begin
        out_valid_reg <= 1'b1;
      end else if (rt_msg_dat_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_issue) begin
      land_snoop_reg <= 1'b0;
      land_dest_reg  <= wb_dest;
      land_tag_reg   <= wb_tag;
      land_addr_reg  <= wb_addr;
      land_flags_reg <= {FW{1'b0}};
    end else if (snp_read_grant) begin
      land_snoop_reg <= 1'b1;
      land_dest_reg  <= snp_read_dest;
      land_tag_reg   <= snp_read_tag;
      land_addr_reg  <= snp_read_addr;
      land_flags_reg <= snp_read_flags;
    end
    if (land_valid_reg) begin
      out_dest_reg  <= land_dest_reg;
      out_op_reg    <= land_snoop_reg ? `GLC_OP_SNP_RSP_DATA : `GLC_OP_WRITE_BACK;
      out_tag_reg   <= land_tag_reg;
      out_addr_reg  <= land_addr_reg;
      out_flags_reg <= land_flags_reg;
      out_data_reg  <= rd_data;
    end else if (|line_take) begin
      out_dest_reg  <= snp_line_dest[pick*HW+:HW];
      out_op_reg    <= `GLC_OP_SNP_RSP_DATA;
      out_tag_reg   <= snp_line_tag[pick*T+:T];
      out_addr_reg  <= snp_line_addr[pick*A+:A];
      out_flags_reg <= snp_line_flags[pick*FW+:FW];
      out_data_reg  <= snp_line_data[pick*LW+:LW];
    end
  end

  assign rt_msg_dat_valid = out_valid_reg;
  assign rt_msg_dat_dest = out_dest_reg;
  assign rt_msg_dat_op = out_op_reg;
  assign rt_msg_dat_tag = out_tag_reg;
  assign rt_msg_dat_addr = out_addr_reg;
  assign rt_msg_dat_flags = out_flags_reg;
  assign rt_msg_dat_data = out_data_reg;

  assign idle = !land_valid_reg && !out_valid_reg;

endmodule
