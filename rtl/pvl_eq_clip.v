// Equalizer clip unit
`include "pvl_defs.vh"

module pvl_eq_clip #(
    parameter ACO_BUILD = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    input  wire                   cfg_epoch,
    input  wire                   mv_valid,
    input  wire [           31:0] mv_var,
    input  wire [`PVL_STAG_W-1:0] mv_tag,
    input  wire                   s_valid,
    input  wire [   `PVL_K_W-1:0] s_k,
    input  wire [ `PVL_BIN_W-1:0] s_h_re,
    input  wire [ `PVL_BIN_W-1:0] s_h_im,
    input  wire [           15:0] s_noise,
    input  wire                   s_last,
    input  wire [`PVL_STAG_W-1:0] s_tag,
    output reg                    m_valid,
    output reg  [           15:0] m_ratio,
    output reg  [           35:0] m_kq,
    output reg  [`PVL_STAG_W-1:0] m_tag
);

  localparam [15:0] RATIO_ONE = 16'd16384;

  // The stub passes unity ratios until the clip arithmetic is built.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_inputs = ^{ACO_BUILD[0], cfg_new, cfg_old, cfg_epoch, mv_var, s_valid, s_k, s_h_re, s_h_im, s_noise, s_last, s_tag};
  // verilator lint_on UNUSEDSIGNAL

  reg                   pending_reg;
  reg [`PVL_STAG_W-1:0] pending_tag_reg;

  wire symbol_type = mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER || mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;

  // Pulse two clocks after the symbol's statistics
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_reg <= 1'b0;
      m_valid     <= 1'b0;
    end else begin
      pending_reg <= mv_valid && symbol_type;
      m_valid     <= pending_reg;
    end
  end

  always @(posedge clk) begin
    pending_tag_reg <= mv_tag;
    m_tag           <= pending_tag_reg;
    m_ratio         <= RATIO_ONE;
    m_kq            <= 36'd0;
  end

endmodule
