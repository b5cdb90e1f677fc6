// Equalizer output probe
`include "pvl_defs.vh"

// Pass every equalized bin to the testbench
module tb_eq_probe (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   eq_valid,
    input logic [`PVL_K_W-1:0]    eq_k,
    input logic [15:0]            eq_re,
    input logic [15:0]            eq_im,
    input logic [15:0]            eq_snr,
    input logic                   eq_first,
    input logic                   eq_last,
    input logic [`PVL_STAG_W-1:0] eq_tag
);

  // Stay silent under +no_eq_probe, which the coverage run passes to the tests that
  // do not name this probe, because its build holds every probe
  bit enabled;

  initial enabled = !$test$plusargs("no_eq_probe");

  always @(posedge clk) begin
    if (enabled && rst_n && eq_valid)
      tb_top.note_eq_bin(int'(eq_tag[`PVL_STAG_FRAME]), int'(eq_tag[`PVL_STAG_TYPE]),
                         int'(eq_tag[`PVL_STAG_SYMBOL]), int'(eq_k), int'($signed(eq_re)),
                         int'($signed(eq_im)), int'(eq_snr), eq_first, eq_last);
  end

endmodule

bind pvl_symbol_path tb_eq_probe u_eq_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .eq_valid(eq_valid),
    .eq_k    (eq_k),
    .eq_re   (eq_re),
    .eq_im   (eq_im),
    .eq_snr  (eq_snr),
    .eq_first(eq_first),
    .eq_last (eq_last),
    .eq_tag  (eq_tag)
);
