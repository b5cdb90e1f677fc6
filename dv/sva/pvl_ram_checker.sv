// RAM wrapper checkers

module pvl_ram_1r1w_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] copy_read,
    input logic [1:0] copy_write
);

  // No copy is read and written in the same clock
  a_copy_0_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_read[0] && copy_write[0]))
  else $error("RAM copy 0 read and written in the same clock");

  a_copy_1_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_read[1] && copy_write[1]))
  else $error("RAM copy 1 read and written in the same clock");

endmodule

module pvl_ram_stream_checker #(
    parameter int PAIR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              fetch,
    input logic              macro_write,
    input logic              complete,
    input logic              even_valid,
    input logic [PAIR_W-1:0] even_pair,
    input logic [PAIR_W-1:0] wr_pair,
    input logic              pending_valid
);

  // The macro port carries a read or a write, never both
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch && macro_write))
  else $error("stream RAM read and written in the same clock");

  // An odd word finds its even partner waiting
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete |-> even_valid && even_pair == wr_pair)
  else $error("stream RAM odd word written without its even partner");

  // A finished pair never finds the pending register taken
  a_pending_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(complete && fetch && pending_valid))
  else $error("stream RAM pending pair overwritten");

endmodule

module pvl_ram_banked_checker (
    input logic clk,
    input logic rst_n,
    input logic write_lost
);

  // A deferred write always finds the pending register free
  a_no_write_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !write_lost)
  else $error("banked RAM write deferred while another waits on a busy bank");

endmodule

bind pvl_ram_1r1w pvl_ram_1r1w_checker u_ram_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .copy_read (copy_read),
    .copy_write(copy_write)
);

bind pvl_ram_stream pvl_ram_stream_checker #(
    .PAIR_W(PAIR_W)
) u_ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fetch        (fetch),
    .macro_write  (macro_write),
    .complete     (complete),
    .even_valid   (even_valid_reg),
    .even_pair    (even_pair_reg),
    .wr_pair      (wr_pair),
    .pending_valid(pending_valid_reg)
);

bind pvl_ram_banked pvl_ram_banked_checker u_ram_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_lost(write_lost)
);
