// Training second pass
`include "pvl_defs.vh"

module pvl_chest_pass #(
    parameter ACO_BUILD = 0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                s_start,
    input  wire [         2:0] s_width,
    input  wire [        15:0] s_angle1,
    input  wire [        15:0] s_delta,
    output wire                ram_rd_en,
    output wire [`PVL_K_W-1:0] ram_rd_addr,
    input  wire [        31:0] ram_y1_data,
    input  wire [        31:0] ram_y2_data,
    output wire                ram_wr_en,
    output wire [`PVL_K_W-1:0] ram_wr_addr,
    output wire [        31:0] ram_wr_h,
    output wire [        15:0] ram_wr_noise,
    output reg                 m_done,
    output reg  [         5:0] m_pilot_scale
);

  localparam K_STEP = (ACO_BUILD != 0) ? 2 : 1;
  localparam K_LAST = `PVL_NHALF - 1;
  localparam ACTIVE_COUNT = (ACO_BUILD != 0) ? 256 : 511;
  localparam COUNT_W = 9;
  localparam [8:0] TRAIN_SEED = 9'h0B5;
  localparam ROTATE_LAT = 6;
  localparam NOISE_LAT = 4;
  localparam FRONT_LAT = 14;
  localparam BACK_LAT = 3 + ROTATE_LAT;
  localparam PRODUCT_W = 26;

  // Issue state
  reg                         busy_reg;
  reg         [ `PVL_K_W-1:0] issue_k_reg;
  reg         [          8:0] lfsr_reg;
  reg         [    COUNT_W:0] write_count_reg;
  reg         [         15:0] pilot_or_reg;

  // Front pipeline
  reg         [FRONT_LAT-1:0] front_valid_reg;
  reg         [ `PVL_K_W-1:0] front_k_reg         [0:FRONT_LAT-1];
  reg         [FRONT_LAT-1:0] front_negative_reg;
  // Angles wrap modulo 2^16, so the high product bits and the rounding
  // bits below the result are not used.
  // verilator lint_off UNUSEDSIGNAL
  reg signed  [PRODUCT_W-1:0] product1_reg;
  reg signed  [PRODUCT_W-1:0] product2_reg;
  reg signed  [PRODUCT_W-1:0] product1_hold_reg;
  reg signed  [PRODUCT_W-1:0] product2_hold_reg;
  reg signed  [PRODUCT_W-1:0] restore_product_reg;
  reg signed  [PRODUCT_W-1:0] restore_hold_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg         [         31:0] y1_reg;
  reg         [         31:0] y2_reg;
  reg         [         31:0] y1_hold_reg;
  reg         [         31:0] y2_hold_reg;
  reg         [         15:0] phase1_reg;
  reg         [         15:0] phase2_reg;
  reg signed  [         16:0] sum_re_reg;
  reg signed  [         16:0] sum_im_reg;
  reg signed  [         16:0] diff_re_reg;
  reg signed  [         16:0] diff_im_reg;
  reg signed  [         15:0] ls_re_reg           [0:NOISE_LAT-1];
  reg signed  [         15:0] ls_im_reg           [0:NOISE_LAT-1];

  // Back pipeline
  reg         [ BACK_LAT-1:0] back_valid_reg;
  reg         [ `PVL_K_W-1:0] back_k_reg          [ 0:BACK_LAT-1];
  reg         [         15:0] back_noise_reg      [ 0:BACK_LAT-1];
  reg         [         15:0] smooth_re_reg       [          0:2];
  reg         [         15:0] smooth_im_reg       [          0:2];
  reg         [         15:0] restore_phase_reg;

  wire        [         15:0] y1_rot_re;
  wire        [         15:0] y1_rot_im;
  wire        [         15:0] y2_rot_re;
  wire        [         15:0] y2_rot_im;
  // The sum of two 16-bit values halved always fits 16 bits.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [         16:0] rounded_re;
  wire signed [         16:0] rounded_im;
  // verilator lint_on UNUSEDSIGNAL
  wire        [         15:0] ls_re;
  wire        [         15:0] ls_im;
  wire        [         15:0] noise;
  wire                        smooth_valid;
  wire        [ `PVL_K_W-1:0] smooth_k;
  wire        [         15:0] smooth_re;
  wire        [         15:0] smooth_im;
  wire        [         15:0] smooth_noise;
  wire        [         15:0] restored_re;
  wire        [         15:0] restored_im;
  wire                        issue;
  wire                        write_pilot;
  integer                     stage;

  // Negate with saturation
  function [15:0] negate_sat;
    input [15:0] value;
    begin
      negate_sat = (value == 16'h8000) ? 16'h7FFF : (~value + 16'd1);
    end
  endfunction

  // Round angle products by 8 and 5 bits, negated
  // verilator lint_off UNUSEDSIGNAL
  function [15:0] delta_of;
    input [23:0] product;
    reg [23:0] rounded;
    begin
      rounded  = 24'd128 - product;
      delta_of = rounded[23:8];
    end
  endfunction

  function [15:0] phase_of;
    input [20:0] product;
    reg [20:0] rounded;
    begin
      rounded  = 21'd16 - product;
      phase_of = rounded[20:5];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Step through the active subcarriers
  assign issue       = busy_reg && (issue_k_reg != {`PVL_K_W{1'b0}});
  assign ram_rd_en   = issue;
  assign ram_rd_addr = issue_k_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg        <= 1'b0;
      issue_k_reg     <= {`PVL_K_W{1'b0}};
      lfsr_reg        <= TRAIN_SEED;
      write_count_reg <= {(COUNT_W + 1) {1'b0}};
      pilot_or_reg    <= 16'd0;
      m_done          <= 1'b0;
      m_pilot_scale   <= 6'd0;
    end else begin
      m_done <= 1'b0;
      if (s_start) begin
        busy_reg        <= 1'b1;
        issue_k_reg     <= 9'd1;
        lfsr_reg        <= TRAIN_SEED;
        write_count_reg <= {(COUNT_W + 1) {1'b0}};
        pilot_or_reg    <= 16'd0;
      end else if (busy_reg) begin
        if (issue) begin
          lfsr_reg <= {lfsr_reg[7:0], lfsr_reg[8] ^ lfsr_reg[4]};
          if (issue_k_reg >= K_LAST[`PVL_K_W-1:0]) issue_k_reg <= {`PVL_K_W{1'b0}};
          else issue_k_reg <= issue_k_reg + K_STEP[`PVL_K_W-1:0];
        end
        if (ram_wr_en) begin
          write_count_reg <= write_count_reg + 1'b1;
          if (write_pilot)
            pilot_or_reg <= pilot_or_reg | (restored_re ^ {16{restored_re[15]}})
                                         | (restored_im ^ {16{restored_im[15]}});
        end
        if (write_count_reg == ACTIVE_COUNT) begin
          busy_reg      <= 1'b0;
          m_done        <= 1'b1;
          m_pilot_scale <= pilot_scale(pilot_or_reg);
        end
      end
    end
  end

  // Pilot scaling from the largest pilot channel
  function [5:0] pilot_scale;
    input [15:0] value;
    integer position;
    reg [5:0] length;
    begin
      length = 6'd0;
      for (position = 0; position < 16; position = position + 1) begin
        if (value[position]) length = position[5:0] + 6'd1;
      end
      pilot_scale = (2 * length > 13) ? 2 * length - 6'd13 : 6'd0;
    end
  endfunction

  // Angles and RAM data
  always @(posedge clk) begin
    product1_reg      <= $signed({1'b0, issue_k_reg}) * $signed(s_angle1);
    product2_reg      <= $signed({1'b0, issue_k_reg}) * $signed(s_delta);
    product1_hold_reg <= product1_reg;
    product2_hold_reg <= product2_reg;
    y1_reg            <= ram_y1_data;
    y2_reg            <= ram_y2_data;
    y1_hold_reg       <= y1_reg;
    y2_hold_reg       <= y2_reg;
    phase1_reg        <= phase_of(product1_hold_reg[20:0]);
    phase2_reg        <= phase_of(product1_hold_reg[20:0]) + delta_of(product2_hold_reg[23:0]);
  end

  // Put both symbols on the slope-free timing of the first
  pvl_chest_rotate u_rotate1 (
      .clk    (clk),
      .s_angle(phase1_reg),
      .s_re   (y1_hold_reg[31:16]),
      .s_im   (y1_hold_reg[15:0]),
      .m_re   (y1_rot_re),
      .m_im   (y1_rot_im)
  );

  pvl_chest_rotate u_rotate2 (
      .clk    (clk),
      .s_angle(phase2_reg),
      .s_re   (y2_hold_reg[31:16]),
      .s_im   (y2_hold_reg[15:0]),
      .m_re   (y2_rot_re),
      .m_im   (y2_rot_im)
  );

  // Sum for the estimate, difference for the noise
  assign rounded_re = (sum_re_reg + 17'sd1) >>> 1;
  assign rounded_im = (sum_im_reg + 17'sd1) >>> 1;
  assign ls_re      = rounded_re[15:0];
  assign ls_im      = rounded_im[15:0];

  always @(posedge clk) begin
    sum_re_reg  <= $signed(y1_rot_re) + $signed(y2_rot_re);
    sum_im_reg  <= $signed(y1_rot_im) + $signed(y2_rot_im);
    diff_re_reg <= $signed(y1_rot_re) - $signed(y2_rot_re);
    diff_im_reg <= $signed(y1_rot_im) - $signed(y2_rot_im);
    if (front_negative_reg[FRONT_LAT-5]) begin
      ls_re_reg[0] <= negate_sat(ls_re);
      ls_im_reg[0] <= negate_sat(ls_im);
    end else begin
      ls_re_reg[0] <= ls_re;
      ls_im_reg[0] <= ls_im;
    end
    for (stage = 1; stage < NOISE_LAT; stage = stage + 1) begin
      ls_re_reg[stage] <= ls_re_reg[stage-1];
      ls_im_reg[stage] <= ls_im_reg[stage-1];
    end
  end

  pvl_chest_mac2 #(
      .A_W         (17),
      .B_W         (17),
      .SHIFT       (5),
      .OUT_W       (16),
      .UNSIGNED_OUT(1)
  ) u_noise (
      .clk   (clk),
      .a     (diff_re_reg),
      .b     (diff_re_reg),
      .c     (diff_im_reg),
      .d     (diff_im_reg),
      .result(noise)
  );

  // Track the front pipeline
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      front_valid_reg <= {FRONT_LAT{1'b0}};
    end else begin
      front_valid_reg <= {front_valid_reg[FRONT_LAT-2:0], issue};
    end
  end

  always @(posedge clk) begin
    front_k_reg[0]     <= issue_k_reg;
    front_negative_reg <= {front_negative_reg[FRONT_LAT-2:0], lfsr_reg[8]};
    for (stage = 1; stage < FRONT_LAT; stage = stage + 1) begin
      front_k_reg[stage] <= front_k_reg[stage-1];
    end
  end

  pvl_chest_smooth u_smooth (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .width  (s_width),
      .s_valid(front_valid_reg[FRONT_LAT-1]),
      .s_k    (front_k_reg[FRONT_LAT-1]),
      .s_h_re (ls_re_reg[NOISE_LAT-1]),
      .s_h_im (ls_im_reg[NOISE_LAT-1]),
      .s_noise(noise),
      .m_valid(smooth_valid),
      .m_k    (smooth_k),
      .m_h_re (smooth_re),
      .m_h_im (smooth_im),
      .m_noise(smooth_noise)
  );

  // Restore the slope of the first symbol
  always @(posedge clk) begin
    restore_product_reg <= $signed({1'b0, smooth_k}) * $signed(s_angle1);
    restore_hold_reg    <= restore_product_reg;
    restore_phase_reg   <= ~phase_of(restore_hold_reg[20:0]) + 16'd1;
    smooth_re_reg[0]    <= smooth_re;
    smooth_im_reg[0]    <= smooth_im;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      smooth_re_reg[stage] <= smooth_re_reg[stage-1];
      smooth_im_reg[stage] <= smooth_im_reg[stage-1];
    end
  end

  pvl_chest_rotate u_restore (
      .clk    (clk),
      .s_angle(restore_phase_reg),
      .s_re   (smooth_re_reg[2]),
      .s_im   (smooth_im_reg[2]),
      .m_re   (restored_re),
      .m_im   (restored_im)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      back_valid_reg <= {BACK_LAT{1'b0}};
    end else begin
      back_valid_reg <= {back_valid_reg[BACK_LAT-2:0], smooth_valid};
    end
  end

  always @(posedge clk) begin
    back_k_reg[0]     <= smooth_k;
    back_noise_reg[0] <= smooth_noise;
    for (stage = 1; stage < BACK_LAT; stage = stage + 1) begin
      back_k_reg[stage]     <= back_k_reg[stage-1];
      back_noise_reg[stage] <= back_noise_reg[stage-1];
    end
  end

  // Write the channel RAM
  assign ram_wr_en    = back_valid_reg[BACK_LAT-1];
  assign ram_wr_addr  = back_k_reg[BACK_LAT-1];
  assign ram_wr_h     = {restored_re, restored_im};
  assign ram_wr_noise = back_noise_reg[BACK_LAT-1];
  assign write_pilot  = (back_k_reg[BACK_LAT-1][4:0] == 5'd17);

endmodule
