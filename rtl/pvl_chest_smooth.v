// Edge-aware frequency smoothing
`include "pvl_defs.vh"

module pvl_chest_smooth (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire [         2:0] width,
    input  wire                s_advance,
    input  wire                s_valid,
    input  wire [`PVL_K_W-1:0] s_k,
    input  wire [        15:0] s_h_re,
    input  wire [        15:0] s_h_im,
    input  wire [        15:0] s_noise,
    output wire                m_valid,
    output wire [`PVL_K_W-1:0] m_k,
    output wire [`PVL_K_W-1:0] m_lead_k,
    output wire [        15:0] m_h_re,
    output wire [        15:0] m_h_im,
    output wire [        15:0] m_noise
);

  localparam TAPS = 15;
  localparam COUNT_W = 4;
  localparam GROUPS = 4;
  localparam GROUP_W = 18;
  localparam SUM_W = 20;
  localparam RECIP_W = 17;
  localparam MULT_STAGES = 3;
  localparam MAC_LAT = MULT_STAGES + 2;
  localparam META_LAT = 1 + MAC_LAT;
  localparam ENTRY_W = `PVL_K_W + 48;

  reg                       advanced_reg;
  reg        [    TAPS-1:0] line_valid_reg;
  reg        [ ENTRY_W-1:0] line_reg           [    0:TAPS-1];
  reg signed [        15:0] masked_re_reg      [    0:TAPS-1];
  reg signed [        15:0] masked_im_reg      [    0:TAPS-1];
  reg        [        15:0] masked_noise_reg   [    0:TAPS-1];
  reg        [ COUNT_W-1:0] count_a_reg;
  reg                       center_valid_a_reg;
  reg        [`PVL_K_W-1:0] center_k_a_reg;
  reg signed [ GROUP_W-1:0] group_re_reg       [  0:GROUPS-1];
  reg signed [ GROUP_W-1:0] group_im_reg       [  0:GROUPS-1];
  reg        [ GROUP_W-1:0] group_noise_reg    [  0:GROUPS-1];
  reg        [ COUNT_W-1:0] count_b_reg;
  reg signed [   SUM_W-1:0] sum_re_reg;
  reg signed [   SUM_W-1:0] sum_im_reg;
  reg signed [     SUM_W:0] sum_noise_reg;
  reg signed [ RECIP_W-1:0] recip_re_reg;
  reg signed [ RECIP_W-1:0] recip_im_reg;
  reg signed [ RECIP_W-1:0] recip_noise_reg;
  wire       [ RECIP_W-1:0] recip;
  reg        [META_LAT-1:0] valid_pipe_reg;
  reg        [`PVL_K_W-1:0] k_pipe_reg         [0:META_LAT-1];
  reg                       center_valid_b_reg;
  reg        [`PVL_K_W-1:0] center_k_b_reg;

  reg        [ COUNT_W-1:0] count_next;
  reg signed [ GROUP_W-1:0] group_re_next      [  0:GROUPS-1];
  reg signed [ GROUP_W-1:0] group_im_next      [  0:GROUPS-1];
  reg        [ GROUP_W-1:0] group_noise_next   [  0:GROUPS-1];
  reg signed [   SUM_W-1:0] sum_re_next;
  reg signed [   SUM_W-1:0] sum_im_next;
  reg        [   SUM_W-1:0] sum_noise_next;
  wire       [`PVL_K_W-1:0] center_k;
  integer                   tap;
  integer                   group;

  // Reciprocal of the window size
  function [RECIP_W-1:0] recip_value;
    input [COUNT_W-1:0] count;
    begin
      case (count)
        4'd1:    recip_value = 17'sd32768;
        4'd2:    recip_value = 17'sd16384;
        4'd3:    recip_value = 17'sd10923;
        4'd4:    recip_value = 17'sd8192;
        4'd5:    recip_value = 17'sd6554;
        4'd6:    recip_value = 17'sd5461;
        4'd7:    recip_value = 17'sd4681;
        4'd8:    recip_value = 17'sd4096;
        4'd9:    recip_value = 17'sd3641;
        4'd10:   recip_value = 17'sd3277;
        4'd11:   recip_value = 17'sd2979;
        4'd12:   recip_value = 17'sd2731;
        4'd13:   recip_value = 17'sd2521;
        4'd14:   recip_value = 17'sd2341;
        4'd15:   recip_value = 17'sd2185;
        default: recip_value = 17'sd0;
      endcase
    end
  endfunction

  // Shift the window on every advance
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      line_valid_reg <= {TAPS{1'b0}};
      advanced_reg   <= 1'b0;
    end else begin
      if (s_advance) line_valid_reg <= {line_valid_reg[TAPS-2:0], s_valid};
      advanced_reg <= s_advance;
    end
  end

  always @(posedge clk) begin
    if (s_advance) begin
      line_reg[0] <= {s_k, s_h_re, s_h_im, s_noise};
      for (tap = 1; tap < TAPS; tap = tap + 1) line_reg[tap] <= line_reg[tap-1];
    end
  end

  // Mask the taps outside the window or the band
  assign center_k = line_reg[{1'b0, width}][ENTRY_W-1:48];

  always @(*) begin
    count_next = {COUNT_W{1'b0}};
    for (tap = 0; tap < TAPS; tap = tap + 1)
    if (line_valid_reg[tap] && (tap <= 2 * width)) count_next = count_next + 1'b1;
  end

  always @(posedge clk) begin
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      if (line_valid_reg[tap] && (tap <= 2 * width)) begin
        masked_re_reg[tap]    <= line_reg[tap][47:32];
        masked_im_reg[tap]    <= line_reg[tap][31:16];
        masked_noise_reg[tap] <= line_reg[tap][15:0];
      end else begin
        masked_re_reg[tap]    <= 16'sd0;
        masked_im_reg[tap]    <= 16'sd0;
        masked_noise_reg[tap] <= 16'd0;
      end
    end
    center_k_a_reg <= center_k;
  end

  // Carry the tap count to the reciprocal
  always @(posedge clk) begin
    if (!rst_n) begin
      count_a_reg <= {COUNT_W{1'b0}};
      count_b_reg <= {COUNT_W{1'b0}};
    end else begin
      count_a_reg <= count_next;
      count_b_reg <= count_a_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      center_valid_a_reg <= 1'b0;
      center_valid_b_reg <= 1'b0;
    end else begin
      center_valid_a_reg <= line_valid_reg[{1'b0, width}] && advanced_reg;
      center_valid_b_reg <= center_valid_a_reg;
    end
  end

  // Add in groups of four
  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_re_next[group]    = {GROUP_W{1'b0}};
      group_im_next[group]    = {GROUP_W{1'b0}};
      group_noise_next[group] = {GROUP_W{1'b0}};
      for (tap = 4 * group; tap < 4 * group + 4; tap = tap + 1) begin
        if (tap < TAPS) begin
          group_re_next[group]    = group_re_next[group] + {{2{masked_re_reg[tap][15]}}, masked_re_reg[tap]};
          group_im_next[group]    = group_im_next[group] + {{2{masked_im_reg[tap][15]}}, masked_im_reg[tap]};
          group_noise_next[group] = group_noise_next[group] + {2'b00, masked_noise_reg[tap]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_re_reg[group]    <= group_re_next[group];
      group_im_reg[group]    <= group_im_next[group];
      group_noise_reg[group] <= group_noise_next[group];
    end
    center_k_b_reg <= center_k_a_reg;
  end

  // Add the groups
  always @(*) begin
    sum_re_next    = {SUM_W{1'b0}};
    sum_im_next    = {SUM_W{1'b0}};
    sum_noise_next = {SUM_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      sum_re_next    = sum_re_next + {{(SUM_W - GROUP_W) {group_re_reg[group][GROUP_W-1]}}, group_re_reg[group]};
      sum_im_next    = sum_im_next + {{(SUM_W - GROUP_W) {group_im_reg[group][GROUP_W-1]}}, group_im_reg[group]};
      sum_noise_next = sum_noise_next + {2'b00, group_noise_reg[group]};
    end
  end

  always @(posedge clk) begin
    sum_re_reg    <= sum_re_next;
    sum_im_reg    <= sum_im_next;
    sum_noise_reg <= {1'b0, sum_noise_next};
  end

  // Give each scaling its own copy of the reciprocal to cut its fan-out.
  // The attribute stops synthesis from joining the copies again.
  assign recip = recip_value(count_b_reg);

  (* keep *)
  always @(posedge clk) begin
    recip_re_reg <= recip;
  end

  (* keep *)
  always @(posedge clk) begin
    recip_im_reg <= recip;
  end

  (* keep *)
  always @(posedge clk) begin
    recip_noise_reg <= recip;
  end

  // Scale by the reciprocal of the window size
  pvl_chest_mac2 #(
      .A_W        (SUM_W),
      .B_W        (RECIP_W),
      .SHIFT      (15),
      .OUT_W      (16),
      .MULT_STAGES(MULT_STAGES)
  ) u_scale_re (
      .clk   (clk),
      .a     (sum_re_reg),
      .b     (recip_re_reg),
      .c     ({SUM_W{1'b0}}),
      .d     ({RECIP_W{1'b0}}),
      .result(m_h_re)
  );

  pvl_chest_mac2 #(
      .A_W        (SUM_W),
      .B_W        (RECIP_W),
      .SHIFT      (15),
      .OUT_W      (16),
      .MULT_STAGES(MULT_STAGES)
  ) u_scale_im (
      .clk   (clk),
      .a     (sum_im_reg),
      .b     (recip_im_reg),
      .c     ({SUM_W{1'b0}}),
      .d     ({RECIP_W{1'b0}}),
      .result(m_h_im)
  );

  pvl_chest_mac2 #(
      .A_W         (SUM_W + 1),
      .B_W         (RECIP_W),
      .SHIFT       (15),
      .OUT_W       (16),
      .UNSIGNED_OUT(1),
      .MULT_STAGES (MULT_STAGES)
  ) u_scale_noise (
      .clk   (clk),
      .a     (sum_noise_reg),
      .b     (recip_noise_reg),
      .c     ({(SUM_W + 1) {1'b0}}),
      .d     ({RECIP_W{1'b0}}),
      .result(m_noise)
  );

  // Carry the centre subcarrier along
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe_reg <= {META_LAT{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[META_LAT-2:0], center_valid_b_reg};
    end
  end

  always @(posedge clk) begin
    k_pipe_reg[0] <= center_k_b_reg;
    for (tap = 1; tap < META_LAT; tap = tap + 1) k_pipe_reg[tap] <= k_pipe_reg[tap-1];
  end

  assign m_valid  = valid_pipe_reg[META_LAT-1];
  assign m_k      = k_pipe_reg[META_LAT-1];

  // Give the centre two clocks early for the slope restore
  assign m_lead_k = k_pipe_reg[META_LAT-3];

endmodule
