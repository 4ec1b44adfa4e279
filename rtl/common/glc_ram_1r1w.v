// Two-port RAM, one read and one write a cycle, read data the next cycle.
// A read of the address written in the same cycle returns the old data.
// With GLC_USE_MACROS an array over 4,096 bits is tiled by depth and width
// onto one kind of ASAP7 fakeregfile macro, chosen as for glc_ram_1rw.
module glc_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 320,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  // Macro list
  localparam NUM_KINDS = 3;
  localparam MACRO_CHARGE = 8192;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 128;
        1: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 64;
        1: kind_width = 64;
        default: kind_width = 46;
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

      wire [TILE_ADDR_W-1:0] tile_waddr;
      wire [TILE_ADDR_W-1:0] tile_raddr;
      wire [ROW_W-1:0] wrow;
      wire [ROW_W-1:0] rrow;

      // Address split
      if (ROWS > 1) begin : g_wsplit
        assign tile_waddr = waddr[TILE_ADDR_W-1:0];
        assign wrow = waddr[TILE_ADDR_W+:ROW_W];
      end else begin : g_wsplit
        reg [TILE_ADDR_W-1:0] waddr_ext;
        always @* begin
          waddr_ext = {TILE_ADDR_W{1'b0}};
          waddr_ext[ADDR_W-1:0] = waddr;
        end
        assign tile_waddr = waddr_ext;
        assign wrow = 1'b0;
      end
      if (ROWS > 1) begin : g_rsplit
        assign tile_raddr = raddr[TILE_ADDR_W-1:0];
        assign rrow = raddr[TILE_ADDR_W+:ROW_W];
      end else begin : g_rsplit
        reg [TILE_ADDR_W-1:0] raddr_ext;
        always @* begin
          raddr_ext = {TILE_ADDR_W{1'b0}};
          raddr_ext[ADDR_W-1:0] = raddr;
        end
        assign tile_raddr = raddr_ext;
        assign rrow = 1'b0;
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
        if (re) read_row_reg <= rrow;
      end

      assign rdata = tile_rdata[read_row_reg*LINE_W+:WIDTH];

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire tile_we = we && (wrow == r);
        wire tile_re = re && (rrow == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = line_wdata[c*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;
          assign tile_rdata[r*LINE_W+c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
          case (KIND)
            0: begin : g_m
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (tile_raddr),
                  .rdata_out(tile_rd),
                  .wen_in   (tile_we),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wd),
                  .wmask_in ({TILE_WIDTH{1'b1}})
              );
            end
            1: begin : g_m
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (tile_raddr),
                  .rdata_out(tile_rd),
                  .wen_in   (tile_we),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wd),
                  .wmask_in ({TILE_WIDTH{1'b1}})
              );
            end
            default:
            begin : g_m
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (tile_raddr),
                  .rdata_out(tile_rd),
                  .wen_in   (tile_we),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wd),
                  .wmask_in ({TILE_WIDTH{1'b1}})
              );
            end
          endcase
        end
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) mem_reg[waddr] <= wdata;
        if (re) rdata_reg <= mem_reg[raddr];
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
