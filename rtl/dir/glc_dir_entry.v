// Final state and training of one directory entry for the operation in D2.
// The directory forms it for every way of the set beside the tag compare, as
// if that way were hit, and once for a fresh entry, so that the hit only
// selects a way. A miss starts from an all-zero entry with the requester as
// writer and reader.

`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

module glc_dir_entry (
    input [`GLC_DIR_ENTRY_W-1:0] entry,
    input found,
    input [`GLC_SOCK_W-1:0] requester,
    input [`GLC_NSOCK-1:0] requester_bit,
    input [`GLC_SOCK_W-1:0] push_writer,
    input [`GLC_NSOCK-1:0] push_writer_bit,
    input push_writer_local,
    input push_late,
    input [`GLC_SOCK_W-1:0] home_socket,
    input [`GLC_DIR_TAG_W-1:0] tag,
    input kind_rd_shared,
    input grants_ownership,
    input kind_consult_own,
    input kind_write_back,
    input kind_consult_shared,
    input kind_push,
    input upd_clear,
    input upd_conf_up,
    input upd_conf_down,
    output reg [`GLC_DIR_ENTRY_W-1:0] final_entry
);

  localparam NSOCK = `GLC_NSOCK;
  localparam SOCK_W = `GLC_SOCK_W;
  localparam CONF_W = `GLC_DIR_CONF_W;
  localparam TAG_W = `GLC_DIR_TAG_W;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};

  // Present state
  wire [NSOCK-1:0] vec = entry[`GLC_DE_VEC_LSB+:NSOCK];
  wire owned = entry[`GLC_DE_OWNED_BIT];
  wire [SOCK_W-1:0] writer = found ? entry[`GLC_DE_WRITER_LSB+:SOCK_W] : requester;
  wire [SOCK_W-1:0] reader = found ? entry[`GLC_DE_READER_LSB+:SOCK_W] : requester;
  wire [CONF_W-1:0] conf = entry[`GLC_DE_CONF_LSB+:CONF_W];
  wire [CONF_W-1:0] conf_up = (conf == CONF_MAX) ? conf : conf + 1'b1;
  wire [CONF_W-1:0] conf_down = (conf == {CONF_W{1'b0}}) ? conf : conf - 1'b1;

  // Push still wanted
  wire writer_holds = push_writer_local ? (!owned && writer == push_writer) :
      (owned && vec == push_writer_bit && writer == push_writer);
  wire late = push_late || vec[requester];
  wire pushes = found && writer_holds && !late && requester != home_socket;

  always @(*) begin
    final_entry = entry;
    final_entry[`GLC_DE_WRITER_LSB+:SOCK_W] = writer;
    final_entry[`GLC_DE_READER_LSB+:SOCK_W] = reader;
    final_entry[`GLC_DE_TAG_LSB+:TAG_W] = tag;

    if (kind_rd_shared) begin
      final_entry[`GLC_DE_VEC_LSB+:NSOCK] = vec | requester_bit;
      final_entry[`GLC_DE_OWNED_BIT] = 1'b0;
      if (found && writer != requester) begin
        if (reader == requester) begin
          final_entry[`GLC_DE_CONF_LSB+:CONF_W] = conf_up;
        end else begin
          final_entry[`GLC_DE_CONF_LSB+:CONF_W]   = conf_down;
          final_entry[`GLC_DE_READER_LSB+:SOCK_W] = requester;
        end
      end
    end

    if (grants_ownership) begin
      final_entry[`GLC_DE_VEC_LSB+:NSOCK] = kind_consult_own ? {NSOCK{1'b0}} : requester_bit;
      final_entry[`GLC_DE_OWNED_BIT] = !kind_consult_own;
      if (writer != requester) begin
        final_entry[`GLC_DE_CONF_LSB+:CONF_W]   = conf_down;
        final_entry[`GLC_DE_WRITER_LSB+:SOCK_W] = requester;
      end
    end

    if (kind_write_back && owned && vec == requester_bit) begin
      final_entry[`GLC_DE_VEC_LSB+:NSOCK] = {NSOCK{1'b0}};
      final_entry[`GLC_DE_OWNED_BIT] = 1'b0;
    end

    if (kind_consult_shared) begin
      final_entry[`GLC_DE_OWNED_BIT] = 1'b0;
    end

    if (kind_push && pushes) begin
      final_entry[`GLC_DE_VEC_LSB+:NSOCK] = vec | requester_bit;
      final_entry[`GLC_DE_OWNED_BIT] = 1'b0;
    end

    if (upd_clear) begin
      final_entry[`GLC_DE_VEC_LSB+:NSOCK] = vec & ~requester_bit;
      final_entry[`GLC_DE_OWNED_BIT] = owned && (vec & ~requester_bit) != {NSOCK{1'b0}};
    end

    if (upd_conf_up) begin
      final_entry[`GLC_DE_CONF_LSB+:CONF_W] = conf_up;
    end

    if (upd_conf_down) begin
      final_entry[`GLC_DE_CONF_LSB+:CONF_W] = conf_down;
    end
  end

endmodule
