// LLR release slack checker
`include "pvl_defs.vh"

// Release slack of every symbol whose samples came in every clock
module pvl_release_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    adc_valid,
    input logic [`PVL_CYCLE_W-1:0] cycle_count,
    input logic                    group_accept,
    input logic                    s_last,
    input logic [`PVL_CYCLE_W-1:0] release_tag
);

  // Clocks since the ADC port last went without a sample, up to the span from a
  // symbol's first raw sample to its last LLR group and beyond
  localparam int Steady = 8192;

  int steady_clocks = 0;

  always_ff @(posedge clk) begin
    if (!rst_n || !adc_valid) steady_clocks <= 0;
    else if (steady_clocks < Steady) steady_clocks <= steady_clocks + 1;
  end

  logic [`PVL_CYCLE_W-1:0] slack;
  assign slack = release_tag - cycle_count;

  a_release_slack :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_accept && s_last && steady_clocks == Steady |-> slack >= 16'd7 && slack < 16'h8000);

  // Symbols that a pause of the ADC port made late are visible in coverage
  c_late_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) group_accept && s_last && slack >= 16'h8000);

endmodule

bind pvl_top pvl_release_checker u_release_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .adc_valid   (s_adc_valid),
    .cycle_count (u_outputs.u_llr_out.cycle_count),
    .group_accept(u_outputs.u_llr_out.group_accept),
    .s_last      (u_outputs.u_llr_out.s_last),
    .release_tag (u_outputs.u_llr_out.s_tag[`PVL_STAG_RELEASE])
);
