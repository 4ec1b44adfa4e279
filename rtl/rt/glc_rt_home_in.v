// Responses and grant data from the homes, checked against the entry that
// their tag names. A response is registered on arrival and checked the cycle
// after. Grant data is checked on arrival and written into the line buffer
// the cycle after. A message that does not fit its entry's state, opcode or
// home is dropped and reported.
`include "glc_defines.vh"

module glc_rt_home_in (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire push_room,

    input  wire                    msg_rt_rsp_valid,
    output wire                    msg_rt_rsp_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_rsp_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_rsp_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_rsp_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_rsp_addr,

    input  wire                    msg_rt_dat_valid,
    output wire                    msg_rt_dat_ready,
    input  wire [ `GLC_SOCK_W-1:0] msg_rt_dat_src,
    input  wire [   `GLC_OP_W-1:0] msg_rt_dat_op,
    input  wire [  `GLC_TAG_W-1:0] msg_rt_dat_tag,
    input  wire [`GLC_LADDR_W-1:0] msg_rt_dat_addr,
    input  wire [ `GLC_LINE_W-1:0] msg_rt_dat_data,

    input wire [             3*`GLC_RT_ENTRIES-1:0] entry_state,
    input wire [`GLC_SREQ_OP_W*`GLC_RT_ENTRIES-1:0] entry_op,
    input wire [  `GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,
    input wire [               `GLC_RT_ENTRIES-1:0] convert,

    output wire                      rsp_final,
    output wire                      rsp_upgrade,
    output wire                      rsp_retry,
    output wire [ `GLC_RT_IDX_W-1:0] rsp_index,
    output wire [`GLC_MRSP_OP_W-1:0] rsp_result,
    output wire [    `GLC_TAG_W-1:0] rsp_aux,
    output wire                      credit_take,
    output wire [ `GLC_RT_IDX_W-1:0] credit_index,

    input  wire [`GLC_RT_ENTRIES-1:0] entry_served,
    output wire                     grant_valid,
    output wire                     grant_write,
    output wire [`GLC_RT_IDX_W-1:0] grant_index,
    output wire                     grant_shared,
    output wire [   `GLC_TAG_W-1:0] grant_aux,
    output wire [  `GLC_LINE_W-1:0] grant_data,

    input  wire [`GLC_TRK_BANKS-1:0] serve_bank,
    output wire [`GLC_TRK_BANKS-1:0] line_bank,
    output wire                    push_check,
    output wire                    push_valid,
    output wire [`GLC_LADDR_W-1:0] push_addr,
    output wire [  `GLC_TAG_W-1:0] push_tag,

    output wire                    rsp_bad,
    output wire [`GLC_LADDR_W-1:0] rsp_bad_addr,
    output wire                    dat_bad,
    output wire [`GLC_LADDR_W-1:0] dat_bad_addr,

    output wire idle
);

  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam LW = `GLC_LINE_W;
  localparam HW = `GLC_SOCK_W;
  localparam OW = `GLC_SREQ_OP_W;

  localparam [2:0] ST_SENT = 3'd3;

  wire grant_ok;
  wire [W-1:0] dat_index;

  // Responses
  reg rsp_in_valid_reg;
  reg [HW-1:0] rsp_in_src_reg;
  reg [`GLC_OP_W-1:0] rsp_in_op_reg;
  reg [T-1:0] rsp_in_tag_reg;
  reg [A-1:0] rsp_in_addr_reg;

  assign msg_rt_rsp_ready = run;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_in_valid_reg <= 1'b0;
    end else begin
      rsp_in_valid_reg <= msg_rt_rsp_valid && msg_rt_rsp_ready;
    end
  end

  always @(posedge clk) begin
    if (msg_rt_rsp_valid) begin
      rsp_in_src_reg  <= msg_rt_rsp_src;
      rsp_in_op_reg   <= msg_rt_rsp_op;
      rsp_in_tag_reg  <= msg_rt_rsp_tag;
      rsp_in_addr_reg <= msg_rt_rsp_addr;
    end
  end

  wire [W-1:0] index = rsp_in_tag_reg[W-1:0];
  wire [HW-1:0] rsp_entry_home = entry_addr[A*index+`GLC_HOME_LSB+:HW];
  wire [OW-1:0] rsp_entry_op = entry_op[OW*index+:OW];
  wire rsp_from_home = rsp_in_src_reg == rsp_entry_home;
  wire rsp_sent = (entry_state[3*index+:3] == ST_SENT) && rsp_from_home &&
      !(grant_ok && (dat_index == index));
  wire rsp_fire = rsp_in_valid_reg;
  wire is_upgrade = rsp_in_op_reg == `GLC_OP_COMP_UPGRADE;
  wire is_wback = rsp_in_op_reg == `GLC_OP_WB_ACK;
  wire is_retry = rsp_in_op_reg == `GLC_OP_RETRY;
  wire is_credit = rsp_in_op_reg == `GLC_OP_CREDIT_GRANT;
  wire is_error = rsp_in_op_reg == `GLC_OP_ERR_RSP;
  wire credit_ok;

  wire upgrade_ok = rsp_fire && is_upgrade && rsp_sent &&
      (rsp_entry_op == `GLC_SREQ_UPGRADE) && !convert[index];
  wire wback_ok = rsp_fire && is_wback && rsp_sent && (rsp_entry_op == `GLC_SREQ_WRITE_BACK);
  wire retry_ok = rsp_fire && is_retry && rsp_sent;
  wire credit_ok_take = rsp_fire && is_credit && credit_ok;
  // An ErrRsp comes from the instance that took a misrouted request, not
  // from the line's home, so it is matched on the home its line names
  wire error_home = rsp_in_addr_reg[`GLC_HOME_MSB:`GLC_HOME_LSB] == rsp_entry_home;
  wire error_open = (entry_state[3*index+:3] == ST_SENT) && !(grant_ok && (dat_index == index));
  wire error_ok = rsp_fire && is_error && error_open && error_home;

  wire retry_empty;

  glc_rt_retry u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .append_valid(retry_ok),
      .append_home(rsp_in_src_reg),
      .append_index(index),
      .pop_valid(rsp_fire && is_credit),
      .pop_home(rsp_in_src_reg),
      .pop_ok(credit_ok),
      .pop_index(credit_index),
      .empty(retry_empty)
  );

  assign rsp_final = upgrade_ok || wback_ok || error_ok;
  assign rsp_upgrade = upgrade_ok;
  assign rsp_retry = retry_ok;
  assign rsp_index = index;
  assign rsp_result = upgrade_ok ? `GLC_MRSP_UPGRADE_DONE :
      wback_ok ? `GLC_MRSP_WB_DONE : `GLC_MRSP_REQ_ERROR;
  assign rsp_aux = rsp_in_addr_reg[T-1:0];
  assign credit_take = credit_ok_take;
  assign rsp_bad = rsp_fire && !(upgrade_ok || wback_ok || retry_ok || credit_ok_take || error_ok);
  assign rsp_bad_addr = rsp_in_addr_reg;

  // Grant data, checked on arrival against the entry and applied the cycle
  // after. An entry that leaves SENT in the cycle of the check is missed by
  // it, so that entry is refused here.
  reg dat_in_valid_reg;
  reg dat_in_ok_reg;
  reg dat_in_write_reg;
  reg dat_in_shared_reg;
  reg dat_in_push_reg;
  reg [T-1:0] dat_in_tag_reg;
  reg [A-1:0] dat_in_addr_reg;
  reg [LW-1:0] dat_in_data_reg;

  // A PushData's line is compared in the cycle after its arrival and decided
  // in the one after that. Intake pauses for the compare cycle, so the
  // message registers still hold the push when it is decided and no grant
  // writes the line buffer beside a served push.
  reg push_decide_reg;
  wire push_compare = dat_in_valid_reg && dat_in_push_reg;

  assign msg_rt_dat_ready = run && push_room && !push_compare;

  wire [W-1:0] arrive_index = msg_rt_dat_tag[W-1:0];
  wire [HW-1:0] arrive_home = entry_addr[A*arrive_index+`GLC_HOME_LSB+:HW];
  wire [OW-1:0] arrive_op = entry_op[OW*arrive_index+:OW];
  wire arrive_sent = (entry_state[3*arrive_index+:3] == ST_SENT) && (msg_rt_dat_src == arrive_home);
  wire arrive_clash = ((rsp_final || rsp_retry) && (index == arrive_index)) ||
      (grant_ok && (dat_index == arrive_index));
  wire arrive_shared = (msg_rt_dat_op == `GLC_OP_DATA_S) && (arrive_op == `GLC_SREQ_RD_SHARED);
  wire arrive_owned = (msg_rt_dat_op == `GLC_OP_DATA_M) &&
      ((arrive_op == `GLC_SREQ_RD_OWN) || (arrive_op == `GLC_SREQ_UPGRADE));
  // PushData names the home's entry, and its line is matched the cycle after
  wire arrive_push = (msg_rt_dat_op == `GLC_OP_PUSH_DATA) &&
      (msg_rt_dat_src == msg_rt_dat_addr[`GLC_HOME_MSB:`GLC_HOME_LSB]);

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_in_valid_reg <= 1'b0;
      push_decide_reg  <= 1'b0;
    end else begin
      dat_in_valid_reg <= msg_rt_dat_valid && msg_rt_dat_ready;
      push_decide_reg  <= push_compare;
    end
  end

  // The line buffer bank that a grant or a served push writes in the next
  // cycle, so that the reads' bank check starts from a register of its own
  // and not from the write's select of the RAM inputs
  wire arrive_ok = arrive_sent && !arrive_clash && (arrive_shared || arrive_owned) && !arrive_push;
  // The socket already has the line of a read served by a push, and its slot
  // may hold the beats of a WriteBack on the same tag by now
  wire arrive_write = arrive_ok && !entry_served[arrive_index];
  reg [`GLC_TRK_BANKS-1:0] line_bank_reg;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_bank_reg <= {`GLC_TRK_BANKS{1'b0}};
    end else begin
      for (b = 0; b < `GLC_TRK_BANKS; b = b + 1) begin
        line_bank_reg[b] <= serve_bank[b] ||
            (msg_rt_dat_valid && msg_rt_dat_ready && arrive_write &&
             (arrive_index[`GLC_TRK_BANK_W-1:0] == b[`GLC_TRK_BANK_W-1:0]));
      end
    end
  end

  assign line_bank = line_bank_reg;

  always @(posedge clk) begin
    if (msg_rt_dat_valid && msg_rt_dat_ready) begin
      dat_in_ok_reg <= arrive_ok;
      dat_in_write_reg <= arrive_write;
      dat_in_shared_reg <= arrive_shared;
      dat_in_push_reg <= arrive_push;
      dat_in_tag_reg <= msg_rt_dat_tag;
      dat_in_addr_reg <= msg_rt_dat_addr;
      dat_in_data_reg <= msg_rt_dat_data;
    end
  end

  assign dat_index = dat_in_tag_reg[W-1:0];
  assign grant_ok = dat_in_valid_reg && dat_in_ok_reg;

  assign grant_valid = grant_ok;
  assign grant_write = grant_ok && dat_in_write_reg;
  assign grant_index = dat_index;
  assign grant_shared = dat_in_shared_reg;
  assign grant_aux = dat_in_addr_reg[T-1:0];
  assign grant_data = dat_in_data_reg;
  assign push_check = push_compare;
  assign push_valid = push_decide_reg;
  assign push_addr = dat_in_addr_reg;
  assign push_tag = dat_in_tag_reg;
  assign dat_bad = dat_in_valid_reg && !grant_ok && !dat_in_push_reg;
  assign dat_bad_addr = dat_in_addr_reg;

  assign idle = retry_empty && !rsp_in_valid_reg && !dat_in_valid_reg && !push_decide_reg;

endmodule
