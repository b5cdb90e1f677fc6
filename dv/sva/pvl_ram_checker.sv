// RAM wrapper checkers

module pvl_ram_1r1w_checker #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              1:0] copy_read,
    input logic [              1:0] copy_write,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data
);

  // No copy is read and written in the same clock
  a_copy_0_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_read[0] && copy_write[0]))
  else $error("RAM copy 0 read and written in the same clock");

  a_copy_1_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_read[1] && copy_write[1]))
  else $error("RAM copy 1 read and written in the same clock");

  // A read returns the word last written there, the old one on a write in
  // the same clock
  logic [WIDTH-1:0] shadow  [DEPTH];
  logic             written [DEPTH];
  logic             expect_known;
  logic [WIDTH-1:0] expect_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_known <= 1'b0;
      for (int word = 0; word < DEPTH; word++) written[word] <= 1'b0;
    end else begin
      expect_known <= rd_en && written[rd_addr];
      expect_word  <= shadow[rd_addr];
      if (wr_en) begin
        shadow[wr_addr]  <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) expect_known |-> rd_data === expect_word)
  else $error("RAM read returned another word");

endmodule

module pvl_ram_stream_checker #(
    parameter int PAIR_W = 8,
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              restart,
    input logic              fetch,
    input logic              macro_write,
    input logic              complete,
    input logic              even_valid,
    input logic [PAIR_W-1:0] even_pair,
    input logic [PAIR_W-1:0] wr_pair,
    input logic              pending_valid,
    input logic              wr_en,
    input logic [PAIR_W:0]   wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [PAIR_W:0]   rd_addr,
    input logic [ WIDTH-1:0] rd_data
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

  // Each port steps through the addresses one by one, from any address
  // after reset or a restart
  localparam int LAST = DEPTH - 1;

  logic            wr_seen;
  logic            rd_seen;
  logic [PAIR_W:0] wr_next;
  logic [PAIR_W:0] rd_next;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      wr_seen <= 1'b0;
      rd_seen <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_seen <= 1'b1;
        wr_next <= (int'(wr_addr) == LAST) ? '0 : wr_addr + 1'b1;
      end
      if (rd_en) begin
        rd_seen <= 1'b1;
        rd_next <= (int'(rd_addr) == LAST) ? '0 : rd_addr + 1'b1;
      end
    end
  end

  a_write_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !restart && wr_en && wr_seen |-> wr_addr == wr_next)
  else
    $error("stream RAM write of word %0d, expected word %0d", $sampled(wr_addr), $sampled(wr_next));

  a_read_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !restart && rd_en && rd_seen |-> rd_addr == rd_next)
  else
    $error("stream RAM read of word %0d, expected word %0d", $sampled(rd_addr), $sampled(rd_next));

  // A read returns the word last written there (the old one on a write in
  // the same clock) and holds it until the next read. Words written before
  // reset or a restart are unknown until written again.
  logic [WIDTH-1:0] shadow  [DEPTH];
  logic             written [DEPTH];
  logic             expect_known;
  logic [WIDTH-1:0] expect_word;
  logic [PAIR_W:0]  expect_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      expect_known <= 1'b0;
      for (int word = 0; word < DEPTH; word++) written[word] <= 1'b0;
    end else begin
      if (rd_en) begin
        expect_known <= written[rd_addr];
        expect_word  <= shadow[rd_addr];
        expect_addr  <= rd_addr;
      end
      if (wr_en) begin
        shadow[wr_addr]  <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) expect_known |-> rd_data === expect_word)
  else
    $error(
        "stream RAM read of word %0d returned %h, last written %h",
        $sampled(expect_addr),
        $sampled(rd_data),
        $sampled(expect_word)
    );

endmodule

module pvl_ram_banked_checker #(
    parameter int DEPTH = 512
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic                     pending_valid,
    input logic [$clog2(DEPTH)-1:0] pending_addr
);

  logic wr_bank;
  logic rd_bank;
  logic pending_bank;

  assign wr_bank      = wr_addr[0];
  assign rd_bank      = rd_addr[0];
  assign pending_bank = pending_addr[0];

  // No port takes one bank in two clocks in a row, the rule under which the
  // wrapper is proved never to lose a write
  a_write_banks_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_en ##1 wr_en |-> wr_bank != $past(wr_bank))
  else $error("banked RAM bank %0d written in two clocks in a row", $sampled(wr_bank));

  a_read_banks_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_en ##1 rd_en |-> rd_bank != $past(rd_bank))
  else $error("banked RAM bank %0d read in two clocks in a row", $sampled(rd_bank));

  // Rebuild the lost write from the ports and the pending register. The
  // wrapper's own write_lost net drives nothing, so synthesis removes it,
  // and this form lets the checker bind to a gate netlist as well.
  logic drain;
  logic direct;
  logic defer;
  logic write_lost;

  assign drain = pending_valid && !(rd_en && (rd_bank == pending_bank));
  assign direct = wr_en && !(rd_en && (rd_bank == wr_bank)) && !(drain && (pending_bank == wr_bank));
  assign defer = wr_en && !direct;
  assign write_lost = defer && pending_valid && !drain && (pending_addr != wr_addr);

  // A deferred write always finds the pending register free
  a_no_write_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !write_lost)
  else $error("banked RAM write deferred while another waits on a busy bank");

endmodule

bind pvl_ram_1r1w pvl_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .copy_read (copy_read),
    .copy_write(copy_write),
    .wr_en     (wr_en),
    .wr_addr   (wr_addr),
    .wr_data   (wr_data),
    .rd_en     (rd_en),
    .rd_addr   (rd_addr),
    .rd_data   (rd_data)
);

bind pvl_ram_stream pvl_ram_stream_checker #(
    .PAIR_W(PAIR_W),
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
) u_ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .fetch        (fetch),
    .macro_write  (macro_write),
    .complete     (complete),
    .even_valid   (even_valid_reg),
    .even_pair    (even_pair_reg),
    .wr_pair      (wr_pair),
    .pending_valid(pending_valid_reg),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .rd_en        (rd_en),
    .rd_addr      (rd_addr),
    .rd_data      (rd_data)
);

bind pvl_ram_banked pvl_ram_banked_checker #(
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .rd_en        (rd_en),
    .rd_addr      (rd_addr),
    .pending_valid(pending_valid_reg),
    .pending_addr (pending_addr_reg)
);
