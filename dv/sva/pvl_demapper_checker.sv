// Demapper assertions
`include "pvl_defs.vh"

module pvl_demapper_checker (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                tbl_wr,
    input logic                                tbl_rd,
    input logic                                retry,
    input logic                                grant,
    input logic                                m_valid,
    input logic [                         3:0] m_count,
    input logic [`PVL_MAX_BITS*`PVL_LLR_W-1:0] m_llrs,
    input logic                                m_first,
    input logic                                m_last,
    input logic                                hdr_llr_valid,
    input logic [              `PVL_LLR_W-1:0] hdr_llr,
    input logic                                err_valid,
    input logic [                        37:0] err_energy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Window accesses leave the datapath a free clock
  a_window_spacing :
  assert property ((tbl_wr || tbl_rd) |=> !(tbl_wr || tbl_rd));
  a_window_one_kind :
  assert property (!(tbl_wr && tbl_rd));
  a_retry_granted :
  assert property (retry |-> grant);

  // Group framing
  logic in_symbol_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_symbol_reg <= 1'b0;
    end else if (m_valid) begin
      in_symbol_reg <= !m_last;
    end
  end

  a_first_opens :
  assert property (m_valid && m_first |-> !in_symbol_reg);
  a_group_inside :
  assert property (m_valid && !m_first |-> in_symbol_reg);
  // A flush discards every bin in the pipeline, so no output of a bin from
  // before it follows (every output comes 20 clocks after its bin)
  a_flush_discards :
  assert property (flush |=> (!m_valid && !hdr_llr_valid) [* 19]);
  a_count_range :
  assert property (m_valid |-> m_count <= `PVL_MAX_BITS);
  a_empty_only_last :
  assert property (m_valid && m_count == 4'd0 |-> m_last);

  // LLR range and unused lanes
  genvar lane;
  generate
    for (lane = 0; lane < `PVL_MAX_BITS; lane = lane + 1) begin : g_lane
      a_llr_range :
      assert property (m_valid && lane < m_count |-> m_llrs[lane*8+:8] != 8'h80);
      a_lane_zero :
      assert property (m_valid && lane >= m_count |-> m_llrs[lane*8+:8] == 8'h00);
    end
  endgenerate

  a_header_range :
  assert property (hdr_llr_valid |-> hdr_llr != 8'h80);

  // Two clamped squares of at most 2^36
  a_energy_range :
  assert property (err_valid |-> err_energy <= 38'h20_0000_0000);

endmodule

bind pvl_demapper pvl_demapper_checker u_demapper_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .tbl_wr       (tbl_wr),
    .tbl_rd       (tbl_rd),
    .retry        (retry_reg),
    .grant        (grant),
    .m_valid      (m_valid),
    .m_count      (m_count),
    .m_llrs       (m_llrs),
    .m_first      (m_first),
    .m_last       (m_last),
    .hdr_llr_valid(hdr_llr_valid),
    .hdr_llr      (hdr_llr),
    .err_valid    (err_valid),
    .err_energy   (err_energy)
);
