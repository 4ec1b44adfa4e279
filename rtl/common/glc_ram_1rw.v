// Single-port RAM, one read or one write a cycle, read data the next cycle.
// With GLC_USE_MACROS an array over 4,096 bits is tiled by depth and width
// onto one kind of ASAP7 fakeram7 macro, chosen for the fewest stored bits
// with a fixed charge per macro. Smaller arrays always stay in flops.
module glc_ram_1rw #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Macro list
  localparam NUM_KINDS = 9;
  localparam MACRO_CHARGE = 8192;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 2048;
        1: kind_depth = 256;
        2: kind_depth = 64;
        3: kind_depth = 256;
        4: kind_depth = 256;
        5: kind_depth = 128;
        default: kind_depth = 64;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 39;
        1: kind_width = 256;
        2: kind_width = 256;
        3: kind_width = 32;
        4: kind_width = 34;
        5: kind_width = 64;
        6: kind_width = 21;
        7: kind_width = 25;
        default: kind_width = 28;
      endcase
    end
  endfunction

  function integer kind_cost;
    input integer kind;
    begin
      kind_cost = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
          (kind_depth(kind) * kind_width(kind) + MACRO_CHARGE);
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < NUM_KINDS; kind = kind + 1)
      if (kind_cost(kind) < kind_cost(best_kind)) best_kind = kind;
    end
  endfunction

`ifdef GLC_USE_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  genvar r, c;

  generate
    if (USE_MACROS) begin : g_macro
      // Grid
      localparam KIND = best_kind(0);
      localparam TILE_DEPTH = kind_depth(KIND);
      localparam TILE_WIDTH = kind_width(KIND);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam LINE_W = COLS * TILE_WIDTH;

      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROW_W-1:0] row;

      // Address split
      if (ROWS > 1) begin : g_asplit
        assign tile_addr = addr[TILE_ADDR_W-1:0];
        assign row = addr[TILE_ADDR_W+:ROW_W];
      end else begin : g_asplit
        reg [TILE_ADDR_W-1:0] addr_ext;
        always @* begin
          addr_ext = {TILE_ADDR_W{1'b0}};
          addr_ext[ADDR_W-1:0] = addr;
        end
        assign tile_addr = addr_ext;
        assign row = 1'b0;
      end
      reg [LINE_W-1:0] line_wdata;
      wire [ROWS*LINE_W-1:0] tile_rdata;

      // The row of the last read selects the read data, which then holds like
      // the macros' own outputs until the next read
      reg [ROW_W-1:0] read_row_reg;

      always @* begin
        line_wdata = {LINE_W{1'b0}};
        line_wdata[WIDTH-1:0] = wdata;
      end

      always @(posedge clk) begin
        if (ce && !we) read_row_reg <= row;
      end

      assign rdata = tile_rdata[read_row_reg*LINE_W+:WIDTH];

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire tile_ce = ce && (row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = line_wdata[c*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;
          assign tile_rdata[r*LINE_W+c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
          case (KIND)
            0: begin : g_m
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            1: begin : g_m
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            2: begin : g_m
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            3: begin : g_m
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            4: begin : g_m
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            5: begin : g_m
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            6: begin : g_m
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            7: begin : g_m
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            default:
            begin : g_m
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
          endcase
        end
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce && we) mem_reg[addr] <= wdata;
        if (ce && !we) rdata_reg <= mem_reg[addr];
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
