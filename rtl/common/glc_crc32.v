`include "glc_defines.vh"

// CRC-32 of the flit's first 352 bits, equal to zlib's crc32 over the
// 44 bytes data[8i+7:8i] taken in order of i, least significant bit first
module glc_crc32 (
    input  wire [`GLC_CRC_DATA_W-1:0] data,
    output wire [     `GLC_CRC_W-1:0] crc
);

  localparam [31:0] POLY = 32'hEDB88320;

  function [31:0] crc_bits;
    input [`GLC_CRC_DATA_W-1:0] bits;
    integer k;
    reg [31:0] state;
    begin
      state = 32'hFFFFFFFF;
      for (k = 0; k < `GLC_CRC_DATA_W; k = k + 1) begin
        if (state[0] ^ bits[k]) state = (state >> 1) ^ POLY;
        else state = state >> 1;
      end
      crc_bits = ~state;
    end
  endfunction

  assign crc = crc_bits(data);

endmodule
