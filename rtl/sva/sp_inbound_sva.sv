// Socket port inbound checks

`include "glc_defines.vh"

module glc_sp_inbound_sva (
    input clk,
    input rst_n,
    input pm_quiesce,
    input s_req_valid,
    input s_req_ready,
    input [`GLC_SREQ_OP_W-1:0] s_req_op,
    input [`GLC_LADDR_W-1:0] s_req_addr,
    input [`GLC_TAG_W-1:0] s_req_tag,
    input snp_inv_taken,
    input [`GLC_LADDR_W-1:0] snp_inv_addr,
    input req_head_valid,
    input req_head_ready,
    input [1:0] req_held_reg,
    input s_rsp_valid,
    input [`GLC_SRSP_OP_W-1:0] s_rsp_op,
    input [`GLC_TAG_W-1:0] s_rsp_tag,
    input [`GLC_RT_ENTRIES-1:0] rt_tag_busy,
    input sp_rt_rsp_valid,
    input [`GLC_SRSP_OP_W-1:0] sp_rt_rsp_op,
    input [`GLC_TAG_W-1:0] sp_rt_rsp_tag,
    input s_snp_ready,
    input s_rsp_ready,
    input s_dat0_ready,
    input s_dat1_ready,
    input sp_rt_req_valid,
    input sp_rt_req_ready,
    input [`GLC_SREQ_OP_W-1:0] sp_rt_req_op,
    input [`GLC_LADDR_W-1:0] sp_rt_req_addr,
    input [`GLC_TAG_W-1:0] sp_rt_req_tag,
    input sp_ht_con_valid,
    input sp_ht_con_ready,
    input [`GLC_LADDR_W-1:0] sp_ht_con_addr,
    input [`GLC_SOCK_W-1:0] strap_socket_id,
    input [`GLC_DIM_W-1:0] strap_dim,
    input strap_half,
    input [`GLC_RT_ENTRIES-1:0] wb_in_reg,
    input [`GLC_RT_ENTRIES-1:0] wb_drop_reg,
    input sp_err_valid,
    input [3:0] sp_err_code
);

  localparam IDX_W = `GLC_RT_IDX_W;

  wire [`GLC_SOCK_W-1:0] req_home = sp_rt_req_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
  wire [`GLC_SOCK_W-1:0] con_home = sp_ht_con_addr[`GLC_HOME_MSB:`GLC_HOME_LSB];
  wire [3:0] plane_size = 4'd1 << strap_dim;

  // Nothing accepted in reset, from its first cycle on
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |->
      !s_req_ready && !s_snp_ready && !s_rsp_ready && !s_dat0_ready && !s_dat1_ready);

  // A request is refused while its tag's RT entry is in use
  a_busy_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_ready |-> !rt_tag_busy[s_req_tag[IDX_W-1:0]]);

  // Requests into and out of the request skid, counted from reset
  logic [31:0] req_in_count;
  logic [31:0] req_out_count;
  logic [31:0] answer_mark[`GLC_SNP_SLOTS];
  wire req_in = s_req_valid && s_req_ready;
  wire req_out = req_head_valid && req_head_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_in_count  <= '0;
      req_out_count <= '0;
    end else begin
      req_in_count  <= req_in_count + 32'(req_in);
      req_out_count <= req_out_count + 32'(req_out);
    end
  end

  // Each answer without data notes the requests taken up to and with it
  function automatic logic no_data(input logic [`GLC_SRSP_OP_W-1:0] op,
                                   input logic [`GLC_TAG_W-1:0] tag);
    return (op == `GLC_SRSP_SNP_I || op == `GLC_SRSP_SNP_S) && tag < `GLC_SNP_SLOTS;
  endfunction

  always @(posedge clk) begin
    if (rst_n && s_rsp_valid && s_rsp_ready && no_data(s_rsp_op, s_rsp_tag)) begin
      answer_mark[s_rsp_tag[`GLC_SNP_IDX_W-1:0]] <= req_in_count + 32'(req_in);
    end
  end

  // Such an answer reaches the RT only once every one of them has left the skid
  a_answer_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rt_rsp_valid && no_data(sp_rt_rsp_op, sp_rt_rsp_tag) |->
      $signed(req_out_count - answer_mark[sp_rt_rsp_tag[`GLC_SNP_IDX_W-1:0]]) >= 0);

  // Upgrade still offered when the socket takes a SnpInv of its line
  logic upgrade_crossed;
  logic [3:0] req_own;

  always @(posedge clk) begin
    if (!rst_n || req_in || !s_req_valid || $changed({s_req_op, s_req_addr, s_req_tag})) begin
      upgrade_crossed <= 1'b0;
    end else if (snp_inv_taken && snp_inv_addr == s_req_addr &&
                 s_req_op == `GLC_SREQ_UPGRADE) begin
      upgrade_crossed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_own <= '0;
    end else if (req_in) begin
      req_own[req_in_count[1:0]] <= upgrade_crossed;
    end
  end

  // It leaves for the RT as RdOwn
  a_crossed_upgrade_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rt_req_valid && req_own[req_out_count[1:0]] |-> sp_rt_req_op == `GLC_SREQ_RD_OWN);

  // The port's count of held requests follows its skid
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_held_reg <= 2'd2 && (req_held_reg != 2'd0) == req_head_valid);

  // Quiesce stops requests and consults from its second cycle on
  a_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(pm_quiesce) |-> !s_req_ready && !s_snp_ready);

  // Only checked requests and consults reach the trackers
  a_req_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rt_req_valid |-> (^sp_rt_req_addr) == strap_half && {1'b0, req_home} < plane_size &&
      req_home != strap_socket_id);
  a_con_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_ht_con_valid |-> (^sp_ht_con_addr) == strap_half && {1'b0, con_home} < plane_size &&
      con_home == strap_socket_id);

  // A WriteBack reaches the RT after both of its beats
  a_wb_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rt_req_valid && sp_rt_req_op == `GLC_SREQ_WRITE_BACK |-> wb_in_reg[sp_rt_req_tag[IDX_W-1:0]]);

  // A tag is never both delivered and dropped
  a_wb_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_in_reg & wb_drop_reg) == '0);

  // Known error codes only
  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_err_valid |-> sp_err_code inside {4'd1, 4'd2, 4'd3, 4'd11, 4'd12});

  // Channels toward the trackers hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rt_req_valid && !sp_rt_req_ready |=> sp_rt_req_valid && $stable(
      {sp_rt_req_op, sp_rt_req_addr, sp_rt_req_tag}
  ));
  a_con_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_ht_con_valid && !sp_ht_con_ready |=> sp_ht_con_valid && $stable(
      sp_ht_con_addr
  ));

endmodule

bind glc_sp_inbound glc_sp_inbound_sva u_sp_inbound_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pm_quiesce(pm_quiesce),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_op(s_req_op),
    .s_req_addr(s_req_addr),
    .s_req_tag(s_req_tag),
    .snp_inv_taken(snp_inv_taken),
    .snp_inv_addr(snp_inv_addr),
    .req_head_valid(req_head_valid),
    .req_head_ready(req_head_ready),
    .req_held_reg(req_held_reg),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_op(s_rsp_op),
    .s_rsp_tag(s_rsp_tag),
    .rt_tag_busy(rt_tag_busy),
    .sp_rt_rsp_valid(sp_rt_rsp_valid),
    .sp_rt_rsp_op(sp_rt_rsp_op),
    .sp_rt_rsp_tag(sp_rt_rsp_tag),
    .s_snp_ready(s_snp_ready),
    .s_rsp_ready(s_rsp_ready),
    .s_dat0_ready(s_dat0_ready),
    .s_dat1_ready(s_dat1_ready),
    .sp_rt_req_valid(sp_rt_req_valid),
    .sp_rt_req_ready(sp_rt_req_ready),
    .sp_rt_req_op(sp_rt_req_op),
    .sp_rt_req_addr(sp_rt_req_addr),
    .sp_rt_req_tag(sp_rt_req_tag),
    .sp_ht_con_valid(sp_ht_con_valid),
    .sp_ht_con_ready(sp_ht_con_ready),
    .sp_ht_con_addr(sp_ht_con_addr),
    .strap_socket_id(strap_socket_id),
    .strap_dim(strap_dim),
    .strap_half(strap_half),
    .wb_in_reg(wb_in_reg),
    .wb_drop_reg(wb_drop_reg),
    .sp_err_valid(sp_err_valid),
    .sp_err_code(sp_err_code)
);
