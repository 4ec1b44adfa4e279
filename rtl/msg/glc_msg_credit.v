// Injection credit state of one lane
`include "glc_defines.vh"

module glc_msg_credit (
    input wire clk,
    input wire rst_n,
    input wire send_valid,
    input wire [`GLC_CLASS_W-1:0] send_class,
    input wire free_valid,
    input wire [`GLC_VC_W-1:0] free_vc,
    output reg [`GLC_NCLASS-1:0] ok_one,
    output reg [`GLC_NCLASS-1:0] ok_two,
    output wire empty
);

  localparam CNT_W = `GLC_BUF_IDX_W + 2;
  localparam RESERVE = `GLC_VC_RESERVE;
  localparam POOL = `GLC_BUF_FLITS - `GLC_NVC * `GLC_VC_RESERVE;

  // Plus and minus one as carry chains on the registers, written out so that
  // synthesis does not merge them into one adder behind the late send and free
  function [CNT_W-1:0] plus_one;
    input [CNT_W-1:0] value;
    integer b;
    reg carry;
    begin
      carry = 1'b1;
      for (b = 0; b < CNT_W; b = b + 1) begin
        plus_one[b] = value[b] ^ carry;
        carry = carry & value[b];
      end
    end
  endfunction

  function [CNT_W-1:0] minus_one;
    input [CNT_W-1:0] value;
    integer b;
    reg borrow;
    begin
      borrow = 1'b1;
      for (b = 0; b < CNT_W; b = b + 1) begin
        minus_one[b] = value[b] ^ borrow;
        borrow = borrow & ~value[b];
      end
    end
  endfunction

  reg [`GLC_NCLASS*CNT_W-1:0] occ_reg;
  reg [`GLC_NCLASS*CNT_W-1:0] occ_next;
  reg [CNT_W-1:0] shared_reg;
  reg [CNT_W-1:0] shared_next;

  // Start checks for one- and two-flit packets
  // A packet draws on the shared pool only for the flits that take its class
  // above the reserve, so each check is a compare of the counts with constants.
  integer c;
  reg [CNT_W-1:0] occ;
  always @(*) begin
    for (c = 0; c < `GLC_NCLASS; c = c + 1) begin
      occ = occ_reg[c*CNT_W+:CNT_W];
      ok_one[c] = (occ < RESERVE) || (shared_reg < POOL);
      ok_two[c] = (occ + 2 <= RESERVE) || (occ + 1 == RESERVE && shared_reg < POOL) ||
          (occ >= RESERVE && shared_reg + 2 <= POOL);
    end
  end

  // Sends and frees
  // Every count moves by at most one flit a cycle, so the shared use follows
  // from per-class flags instead of a sum behind the late send and free.
  integer v;
  reg [CNT_W-1:0] count_now;
  reg up;
  reg down;
  reg [`GLC_NCLASS-1:0] at_reserve;
  reg [`GLC_NCLASS-1:0] over_reserve;
  always @(*) begin
    for (v = 0; v < `GLC_NCLASS; v = v + 1) begin
      count_now = occ_reg[v*CNT_W+:CNT_W];
      up = send_valid && send_class == v[`GLC_CLASS_W-1:0];
      down = free_valid && free_vc == {1'b0, v[`GLC_CLASS_W-1:0]};
      if (up && !down) occ_next[v*CNT_W+:CNT_W] = plus_one(count_now);
      else if (down && !up) occ_next[v*CNT_W+:CNT_W] = minus_one(count_now);
      else occ_next[v*CNT_W+:CNT_W] = count_now;
      at_reserve[v]   = count_now >= RESERVE;
      over_reserve[v] = count_now > RESERVE;
    end
  end

  wire free_class_valid = free_valid && !free_vc[`GLC_VC_W-1];
  wire same_class = send_valid && free_class_valid && free_vc[`GLC_CLASS_W-1:0] == send_class;
  wire shared_grow = send_valid && !same_class && at_reserve[send_class];
  wire shared_shrink = free_class_valid && !same_class && over_reserve[free_vc[`GLC_CLASS_W-1:0]];

  always @(*) begin
    if (shared_grow && !shared_shrink) shared_next = plus_one(shared_reg);
    else if (shared_shrink && !shared_grow) shared_next = minus_one(shared_reg);
    else shared_next = shared_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occ_reg <= {`GLC_NCLASS * CNT_W{1'b0}};
      shared_reg <= {CNT_W{1'b0}};
    end else begin
      occ_reg <= occ_next;
      shared_reg <= shared_next;
    end
  end

  assign empty = ~|occ_reg;

endmodule
