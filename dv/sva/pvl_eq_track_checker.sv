// Pilot tracker checker
`include "pvl_defs.vh"

module pvl_eq_track_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   s_valid,
    input wire                   s_first,
    input wire                   pg_valid,
    input wire                   ps_valid,
    input wire [           15:0] pg_gain_re,
    input wire [           15:0] pg_gain_im,
    input wire [           15:0] pg_slope,
    input wire [`PVL_STAG_W-1:0] pg_tag,
    input wire                   m_valid,
    input wire [           15:0] m_gain_re,
    input wire [           15:0] m_gain_im,
    input wire [           15:0] m_slope,
    input wire [           29:0] m_gain_var,
    input wire [           29:0] m_slope_var,
    input wire                   first
);

  localparam LATENCY = 6;
  localparam SLOPE_LEAD = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One update at a time, each leaving after a fixed latency
  // A pulse presented with flush is dropped, so that clock excludes it. A
  // flush also abandons the update in flight and frees the tracker.
  a_spacing :
  assert property (disable iff (!rst_n || flush) pg_valid |=> !pg_valid [* LATENCY])
  else $error("pvl_eq_track: pg_valid again within %0d clocks", LATENCY);

  a_latency :
  assert property (pg_valid && !flush ##1 (!flush) [* LATENCY - 1] |=> m_valid)
  else $error("pvl_eq_track: values did not leave %0d clocks after pg_valid", LATENCY);

  a_no_extra :
  assert property (m_valid |-> $past(pg_valid && !flush, LATENCY))
  else $error("pvl_eq_track: output without pg_valid %0d clocks earlier", LATENCY);

  a_flush_clears :
  assert property (flush |=> !m_valid [* LATENCY])
  else $error("pvl_eq_track: update from before a flush left after it");

  a_known :
  assert property (m_valid |-> !$isunknown({m_gain_re, m_gain_im, m_slope, m_gain_var, m_slope_var}))
  else $error("pvl_eq_track: unknown output");

  // The tracked values reach the equalizer ahead of the symbol's first bin
  a_ahead_of_bins :
  assert property (disable iff (!rst_n || flush) pg_valid && !flush |-> !(s_valid && s_first) [* LATENCY + 1])
  else $error("pvl_eq_track: first bin of a symbol within %0d clocks of pg_valid", LATENCY);

  // The early slope leaves the line fit and the turn time to finish
  a_slope_lead :
  assert property (disable iff (!rst_n || flush) ps_valid |-> !pg_valid [* SLOPE_LEAD])
  else $error("pvl_eq_track: pg_valid within %0d clocks of ps_valid", SLOPE_LEAD);

  // Only HEADER and DATA symbols carry pilot values
  a_type :
  assert property (pg_valid |-> pg_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER ||
                   pg_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA)
  else $error("pvl_eq_track: pg_valid for a symbol that is neither HEADER nor DATA");

  // The HEADER and a restarting DATA symbol leave with their raw values
  a_header_raw :
  assert property (pg_valid && !flush && pg_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER ##1
                   (!flush) [* LATENCY - 1] |=> m_gain_re == $past(pg_gain_re, LATENCY) &&
                   m_gain_im == $past(pg_gain_im, LATENCY) && m_slope == $past(pg_slope, LATENCY) &&
                   m_gain_var == 30'd0 && m_slope_var == 30'd0)
  else $error("pvl_eq_track: HEADER values changed");

  a_first_raw :
  assert property (pg_valid && !flush && pg_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA && first ##1
                   (!flush) [* LATENCY - 1] |=> m_gain_re == $past(pg_gain_re, LATENCY) &&
                   m_gain_im == $past(pg_gain_im, LATENCY) && m_slope == $past(pg_slope, LATENCY))
  else $error("pvl_eq_track: restarting DATA symbol did not leave with its raw values");
endmodule

bind pvl_eq_track pvl_eq_track_checker u_pvl_eq_track_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .s_valid    (s_valid),
    .s_first    (s_first),
    .pg_valid   (pg_valid),
    .ps_valid   (ps_valid),
    .pg_gain_re (pg_gain_re),
    .pg_gain_im (pg_gain_im),
    .pg_slope   (pg_slope),
    .pg_tag     (pg_tag),
    .m_valid    (m_valid),
    .m_gain_re  (m_gain_re),
    .m_gain_im  (m_gain_im),
    .m_slope    (m_slope),
    .m_gain_var (m_gain_var),
    .m_slope_var(m_slope_var),
    .first      (first_reg)
);
