// Configuration and status registers behind an APB4 slave.
// The read data, the error response and the write permission of an access
// are decided in its setup phase and registered, so the access phase always
// completes with no wait state. Events are registered once before they reach
// the counters, and the first error report is kept until software clears it.
`include "glc_defines.vh"

module glc_regs (
    input wire clk,
    input wire rst_n,
    input wire [`GLC_SOCK_W-1:0] strap_socket_id,
    input wire [`GLC_DIM_W-1:0] strap_dim,
    input wire strap_half,
    input wire pm_quiesced,
    input wire pm_inst_idle,
    input wire [`GLC_PM_IDLE_W-1:0] pm_unit_idle,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`GLC_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`GLC_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`GLC_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [`GLC_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,

    // Events
    input wire [`GLC_NLINK-1:0] ev_link_tx_payload,
    input wire [`GLC_NLINK-1:0] ev_link_tx_idle,
    input wire [`GLC_NLINK-1:0] ev_link_rx_payload,
    input wire [`GLC_NLINK-1:0] ev_link_crc_err,
    input wire [`GLC_NLINK-1:0] ev_link_replay,
    input wire [`GLC_NLINK-1:0] ev_link_standby,
    input wire [`GLC_NLINK-1:0] ev_link_down,
    input wire ev_ht_retry,
    input wire ev_ht_remote_read,
    input wire ev_push_issued,
    input wire ev_push_used,
    input wire ev_push_unread,
    input wire ev_push_dropped,
    input wire ev_push_arm_lost,
    input wire [`GLC_PM_UNITS-1:0] ev_unit_en,

    // Error reports
    input wire sp_err_valid,
    input wire [3:0] sp_err_code,
    input wire [`GLC_LADDR_W-1:0] sp_err_addr,
    input wire rt_err_valid,
    input wire [3:0] rt_err_code,
    input wire [`GLC_LADDR_W-1:0] rt_err_addr,
    input wire ht_err_valid,
    input wire [3:0] ht_err_code,
    input wire [`GLC_LADDR_W-1:0] ht_err_addr,
    input wire [`GLC_NLINK-1:0] link_err_valid,
    input wire [`GLC_NLINK*4-1:0] link_err_code,
    input wire [`GLC_NLINK*`GLC_LADDR_W-1:0] link_err_addr,

    // Configuration
    output wire [2*`GLC_NSOCK*3-1:0] cfg_route_own,
    output wire [`GLC_NLINK*2*`GLC_NSOCK*3-1:0] cfg_route_nbr,
    output wire [`GLC_NLINK-1:0] cfg_link_en,
    output wire [`GLC_NLINK-1:0] cfg_link_failed,
    output wire [3:0] cfg_ht_rsv_sock,
    output wire [3:0] cfg_ht_rsv_push,
    output wire [3:0] cfg_ht_rsv_evict,
    output wire [8:0] cfg_ht_shared,
    output wire [23:0] cfg_trk_timeout,
    output wire [15:0] cfg_replay_timeout,
    output wire [7:0] cfg_replay_limit,
    output wire [15:0] cfg_stby_idle,
    output wire cfg_push_en,
    output wire [1:0] cfg_push_thresh,
    output wire [12:0] cfg_push_delay_min,
    output wire [12:0] cfg_push_delay_max,
    output wire [12:0] cfg_push_delay_step,
    output wire [7:0] cfg_throttle_cap,
    output wire [7:0] cfg_throttle_leak,
    output wire cfg_quiesce,
    output wire cfg_pm_gate_en,
    output wire cfg_pm_stby_en,
    output wire [7:0] cfg_pm_hold,
    output wire [15:0] cfg_pm_idle,
    output wire [15:0] cfg_pm_link_idle,
    output wire cfg_write,
    output wire irq
);

  localparam UNITS = `GLC_PM_UNITS;
  localparam ERR_CODE_W = 4;
  localparam ROUTE_W = 2 * `GLC_NSOCK * 3;
  localparam ROUTE_SET_W = `GLC_NSOCK * 3;
  localparam DW = `GLC_APB_DATA_W;
  localparam NTABLE = `GLC_NLINK + 1;
  localparam NIRQ = 3 + `GLC_NLINK;

  // Counter words from offset 0x100, unmapped words have no counter. The
  // word index has six bits, so every one of its 64 words reads something.
  localparam NCNT = 49;
  localparam NCNT_SPAN = 64;
  localparam CNT_LINK_STRIDE = 8;
  localparam CNT_HT_RETRY = 24;
  localparam CNT_CYCLES = 30;
  localparam CNT_ARM_LOST = 31;
  localparam CNT_UNIT = 32;

`ifdef GLC_PNR_SIZE
  localparam [3:0] RSV_SOCK_RESET = 4'd4;
  localparam [3:0] RSV_PUSH_RESET = 4'd4;
  localparam [3:0] RSV_EVICT_RESET = 4'd4;
  localparam [8:0] SHARED_RESET = 9'd24;
`else
  localparam [3:0] RSV_SOCK_RESET = 4'd4;
  localparam [3:0] RSV_PUSH_RESET = 4'd8;
  localparam [3:0] RSV_EVICT_RESET = 4'd8;
  localparam [8:0] SHARED_RESET = 9'd208;
`endif

  // Register offsets
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_STRAP = 12'h004;
  localparam [11:0] A_CTRL = 12'h008;
  localparam [11:0] A_STATUS = 12'h00C;
  localparam [11:0] A_LINK_EN = 12'h010;
  localparam [11:0] A_LINK_FAILED = 12'h014;
  localparam [11:0] A_HT_RSV = 12'h018;
  localparam [11:0] A_HT_SHARED = 12'h01C;
  localparam [11:0] A_TRK_TIMEOUT = 12'h020;
  localparam [11:0] A_REPLAY_TIMEOUT = 12'h024;
  localparam [11:0] A_REPLAY_LIMIT = 12'h028;
  localparam [11:0] A_STBY_IDLE = 12'h02C;
  localparam [11:0] A_PUSH_CFG = 12'h030;
  localparam [11:0] A_PUSH_DELAY_MIN = 12'h034;
  localparam [11:0] A_PUSH_DELAY_MAX = 12'h038;
  localparam [11:0] A_PUSH_DELAY_STEP = 12'h03C;
  localparam [11:0] A_ERR_INFO = 12'h040;
  localparam [11:0] A_ERR_ADDR_LO = 12'h044;
  localparam [11:0] A_ERR_ADDR_HI = 12'h048;
  localparam [11:0] A_IRQ_STATUS = 12'h050;
  localparam [11:0] A_IRQ_ENABLE = 12'h054;
  localparam [11:0] A_PM_CFG = 12'h058;
  localparam [11:0] A_PM_IDLE = 12'h05C;
  localparam [11:0] A_PM_LINK_IDLE = 12'h060;
  localparam [11:0] A_PM_STATUS = 12'h064;
  localparam [11:0] A_ROUTE = 12'h080;
  localparam [11:0] A_COUNTER = 12'h100;

  localparam [DW-1:0] ID_VALUE = 32'h474C_4302;

  // Ascending e-cube entry: the lowest differing bit names the port. Set 1
  // entries keep next set 1, because nothing may return from set 1 to set 0.
  function [2:0] ecube_entry;
    input [`GLC_SOCK_W-1:0] own;
    input [`GLC_SOCK_W-1:0] dest;
    reg [`GLC_SOCK_W-1:0] diff;
    begin
      diff = own ^ dest;
      if (diff[0]) ecube_entry = 3'd0;
      else if (diff[1]) ecube_entry = 3'd1;
      else if (diff[2]) ecube_entry = 3'd2;
      else ecube_entry = {1'b0, `GLC_PORT_LOCAL};
    end
  endfunction

  function [ROUTE_W-1:0] ecube_table;
    input [`GLC_SOCK_W-1:0] own;
    integer d;
    begin
      for (d = 0; d < `GLC_NSOCK; d = d + 1) begin
        ecube_table[d*3+:3] = ecube_entry(own, d[`GLC_SOCK_W-1:0]);
        ecube_table[ROUTE_SET_W+d*3+:3] = ecube_entry(own, d[`GLC_SOCK_W-1:0]) | 3'b100;
      end
    end
  endfunction

  // Byte-lane merge of a write into an old value
  function [DW-1:0] merge;
    input [DW-1:0] old;
    input [DW-1:0] wdata;
    input [DW/8-1:0] strb;
    integer b;
    begin
      for (b = 0; b < DW / 8; b = b + 1) merge[b*8+:8] = strb[b] ? wdata[b*8+:8] : old[b*8+:8];
    end
  endfunction

  // Registers
  reg ready_reg;
  reg [DW-1:0] rdata_reg;
  reg error_reg;
  reg write_reg;
  reg quiesce_reg;
  reg push_en_reg;
  reg [`GLC_NLINK-1:0] link_en_reg;
  reg [`GLC_NLINK-1:0] link_failed_reg;
  reg [3:0] rsv_sock_reg;
  reg [3:0] rsv_push_reg;
  reg [3:0] rsv_evict_reg;
  reg [8:0] shared_reg;
  reg [23:0] trk_timeout_reg;
  reg [15:0] replay_timeout_reg;
  reg [7:0] replay_limit_reg;
  reg [15:0] stby_idle_reg;
  reg [1:0] push_thresh_reg;
  reg [7:0] throttle_cap_reg;
  reg [7:0] throttle_leak_reg;
  reg [12:0] delay_min_reg;
  reg [12:0] delay_max_reg;
  reg [12:0] delay_step_reg;
  reg [NTABLE*ROUTE_W-1:0] route_reg;
  reg err_valid_reg;
  reg err_overflow_reg;
  reg [2:0] err_unit_reg;
  reg [ERR_CODE_W-1:0] err_code_reg;
  reg [`GLC_LADDR_W-1:0] err_addr_reg;
  reg [NIRQ-1:0] irq_status_reg;
  reg [NIRQ-1:0] irq_enable_reg;
  reg irq_reg;
  reg pm_gate_en_reg;
  reg pm_stby_en_reg;
  reg [7:0] pm_hold_reg;
  reg [15:0] pm_idle_reg;
  reg [15:0] pm_link_idle_reg;
  wire [NCNT_SPAN*DW-1:0] count_word;

  // Access decode
  wire setup = s_apb_psel && !(s_apb_penable && ready_reg);
  wire access = s_apb_psel && s_apb_penable && ready_reg;
  wire [`GLC_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire in_route = addr[11:5] == A_ROUTE[11:5];
  wire [2:0] route_index = addr[4:2];
  wire in_counter = addr[11:8] == A_COUNTER[11:8] && (addr[7:6] != 2'b11 || addr[5:2] == 4'd0);
  wire [5:0] counter_index = addr[7:2];

  reg counter_mapped;
  always @(*) begin
    if (counter_index < CNT_HT_RETRY) counter_mapped = counter_index[2:0] < 3'd6;
    else counter_mapped = 1'b1;
  end

  reg [DW-1:0] read_value;
  reg mapped;
  always @(*) begin
    read_value = {DW{1'b0}};
    mapped = 1'b1;
    if (addr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (in_route) begin
      read_value[ROUTE_SET_W-1:0] = route_reg[route_index*ROUTE_SET_W+:ROUTE_SET_W];
    end else if (in_counter) begin
      mapped = counter_mapped;
      read_value = count_word[counter_index*DW+:DW];
    end else begin
      case (addr)
        A_ID: read_value = ID_VALUE;
        A_STRAP: begin
          read_value[2:0] = strap_socket_id;
          read_value[5:4] = strap_dim;
          read_value[8]   = strap_half;
        end
        A_CTRL: read_value[1:0] = {push_en_reg, quiesce_reg};
        A_STATUS: begin
          read_value[0]   = pm_quiesced;
          read_value[6:4] = ev_link_down;
        end
        A_LINK_EN: read_value[2:0] = link_en_reg;
        A_LINK_FAILED: read_value[2:0] = link_failed_reg;
        A_HT_RSV: begin
          read_value[3:0]   = rsv_sock_reg;
          read_value[11:8]  = rsv_push_reg;
          read_value[19:16] = rsv_evict_reg;
        end
        A_HT_SHARED: read_value[8:0] = shared_reg;
        A_TRK_TIMEOUT: read_value[23:0] = trk_timeout_reg;
        A_REPLAY_TIMEOUT: read_value[15:0] = replay_timeout_reg;
        A_REPLAY_LIMIT: read_value[7:0] = replay_limit_reg;
        A_STBY_IDLE: read_value[15:0] = stby_idle_reg;
        A_PUSH_CFG: begin
          read_value[1:0]   = push_thresh_reg;
          read_value[15:8]  = throttle_cap_reg;
          read_value[23:16] = throttle_leak_reg;
        end
        A_PUSH_DELAY_MIN: read_value[12:0] = delay_min_reg;
        A_PUSH_DELAY_MAX: read_value[12:0] = delay_max_reg;
        A_PUSH_DELAY_STEP: read_value[12:0] = delay_step_reg;
        A_ERR_INFO: begin
          read_value[0] = err_valid_reg;
          read_value[1] = err_overflow_reg;
          read_value[6:4] = err_unit_reg;
          read_value[11:8] = err_code_reg;
        end
        A_ERR_ADDR_LO: read_value = err_addr_reg[31:0];
        A_ERR_ADDR_HI: read_value[1:0] = err_addr_reg[33:32];
        A_IRQ_STATUS: read_value[NIRQ-1:0] = irq_status_reg;
        A_IRQ_ENABLE: read_value[NIRQ-1:0] = irq_enable_reg;
        A_PM_CFG: begin
          read_value[0]    = pm_gate_en_reg;
          read_value[1]    = pm_stby_en_reg;
          read_value[15:8] = pm_hold_reg;
        end
        A_PM_IDLE: read_value[15:0] = pm_idle_reg;
        A_PM_LINK_IDLE: read_value[15:0] = pm_link_idle_reg;
        A_PM_STATUS: begin
          read_value[`GLC_PM_IDLE_W-1:0] = pm_unit_idle;
          read_value[10] = pm_inst_idle;
          read_value[14:12] = ev_link_standby;
          read_value[16+:`GLC_PM_GATES] = ~ev_unit_en[`GLC_PM_GATES-1:0];
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // Route tables change only while the instance is quiesced
  wire reject = !mapped || (s_apb_pwrite && in_route && !pm_quiesced);

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      error_reg <= 1'b0;
      write_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
      if (setup) error_reg <= reject;
      // The strobe toward the power manager is set up here so that it needs
      // no path from the bus. An APB access always follows its setup.
      if (setup) write_reg <= s_apb_pwrite && !reject;
      else write_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (setup) rdata_reg <= read_value;
  end

  wire write = access && s_apb_pwrite && !error_reg;
  wire [DW-1:0] wdata = s_apb_pwdata;
  wire [DW/8-1:0] strb = s_apb_pstrb;
  wire [DW-1:0] wmask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  wire [DW-1:0] write_ones = wdata & wmask;

  // Read-write fields
  reg [DW-1:0] merged;
  always @(*) begin
    merged = merge(read_value, wdata, strb);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_reg <= 1'b0;
      push_en_reg <= 1'b1;
      link_en_reg <= (3'd1 << strap_dim) - 3'd1;
      link_failed_reg <= {`GLC_NLINK{1'b0}};
      rsv_sock_reg <= RSV_SOCK_RESET;
      rsv_push_reg <= RSV_PUSH_RESET;
      rsv_evict_reg <= RSV_EVICT_RESET;
      shared_reg <= SHARED_RESET;
      trk_timeout_reg <= 24'h10_0000;
      replay_timeout_reg <= 16'd256;
      replay_limit_reg <= 8'd8;
      stby_idle_reg <= 16'd256;
      push_thresh_reg <= 2'd2;
      throttle_cap_reg <= 8'd32;
      throttle_leak_reg <= 8'd128;
      delay_min_reg <= 13'd64;
      delay_max_reg <= 13'd4096;
      delay_step_reg <= 13'd64;
      irq_enable_reg <= {NIRQ{1'b1}};
      pm_gate_en_reg <= 1'b1;
      pm_stby_en_reg <= 1'b1;
      pm_hold_reg <= 8'd16;
      pm_idle_reg <= 16'd128;
      pm_link_idle_reg <= 16'd512;
    end else if (write) begin
      case (addr)
        A_CTRL: begin
          quiesce_reg <= merged[0];
          push_en_reg <= merged[1];
        end
        A_LINK_EN: link_en_reg <= merged[2:0];
        A_LINK_FAILED: link_failed_reg <= merged[2:0];
        A_HT_RSV: begin
          rsv_sock_reg  <= merged[3:0];
          rsv_push_reg  <= merged[11:8];
          rsv_evict_reg <= merged[19:16];
        end
        A_HT_SHARED: shared_reg <= merged[8:0];
        A_TRK_TIMEOUT: trk_timeout_reg <= merged[23:0];
        A_REPLAY_TIMEOUT: replay_timeout_reg <= merged[15:0];
        A_REPLAY_LIMIT: replay_limit_reg <= merged[7:0];
        A_STBY_IDLE: stby_idle_reg <= merged[15:0];
        A_PUSH_CFG: begin
          push_thresh_reg   <= merged[1:0];
          throttle_cap_reg  <= merged[15:8];
          throttle_leak_reg <= merged[23:16];
        end
        A_PUSH_DELAY_MIN: delay_min_reg <= merged[12:0];
        A_PUSH_DELAY_MAX: delay_max_reg <= merged[12:0];
        A_PUSH_DELAY_STEP: delay_step_reg <= merged[12:0];
        A_IRQ_ENABLE: irq_enable_reg <= merged[NIRQ-1:0];
        A_PM_CFG: begin
          pm_gate_en_reg <= merged[0];
          pm_stby_en_reg <= merged[1];
          pm_hold_reg <= merged[15:8];
        end
        A_PM_IDLE: pm_idle_reg <= merged[15:0];
        A_PM_LINK_IDLE: pm_link_idle_reg <= merged[15:0];
        default: ;
      endcase
    end
  end

  // Route tables, neighbor copy k is the table of the socket across link k
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < NTABLE; t = t + 1) begin
        if (t == 0) route_reg[t*ROUTE_W+:ROUTE_W] <= ecube_table(strap_socket_id);
        else route_reg[t*ROUTE_W+:ROUTE_W] <= ecube_table(strap_socket_id ^ (3'd1 << (t - 1)));
      end
    end else if (write && in_route) begin
      route_reg[route_index*ROUTE_SET_W+:ROUTE_SET_W] <= merged[ROUTE_SET_W-1:0];
    end
  end

  // Error log, lower units first when several report at once
  wire [NIRQ-1:0] err_vec = {link_err_valid, ht_err_valid, rt_err_valid, sp_err_valid};
  wire err_many = |(err_vec & (err_vec - 1'b1));
  wire info_write = write && addr == A_ERR_INFO;
  wire keep = err_valid_reg && !(info_write && write_ones[0]);

  reg [2:0] first_unit;
  reg [ERR_CODE_W-1:0] first_code;
  reg [`GLC_LADDR_W-1:0] first_addr;
  integer e;
  always @(*) begin
    first_unit = 3'd0;
    first_code = sp_err_code;
    first_addr = sp_err_addr;
    for (e = NIRQ - 1; e >= 0; e = e - 1) begin
      if (err_vec[e]) begin
        first_unit = e[2:0];
        case (e)
          0: begin
            first_code = sp_err_code;
            first_addr = sp_err_addr;
          end
          1: begin
            first_code = rt_err_code;
            first_addr = rt_err_addr;
          end
          2: begin
            first_code = ht_err_code;
            first_addr = ht_err_addr;
          end
          default: begin
            first_code = link_err_code[(e-3)*ERR_CODE_W+:ERR_CODE_W];
            first_addr = link_err_addr[(e-3)*`GLC_LADDR_W+:`GLC_LADDR_W];
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_overflow_reg <= 1'b0;
      err_unit_reg <= 3'd0;
      err_code_reg <= {ERR_CODE_W{1'b0}};
      err_addr_reg <= {`GLC_LADDR_W{1'b0}};
    end else begin
      err_valid_reg <= keep || |err_vec;
      if (|err_vec && !keep) begin
        err_unit_reg <= first_unit;
        err_code_reg <= first_code;
        err_addr_reg <= first_addr;
      end
      if ((|err_vec && keep) || err_many) err_overflow_reg <= 1'b1;
      else if (info_write && write_ones[1]) err_overflow_reg <= 1'b0;
    end
  end

  // Interrupt status, a new report wins over a clear in the same cycle
  wire [NIRQ-1:0] irq_clear = (write && addr == A_IRQ_STATUS) ? write_ones[NIRQ-1:0] : {NIRQ{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {NIRQ{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | err_vec;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Event counters
  // The clear is decided in the setup phase and registered, because the
  // select and address inputs arrive late and the clear fans out to every
  // counter bit. The access phase always follows a setup with no wait state,
  // so the registered clear falls in the same cycle as the write.
  reg count_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) count_clear_reg <= 1'b0;
    else
      count_clear_reg <= setup && s_apb_pwrite && !reject && addr == A_CTRL && wdata[8] && strb[1];
  end

  integer w;
  reg [NCNT-1:0] event_next;
  always @(*) begin
    event_next = {NCNT{1'b0}};
    for (w = 0; w < `GLC_NLINK; w = w + 1) begin
      event_next[w*CNT_LINK_STRIDE+0] = ev_link_tx_payload[w];
      event_next[w*CNT_LINK_STRIDE+1] = ev_link_tx_idle[w];
      event_next[w*CNT_LINK_STRIDE+2] = ev_link_rx_payload[w];
      event_next[w*CNT_LINK_STRIDE+3] = ev_link_crc_err[w];
      event_next[w*CNT_LINK_STRIDE+4] = ev_link_replay[w];
      event_next[w*CNT_LINK_STRIDE+5] = ev_link_standby[w];
    end
    event_next[CNT_HT_RETRY+0] = ev_ht_retry;
    event_next[CNT_HT_RETRY+1] = ev_ht_remote_read;
    event_next[CNT_HT_RETRY+2] = ev_push_issued;
    event_next[CNT_HT_RETRY+3] = ev_push_used;
    event_next[CNT_HT_RETRY+4] = ev_push_unread;
    event_next[CNT_HT_RETRY+5] = ev_push_dropped;
    event_next[CNT_CYCLES] = 1'b1;
    event_next[CNT_ARM_LOST] = ev_push_arm_lost;
    event_next[CNT_UNIT+:UNITS] = ev_unit_en;
  end

  genvar n;
  generate
    for (n = 0; n < NCNT; n = n + 1) begin : g_count
      if (n >= CNT_HT_RETRY || n % CNT_LINK_STRIDE < 6) begin : g_mapped
        reg event_reg;
        reg [DW-1:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) event_reg <= 1'b0;
          else event_reg <= event_next[n];
        end

        always @(posedge clk) begin
          if (!rst_n || count_clear_reg) count_reg <= {DW{1'b0}};
          else if (event_reg) count_reg <= count_reg + 1'b1;
        end

        assign count_word[n*DW+:DW] = count_reg;
      end else begin : g_unmapped
        assign count_word[n*DW+:DW] = {DW{1'b0}};
      end
    end
  endgenerate

  assign count_word[NCNT_SPAN*DW-1:NCNT*DW] = {(NCNT_SPAN - NCNT) * DW{1'b0}};

  // Outputs
  assign s_apb_prdata = rdata_reg;
  assign s_apb_pready = ready_reg && rst_n;
  assign s_apb_pslverr = error_reg && access;

  assign cfg_route_own = route_reg[0+:ROUTE_W];
  assign cfg_route_nbr = route_reg[ROUTE_W+:`GLC_NLINK*ROUTE_W];
  assign cfg_link_en = link_en_reg;
  assign cfg_link_failed = link_failed_reg;
  assign cfg_ht_rsv_sock = rsv_sock_reg;
  assign cfg_ht_rsv_push = rsv_push_reg;
  assign cfg_ht_rsv_evict = rsv_evict_reg;
  assign cfg_ht_shared = shared_reg;
  assign cfg_trk_timeout = trk_timeout_reg;
  assign cfg_replay_timeout = replay_timeout_reg;
  assign cfg_replay_limit = replay_limit_reg;
  assign cfg_stby_idle = stby_idle_reg;
  assign cfg_push_en = push_en_reg;
  assign cfg_push_thresh = push_thresh_reg;
  assign cfg_push_delay_min = delay_min_reg;
  assign cfg_push_delay_max = delay_max_reg;
  assign cfg_push_delay_step = delay_step_reg;
  assign cfg_throttle_cap = throttle_cap_reg;
  assign cfg_throttle_leak = throttle_leak_reg;
  assign cfg_quiesce = quiesce_reg;
  assign cfg_pm_gate_en = pm_gate_en_reg;
  assign cfg_pm_stby_en = pm_stby_en_reg;
  assign cfg_pm_hold = pm_hold_reg;
  assign cfg_pm_idle = pm_idle_reg;
  assign cfg_pm_link_idle = pm_link_idle_reg;
  assign cfg_write = write_reg;
  assign irq = irq_reg && rst_n;

endmodule
