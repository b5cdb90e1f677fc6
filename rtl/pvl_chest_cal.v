// Link phase calibration of the slope correlator inputs
`include "pvl_defs.vh"

module pvl_chest_cal (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      s_enable,
    input  wire [`PVL_CAL_BUS_W-1:0] s_table,
    input  wire                      s_valid,
    input  wire                      s_span,
    input  wire [      `PVL_K_W-1:0] s_k,
    input  wire [              15:0] s_re,
    input  wire [              15:0] s_im,
    input  wire                      s_known,
    input  wire                      s_negative,
    input  wire                      s_old_negative,
    input  wire                      s_last,
    input  wire                      s_train1,
    input  wire                      s_train2,
    output wire                      m_valid,
    output wire                      m_span,
    output wire [      `PVL_K_W-1:0] m_k,
    output wire [              15:0] m_re,
    output wire [              15:0] m_im,
    output wire [              15:0] m_span_re,
    output wire [              15:0] m_span_im,
    output wire                      m_known,
    output wire                      m_negative,
    output wire                      m_old_negative,
    output wire                      m_last,
    output wire                      m_train1,
    output wire                      m_train2
);

  localparam ENTRY_W = `PVL_CAL_W;
  localparam ANGLE_LAT = 3;
  localparam ROTATE_LAT = 7;
  localparam DELAY = ANGLE_LAT + ROTATE_LAT;
  localparam FLAG_W = 8;
  localparam [5:0] SPAN_ENTRIES = 6'd32;

  // Flags and bins along the pipeline
  reg        [  FLAG_W-1:0] flag_pipe_reg       [    0:DELAY-1];
  reg        [`PVL_K_W-1:0] k_pipe_reg          [    0:DELAY-1];
  reg        [        15:0] re_pipe_reg         [0:ANGLE_LAT-1];
  reg        [        15:0] im_pipe_reg         [0:ANGLE_LAT-1];
  integer                   stage;

  // Angle pipeline
  reg        [ ENTRY_W-1:0] low_reg;
  reg        [ ENTRY_W-1:0] high_reg;
  reg        [ ENTRY_W-1:0] span_low_reg;
  reg        [ ENTRY_W-1:0] span_high_reg;
  reg        [         2:0] fraction_reg;
  reg                       enable_reg;
  reg        [ ENTRY_W-1:0] negative_base_reg;
  reg        [ ENTRY_W-1:0] base_difference_reg;
  reg signed [ ENTRY_W-1:0] step_reg;
  reg signed [ ENTRY_W-1:0] span_step_reg;
  reg        [         2:0] fraction2_reg;
  reg                       enable2_reg;
  reg        [ ENTRY_W-1:0] angle_reg;
  reg        [ ENTRY_W-1:0] span_angle_reg;

  wire       [         5:0] entry;
  wire       [         5:0] span_entry;
  wire       [ ENTRY_W-1:0] offset;
  wire       [ ENTRY_W-1:0] span_offset;
  wire       [  FLAG_W-1:0] flags;
  wire       [  FLAG_W-1:0] flags_out;

  // Table entry p at k = 8p, with 0 at k = 0
  function [ENTRY_W-1:0] table_entry;
    input [`PVL_CAL_BUS_W-1:0] table_bus;
    input [6:0] position;
    reg [5:0] index;
    begin
      index = position[5:0] - 6'd1;
      if (position == 7'd0) table_entry = {ENTRY_W{1'b0}};
      else table_entry = table_bus[index*ENTRY_W+:ENTRY_W];
    end
  endfunction

  // Offset f/8 of the way from the lower entry
  function [ENTRY_W-1:0] interpolate;
    input signed [ENTRY_W-1:0] step;
    input [2:0] fraction;
    reg signed [ENTRY_W+3:0] scaled;
    // The bits below the rounding point only carry the rounding.
    // verilator lint_off UNUSEDSIGNAL
    reg signed [ENTRY_W+3:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    begin
      scaled = (fraction[0] ? {{4{step[ENTRY_W-1]}}, step} : {(ENTRY_W + 4) {1'b0}})
             + (fraction[1] ? {{3{step[ENTRY_W-1]}}, step, 1'b0} : {(ENTRY_W + 4) {1'b0}})
             + (fraction[2] ? {{2{step[ENTRY_W-1]}}, step, 2'b0} : {(ENTRY_W + 4) {1'b0}});
      rounded = scaled + 20'sd4;
      interpolate = rounded[ENTRY_W+2:3];
    end
  endfunction

  assign entry      = s_k[8:3];
  assign span_entry = s_k[8:3] - SPAN_ENTRIES;

  // Read the two entries around k and around k - 256
  always @(posedge clk) begin
    low_reg       <= table_entry(s_table, {1'b0, entry});
    high_reg      <= table_entry(s_table, {1'b0, entry} + 7'd1);
    span_low_reg  <= table_entry(s_table, {1'b0, span_entry});
    span_high_reg <= table_entry(s_table, {1'b0, span_entry} + 7'd1);
    fraction_reg  <= s_k[2:0];
    enable_reg    <= s_enable;
  end

  // Take the step along the shorter way, and the lower entries as they
  // enter the angles, so that the angles take one sum each
  always @(posedge clk) begin
    negative_base_reg   <= -low_reg;
    base_difference_reg <= span_low_reg - low_reg;
    step_reg            <= high_reg - low_reg;
    span_step_reg       <= span_high_reg - span_low_reg;
    fraction2_reg       <= fraction_reg;
    enable2_reg         <= enable_reg;
  end

  assign offset      = interpolate(step_reg, fraction2_reg);
  assign span_offset = interpolate(span_step_reg, fraction2_reg);

  // Rotate back by theta(k), and the newer bin of a lag-256 pair by the
  // difference of the two phases. The phases are not registered on their
  // own, which leaves the rotations a clock to copy the table output.
  always @(posedge clk) begin
    angle_reg      <= enable2_reg ? negative_base_reg - offset : {ENTRY_W{1'b0}};
    span_angle_reg <= enable2_reg ? base_difference_reg + span_offset - offset : {ENTRY_W{1'b0}};
  end

  always @(posedge clk) begin
    re_pipe_reg[0] <= s_re;
    im_pipe_reg[0] <= s_im;
    for (stage = 1; stage < ANGLE_LAT; stage = stage + 1) begin
      re_pipe_reg[stage] <= re_pipe_reg[stage-1];
      im_pipe_reg[stage] <= im_pipe_reg[stage-1];
    end
  end

  pvl_chest_rotate #(
      .RETIME(1)
  ) u_rotate (
      .clk    (clk),
      .s_angle(angle_reg),
      .s_re   (re_pipe_reg[ANGLE_LAT-1]),
      .s_im   (im_pipe_reg[ANGLE_LAT-1]),
      .m_re   (m_re),
      .m_im   (m_im)
  );

  pvl_chest_rotate #(
      .RETIME(1)
  ) u_span_rotate (
      .clk    (clk),
      .s_angle(span_angle_reg),
      .s_re   (re_pipe_reg[ANGLE_LAT-1]),
      .s_im   (im_pipe_reg[ANGLE_LAT-1]),
      .m_re   (m_span_re),
      .m_im   (m_span_im)
  );

  // Delay the flags over the angle and the rotation
  assign flags = {
    s_valid && !flush,
    s_span && !flush,
    s_known,
    s_negative,
    s_old_negative,
    s_last,
    s_train1,
    s_train2
  };

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) flag_pipe_reg[stage] <= {FLAG_W{1'b0}};
    end else begin
      flag_pipe_reg[0] <= flags;
      for (stage = 1; stage < DELAY; stage = stage + 1)
      flag_pipe_reg[stage] <= flag_pipe_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    k_pipe_reg[0] <= s_k;
    for (stage = 1; stage < DELAY; stage = stage + 1) k_pipe_reg[stage] <= k_pipe_reg[stage-1];
  end

  assign flags_out      = flag_pipe_reg[DELAY-1];
  assign m_valid        = flags_out[7];
  assign m_span         = flags_out[6];
  assign m_known        = flags_out[5];
  assign m_negative     = flags_out[4];
  assign m_old_negative = flags_out[3];
  assign m_last         = flags_out[2];
  assign m_train1       = flags_out[1];
  assign m_train2       = flags_out[0];
  assign m_k            = k_pipe_reg[DELAY-1];

endmodule
