// Sample buffer checker
`include "pvl_defs.vh"

module pvl_sample_buffer_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    s_valid,
    input logic [`PVL_INDEX_W-1:0] s_index,
    input logic                    m_valid,
    input logic [`PVL_INDEX_W-1:0] m_index,
    input logic [            11:0] fill
);

  localparam LATENCY = `PVL_LAT_BUF;

  // Fill count never passes the depth
  assert property (@(posedge clk) disable iff (!rst_n) fill <= 12'd2048)
  else $error("sample buffer fill above 2048");

  // An output needs an input two clocks before
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("sample buffer output without an input");

  // Output index is the input index less 2048
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_index == $past(
      s_index, LATENCY
  ) - 32'd2048)
  else $error("sample buffer index is not the input index less 2048");

  // A full buffer gives an output for every input
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && fill == 12'd2048 && !flush ##1 !flush ##1 !flush |-> m_valid)
  else $error("sample buffer dropped a sample");

  // Count the samples written since reset or the last flush, the sample of
  // the flush clock being the first
  logic [11:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 12'd0;
    end else if (flush) begin
      written <= s_valid ? 12'd1 : 12'd0;
    end else if (s_valid && written != 12'd2048) begin
      written <= written + 12'd1;
    end
  end

  // An output always reads a sample written after the last flush, and the
  // inputs of the flush clock and of the clock before it give none
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> $past(s_valid && !flush && written == 12'd2048, LATENCY) && !$past(flush))
  else $error("sample buffer output of a sample from before a flush");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !flush && written == 12'd2048 ##1 !flush |=> m_valid)
  else $error("sample buffer gave no output after refilling");

endmodule

bind pvl_sample_buffer pvl_sample_buffer_checker u_sample_buffer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .s_valid(s_valid),
    .s_index(s_index),
    .m_valid(m_valid),
    .m_index(m_index),
    .fill   (fill_reg)
);
