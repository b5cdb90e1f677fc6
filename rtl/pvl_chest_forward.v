// Channel forwarding and pilot estimate
`include "pvl_defs.vh"

module pvl_chest_forward #(
    parameter ACO_BUILD = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    forward_bin,
    input  wire                    pilot_bin,
    input  wire                    in_header,
    input  wire [ `PVL_TYPE_W-1:0] in_type,
    input  wire                    frame_start,
    input  wire                    channel_ready,
    input  wire [    `PVL_K_W-1:0] s_k,
    input  wire [  `PVL_BIN_W-1:0] s_re,
    input  wire [  `PVL_BIN_W-1:0] s_im,
    input  wire                    s_first,
    input  wire                    s_last,
    input  wire [ `PVL_STAG_W-1:0] s_tag,
    input  wire                    pass_wr_en,
    input  wire [    `PVL_K_W-1:0] pass_wr_addr,
    input  wire [2*`PVL_BIN_W-1:0] pass_wr_h,
    input  wire [            15:0] pass_wr_noise,
    input  wire                    pass_done,
    input  wire [             5:0] pilot_scale,
    input  wire [            15:0] pilot_bits,
    input  wire [            15:0] pilot_bulk,
    input  wire [            23:0] sco_init_rate,
    input  wire                    clip_valid,
    input  wire [            15:0] clip_ratio,
    input  wire [ `PVL_STAG_W-1:0] clip_tag,
    output reg                     m_valid,
    output reg  [    `PVL_K_W-1:0] m_k,
    output reg  [  `PVL_BIN_W-1:0] m_y_re,
    output reg  [  `PVL_BIN_W-1:0] m_y_im,
    output reg  [  `PVL_BIN_W-1:0] m_h_re,
    output reg  [  `PVL_BIN_W-1:0] m_h_im,
    output reg  [            15:0] m_noise,
    output reg                     m_first,
    output reg                     m_last,
    output reg  [ `PVL_STAG_W-1:0] m_tag,
    output wire                    pg_valid,
    output wire [            15:0] pg_gain_re,
    output wire [            15:0] pg_gain_im,
    output wire [            15:0] pg_slope,
    output wire                    ps_valid,
    output wire [            15:0] ps_slope
);

  localparam DEPTH = `PVL_NHALF;
  localparam Y_W = 2 * `PVL_BIN_W;
  localparam READ_LAT = 2;
  localparam PREDICT_LAT = 5;
  localparam signed [11:0] HEADER_SLOPE_GAIN = 12'sd51;
  localparam signed [11:0] BULK_SLOPE_GAIN = 12'sd1024;
  localparam [15:0] UNITY_GAIN = 16'd16384;
  localparam [15:0] UNITY_RATIO = 16'd16384;

  // Forward and pilot pipelines
  reg [READ_LAT-1:0] forward_valid_reg;
  reg [READ_LAT-1:0] pilot_valid_reg;
  reg [READ_LAT-1:0] pilot_header_reg;
  reg [`PVL_K_W-1:0] k_pipe_reg[0:READ_LAT-1];
  reg [Y_W-1:0] y_pipe_reg[0:READ_LAT-1];
  reg [READ_LAT-1:0] first_pipe_reg;
  reg [READ_LAT-1:0] last_pipe_reg;
  reg [`PVL_STAG_W-1:0] tag_pipe_reg[0:READ_LAT-1];
  reg [Y_W-1:0] h_reg;
  reg [15:0] noise_reg;
  wire channel_read;
  wire [Y_W-1:0] h_rdata;
  wire [15:0] noise_rdata;
  wire even_bin;

  // Pilot measurement and prediction
  reg channel_written_reg;
  reg measure_header_reg;
  reg clip_held_reg;
  reg [15:0] clip_ratio_reg;
  reg [`PVL_STAG_W-1:0] clip_tag_reg;
  reg [15:0] symbol_ratio_reg;
  wire [15:0] latest_ratio;
  // Only the type and the symbol number of the clip tag are matched.
  // verilator lint_off UNUSEDSIGNAL
  wire [`PVL_STAG_W-1:0] latest_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire ratio_match;
  wire pilot_measure;
  wire predict_start;
  wire measured_valid;
  wire [15:0] measured_gain_re;
  wire [15:0] measured_gain_im;
  wire [15:0] measured_slope;
  wire [15:0] predicted_slope;
  reg [PREDICT_LAT-1:0] predict_pipe_reg;
  reg predict_valid_reg;
  reg [15:0] predict_bulk_reg;
  reg [15:0] predict_slope_reg;

  // Channel and noise
  assign channel_read = forward_bin || pilot_bin;

  pvl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(Y_W)
  ) u_h_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (pass_wr_en),
      .wr_addr(pass_wr_addr),
      .wr_data(pass_wr_h),
      .rd_en  (channel_read),
      .rd_addr(s_k),
      .rd_data(h_rdata)
  );

  pvl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(16)
  ) u_noise_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (pass_wr_en),
      .wr_addr(pass_wr_addr),
      .wr_data(pass_wr_noise),
      .rd_en  (channel_read),
      .rd_addr(s_k),
      .rd_data(noise_rdata)
  );

  // Delay the bins over the RAM read
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      forward_valid_reg <= {READ_LAT{1'b0}};
      pilot_valid_reg   <= {READ_LAT{1'b0}};
      pilot_header_reg  <= {READ_LAT{1'b0}};
      m_valid           <= 1'b0;
    end else begin
      forward_valid_reg <= {forward_valid_reg[READ_LAT-2:0], forward_bin};
      pilot_valid_reg   <= {pilot_valid_reg[READ_LAT-2:0], pilot_bin};
      pilot_header_reg  <= {pilot_header_reg[READ_LAT-2:0], in_header};
      m_valid           <= forward_valid_reg[READ_LAT-1];
    end
  end

  always @(posedge clk) begin
    k_pipe_reg[0] <= s_k;
    y_pipe_reg[0] <= {s_re, s_im};
    k_pipe_reg[1] <= k_pipe_reg[0];
    y_pipe_reg[1] <= y_pipe_reg[0];
    h_reg         <= channel_ready ? h_rdata : {Y_W{1'b0}};
    noise_reg     <= channel_ready ? noise_rdata : 16'd0;
  end

  // Forward with the stored channel
  assign even_bin = (ACO_BUILD != 0) && !k_pipe_reg[READ_LAT-1][0];

  always @(posedge clk) begin
    m_k     <= k_pipe_reg[READ_LAT-1];
    m_y_re  <= y_pipe_reg[READ_LAT-1][31:16];
    m_y_im  <= y_pipe_reg[READ_LAT-1][15:0];
    m_h_re  <= even_bin ? 16'd0 : h_reg[31:16];
    m_h_im  <= even_bin ? 16'd0 : h_reg[15:0];
    m_noise <= even_bin ? 16'd0 : noise_reg;
  end

  // Carry the bin flags and tag beside the read
  always @(posedge clk) begin
    if (!rst_n) begin
      first_pipe_reg[0] <= 1'b0;
      last_pipe_reg[0]  <= 1'b0;
      tag_pipe_reg[0]   <= {`PVL_STAG_W{1'b0}};
      first_pipe_reg[1] <= 1'b0;
      last_pipe_reg[1]  <= 1'b0;
      tag_pipe_reg[1]   <= {`PVL_STAG_W{1'b0}};
      m_first           <= 1'b0;
      m_last            <= 1'b0;
      m_tag             <= {`PVL_STAG_W{1'b0}};
    end else begin
      first_pipe_reg[0] <= (s_k == 9'd1);
      last_pipe_reg[0]  <= s_last;
      tag_pipe_reg[0]   <= s_tag;
      first_pipe_reg[1] <= first_pipe_reg[0];
      last_pipe_reg[1]  <= last_pipe_reg[0];
      tag_pipe_reg[1]   <= tag_pipe_reg[0];
      m_first           <= first_pipe_reg[READ_LAT-1];
      m_last            <= last_pipe_reg[READ_LAT-1];
      m_tag             <= tag_pipe_reg[READ_LAT-1];
    end
  end

  // Measure the header pilots once the second pass has written the channel
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      channel_written_reg <= 1'b0;
      measure_header_reg  <= 1'b0;
    end else begin
      if (frame_start) channel_written_reg <= 1'b0;
      else if (pass_done) channel_written_reg <= 1'b1;
      if (pilot_bin && s_first) measure_header_reg <= in_header && channel_written_reg;
    end
  end

  // Clip ratio of the symbol
  assign latest_ratio = clip_valid ? clip_ratio : clip_ratio_reg;
  assign latest_tag = clip_valid ? clip_tag : clip_tag_reg;
  assign ratio_match = (clip_valid || clip_held_reg)
      && (latest_tag[`PVL_STAG_TYPE] == in_type)
      && (latest_tag[`PVL_STAG_SYMBOL] == s_tag[`PVL_STAG_SYMBOL]);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      clip_held_reg    <= 1'b0;
      symbol_ratio_reg <= UNITY_RATIO;
    end else begin
      // Use a ratio for one pass only, and drop it when a frame begins
      if (pilot_bin && s_first && ratio_match) clip_held_reg <= 1'b0;
      else if (frame_start) clip_held_reg <= clip_valid;
      else if (clip_valid) clip_held_reg <= 1'b1;
      if (pilot_bin && s_first) symbol_ratio_reg <= ratio_match ? latest_ratio : UNITY_RATIO;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clip_ratio_reg <= UNITY_RATIO;
      clip_tag_reg   <= {`PVL_STAG_W{1'b0}};
    end else if (clip_valid) begin
      clip_ratio_reg <= clip_ratio;
      clip_tag_reg   <= clip_tag;
    end
  end

  // Pilot estimate
  assign pilot_measure = pilot_valid_reg[READ_LAT-1]
      && (!pilot_header_reg[READ_LAT-1] || measure_header_reg);

  pvl_chest_pilot u_pilot (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .s_valid      (pilot_measure),
      .s_index      (k_pipe_reg[READ_LAT-1][8:5]),
      .s_negative   (pilot_bits[k_pipe_reg[READ_LAT-1][8:5]]),
      .s_y_re       (y_pipe_reg[READ_LAT-1][31:16]),
      .s_y_im       (y_pipe_reg[READ_LAT-1][15:0]),
      .s_h_re       (h_reg[31:16]),
      .s_h_im       (h_reg[15:0]),
      .s_scale      (pilot_scale),
      .s_bulk       (pilot_bulk),
      .s_ratio      (symbol_ratio_reg),
      .m_valid      (measured_valid),
      .m_gain_re    (measured_gain_re),
      .m_gain_im    (measured_gain_im),
      .m_slope      (measured_slope),
      .m_early_valid(ps_valid),
      .m_early_slope(ps_slope)
  );

  // Predict the header pilot values from the training
  // A header that follows the second training symbol by one symbol period
  // arrives before the second pass has written the pilot channel, so it
  // gets unity gain and the slope that the initial rate predicts.
  assign predict_start = pilot_bin && in_header && s_first && !channel_written_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      predict_pipe_reg  <= {PREDICT_LAT{1'b0}};
      predict_valid_reg <= 1'b0;
    end else begin
      predict_pipe_reg  <= {predict_pipe_reg[PREDICT_LAT-2:0], predict_start};
      predict_valid_reg <= predict_pipe_reg[PREDICT_LAT-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      predict_bulk_reg  <= 16'd0;
      predict_slope_reg <= 16'd0;
    end else begin
      if (pilot_bin && s_first) predict_bulk_reg <= s_tag[`PVL_STAG_BULK];
      if (predict_pipe_reg[PREDICT_LAT-1]) predict_slope_reg <= predicted_slope;
    end
  end

  pvl_chest_mac2 #(
      .A_W     (24),
      .B_W     (12),
      .SUBTRACT(1),
      .SHIFT   (10),
      .OUT_W   (16)
  ) u_predict (
      .clk   (clk),
      .a     (sco_init_rate),
      .b     (HEADER_SLOPE_GAIN),
      .c     ({{8{predict_bulk_reg[15]}}, predict_bulk_reg}),
      .d     (BULK_SLOPE_GAIN),
      .result(predicted_slope)
  );

  assign pg_valid   = measured_valid || predict_valid_reg;
  assign pg_gain_re = predict_valid_reg ? UNITY_GAIN : measured_gain_re;
  assign pg_gain_im = predict_valid_reg ? 16'd0 : measured_gain_im;
  assign pg_slope   = predict_valid_reg ? predict_slope_reg : measured_slope;

endmodule
