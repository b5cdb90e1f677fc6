// DC-bias stream checker
`include "pvl_defs.vh"

module pvl_dc_bias_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   s_valid,
    input wire                   s_first,
    input wire                   s_last,
    input wire [`PVL_STAG_W-1:0] s_tag,
    input wire                   m_valid,
    input wire                   m_first,
    input wire                   m_last,
    input wire                   mv_valid,
    input wire [           15:0] mv_mean,
    input wire [           31:0] mv_var
);

  localparam SAMPLE_LATENCY = 4;
  localparam STATS_LATENCY = 9;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Bodies are whole
  reg [10:0] seen_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seen_reg <= 11'd0;
    end else if (s_valid) begin
      seen_reg <= s_first ? 11'd1 : seen_reg + 11'd1;
    end
  end

  a_first_at_start :
  assert property (s_valid && s_first |-> seen_reg == 11'd0 || seen_reg == 11'd1024)
  else $error("pvl_dc_bias: s_first before the previous body ended");

  a_last_at_end :
  assert property (s_valid && s_last |-> !s_first && seen_reg == 11'd1023)
  else $error("pvl_dc_bias: s_last not on sample 1023");

  // Fixed latencies
  // A flush in the first clock or inside the window drops the sample, so the
  // windows exclude one.
  a_sample_latency :
  assert property (s_valid && !flush ##1 (!flush) [* SAMPLE_LATENCY] |-> m_valid)
  else $error("pvl_dc_bias: sample did not leave after %0d clocks", SAMPLE_LATENCY);

  a_markers :
  assert property (s_valid && !flush ##1 (!flush) [* SAMPLE_LATENCY] |-> m_first == $past(
      s_first, SAMPLE_LATENCY
  ) && m_last == $past(
      s_last, SAMPLE_LATENCY
  ))
  else $error("pvl_dc_bias: body markers moved");

  a_stats_latency :
  assert property (s_valid && !flush && s_last && s_tag[`PVL_STAG_TYPE] != `PVL_TYPE_FLUSH ##1 (!flush) [* STATS_LATENCY]
      |-> mv_valid)
  else $error("pvl_dc_bias: statistics did not follow the body after %0d clocks", STATS_LATENCY);

  // A flush clears the pipeline and the sums, so nothing from before it leaves
  a_flush_clears :
  assert property (flush |=> !m_valid [* SAMPLE_LATENCY] and !mv_valid [* STATS_LATENCY])
  else $error("pvl_dc_bias: sample or statistics from before a flush left after it");

  a_stats_known :
  assert property (mv_valid |-> !$isunknown({mv_mean, mv_var}))
  else $error("pvl_dc_bias: unknown statistics");

  a_var_range :
  assert property (mv_valid |-> mv_var[31] == 1'b0)
  else $error("pvl_dc_bias: variance beyond 31 bits");

endmodule

bind pvl_dc_bias pvl_dc_bias_checker u_pvl_dc_bias_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .s_valid (s_valid),
    .s_first (s_first),
    .s_last  (s_last),
    .s_tag   (s_tag),
    .m_valid (m_valid),
    .m_first (m_first),
    .m_last  (m_last),
    .mv_valid(mv_valid),
    .mv_mean (mv_mean),
    .mv_var  (mv_var)
);
