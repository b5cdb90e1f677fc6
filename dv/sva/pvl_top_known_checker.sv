// Known control outputs of the top after reset

module pvl_top_known_checker (
    input wire clk,
    input wire rst_n,
    input wire m_llr_tvalid,
    input wire m_llr_tlast,
    input wire m_rpt_tvalid,
    input wire m_rpt_tlast,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire m_gain_apply,
    input wire irq
);

  // Note the first reset clock
  reg reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Check every control output from the first clock after the reset
  a_controls_known :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(
      {m_llr_tvalid, m_llr_tlast, m_rpt_tvalid, m_rpt_tlast, s_apb_pready, s_apb_pslverr, m_gain_apply, irq}
  ))
  else
    $error(
        "control output unknown after the reset: llr_tvalid %b llr_tlast %b rpt_tvalid %b rpt_tlast %b pready %b pslverr %b gain_apply %b irq %b",
        $sampled(m_llr_tvalid),
        $sampled(m_llr_tlast),
        $sampled(m_rpt_tvalid),
        $sampled(m_rpt_tlast),
        $sampled(s_apb_pready),
        $sampled(s_apb_pslverr),
        $sampled(m_gain_apply),
        $sampled(irq)
    );

endmodule

bind pvl_top pvl_top_known_checker u_known_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_llr_tvalid (m_llr_tvalid),
    .m_llr_tlast  (m_llr_tlast),
    .m_rpt_tvalid (m_rpt_tvalid),
    .m_rpt_tlast  (m_rpt_tlast),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .m_gain_apply (m_gain_apply),
    .irq          (irq)
);
