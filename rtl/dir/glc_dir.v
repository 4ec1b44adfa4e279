// Directory of remote caching for the lines homed at this instance.
// Every operation reads a whole set from one of four single-port banks,
// compares the tags, applies the final state of its transaction and writes
// the set back, in the four stages D0 to D3. Two operations on one set never
// overlap, and an issue waits while its bank is being written.
// After reset a sweep writes every set with invalid ways and the directory
// refuses operations until it ends (one cycle per set of a bank).

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_dir (
    input clk,
    input rst_n,
    input test_mode,
    input pm_dir_en,
    input [`GLC_SOCK_W-1:0] strap_socket_id,

    input ht_dir_req_valid,
    output dir_ht_req_ready,
    input ht_dir_req_op,
    input [`GLC_DIR_KIND_W-1:0] ht_dir_req_kind,
    input [`GLC_LADDR_W-1:0] ht_dir_req_addr,
    input [`GLC_SOCK_W-1:0] ht_dir_req_sock,
    input [`GLC_SOCK_W-1:0] ht_dir_req_writer,
    input [`GLC_HT_IDX_W-1:0] ht_dir_req_entry,
    input ht_dir_req_late,

    output dir_ht_lock_valid,
    output [`GLC_DIR_SET_W-1:0] dir_ht_lock_set,
    input [`GLC_DIR_WAYS-1:0] ht_dir_lock_mask,

    output dir_ht_rsp_valid,
    output [`GLC_HT_IDX_W-1:0] dir_ht_rsp_entry,
    output dir_ht_rsp_wait,
    output dir_ht_rsp_hit,
    output [`GLC_DIR_WAY_W-1:0] dir_ht_rsp_way,
    output dir_ht_rsp_owned,
    output [`GLC_NSOCK-1:0] dir_ht_rsp_vec,
    output dir_ht_rsp_cancel,
    output dir_ht_rsp_late,
    output [`GLC_SOCK_W-1:0] dir_ht_rsp_sock,
    output dir_ht_rsp_victim_valid,
    output [`GLC_LADDR_W-1:0] dir_ht_rsp_victim_addr,
    output dir_ht_rsp_victim_owned,
    output [`GLC_NSOCK-1:0] dir_ht_rsp_victim_vec,

    input [`GLC_DIR_CONF_W-1:0] cfg_push_thresh,
    output dir_push_arm_valid,
    output [`GLC_LADDR_W-1:0] dir_push_arm_addr,
    output [`GLC_SOCK_W-1:0] dir_push_arm_writer,
    output [`GLC_SOCK_W-1:0] dir_push_arm_reader,
    output dir_ht_disarm_valid,
    output [`GLC_LADDR_W-1:0] dir_ht_disarm_addr,
    output dir_ht_disarm_late,

    output dir_idle
);

  localparam SET_W = `GLC_DIR_SET_W;
  localparam WAYS = `GLC_DIR_WAYS;
  localparam WAY_W = `GLC_DIR_WAY_W;
  localparam ENTRY_W = `GLC_DIR_ENTRY_W;
  localparam TAG_W = `GLC_DIR_TAG_W;
  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam CONF_W = `GLC_DIR_CONF_W;
  localparam LADDR_W = `GLC_LADDR_W;
  localparam IDX_W = `GLC_HT_IDX_W;
  localparam KIND_W = `GLC_DIR_KIND_W;
  localparam BANKS = `GLC_DIR_BANKS;
  localparam BANK_W = 2;
  localparam ROW_ADDR_W = SET_W - BANK_W;
  localparam BANK_DEPTH = `GLC_DIR_SETS / BANKS;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam LFSR_W = 16;

  // An owned way with an empty vector cannot occur in use, so it marks an invalid way
  localparam [ENTRY_W-1:0] INVALID_ENTRY = {{TAG_W{1'b0}}, 1'b1, {(ENTRY_W - TAG_W - 1) {1'b0}}};

  // Stage registers
  reg d1_valid_reg;
  reg d1_op_reg;
  reg [KIND_W-1:0] d1_kind_reg;
  reg [LADDR_W-1:0] d1_addr_reg;
  reg [SOCK_W-1:0] d1_sock_reg;
  reg [SOCK_W-1:0] d1_writer_reg;
  reg [IDX_W-1:0] d1_entry_reg;
  reg d1_late_reg;

  reg d2_valid_reg;
  reg d2_op_reg;
  reg [KIND_W-1:0] d2_kind_reg;
  reg [LADDR_W-1:0] d2_addr_reg;
  reg [SOCK_W-1:0] d2_sock_reg;
  reg [SOCK_W-1:0] d2_writer_reg;
  reg [IDX_W-1:0] d2_entry_reg;
  reg d2_late_reg;
  reg [WAYS-1:0] d2_lock_reg;
  reg [WAYS*BANKS-1:0] d2_bank_sel_reg;

  reg d3_valid_reg;
  reg [SET_W-1:0] d3_set_reg;
  reg [ROW_W-1:0] d3_row_reg;
  reg [IDX_W-1:0] d3_entry_reg;
  reg d3_wait_reg;
  reg d3_hit_reg;
  reg [WAY_W-1:0] d3_way_reg;
  reg d3_owned_reg;
  reg [NSOCK-1:0] d3_vec_reg;
  reg d3_cancel_reg;
  reg d3_late_reg;
  reg [SOCK_W-1:0] d3_sock_reg;
  reg d3_disarm_reg;
  reg d3_disarm_late_reg;
  reg d3_victim_valid_reg;
  reg [LADDR_W-1:0] d3_victim_addr_reg;
  reg d3_victim_owned_reg;
  reg [NSOCK-1:0] d3_victim_vec_reg;
  reg d3_arm_reg;
  reg [LADDR_W-1:0] d3_arm_addr_reg;
  reg [SOCK_W-1:0] d3_arm_writer_reg;
  reg [SOCK_W-1:0] d3_arm_reader_reg;

  reg sweep_reg;
  reg [ROW_ADDR_W-1:0] sweep_row_reg;
  reg [LFSR_W-1:0] lfsr_reg;

  // Set and bank of each stage
  wire [SET_W-1:0] req_set = ht_dir_req_addr[SET_W:1];
  wire [SET_W-1:0] d1_set = d1_addr_reg[SET_W:1];
  wire [SET_W-1:0] d2_set = d2_addr_reg[SET_W:1];
  wire [BANK_W-1:0] req_bank = req_set[BANK_W-1:0];
  wire [BANK_W-1:0] d1_bank = d1_set[BANK_W-1:0];
  wire [BANK_W-1:0] d2_bank = d2_set[BANK_W-1:0];
  wire [BANK_W-1:0] d3_bank = d3_set_reg[BANK_W-1:0];

  // D0 issue stall
  wire same_set_stall = (d1_valid_reg && d1_set == req_set) ||
      (d2_valid_reg && d2_set == req_set) || (d3_valid_reg && d3_set_reg == req_set);
  wire bank_write_stall = d2_valid_reg && d2_bank == req_bank;
  wire issue_ready = !sweep_reg && !same_set_stall && !bank_write_stall;
  wire issue = ht_dir_req_valid && issue_ready;

  assign dir_ht_req_ready = issue_ready;

  // Banks
  // Each bank has its own clock gate, open only in a cycle that reads or
  // writes it, so an idle bank's RAM and read register see no clock edge
  wire [BANKS*ROW_W-1:0] bank_rdata;
  wire [BANKS-1:0] bank_clk_en;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      wire read_here = d1_valid_reg && d1_bank == bank_index;
      wire write_here = d3_valid_reg && d3_bank == bank_index;
      wire bank_clk;
      wire [ROW_ADDR_W-1:0] row_addr = sweep_reg ? sweep_row_reg :
          write_here ? d3_set_reg[SET_W-1:BANK_W] : d1_set[SET_W-1:BANK_W];
      wire [ROW_W-1:0] row_wdata = sweep_reg ? {WAYS{INVALID_ENTRY}} : d3_row_reg;

      assign bank_clk_en[bank_index] = sweep_reg || read_here || write_here;

      glc_clock_gate u_gate (
          .clk    (clk),
          .en     (bank_clk_en[bank_index]),
          .test_en(test_mode),
          .gclk   (bank_clk)
      );

      glc_ram_1rw #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk(bank_clk),
          .ce(bank_clk_en[bank_index]),
          .we(sweep_reg || write_here),
          .addr(row_addr),
          .wdata(row_wdata),
          .rdata(bank_rdata[bank_index*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // D2 set contents
  // The bank select is decoded in D1 and kept once per way, because a single
  // decode of d2_bank drives the whole 624-bit read mux and misses the clock.
  wire [BANKS-1:0] d1_bank_onehot = {{(BANKS - 1) {1'b0}}, 1'b1} << d1_bank;
  wire [ROW_W-1:0] row;

  genvar row_way;
  genvar row_bank;
  generate
    for (row_way = 0; row_way < WAYS; row_way = row_way + 1) begin : g_row
      wire [BANKS*ENTRY_W-1:0] picked;
      reg [ENTRY_W-1:0] merged;
      integer merge_bank;

      for (row_bank = 0; row_bank < BANKS; row_bank = row_bank + 1) begin : g_pick
        assign picked[row_bank*ENTRY_W+:ENTRY_W] =
            bank_rdata[row_bank*ROW_W+row_way*ENTRY_W+:ENTRY_W] &
            {ENTRY_W{d2_bank_sel_reg[row_way*BANKS+row_bank]}};
      end

      always @(*) begin
        merged = {ENTRY_W{1'b0}};
        for (merge_bank = 0; merge_bank < BANKS; merge_bank = merge_bank + 1) begin
          merged = merged | picked[merge_bank*ENTRY_W+:ENTRY_W];
        end
      end

      assign row[row_way*ENTRY_W+:ENTRY_W] = merged;
    end
  endgenerate

  wire [TAG_W-1:0] d2_tag = d2_addr_reg[LADDR_W-1:SET_W+1];

  wire [ WAYS-1:0] way_match;
  wire [ WAYS-1:0] way_empty;

  genvar way_index;
  generate
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
      wire [NSOCK-1:0] vec = row[way_index*ENTRY_W+`GLC_DE_VEC_LSB+:NSOCK];
      wire owned = row[way_index*ENTRY_W+`GLC_DE_OWNED_BIT];
      wire [TAG_W-1:0] tag = row[way_index*ENTRY_W+`GLC_DE_TAG_LSB+:TAG_W];
      wire valid = !(owned && vec == {NSOCK{1'b0}});
      assign way_match[way_index] = valid && tag == d2_tag;
      assign way_empty[way_index] = vec == {NSOCK{1'b0}};
    end
  endgenerate

  // Hit way
  reg [WAY_W-1:0] hit_way;
  integer match_index;
  always @(*) begin
    hit_way = {WAY_W{1'b0}};
    for (match_index = 0; match_index < WAYS; match_index = match_index + 1) begin
      if (way_match[match_index]) hit_way = match_index[WAY_W-1:0];
    end
  end

  // First unlocked empty way
  wire [WAYS-1:0] free_ways = way_empty & ~d2_lock_reg;
  reg [WAY_W-1:0] free_way;
  integer free_index;
  always @(*) begin
    free_way = {WAY_W{1'b0}};
    for (free_index = WAYS - 1; free_index >= 0; free_index = free_index - 1) begin
      if (free_ways[free_index]) free_way = free_index[WAY_W-1:0];
    end
  end

  // Random unlocked way: the first unlocked way at or after the LFSR position
  wire [WAY_W-1:0] random_start = lfsr_reg[WAY_W-1:0];
  wire [2*WAYS-1:0] unlocked_twice = {~d2_lock_reg, ~d2_lock_reg};
  wire [WAYS-1:0] unlocked_rotated = unlocked_twice[{1'b0, random_start}+:WAYS];
  reg [WAY_W-1:0] rotated_pick;
  integer random_index;
  always @(*) begin
    rotated_pick = {WAY_W{1'b0}};
    for (random_index = WAYS - 1; random_index >= 0; random_index = random_index - 1) begin
      if (unlocked_rotated[random_index]) rotated_pick = random_index[WAY_W-1:0];
    end
  end
  wire [WAY_W-1:0] random_way = rotated_pick + random_start;

  // The same three choices as one-hot vectors, so that the row merge and the
  // old entry read do not decode the way number
  function [WAYS-1:0] lowest_way;
    input [WAYS-1:0] ways;
    integer bit_index;
    reg seen;
    begin
      lowest_way = {WAYS{1'b0}};
      seen = 1'b0;
      for (bit_index = 0; bit_index < WAYS; bit_index = bit_index + 1) begin
        lowest_way[bit_index] = ways[bit_index] && !seen;
        seen = seen || ways[bit_index];
      end
    end
  endfunction

  function [WAYS-1:0] highest_way;
    input [WAYS-1:0] ways;
    integer bit_index;
    reg seen;
    begin
      highest_way = {WAYS{1'b0}};
      seen = 1'b0;
      for (bit_index = WAYS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        highest_way[bit_index] = ways[bit_index] && !seen;
        seen = seen || ways[bit_index];
      end
    end
  endfunction

  wire [WAYS-1:0] start_onehot = {{(WAYS - 1) {1'b0}}, 1'b1} << random_start;
  wire [WAYS-1:0] unlocked_from_start = ~d2_lock_reg & ~(start_onehot - 1'b1);
  wire [WAYS-1:0] random_onehot = |unlocked_from_start ? lowest_way(
      unlocked_from_start
  ) : &d2_lock_reg ? start_onehot : lowest_way(
      ~d2_lock_reg
  );
  wire [WAYS-1:0] hit_onehot = highest_way(way_match);
  wire [WAYS-1:0] free_onehot = lowest_way(free_ways);

  // Operation class
  wire is_lookup = d2_op_reg == `GLC_DIR_OP_LOOKUP;
  wire kind_rd_shared = is_lookup && d2_kind_reg == `GLC_DIR_KIND_RD_SHARED;
  wire kind_rd_own = is_lookup && d2_kind_reg == `GLC_DIR_KIND_RD_OWN;
  wire kind_upgrade = is_lookup && d2_kind_reg == `GLC_DIR_KIND_UPGRADE;
  wire kind_write_back = is_lookup && d2_kind_reg == `GLC_DIR_KIND_WRITE_BACK;
  wire kind_consult_shared = is_lookup && d2_kind_reg == `GLC_DIR_KIND_CONSULT_SHARED;
  wire kind_consult_own = is_lookup && d2_kind_reg == `GLC_DIR_KIND_CONSULT_OWN;
  wire kind_push = is_lookup && d2_kind_reg == `GLC_DIR_KIND_PUSH;
  wire grants_ownership = kind_rd_own || kind_upgrade || kind_consult_own;

  wire upd_clear = !is_lookup && d2_kind_reg == `GLC_DIR_UPD_CLEAR;
  wire upd_conf_up = !is_lookup && d2_kind_reg == `GLC_DIR_UPD_CONF_UP;
  wire upd_conf_down = !is_lookup && d2_kind_reg == `GLC_DIR_UPD_CONF_DOWN;

  // Way choice
  wire hit = |way_match;
  wire allocates = (kind_rd_shared || grants_ownership) && !hit;
  wire all_locked = &d2_lock_reg;
  wire op_wait = allocates && all_locked;
  wire use_free = |free_ways;
  wire [WAY_W-1:0] way = hit ? hit_way : use_free ? free_way : random_way;
  wire writes_entry = hit || (allocates && !op_wait);

  wire [WAYS-1:0] way_onehot = hit ? hit_onehot : use_free ? free_onehot : random_onehot;

  // The hit entry is read with the hit vector alone, which is zero on a miss,
  // to keep the way choice off the path into the new entry
  reg [ENTRY_W-1:0] old_entry;
  reg [ENTRY_W-1:0] hit_entry;
  integer old_way;
  always @(*) begin
    old_entry = {ENTRY_W{1'b0}};
    hit_entry = {ENTRY_W{1'b0}};
    for (old_way = 0; old_way < WAYS; old_way = old_way + 1) begin
      old_entry = old_entry | (row[old_way*ENTRY_W+:ENTRY_W] & {ENTRY_W{way_onehot[old_way]}});
      hit_entry = hit_entry | (row[old_way*ENTRY_W+:ENTRY_W] & {ENTRY_W{hit_onehot[old_way]}});
    end
  end
  wire [NSOCK-1:0] old_vec = old_entry[`GLC_DE_VEC_LSB+:NSOCK];
  wire old_owned = old_entry[`GLC_DE_OWNED_BIT];
  wire [TAG_W-1:0] old_tag = old_entry[`GLC_DE_TAG_LSB+:TAG_W];

  // Victim address: line-address bit 0 makes the parity equal to the requester's.
  // The tag parity of every way is formed from the row, beside the way
  // choice, so that only one bit waits for the choice.
  reg [WAYS-1:0] tag_parity;
  integer parity_way;
  always @(*) begin
    for (parity_way = 0; parity_way < WAYS; parity_way = parity_way + 1) begin
      tag_parity[parity_way] = ^row[parity_way*ENTRY_W+`GLC_DE_TAG_LSB+:TAG_W];
    end
  end

  wire victim = allocates && !op_wait && !use_free;
  wire [LADDR_W-1:1] victim_upper = {old_tag, d2_set};
  wire victim_low = (^d2_addr_reg) ^ (^d2_set) ^ (|(tag_parity & way_onehot));

  // Present state, or a fresh entry for an allocation
  wire [NSOCK-1:0] cur_vec = hit_entry[`GLC_DE_VEC_LSB+:NSOCK];
  wire cur_owned = hit_entry[`GLC_DE_OWNED_BIT];
  wire [SOCK_W-1:0] cur_writer = hit ? hit_entry[`GLC_DE_WRITER_LSB+:SOCK_W] : d2_sock_reg;
  wire [SOCK_W-1:0] cur_reader = hit ? hit_entry[`GLC_DE_READER_LSB+:SOCK_W] : d2_sock_reg;

  wire [NSOCK-1:0] sock_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << d2_sock_reg;
  wire [NSOCK-1:0] writer_bit = {{(NSOCK - 1) {1'b0}}, 1'b1} << d2_writer_reg;

  // Push goes ahead only while the writer still owns the line and the reader
  // neither holds a copy nor is queued on the line (the late bit from the HT)
  wire push_writer_local = d2_writer_reg == strap_socket_id;
  wire push_writer_holds = push_writer_local ? (!cur_owned && cur_writer == d2_writer_reg) :
      (cur_owned && cur_vec == writer_bit && cur_writer == d2_writer_reg);
  wire push_late = d2_late_reg || cur_vec[d2_sock_reg];
  wire push_ok = hit && push_writer_holds && !push_late && d2_sock_reg != strap_socket_id;

  // Write-back row
  // Every way forms its final entry as if it were hit, so the hit only picks
  // the way and the entry is not selected first. An allocation writes the
  // fresh entry into the chosen way.
  wire [WAYS-1:0] alloc_onehot = (use_free ? free_onehot : random_onehot) &
      {WAYS{allocates && !op_wait}};
  wire [ENTRY_W-1:0] fresh_entry;

  glc_dir_entry u_fresh (
      .entry              ({ENTRY_W{1'b0}}),
      .found              (1'b0),
      .requester          (d2_sock_reg),
      .requester_bit      (sock_bit),
      .push_writer        (d2_writer_reg),
      .push_writer_bit    (writer_bit),
      .push_writer_local  (push_writer_local),
      .push_late          (d2_late_reg),
      .home_socket        (strap_socket_id),
      .tag                (d2_tag),
      .kind_rd_shared     (kind_rd_shared),
      .grants_ownership   (grants_ownership),
      .kind_consult_own   (kind_consult_own),
      .kind_write_back    (kind_write_back),
      .kind_consult_shared(kind_consult_shared),
      .kind_push          (kind_push),
      .upd_clear          (upd_clear),
      .upd_conf_up        (upd_conf_up),
      .upd_conf_down      (upd_conf_down),
      .final_entry        (fresh_entry)
  );

  wire [ROW_W-1:0] new_row;

  genvar write_way;
  generate
    for (write_way = 0; write_way < WAYS; write_way = write_way + 1) begin : g_write
      wire [ENTRY_W-1:0] way_entry = row[write_way*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] hit_final;

      glc_dir_entry u_final (
          .entry              (way_entry),
          .found              (1'b1),
          .requester          (d2_sock_reg),
          .requester_bit      (sock_bit),
          .push_writer        (d2_writer_reg),
          .push_writer_bit    (writer_bit),
          .push_writer_local  (push_writer_local),
          .push_late          (d2_late_reg),
          .home_socket        (strap_socket_id),
          .tag                (d2_tag),
          .kind_rd_shared     (kind_rd_shared),
          .grants_ownership   (grants_ownership),
          .kind_consult_own   (kind_consult_own),
          .kind_write_back    (kind_write_back),
          .kind_consult_shared(kind_consult_shared),
          .kind_push          (kind_push),
          .upd_clear          (upd_clear),
          .upd_conf_up        (upd_conf_up),
          .upd_conf_down      (upd_conf_down),
          .final_entry        (hit_final)
      );

      assign new_row[write_way*ENTRY_W+:ENTRY_W] = hit_onehot[write_way] ? hit_final :
          alloc_onehot[write_way] ? fresh_entry : way_entry;
    end
  endgenerate

  // A consult's allocation leaves the home socket as last reader, and the
  // home socket is never pushed to. An ownership grant leaves the requester
  // as writer and keeps the reader, and an allocation has the requester as
  // both, so only a hit can arm. The arm test of every way is formed from the
  // row beside the tag compare, and the hit only selects it.
  function way_arms;
    input [CONF_W-1:0] way_conf;
    input [SOCK_W-1:0] way_writer;
    input [SOCK_W-1:0] way_reader;
    input [SOCK_W-1:0] requester;
    input [CONF_W-1:0] threshold;
    input [SOCK_W-1:0] home;
    reg [CONF_W-1:0] conf;
    begin
      conf = way_conf;
      if (way_writer != requester && conf != {CONF_W{1'b0}}) conf = conf - 1'b1;
      way_arms = conf >= threshold && way_reader != requester && way_reader != home;
    end
  endfunction

  reg [WAYS-1:0] arm_way;
  integer arm_index;
  always @(*) begin
    for (arm_index = 0; arm_index < WAYS; arm_index = arm_index + 1) begin
      arm_way[arm_index] = way_arms(
          row[arm_index*ENTRY_W+`GLC_DE_CONF_LSB+:CONF_W],
          row[arm_index*ENTRY_W+`GLC_DE_WRITER_LSB+:SOCK_W],
          row[arm_index*ENTRY_W+`GLC_DE_READER_LSB+:SOCK_W],
          d2_sock_reg, cfg_push_thresh, strap_socket_id
      );
    end
  end

  wire arm = grants_ownership && hit && |(arm_way & hit_onehot);

  // A RdShared of the last reader or a WriteBack of the writer would have the
  // line's armed push cancelled at its re-read, so the push is killed now. The
  // reader's read marks the kill late, as the re-read would have.
  wire read_by_reader = kind_rd_shared && hit && cur_writer != d2_sock_reg && cur_reader == d2_sock_reg;
  wire write_back_ok = cur_owned && cur_vec == sock_bit;
  wire written_back = kind_write_back && write_back_ok && cur_writer == d2_sock_reg;
  wire disarm = (grants_ownership && writes_entry && !arm) || read_by_reader || written_back;

  // Stage advance
  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      d3_valid_reg <= 1'b0;
      d3_arm_reg <= 1'b0;
      d3_disarm_reg <= 1'b0;
      d3_disarm_late_reg <= 1'b0;
      sweep_reg <= 1'b1;
      sweep_row_reg <= {ROW_ADDR_W{1'b0}};
      lfsr_reg <= {{(LFSR_W - 1) {1'b0}}, 1'b1};
    end else begin
      d1_valid_reg <= issue;
      d2_valid_reg <= d1_valid_reg;
      d3_valid_reg <= d2_valid_reg;
      d3_arm_reg <= d2_valid_reg && arm;
      d3_disarm_reg <= d2_valid_reg && disarm;
      d3_disarm_late_reg <= d2_valid_reg && read_by_reader;
      // Stepped only under the power manager's enable, so that an idle
      // directory clocked by test_mode keeps the same victim choice
      if (pm_dir_en) begin
        lfsr_reg <= {
          lfsr_reg[LFSR_W-2:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]
        };
      end
      if (sweep_reg) begin
        sweep_row_reg <= sweep_row_reg + 1'b1;
        if (&sweep_row_reg) sweep_reg <= 1'b0;
      end
    end
  end

  // Stage payloads
  always @(posedge clk) begin
    if (issue) begin
      d1_op_reg <= ht_dir_req_op;
      d1_kind_reg <= ht_dir_req_kind;
      d1_addr_reg <= ht_dir_req_addr;
      d1_sock_reg <= ht_dir_req_sock;
      d1_writer_reg <= ht_dir_req_writer;
      d1_entry_reg <= ht_dir_req_entry;
      d1_late_reg <= ht_dir_req_late;
    end

    if (d1_valid_reg) begin
      d2_op_reg <= d1_op_reg;
      d2_kind_reg <= d1_kind_reg;
      d2_addr_reg <= d1_addr_reg;
      d2_sock_reg <= d1_sock_reg;
      d2_writer_reg <= d1_writer_reg;
      d2_entry_reg <= d1_entry_reg;
      d2_late_reg <= d1_late_reg;
      d2_lock_reg <= ht_dir_lock_mask;
      d2_bank_sel_reg <= {WAYS{d1_bank_onehot}};
    end

    if (d2_valid_reg) begin
      d3_set_reg <= d2_set;
      d3_row_reg <= new_row;
      d3_entry_reg <= d2_entry_reg;
      d3_wait_reg <= op_wait;
      d3_hit_reg <= hit;
      d3_way_reg <= way;
      d3_owned_reg <= cur_owned;
      d3_vec_reg <= cur_vec;
      d3_cancel_reg <= kind_push && !push_ok;
      d3_late_reg <= push_late;
      d3_sock_reg <= d2_sock_reg;
      d3_victim_valid_reg <= victim;
      d3_victim_addr_reg <= {victim_upper, victim_low};
      d3_victim_owned_reg <= old_owned;
      d3_victim_vec_reg <= old_vec;
      d3_arm_addr_reg <= d2_addr_reg;
      // Read only with the arm, which leaves the requester as writer and
      // keeps the hit entry's reader
      d3_arm_writer_reg <= d2_sock_reg;
      d3_arm_reader_reg <= hit_entry[`GLC_DE_READER_LSB+:SOCK_W];
    end
  end

  // Outputs
  // The HT forms the lock mask of the issuing set and registers it, so the
  // mask is ready in D1 without a compare in that cycle
  assign dir_ht_lock_valid = issue;
  assign dir_ht_lock_set = req_set;

  assign dir_ht_rsp_valid = d3_valid_reg;
  assign dir_ht_rsp_entry = d3_entry_reg;
  assign dir_ht_rsp_wait = d3_wait_reg;
  assign dir_ht_rsp_hit = d3_hit_reg;
  assign dir_ht_rsp_way = d3_way_reg;
  assign dir_ht_rsp_owned = d3_owned_reg;
  assign dir_ht_rsp_vec = d3_vec_reg;
  assign dir_ht_rsp_cancel = d3_cancel_reg;
  assign dir_ht_rsp_late = d3_late_reg;
  assign dir_ht_rsp_sock = d3_sock_reg;
  assign dir_ht_rsp_victim_valid = d3_valid_reg && d3_victim_valid_reg;
  assign dir_ht_rsp_victim_addr = d3_victim_addr_reg;
  assign dir_ht_rsp_victim_owned = d3_victim_owned_reg;
  assign dir_ht_rsp_victim_vec = d3_victim_vec_reg;

  assign dir_push_arm_valid = d3_arm_reg;
  assign dir_push_arm_addr = d3_arm_addr_reg;
  assign dir_push_arm_writer = d3_arm_writer_reg;
  assign dir_push_arm_reader = d3_arm_reader_reg;
  assign dir_ht_disarm_valid = d3_disarm_reg;
  assign dir_ht_disarm_addr = d3_arm_addr_reg;
  assign dir_ht_disarm_late = d3_disarm_late_reg;

  assign dir_idle = !sweep_reg && !d1_valid_reg && !d2_valid_reg && !d3_valid_reg;

endmodule
