// Population count as a balanced adder tree

module glc_push_count #(
    parameter N  = 32,
    parameter CW = 7
) (
    input  [ N-1:0] bits,
    output [CW-1:0] count
);

  generate
    if (N == 1) begin : g_leaf
      assign count = {{(CW - 1) {1'b0}}, bits[0]};
    end else begin : g_split
      localparam LOW = N / 2;
      wire [CW-1:0] count_low;
      wire [CW-1:0] count_high;
      glc_push_count #(
          .N (LOW),
          .CW(CW)
      ) u_low (
          .bits (bits[LOW-1:0]),
          .count(count_low)
      );
      glc_push_count #(
          .N (N - LOW),
          .CW(CW)
      ) u_high (
          .bits (bits[N-1:LOW]),
          .count(count_high)
      );
      assign count = count_low + count_high;
    end
  endgenerate

endmodule
