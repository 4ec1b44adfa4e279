`include "glc_defines.vh"

// CRC-32 of the flit's first 352 bits, equal to zlib's crc32 over the
// 44 bytes data[8i+7:8i] taken in order of i, least significant bit first.
// The CRC is affine in the data, so each output bit is the parity of a
// constant mask of the data, plus a constant. Writing it that way gives
// synthesis a flat XOR tree per bit instead of a 352-step chain.
module glc_crc32 (
    input  wire [`GLC_CRC_DATA_W-1:0] data,
    output wire [     `GLC_CRC_W-1:0] crc
);

  localparam N = `GLC_CRC_DATA_W;
  localparam [31:0] POLY = 32'hEDB88320;

  // Masks of the data bits that reach each output bit, found by running
  // the bit-serial register on masks instead of values. One call gives all
  // 32 masks, because Verilator took about 25 s of CPU time to evaluate a
  // call per output bit in every build and lint that holds the link.
  function [32*N-1:0] crc_masks;
    input unused;
    reg [N-1:0] state[0:31];
    reg [N-1:0] feedback;
    integer k;
    integer i;
    begin
      for (i = 0; i < 32; i = i + 1) state[i] = {N{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        feedback = state[0];
        feedback[k] = ~feedback[k];
        for (i = 0; i < 31; i = i + 1) state[i] = state[i+1] ^ (POLY[i] ? feedback : {N{1'b0}});
        state[31] = POLY[31] ? feedback : {N{1'b0}};
      end
      for (i = 0; i < 32; i = i + 1) crc_masks[i*N+:N] = state[i];
    end
  endfunction

  // Output of the all-zero message, already inverted
  function [31:0] crc_zero;
    input unused;
    reg [31:0] state;
    integer k;
    begin
      state = 32'hFFFFFFFF;
      for (k = 0; k < N; k = k + 1) begin
        if (state[0]) state = (state >> 1) ^ POLY;
        else state = state >> 1;
      end
      crc_zero = ~state;
    end
  endfunction

  localparam [31:0] ZERO = crc_zero(1'b0);
  localparam [32*N-1:0] MASKS = crc_masks(1'b0);

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin : g_bit
      assign crc[bit_index] = (^(data & MASKS[bit_index*N+:N])) ^ ZERO[bit_index];
    end
  endgenerate

endmodule
