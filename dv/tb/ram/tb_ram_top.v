// RAM wrappers at the sizes the design uses, plus odd and small ones

module tb_ram_top #(
    parameter NSP = 6,
    parameter NTP = 4
) (
    input  wire               clk,
    input  wire [    NSP-1:0] sp_ce,
    input  wire [    NSP-1:0] sp_we,
    input  wire [ NSP*11-1:0] sp_addr,
    input  wire [    NTP-1:0] tp_we,
    input  wire [ NTP*11-1:0] tp_waddr,
    input  wire [    NTP-1:0] tp_re,
    input  wire [ NTP*11-1:0] tp_raddr,
    input  wire [      639:0] wdata,
    output wire [NSP*640-1:0] sp_rdata,
    output wire [NTP*640-1:0] tp_rdata,
    output wire [  NSP*8-1:0] sp_kind,
    output wire [  NTP*8-1:0] tp_kind
);

  // Sizes, kept equal to the table in tb_ram.cpp
  function integer sp_depth;
    input integer k;
    case (k)
      0: sp_depth = 512;
      1: sp_depth = 64;
      2: sp_depth = 64;
      3: sp_depth = 64;
      4: sp_depth = 200;
      default: sp_depth = 16;
    endcase
  endfunction

  function integer sp_width;
    input integer k;
    case (k)
      0: sp_width = 624;
      1: sp_width = 624;
      2: sp_width = 256;
      3: sp_width = 512;
      4: sp_width = 100;
      default: sp_width = 32;
    endcase
  endfunction

  function integer tp_depth;
    input integer k;
    case (k)
      0: tp_depth = 128;
      1: tp_depth = 32;
      2: tp_depth = 100;
      default: tp_depth = 8;
    endcase
  endfunction

  function integer tp_width;
    input integer k;
    case (k)
      0: tp_width = 320;
      1: tp_width = 320;
      2: tp_width = 70;
      default: tp_width = 16;
    endcase
  endfunction

  genvar k;
  generate
    for (k = 0; k < NSP; k = k + 1) begin : g_sp
      localparam DEPTH = sp_depth(k);
      localparam WIDTH = sp_width(k);
      localparam ADDR_W = $clog2(DEPTH);
      wire [WIDTH-1:0] rdata;
      glc_ram_1rw #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (sp_ce[k]),
          .we   (sp_we[k]),
          .addr (sp_addr[k*11+:ADDR_W]),
          .wdata(wdata[WIDTH-1:0]),
          .rdata(rdata)
      );
      assign sp_rdata[k*640+:640] = {{(640 - WIDTH) {1'b0}}, rdata};
`ifdef GLC_USE_MACROS
      if (DEPTH * WIDTH > 4096) begin : g_kind
        assign sp_kind[k*8+:8] = u_ram.g_macro.KIND;
      end else begin : g_kind
        assign sp_kind[k*8+:8] = 8'hff;
      end
`else
      assign sp_kind[k*8+:8] = 8'hff;
`endif
    end

    for (k = 0; k < NTP; k = k + 1) begin : g_tp
      localparam DEPTH = tp_depth(k);
      localparam WIDTH = tp_width(k);
      localparam ADDR_W = $clog2(DEPTH);
      wire [WIDTH-1:0] rdata;
      glc_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .we   (tp_we[k]),
          .waddr(tp_waddr[k*11+:ADDR_W]),
          .wdata(wdata[WIDTH-1:0]),
          .re   (tp_re[k]),
          .raddr(tp_raddr[k*11+:ADDR_W]),
          .rdata(rdata)
      );
      assign tp_rdata[k*640+:640] = {{(640 - WIDTH) {1'b0}}, rdata};
`ifdef GLC_USE_MACROS
      if (DEPTH * WIDTH > 4096) begin : g_kind
        assign tp_kind[k*8+:8] = u_ram.g_macro.KIND;
      end else begin : g_kind
        assign tp_kind[k*8+:8] = 8'hff;
      end
`else
      assign tp_kind[k*8+:8] = 8'hff;
`endif
    end
  endgenerate

endmodule
