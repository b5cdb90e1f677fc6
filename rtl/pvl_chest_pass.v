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
    input  wire [        23:0] s_rate,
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

  localparam K_LAST = `PVL_NHALF - 1;
  localparam ACTIVE_COUNT = (ACO_BUILD != 0) ? 256 : 511;
  localparam COUNT_W = 9;
  localparam [8:0] TRAIN_SEED = 9'h0B5;
  localparam ROTATE_LAT = 7;
  localparam WIDE_ROTATE_LAT = 8;
  localparam MULT_LAT = 3;
  localparam LEAK_LAT = 106;
  localparam HOLD_SMOOTH = 1;
  localparam BACK_LAT = HOLD_SMOOTH + ROTATE_LAT;
  localparam PRODUCT_W = 26;
  // Stages counted in clocks from the issue of a bin
  localparam STAGE_PHASE = 3;
  localparam STAGE_SUM = STAGE_PHASE + ROTATE_LAT + 1;
  localparam STAGE_DRIFT_IN = STAGE_SUM - MULT_LAT - 1;
  localparam STAGE_SOURCE = STAGE_SUM + MULT_LAT + 1;
  localparam STAGE_KERNEL = STAGE_SOURCE + LEAK_LAT;
  localparam STAGE_CORRECTED = STAGE_KERNEL + 1;
  localparam STAGE_LS = STAGE_CORRECTED + WIDE_ROTATE_LAT + 1;
  localparam FRONT_LAT = STAGE_LS;
  localparam DELAY_DEPTH = 128;
  localparam DELAY_ADDR_W = 7;
  localparam [DELAY_ADDR_W-1:0] DELAY_SPAN = STAGE_KERNEL - STAGE_SOURCE - 1;
  localparam DELAY_W = 34 + 16 + 16 + `PVL_K_W + 2;
  localparam HOLD_LAT = STAGE_LS - STAGE_KERNEL;

  // Issue state
  reg                            busy_reg;
  reg         [    `PVL_K_W-1:0] issue_k_reg;
  reg         [             8:0] lfsr_reg;
  reg         [       COUNT_W:0] write_count_reg;
  reg         [            15:0] pilot_or_reg;

  // Front pipeline
  reg         [   FRONT_LAT-1:0] front_valid_reg;
  reg         [    `PVL_K_W-1:0] front_k_reg         [          0:STAGE_SOURCE-1];
  reg         [STAGE_SOURCE-1:0] front_negative_reg;
  reg         [STAGE_SOURCE-1:0] front_active_reg;
  // Angles wrap modulo 2^16, so the high product bits and the rounding
  // bits below the result are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire        [   PRODUCT_W-1:0] product1;
  wire        [   PRODUCT_W-1:0] product2;
  wire        [   PRODUCT_W-1:0] restore_product;
  wire        [            33:0] drift_product;
  wire        [            32:0] source_product_re;
  wire        [            32:0] source_product_im;
  // verilator lint_on UNUSEDSIGNAL
  reg         [            31:0] y1_reg;
  reg         [            31:0] y2_reg;
  reg         [            31:0] y1_delay_reg        [              0:ROTATE_LAT];
  reg         [            31:0] y2_hold_reg;
  reg         [            15:0] phase1_reg          [0:STAGE_SOURCE-STAGE_PHASE];
  reg         [            15:0] phase21_reg;
  reg signed  [            16:0] sum_re_reg          [              0:MULT_LAT+1];
  reg signed  [            16:0] sum_im_reg          [              0:MULT_LAT+1];
  reg signed  [            16:0] diff_re_reg;
  reg signed  [            16:0] diff_im_reg;
  reg signed  [            15:0] drift_reg;
  reg signed  [            14:0] source_re_reg;
  reg signed  [            14:0] source_im_reg;
  reg                            source_last_reg;
  reg         [DELAY_ADDR_W-1:0] delay_write_reg;

  // Kernel and slope removal
  reg         [    `PVL_K_W-1:0] hold_k_reg          [              0:HOLD_LAT-1];
  reg         [    HOLD_LAT-1:0] hold_negative_reg;
  reg         [    HOLD_LAT-1:0] hold_active_reg;
  reg         [            15:0] hold_noise_reg      [              0:HOLD_LAT-1];
  reg         [            15:0] corrected_phase_reg;
  reg signed  [            17:0] corrected_re_reg;
  reg signed  [            17:0] corrected_im_reg;
  reg signed  [            15:0] ls_re_reg;
  reg signed  [            15:0] ls_im_reg;
  reg                            advance_reg;

  // Back pipeline
  reg         [    BACK_LAT-1:0] back_valid_reg;
  reg         [    `PVL_K_W-1:0] back_k_reg          [              0:BACK_LAT-1];
  reg         [            15:0] back_noise_reg      [              0:BACK_LAT-1];
  reg         [            15:0] smooth_re_reg       [           0:HOLD_SMOOTH-1];
  reg         [            15:0] smooth_im_reg       [           0:HOLD_SMOOTH-1];
  reg         [            15:0] restore_phase_reg;

  wire        [            15:0] y2_align_re;
  wire        [            15:0] y2_align_im;
  wire        [            15:0] noise;
  wire        [            23:0] kernel_re;
  wire        [            23:0] kernel_im;
  wire        [     DELAY_W-1:0] delay_in;
  wire        [     DELAY_W-1:0] delay_out;
  wire signed [            16:0] delayed_sum_re;
  wire signed [            16:0] delayed_sum_im;
  wire        [            15:0] delayed_phase;
  wire        [            16:0] slope_free_re;
  wire        [            16:0] slope_free_im;
  wire                           smooth_in_valid;
  wire                           smooth_advance;
  wire                           smooth_valid;
  wire        [    `PVL_K_W-1:0] smooth_k;
  wire        [    `PVL_K_W-1:0] smooth_lead_k;
  wire        [            15:0] smooth_re;
  wire        [            15:0] smooth_im;
  wire        [            15:0] smooth_noise;
  wire        [            15:0] restored_re;
  wire        [            15:0] restored_im;
  wire                           issue;
  wire                           issue_active;
  wire                           write_pilot;
  integer                        stage;

  // Saturate to 15, 16 and 18 bits
  function signed [14:0] sat15;
    input signed [23:0] value;
    begin
      if (value > 24'sd16383) sat15 = 15'sh3FFF;
      else if (value < -24'sd16384) sat15 = 15'sh4000;
      else sat15 = value[14:0];
    end
  endfunction

  function signed [15:0] sat16;
    input signed [23:0] value;
    begin
      if (value > 24'sd32767) sat16 = 16'sh7FFF;
      else if (value < -24'sd32768) sat16 = 16'sh8000;
      else sat16 = value[15:0];
    end
  endfunction

  function signed [17:0] sat18;
    input signed [23:0] value;
    begin
      if (value > 24'sd131071) sat18 = 18'sh1FFFF;
      else if (value < -24'sd131072) sat18 = 18'sh20000;
      else sat18 = value[17:0];
    end
  endfunction

  // Round the slope-free sum by one bit and apply the training value
  function signed [15:0] ls_of;
    input signed [16:0] value;
    input negative;
    reg signed [17:0] rounded;
    begin
      rounded = $signed({value[16], value}) + 18'sd1;
      rounded = rounded >>> 1;
      if (negative) rounded = -rounded;
      ls_of = sat16({{6{rounded[17]}}, rounded});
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

  // Step through every bin
  assign issue        = busy_reg && (issue_k_reg != {`PVL_K_W{1'b0}});
  assign issue_active = (ACO_BUILD != 0) ? issue_k_reg[0] : 1'b1;
  assign ram_rd_en    = issue;
  assign ram_rd_addr  = issue_k_reg;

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
          if (issue_active) lfsr_reg <= {lfsr_reg[7:0], lfsr_reg[8] ^ lfsr_reg[4]};
          if (issue_k_reg == K_LAST[`PVL_K_W-1:0]) issue_k_reg <= {`PVL_K_W{1'b0}};
          else issue_k_reg <= issue_k_reg + 9'd1;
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

  // Angles of the bin
  pvl_mult #(
      .A_W   (`PVL_K_W + 1),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_product1 (
      .clk    (clk),
      .a      ({1'b0, issue_k_reg}),
      .b      (s_angle1),
      .product(product1)
  );

  pvl_mult #(
      .A_W   (`PVL_K_W + 1),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_product2 (
      .clk    (clk),
      .a      ({1'b0, issue_k_reg}),
      .b      (s_delta),
      .product(product2)
  );

  // Angles and RAM data
  always @(posedge clk) begin
    y1_reg          <= ram_y1_data;
    y2_reg          <= ram_y2_data;
    y1_delay_reg[0] <= y1_reg;
    y2_hold_reg     <= y2_reg;
    phase1_reg[0]   <= phase_of(product1[20:0]);
    phase21_reg     <= delta_of(product2[23:0]);
    for (stage = 1; stage <= ROTATE_LAT; stage = stage + 1) begin
      y1_delay_reg[stage] <= y1_delay_reg[stage-1];
    end
    for (stage = 1; stage <= STAGE_SOURCE - STAGE_PHASE; stage = stage + 1) begin
      phase1_reg[stage] <= phase1_reg[stage-1];
    end
  end

  // Move the second symbol onto the timing of the first
  pvl_chest_rotate #(
      .RETIME(1)
  ) u_align (
      .clk    (clk),
      .s_angle(phase21_reg),
      .s_re   (y2_hold_reg[31:16]),
      .s_im   (y2_hold_reg[15:0]),
      .m_re   (y2_align_re),
      .m_im   (y2_align_im)
  );

  // Sum for the estimate, difference for the noise
  always @(posedge clk) begin
    sum_re_reg[0] <= $signed(y1_delay_reg[ROTATE_LAT][31:16]) + $signed(y2_align_re);
    sum_im_reg[0] <= $signed(y1_delay_reg[ROTATE_LAT][15:0]) + $signed(y2_align_im);
    diff_re_reg   <= $signed(y1_delay_reg[ROTATE_LAT][31:16]) - $signed(y2_align_re);
    diff_im_reg   <= $signed(y1_delay_reg[ROTATE_LAT][15:0]) - $signed(y2_align_im);
    for (stage = 1; stage <= MULT_LAT + 1; stage = stage + 1) begin
      sum_re_reg[stage] <= sum_re_reg[stage-1];
      sum_im_reg[stage] <= sum_im_reg[stage-1];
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

  // Drift of the bin over the body
  pvl_mult #(
      .A_W   (24),
      .B_W   (10),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_drift (
      .clk    (clk),
      .a      (s_rate),
      .b      ({1'b0, front_k_reg[STAGE_DRIFT_IN-1]}),
      .product(drift_product)
  );

  always @(posedge clk) begin
    drift_reg <= sat16(
        $signed(
            {{2{drift_product[33]}}, drift_product[33:12]}
        ) + $signed(
            {23'd0, drift_product[11]})
    );
  end

  // Leakage sources
  pvl_mult #(
      .A_W   (17),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_source_re (
      .clk    (clk),
      .a      (sum_re_reg[0]),
      .b      (drift_reg),
      .product(source_product_re)
  );

  pvl_mult #(
      .A_W   (17),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_source_im (
      .clk    (clk),
      .a      (sum_im_reg[0]),
      .b      (drift_reg),
      .product(source_product_im)
  );

  always @(posedge clk) begin
    if (front_valid_reg[STAGE_SOURCE-2]) begin
      source_re_reg <= sat15(
          $signed(
              {{8{source_product_re[32]}}, source_product_re[32:17]}
          ) + $signed(
              {23'd0, source_product_re[16]})
      );
      source_im_reg <= sat15(
          $signed(
              {{8{source_product_im[32]}}, source_product_im[32:17]}
          ) + $signed(
              {23'd0, source_product_im[16]})
      );
    end else begin
      source_re_reg <= 15'sd0;
      source_im_reg <= 15'sd0;
    end
  end

  // Mark the source of the last bin, after which the kernel adds the mirror
  always @(posedge clk) begin
    if (!rst_n || flush) source_last_reg <= 1'b0;
    else
      source_last_reg <= front_valid_reg[STAGE_SOURCE-2]
        && front_k_reg[STAGE_SOURCE-2] == K_LAST[`PVL_K_W-1:0];
  end

  pvl_chest_leak u_leak (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .s_p_re(source_re_reg),
      .s_p_im(source_im_reg),
      .s_last(source_last_reg),
      .m_t_re(kernel_re),
      .m_t_im(kernel_im)
  );

  // Hold the sum and the bin state while the kernel looks ahead
  assign delay_in = {
    sum_re_reg[MULT_LAT+1],
    sum_im_reg[MULT_LAT+1],
    phase1_reg[STAGE_SOURCE-STAGE_PHASE],
    noise,
    front_k_reg[STAGE_SOURCE-1],
    front_negative_reg[STAGE_SOURCE-1],
    front_active_reg[STAGE_SOURCE-1]
  };

  always @(posedge clk) begin
    if (!rst_n) delay_write_reg <= {DELAY_ADDR_W{1'b0}};
    else delay_write_reg <= delay_write_reg + 1'b1;
  end

  // Both ports step through the addresses in order, as the streaming RAM needs
  pvl_ram_stream #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(1'b0),
      .wr_en  (1'b1),
      .wr_addr(delay_write_reg),
      .wr_data(delay_in),
      .rd_en  (1'b1),
      .rd_addr(delay_write_reg - DELAY_SPAN),
      .rd_data(delay_out)
  );

  assign delayed_sum_re = delay_out[DELAY_W-1-:17];
  assign delayed_sum_im = delay_out[DELAY_W-18-:17];
  assign delayed_phase  = delay_out[DELAY_W-35-:16];

  // Subtract the leakage
  always @(posedge clk) begin
    corrected_re_reg <= sat18(
        $signed(
            {{7{delayed_sum_re[16]}}, delayed_sum_re}
        ) + ($signed(
            kernel_re
        ) >>> 1) + $signed(
            {23'd0, kernel_re[0]})
    );
    corrected_im_reg <= sat18(
        $signed(
            {{7{delayed_sum_im[16]}}, delayed_sum_im}
        ) + ($signed(
            kernel_im
        ) >>> 1) + $signed(
            {23'd0, kernel_im[0]})
    );
    corrected_phase_reg <= delayed_phase;
  end

  // Remove the slope of the first symbol
  pvl_chest_rotate #(
      .IN_W       (18),
      .OUT_W      (17),
      .MULT_STAGES(MULT_LAT),
      .RETIME     (1)
  ) u_rotate (
      .clk    (clk),
      .s_angle(corrected_phase_reg),
      .s_re   (corrected_re_reg),
      .s_im   (corrected_im_reg),
      .m_re   (slope_free_re),
      .m_im   (slope_free_im)
  );

  always @(posedge clk) begin
    hold_k_reg[0]        <= delay_out[`PVL_K_W+1:2];
    hold_negative_reg[0] <= delay_out[1];
    hold_active_reg[0]   <= delay_out[0];
    hold_noise_reg[0]    <= delay_out[`PVL_K_W+17:`PVL_K_W+2];
    for (stage = 1; stage < HOLD_LAT; stage = stage + 1) begin
      hold_k_reg[stage]        <= hold_k_reg[stage-1];
      hold_negative_reg[stage] <= hold_negative_reg[stage-1];
      hold_active_reg[stage]   <= hold_active_reg[stage-1];
      hold_noise_reg[stage]    <= hold_noise_reg[stage-1];
    end
    ls_re_reg <= ls_of($signed(slope_free_re), hold_negative_reg[HOLD_LAT-2]);
    ls_im_reg <= ls_of($signed(slope_free_im), hold_negative_reg[HOLD_LAT-2]);
  end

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
    front_negative_reg <= {front_negative_reg[STAGE_SOURCE-2:0], lfsr_reg[8]};
    front_active_reg   <= {front_active_reg[STAGE_SOURCE-2:0], issue_active};
    for (stage = 1; stage < STAGE_SOURCE; stage = stage + 1) begin
      front_k_reg[stage] <= front_k_reg[stage-1];
    end
  end

  // Smooth over the active bins, which come every other clock in the ACO build
  assign smooth_in_valid = front_valid_reg[FRONT_LAT-1] && hold_active_reg[HOLD_LAT-1];
  assign smooth_advance = (ACO_BUILD == 0) ? 1'b1
      : (front_valid_reg[FRONT_LAT-1] ? hold_k_reg[HOLD_LAT-1][0] : !advance_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) advance_reg <= 1'b0;
    else advance_reg <= smooth_advance;
  end

  pvl_chest_smooth u_smooth (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .width    (s_width),
      .s_advance(smooth_advance),
      .s_valid  (smooth_in_valid),
      .s_k      (hold_k_reg[HOLD_LAT-1]),
      .s_h_re   (ls_re_reg),
      .s_h_im   (ls_im_reg),
      .s_noise  (hold_noise_reg[HOLD_LAT-1]),
      .m_valid  (smooth_valid),
      .m_k      (smooth_k),
      .m_lead_k (smooth_lead_k),
      .m_h_re   (smooth_re),
      .m_h_im   (smooth_im),
      .m_noise  (smooth_noise)
  );

  // Restore the slope of the first symbol
  // The phase takes three clocks from the centre subcarrier, which the
  // smoothing gives two clocks ahead of its result.
  pvl_mult #(
      .A_W   (`PVL_K_W + 1),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_restore_product (
      .clk    (clk),
      .a      ({1'b0, smooth_lead_k}),
      .b      (s_angle1),
      .product(restore_product)
  );

  always @(posedge clk) begin
    restore_phase_reg <= ~phase_of(restore_product[20:0]) + 16'd1;
    smooth_re_reg[0]  <= smooth_re;
    smooth_im_reg[0]  <= smooth_im;
    for (stage = 1; stage < HOLD_SMOOTH; stage = stage + 1) begin
      smooth_re_reg[stage] <= smooth_re_reg[stage-1];
      smooth_im_reg[stage] <= smooth_im_reg[stage-1];
    end
  end

  pvl_chest_rotate #(
      .RETIME(1)
  ) u_restore (
      .clk    (clk),
      .s_angle(restore_phase_reg),
      .s_re   (smooth_re_reg[HOLD_SMOOTH-1]),
      .s_im   (smooth_im_reg[HOLD_SMOOTH-1]),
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
