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
  localparam KQ_W = 36;
  localparam MUL_WAIT = 3;
  localparam ADD_WAIT = 2;
  localparam RECIP_WAIT = `PVL_RECIP_LAT;
  localparam [4:0] ROOT_STEPS = 5'd17;

  // Engine states
  `include "pvl_eq_clip_states.vh"

  // ---------------------------------------------------------------------------
  // Sum the frame values over the HEADER bins

  wire [40:0] power_sum;
  wire [34:0] band_sum;
  wire [24:0] noise_sum;
  wire        sums_done;
  wire        header_epoch;

  pvl_eq_clip_sums #(
      .ACO_BUILD(ACO_BUILD)
  ) u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .s_valid    (s_valid),
      .s_k        (s_k),
      .s_h_re     (s_h_re),
      .s_h_im     (s_h_im),
      .s_noise    (s_noise),
      .s_last     (s_last),
      .s_tag      (s_tag),
      .m_power_sum(power_sum),
      .m_band_sum (band_sum),
      .m_noise_sum(noise_sum),
      .m_done     (sums_done),
      .m_epoch    (header_epoch)
  );

  // ---------------------------------------------------------------------------
  // Average the training variances and queue the requests

  wire mv_train1 = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN1;
  wire frame_request;
  wire data_request;
  wire data_settled;
  wire header_pulse;
  wire [`PVL_STAG_W-1:0] header_tag;
  wire [16:0] header_upper;
  wire [16:0] header_lower;
  wire [31:0] train_var;
  wire [31:0] data_var;
  wire [`PVL_STAG_W-1:0] data_tag;
  wire data_mmse;
  wire [16:0] data_upper;
  wire [16:0] data_lower;
  reg frame_ready_reg;
  reg [5:0] state_reg;
  wire engine_idle = state_reg == ST_IDLE;
  wire start_frame = engine_idle && frame_request;
  wire start_data = engine_idle && !frame_request && data_request && data_settled && frame_ready_reg;

  pvl_eq_clip_request u_request (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_new      (cfg_new),
      .cfg_old      (cfg_old),
      .cfg_epoch    (cfg_epoch),
      .mv_valid     (mv_valid),
      .mv_var       (mv_var),
      .mv_tag       (mv_tag),
      .header_epoch (header_epoch),
      .sums_done    (sums_done),
      .start_frame  (start_frame),
      .start_data   (start_data),
      .frame_request(frame_request),
      .data_request (data_request),
      .data_settled (data_settled),
      .header_pulse (header_pulse),
      .header_tag   (header_tag),
      .header_upper (header_upper),
      .header_lower (header_lower),
      .train_var    (train_var),
      .data_var     (data_var),
      .data_tag     (data_tag),
      .data_mmse    (data_mmse),
      .data_upper   (data_upper),
      .data_lower   (data_lower)
  );

  // ---------------------------------------------------------------------------
  // Share a multiplier, an adder and a reciprocal

  wire [27:0] mul_a;
  wire [17:0] mul_b;
  wire [45:0] product;
  wire [47:0] add_a;
  wire [47:0] add_b;
  wire add_subtract;
  wire [47:0] add_result;
  wire [23:0] recip_in;
  wire [15:0] recip;
  wire [4:0] recip_shift;

  pvl_eq_clip_arith u_arith (
      .clk         (clk),
      .rst_n       (rst_n),
      .mul_a       (mul_a),
      .mul_b       (mul_b),
      .add_a       (add_a),
      .add_b       (add_b),
      .add_subtract(add_subtract),
      .recip_in    (recip_in),
      .product     (product),
      .add_result  (add_result),
      .recip       (recip),
      .recip_shift (recip_shift)
  );

  // ---------------------------------------------------------------------------
  // Engine

  reg [3:0] wait_reg;
  wire [4:0] count;
  wire job_train;
  wire rooted;
  wire refined;
  wire [15:0] ratio;
  wire [KQ_W-1:0] kq;
  wire [`PVL_STAG_W-1:0] job_tag;

  // Run the engine's datapath
  pvl_eq_clip_datapath #(
      .ACO_BUILD(ACO_BUILD)
  ) u_datapath (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (state_reg),
      .wait_count  (wait_reg),
      .start_data  (start_data),
      .power_sum   (power_sum),
      .band_sum    (band_sum),
      .noise_sum   (noise_sum),
      .train_var   (train_var),
      .header_upper(header_upper),
      .header_lower(header_lower),
      .data_var    (data_var),
      .data_tag    (data_tag),
      .data_mmse   (data_mmse),
      .data_upper  (data_upper),
      .data_lower  (data_lower),
      .product     (product),
      .add_result  (add_result),
      .recip       (recip),
      .recip_shift (recip_shift),
      .mul_a       (mul_a),
      .mul_b       (mul_b),
      .add_a       (add_a),
      .add_b       (add_b),
      .add_subtract(add_subtract),
      .recip_in    (recip_in),
      .count       (count),
      .job_train   (job_train),
      .rooted      (rooted),
      .refined     (refined),
      .ratio       (ratio),
      .kq          (kq),
      .job_tag     (job_tag)
  );


  always @(posedge clk) begin
    if (!rst_n || flush || mv_train1) begin
      state_reg       <= ST_IDLE;
      wait_reg        <= 4'd0;
      frame_ready_reg <= 1'b0;
      m_valid         <= 1'b0;
    end else begin
      m_valid <= 1'b0;
      if (header_pulse) begin
        m_valid <= 1'b1;
      end

      if (wait_reg != 4'd0) begin
        wait_reg <= wait_reg - 4'd1;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (start_frame) begin
              frame_ready_reg <= 1'b0;
              state_reg       <= ST_FRAME_RECIP;
            end else if (start_data) begin
              state_reg <= ST_SIGNAL;
            end
          end

          // Form the inverse power gain and the noise of the frame
          ST_FRAME_RECIP: begin
            wait_reg  <= RECIP_WAIT;
            state_reg <= ST_FRAME_LOW;
          end
          ST_FRAME_LOW: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_FRAME_SCALE;
          end
          ST_FRAME_SCALE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_FRAME_GAIN;
          end
          ST_FRAME_GAIN: begin
            state_reg <= ST_SIGNAL;
          end

          // Refer the variance to the transmitter and take its root
          ST_SIGNAL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_VARIANCE;
          end
          ST_VARIANCE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_ROOT_START;
          end
          ST_ROOT_START: begin
            state_reg <= (product[31:0] == 32'd0) ? ST_TABLE : ST_ROOT;
          end
          ST_ROOT: begin
            if (count == ROOT_STEPS - 5'd1) state_reg <= ST_ROOT_RECIP;
          end
          ST_ROOT_RECIP: begin
            wait_reg  <= RECIP_WAIT;
            state_reg <= ST_UPPER;
          end
          ST_UPPER: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_LOWER;
          end
          ST_LOWER: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_LOWER_DONE;
          end
          ST_LOWER_DONE: begin
            state_reg <= ST_TABLE;
          end

          // Interpolate the six table items, streaming
          ST_TABLE: begin
            if (count == 5'd12) state_reg <= (ACO_BUILD != 0) ? ST_ALPHA : ST_SUM_TAIL;
          end

          // Form the attenuation and the clipping noise
          ST_SUM_TAIL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ALPHA;
          end
          ST_ALPHA: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= (ACO_BUILD != 0) ? ST_SQUARE_TAIL : ST_MOMENT2;
          end
          ST_MOMENT2: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_MOMENT1;
          end
          ST_MOMENT1: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_SQUARE_TAIL;
          end
          ST_SQUARE_TAIL: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= (ACO_BUILD != 0) ? ST_NOISE_TAIL : ST_SQUARE_MEAN;
          end
          ST_SQUARE_MEAN: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_NOISE_TAIL;
          end
          ST_NOISE_TAIL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= (ACO_BUILD != 0) ? ST_NOISE_DONE : ST_NOISE_MEAN;
          end
          ST_NOISE_MEAN: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_NOISE_DONE;
          end
          ST_NOISE_DONE: begin
            if (!job_train && rooted && !refined) begin
              state_reg <= (ACO_BUILD != 0) ? ST_ACO_TAIL : ST_REFINE_SQUARE;
            end else begin
              wait_reg  <= RECIP_WAIT;
              state_reg <= ST_ATTENUATION;
            end
          end

          // Refer the clipped variance back to sigma and form the terms again
          ST_REFINE_SQUARE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_SUM;
          end
          ST_REFINE_SUM: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_REFINE_SCALE;
          end
          ST_REFINE_SCALE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_UPPER;
          end
          ST_ACO_TAIL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_SQUARE;
          end
          ST_ACO_SQUARE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_ACO_PRODUCT;
          end
          ST_ACO_PRODUCT: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_ACO_HALF;
          end
          ST_ACO_HALF: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_DRIFT;
          end
          ST_ACO_DRIFT: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_MEAN;
          end
          ST_ACO_MEAN: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_RATIO;
          end
          ST_ACO_RATIO: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_SCALE;
          end
          ST_REFINE_UPPER: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_LOWER;
          end
          ST_REFINE_LOWER: begin
            state_reg <= ST_TABLE;
          end

          // Keep the training reciprocal, or form the ratio and clip term
          ST_ATTENUATION: begin
            if (job_train) begin
              frame_ready_reg <= 1'b1;
              state_reg       <= ST_IDLE;
            end else begin
              wait_reg  <= MUL_WAIT;
              state_reg <= ST_RATIO;
            end
          end
          ST_RATIO: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_INVERSE;
          end
          ST_INVERSE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_CLIP_TERM;
          end
          ST_CLIP_TERM: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_CLIP_DONE;
          end
          ST_CLIP_DONE: begin
            state_reg <= ST_OUTPUT;
          end
          ST_OUTPUT: begin
            // The HEADER's pulse goes first when both fall in one clock.
            if (!header_pulse) begin
              m_valid   <= 1'b1;
              state_reg <= ST_IDLE;
            end
          end
          default: state_reg <= ST_IDLE;
        endcase
      end
    end
  end

  // Output the ratio and the clip term
  always @(posedge clk) begin
    if (!rst_n) begin
      m_tag <= {`PVL_STAG_W{1'b0}};
    end else if (header_pulse) begin
      m_tag <= header_tag;
    end else if (wait_reg == 4'd0 && state_reg == ST_OUTPUT) begin
      m_tag <= job_tag;
    end
  end

  always @(posedge clk) begin
    if (header_pulse) begin
      m_ratio <= RATIO_ONE;
      m_kq    <= {KQ_W{1'b0}};
    end else if (wait_reg == 4'd0 && state_reg == ST_OUTPUT) begin
      m_ratio <= ratio;
      m_kq    <= kq;
    end
  end

endmodule
