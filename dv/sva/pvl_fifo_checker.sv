// FIFO protocol checker
module pvl_fifo_checker #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH):0] level
);

  localparam logic [$clog2(DEPTH):0] FULL_LEVEL = ($clog2(DEPTH) + 1)'(DEPTH);

  logic push;
  logic pop;
  logic out_of_reset;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Track the first clock after reset
  always_ff @(posedge clk) out_of_reset <= rst_n;

  a_no_unknown_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_ready, m_valid, level}))
  else $error("FIFO control is unknown");

  a_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= FULL_LEVEL)
  else $error("FIFO level %0d above depth", level);

  a_ready_from_level :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> s_ready == (level < FULL_LEVEL))
  else $error("FIFO s_ready does not follow the level");

  a_ready_low_after_reset :
  assert property (@(posedge clk) !out_of_reset |-> !s_ready)
  else $error("FIFO ready in the first clock after reset");

  a_valid_needs_level :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> level != 0)
  else $error("FIFO m_valid with level zero");

  a_level_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !flush |=> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("FIFO level does not count writes and reads");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flush |=> level == 0 && !m_valid)
  else $error("FIFO not empty after flush");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_valid && !m_ready && !flush |=> m_valid)
  else $error("FIFO withdrew m_valid");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && m_valid && !m_ready && !flush |=> $stable(
      m_data
  ))
  else $error("FIFO m_data changed while stalled");

  a_output_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && level != 0 && !m_valid && !flush |=> ##[0:1] m_valid || flush || !rst_n)
  else $error("FIFO holds words without presenting one");

  // Words leave in the order they came, none lost or doubled. A word taken
  // in the flush clock is a transfer like any other, so the order holds there.
  logic [WIDTH-1:0] expected[$];
  logic [WIDTH-1:0] expected_head;

  assign expected_head = (expected.size() != 0) ? expected[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (push) expected.push_back(s_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop |-> expected.size() != 0 && m_data === expected_head)
  else $error("FIFO word out of order");

  a_scoreboard_level :
  assert property (@(posedge clk) disable iff (!rst_n) expected.size() == int'(level))
  else $error("FIFO level differs from the words held");

endmodule

bind pvl_sync_fifo pvl_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
