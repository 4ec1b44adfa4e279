// Push buffer checks

`include "glc_defines.vh"

module glc_rt_pb_sva (
    input clk,
    input rst_n,
    input [`GLC_PUSHBUF_LINES-1:0] valid_reg,
    input [`GLC_PUSHBUF_LINES*`GLC_LADDR_W-1:0] addr_flat,
    input keep,
    input drop,
    input pack_room,
    input hit_read,
    input hit_take,
    input hit_kill,
    input hit_drop,
    input req_hit,
    input rd_valid,
    input busy
);

  localparam P = `GLC_PUSHBUF_LINES;
  localparam A = `GLC_LADDR_W;

  function automatic bit line_twice();
    line_twice = 1'b0;
    for (int i = 0; i < P; i++) begin
      for (int j = i + 1; j < P; j++) begin
        if (valid_reg[i] && valid_reg[j] && addr_flat[A*i+:A] == addr_flat[A*j+:A]) begin
          line_twice = 1'b1;
        end
      end
    end
  endfunction

  // At most one valid line per address
  a_one_line_per_address :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice());

  // Every decided push has a place in the PushAck queue
  a_pushack_room :
  assert property (@(posedge clk) disable iff (!rst_n) keep || drop |-> pack_room);

  // A hit is taken only on a valid line
  a_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hit_read || hit_take |-> req_hit);

  // The slot flag that the allocation clears early is the one that a taken
  // or killed hit clears
  a_hit_drop :
  assert property (@(posedge clk) disable iff (!rst_n) hit_drop == (hit_take || hit_kill));

  // A hit read never meets the write of a kept push
  a_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !busy);

endmodule

bind glc_rt_push glc_rt_pb_sva u_rt_pb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .addr_flat(addr_flat),
    .keep(keep),
    .drop(drop),
    .pack_room(pack_room),
    .hit_read(hit_read),
    .hit_take(hit_take),
    .hit_kill(hit_kill),
    .hit_drop(hit_drop),
    .req_hit(req_hit),
    .rd_valid(rd_valid),
    .busy(busy)
);
