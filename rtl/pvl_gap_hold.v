// Gap hold for the resampler's drift
`include "pvl_defs.vh"

module pvl_gap_hold (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    rx_enable,
    input  wire                    sco_enable,
    input  wire                    frame_end,
    input  wire [`PVL_INDEX_W-1:0] frame_end_index,
    // A frame spans less than 2^24 samples, so only the low bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PVL_INDEX_W-1:0] frame_boundary,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    afe_valid,
    input  wire [`PVL_INDEX_W-1:0] afe_index,
    input  wire                    s_gap_open,
    output wire                    gap_open
);

  localparam integer INDEX_W = `PVL_INDEX_W;
  localparam integer HALF_W = INDEX_W / 2;
  localparam integer SPAN_W = 24;
  localparam integer DRIFT_SHIFT = 13;
  localparam integer DRIFT_W = SPAN_W - DRIFT_SHIFT;
  localparam [HALF_W-1:0] DRIFT_SLACK = 16;

  reg                hold_reg;
  reg  [        2:0] known_reg;
  reg  [INDEX_W-1:0] end_reg;
  reg  [DRIFT_W-1:0] drift_reg;
  reg  [   HALF_W:0] limit_low_reg;
  reg  [ HALF_W-1:0] end_high_reg;
  reg  [INDEX_W-1:0] limit_reg;
  reg                diff_valid_reg;
  reg  [   HALF_W:0] diff_low_reg;
  reg  [ HALF_W-1:0] index_high_reg;
  reg  [ HALF_W-1:0] limit_high_reg;

  // Keep the SCO_EN of the frame in flight
  // No commit is taken while the sequencer's gap is shut, so the SCO_EN of the
  // last shut clock is the ending frame's own. After a failed or timed-out
  // header the gap opens a clock before frame_end, and a commit taken there
  // already shows in cfg_new at frame_end.
  reg frame_sco_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_sco_reg <= 1'b0;
    end else if (!s_gap_open) begin
      frame_sco_reg <= sco_enable;
    end
  end

  // Take the frame's end and span at frame_end
  // frame_boundary still names the ending frame there, because frame_end is
  // not sent for a frame once a newer one has been accepted.
  // The drift bound needs only the span's high bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SPAN_W-1:0] span = frame_end_index[SPAN_W-1:0] - frame_boundary[SPAN_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (frame_end) begin
      end_reg   <= frame_end_index;
      drift_reg <= span[SPAN_W-1:DRIFT_SHIFT];
    end
  end

  // Widen the end by the largest drift of the frame's bodies, in two halves
  always @(posedge clk) begin
    limit_low_reg <= {1'b0, end_reg[HALF_W-1:0]} + {{(HALF_W + 1 - DRIFT_W) {1'b0}}, drift_reg} +
        {1'b0, DRIFT_SLACK};
    end_high_reg <= end_reg[INDEX_W-1:HALF_W];
    limit_reg <= {
      end_high_reg + {{(HALF_W - 1) {1'b0}}, limit_low_reg[HALF_W]}, limit_low_reg[HALF_W-1:0]
    };
  end

  // Compare each AFE sample with the widened end, in two halves
  wire [HALF_W-1:0] diff_high = index_high_reg - limit_high_reg -
      {{(HALF_W - 1) {1'b0}}, diff_low_reg[HALF_W]};
  wire limit_passed = diff_valid_reg && !diff_high[HALF_W-1];

  always @(posedge clk) begin
    if (!rst_n || flush || frame_end) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= afe_valid && known_reg[2];
    end
  end

  always @(posedge clk) begin
    diff_low_reg   <= {1'b0, afe_index[HALF_W-1:0]} - {1'b0, limit_reg[HALF_W-1:0]};
    index_high_reg <= afe_index[INDEX_W-1:HALF_W];
    limit_high_reg <= limit_reg[INDEX_W-1:HALF_W];
  end

  // Hold the gap shut until the widened end has passed
  always @(posedge clk) begin
    if (!rst_n || flush || !rx_enable) begin
      hold_reg  <= 1'b0;
      known_reg <= 3'd0;
    end else if (frame_end) begin
      hold_reg  <= frame_sco_reg;
      known_reg <= 3'b001;
    end else if (limit_passed) begin
      hold_reg  <= 1'b0;
      known_reg <= 3'd0;
    end else begin
      known_reg <= {known_reg[1] | known_reg[2], known_reg[0], 1'b0};
    end
  end

  assign gap_open = s_gap_open && !hold_reg;

endmodule
