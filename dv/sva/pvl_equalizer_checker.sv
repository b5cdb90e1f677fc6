// Equalizer checker
`include "pvl_defs.vh"

module pvl_equalizer_checker #(
    parameter ACO_BUILD = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   s_valid,
    input wire [   `PVL_K_W-1:0] s_k,
    input wire                   s_first,
    input wire                   s_last,
    input wire [`PVL_STAG_W-1:0] s_tag,
    input wire                   m_valid,
    input wire [   `PVL_K_W-1:0] m_k,
    input wire [           15:0] m_re,
    input wire [           15:0] m_im,
    input wire [           15:0] m_snr,
    input wire                   m_first,
    input wire                   m_last,
    input wire [`PVL_STAG_W-1:0] m_tag,
    input wire                   mv_valid,
    input wire [`PVL_STAG_W-1:0] mv_tag,
    input wire                   clip_valid,
    input wire [           15:0] clip_ratio,
    input wire [`PVL_STAG_W-1:0] clip_tag,
    input wire [           23:0] interp_lookup,
    input wire [           23:0] leak_lookup
);

  localparam LATENCY = 48;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Fixed latency with the sideband unchanged
  // A bin presented with flush is dropped, and a flush inside the window
  // drops the bin, so the windows exclude both.
  a_latency :
  assert property (s_valid && !flush ##1 (!flush) [* LATENCY] |-> m_valid)
  else $error("pvl_equalizer: bin did not leave after %0d clocks", LATENCY);

  a_no_extra :
  assert property (m_valid |-> $past(s_valid && !flush, LATENCY))
  else $error("pvl_equalizer: output without an input %0d clocks earlier", LATENCY);

  a_sideband :
  assert property (s_valid && !flush ##1 (!flush) [* LATENCY] |-> m_k == $past(
      s_k, LATENCY
  ) && m_first == $past(
      s_first, LATENCY
  ) && m_last == $past(
      s_last, LATENCY
  ) && m_tag == $past(
      s_tag, LATENCY
  ))
  else $error("pvl_equalizer: sideband changed on the way");

  // A flush clears the valid pipeline, so no bin from before it leaves
  a_flush_clears :
  assert property (flush |=> !m_valid [* LATENCY])
  else $error("pvl_equalizer: bin from before a flush left after it");

  a_known :
  assert property (m_valid |-> !$isunknown({m_re, m_im, m_snr}))
  else $error("pvl_equalizer: unknown output");

  // Even bins of the ACO build carry nothing
  a_aco_even :
  assert property (m_valid && ACO_BUILD != 0 && !m_k[0] |-> m_re == 16'd0 && m_im == 16'd0 && m_snr == 16'd0)
  else $error("pvl_equalizer: even bin of the ACO build not zero");

  // Clip pulses: one per HEADER and DATA symbol, the HEADER at unity two clocks on
  a_clip_type :
  assert property (clip_valid |-> clip_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER ||
                   clip_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA)
  else $error("pvl_equalizer: clip pulse for a symbol that is neither HEADER nor DATA");

  a_clip_header :
  assert property (mv_valid && !flush && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER ##1 !flush [* 2] |->
                   clip_valid && clip_ratio == 16'd16384 && clip_tag == $past(mv_tag, 2))
  else $error("pvl_equalizer: HEADER clip pulse missing or not unity");

  a_clip_known :
  assert property (clip_valid |-> !$isunknown({clip_ratio, clip_tag}))
  else $error("pvl_equalizer: unknown clip pulse");

  // The interpolation and leakage entries of a bin add without a carry out
  a_rate_table_sum :
  assert property (!$isunknown({interp_lookup, leak_lookup}) |->
                   {1'b0, interp_lookup} + {1'b0, leak_lookup} < 25'h100_0000)
  else $error("pvl_equalizer: rate table sum %0d overflows 24 bits", {1'b0, interp_lookup} + {1'b0, leak_lookup});

endmodule

bind pvl_equalizer pvl_equalizer_checker #(
    .ACO_BUILD(ACO_BUILD)
) u_pvl_equalizer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .s_valid(s_valid),
    .s_k    (s_k),
    .s_first(s_first),
    .s_last (s_last),
    .s_tag  (s_tag),
    .m_valid(m_valid),
    .m_k    (m_k),
    .m_re   (m_re),
    .m_im   (m_im),
    .m_snr  (m_snr),
    .m_first(m_first),
    .m_last (m_last),
    .m_tag  (m_tag),
    .mv_valid  (mv_valid),
    .mv_tag    (mv_tag),
    .clip_valid(clip_valid),
    .clip_ratio(clip_ratio),
    .clip_tag  (clip_tag),
    .interp_lookup(interp_lookup_reg),
    .leak_lookup  (leak_lookup_reg)
);
