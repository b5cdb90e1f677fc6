// AFE front
`include "pvl_defs.vh"

module pvl_afe_front #(
    parameter ACO_BUILD = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      rx_enable,
    input  wire [    `PVL_ADC_W-1:0] s_adc_data,
    input  wire                      s_adc_valid,
    output wire [   `PVL_GAIN_W-1:0] m_gain_code,
    output wire                      m_gain_apply,
    input  wire [    `PVL_CFG_W-1:0] cfg_new,
    input  wire [    `PVL_CFG_W-1:0] cfg_old,
    input  wire                      cfg_epoch,
    input  wire [`PVL_TIA_BUS_W-1:0] tia_new,
    input  wire [`PVL_TIA_BUS_W-1:0] tia_old,
    input  wire                      commit_req,
    output wire                      commit_take,
    input  wire                      gap_open,
    input  wire                      frame_start,
    input  wire [  `PVL_INDEX_W-1:0] frame_boundary,
    input  wire                      frame_end,
    input  wire [  `PVL_INDEX_W-1:0] frame_end_index,
    output reg                       afe_valid,
    output reg  [ `PVL_SAMPLE_W-1:0] afe_sample,
    output reg  [  `PVL_INDEX_W-1:0] afe_index,
    output reg                       afe_epoch,
    output reg                       det_valid,
    output reg  [               7:0] det_sample,
    output reg  [  `PVL_INDEX_W-1:0] det_index,
    output reg                       det_epoch,
    output wire [  `PVL_INDEX_W-1:0] gain_settled_index,
    output wire                      lutp_valid,
    output wire [  `PVL_INDEX_W-1:0] lutp_index,
    output wire [ `PVL_SAMPLE_W-1:0] lutp_background,
    output wire [ `PVL_SAMPLE_W-1:0] lutp_fine_gain,
    output reg  [  `PVL_CYCLE_W-1:0] cycle_count,
    output wire [              31:0] sat_total,
    output wire [              15:0] sat_frame,
    output wire [              15:0] background,
    output wire [              15:0] ambient
);

  localparam ADC_W = `PVL_ADC_W;
  localparam SAMPLE_W = `PVL_SAMPLE_W;
  localparam INDEX_W = `PVL_INDEX_W;
  localparam HALF_W = INDEX_W / 2;
  localparam GAIN_W = `PVL_GAIN_W;
  localparam TIA_W = `PVL_TIA_W;
  localparam CENTER_W = ADC_W + 1;
  localparam PRODUCT_W = CENTER_W + TIA_W + 1;
  localparam COMP_SHIFT = 12;
  localparam ROUNDED_W = PRODUCT_W - COMP_SHIFT + 1;
  localparam LEVEL_W = CENTER_W + 2;
  localparam RUN_W = 22;
  localparam RUN_FRACTION = 6;
  localparam DIFF_W = SAMPLE_W + 1;
  localparam ERROR_W = RUN_W + 1;
  localparam RUN_SHIFT = 10;
  localparam STEP_W = ERROR_W - RUN_SHIFT;
  localparam DET_SHIFT = 6;
  localparam DET_W = 8;
  localparam DET_ROUNDED_W = DIFF_W - DET_SHIFT + 1;
  localparam [ADC_W-1:0] RAIL_LOW = {ADC_W{1'b0}};
  localparam [ADC_W-1:0] RAIL_HIGH = {ADC_W{1'b1}};
  localparam [SAMPLE_W-1:0] SAMPLE_MAX = 16'h7FFF;
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = 16'h8000;
  localparam [DET_W-1:0] DET_MAX = 8'h7F;
  localparam [DET_W-1:0] DET_MIN = 8'h80;

  // Acceptance
  reg                       ready_reg;
  reg  [        HALF_W-1:0] index_low_reg;
  reg  [        HALF_W-1:0] index_high_reg;
  wire                      accept;
  wire                      sample_epoch;
  wire [       INDEX_W-1:0] sample_index;
  wire [        GAIN_W-1:0] sample_code;
  wire                      sample_mask;

  // Conversion pipeline
  reg  [               4:1] valid_reg;
  reg  [       INDEX_W-1:0] index_reg           [1:4];
  reg  [               4:1] epoch_pipe_reg;
  reg  [               4:1] mask_reg;
  reg  [               4:1] rail_reg;
  reg  [               4:3] high_reg;
  reg  [         ADC_W-1:0] code_reg;
  reg  [        GAIN_W-1:0] gain_code_reg;
  reg  [      CENTER_W-1:0] center_reg;
  reg  [         TIA_W-1:0] compensation_reg;
  wire [     PRODUCT_W-1:0] product;
  wire [      CENTER_W-1:0] center;
  wire [         ADC_W-1:0] adc_offset;
  wire [       LEVEL_W-1:0] level;
  wire [       LEVEL_W-1:0] level_magnitude;
  wire [ `PVL_SAMPLE_W-1:0] level_target;
  wire [`PVL_TIA_BUS_W-1:0] tia_table;
  wire [     ROUNDED_W-1:0] rounded;
  wire [      SAMPLE_W-1:0] converted;

  // Output stage flags
  reg                       out_mask_reg;
  reg                       out_rail_reg;
  reg                       out_high_reg;

  // Only the AFE fields of the configuration are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `PVL_CFG_W-1:0] stage_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Detection output
  reg  [         RUN_W-1:0] running_reg;
  reg  [        STEP_W-1:0] step_reg;
  reg  [        DIFF_W-1:0] det_diff_reg;
  reg                       det_stage_valid_reg;
  reg  [       INDEX_W-1:0] det_stage_index_reg;
  reg                       det_stage_epoch_reg;
  wire [ DET_ROUNDED_W-1:0] det_rounded;
  // The low bits of the error fall below the loop step
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       ERROR_W-1:0] running_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturation total
  reg  [        HALF_W-1:0] sat_low_reg;
  reg  [        HALF_W-1:0] sat_high_reg;

  // Measurement results
  wire                      measure_valid;
  wire [              23:0] measure_count;
  wire [              23:0] measure_high;
  wire [              15:0] measure_sat;

  // Accept samples from the second clock after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  assign accept = s_adc_valid && ready_reg;

  // Keep commit_take combinational so that cfg_epoch toggles on the edge of its sample.
  // The epoch follows cfg_epoch rather than an own copy, because the register file also
  // switches epochs at a flush and while the receiver is disabled.
  assign commit_take = accept && commit_req && gap_open;
  assign sample_epoch = cfg_epoch ^ commit_take;
  assign sample_index = {index_high_reg, index_low_reg};

  // Raw index
  always @(posedge clk) begin
    if (!rst_n) begin
      index_low_reg  <= {HALF_W{1'b0}};
      index_high_reg <= {HALF_W{1'b0}};
    end else if (accept) begin
      index_low_reg <= index_low_reg + 1'b1;
      if (&index_low_reg) begin
        index_high_reg <= index_high_reg + 1'b1;
      end
    end
  end

  // Free-running clock counter
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= {`PVL_CYCLE_W{1'b0}};
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // Gain schedule and AGC
  pvl_afe_gain u_gain (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .rx_enable         (rx_enable),
      .cfg_new           (cfg_new),
      .gap_open          (gap_open),
      .commit_take       (commit_take),
      .accept            (accept),
      .sample_index      (sample_index),
      .frame_start       (frame_start),
      .frame_end         (frame_end),
      .frame_end_index   (frame_end_index),
      .frame_boundary    (frame_boundary),
      .sample_code       (sample_code),
      .sample_mask       (sample_mask),
      .measure_valid     (measure_valid),
      .measure_count     (measure_count),
      .measure_high      (measure_high),
      .measure_sat       (measure_sat),
      .m_gain_code       (m_gain_code),
      .m_gain_apply      (m_gain_apply),
      .gain_settled_index(gain_settled_index)
  );

  // Valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[3:1], accept};
    end
  end

  // Stage 1 registers the accepted code
  always @(posedge clk) begin
    code_reg      <= s_adc_data;
    gain_code_reg <= sample_code;
    index_reg[1]  <= sample_index;
    mask_reg[1]   <= sample_mask;
    rail_reg[1]   <= (s_adc_data == RAIL_LOW) || (s_adc_data == RAIL_HIGH);
  end

  // Stage 2 centres the code and selects the table entry
  assign stage_cfg = (epoch_pipe_reg[1] == cfg_epoch) ? cfg_new : cfg_old;
  assign tia_table = (epoch_pipe_reg[1] == cfg_epoch) ? tia_new : tia_old;
  assign adc_offset = stage_cfg[`PVL_CFG_ADC_OFFSET];
  assign center = {~code_reg[ADC_W-1], ~code_reg[ADC_W-1], code_reg[ADC_W-2:0]} -
      {adc_offset[ADC_W-1], adc_offset};

  always @(posedge clk) begin
    center_reg       <= center;
    compensation_reg <= tia_table[gain_code_reg*TIA_W+:TIA_W];
  end

  // Sideband through the multiply
  always @(posedge clk) begin
    index_reg[2]  <= index_reg[1];
    index_reg[3]  <= index_reg[2];
    index_reg[4]  <= index_reg[3];
    mask_reg[4:2] <= mask_reg[3:1];
    rail_reg[4:2] <= rail_reg[3:1];
    high_reg[4]   <= high_reg[3];
  end

  // Compare the ADC-referred level with the AGC target
  assign level = {center_reg, 2'b00};
  assign level_magnitude = level[LEVEL_W-1] ? -level : level;
  assign level_target = (epoch_pipe_reg[2] == cfg_epoch) ? cfg_new[`PVL_CFG_AGC_TARGET] :
      cfg_old[`PVL_CFG_AGC_TARGET];

  always @(posedge clk) begin
    high_reg[3] <= {2'b00, level_magnitude} > {1'b0, level_target};
  end

  // Stages 3 and 4 multiply by the inverse gain
  pvl_mult #(
      .A_W   (CENTER_W),
      .B_W   (TIA_W + 1),
      .STAGES(2)
  ) u_product (
      .clk    (clk),
      .a      (center_reg),
      .b      ({1'b0, compensation_reg}),
      .product(product)
  );

  // Stage 5 rounds and saturates
  assign rounded = {product[PRODUCT_W-1], product[PRODUCT_W-1:COMP_SHIFT]} +
      {{(ROUNDED_W - 1) {1'b0}}, product[COMP_SHIFT-1]};
  assign converted = (rounded[ROUNDED_W-1] && !(&rounded[ROUNDED_W-2:SAMPLE_W-1])) ? SAMPLE_MIN :
      (!rounded[ROUNDED_W-1] && (|rounded[ROUNDED_W-2:SAMPLE_W-1])) ? SAMPLE_MAX :
      rounded[SAMPLE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      afe_valid <= 1'b0;
    end else begin
      afe_valid <= valid_reg[4];
    end
  end

  always @(posedge clk) begin
    afe_sample   <= converted;
    afe_index    <= index_reg[4];
    out_mask_reg <= mask_reg[4];
    out_rail_reg <= rail_reg[4];
    out_high_reg <= high_reg[4];
  end

  // Count saturated samples since reset
  always @(posedge clk) begin
    if (!rst_n) begin
      sat_low_reg  <= {HALF_W{1'b0}};
      sat_high_reg <= {HALF_W{1'b0}};
    end else if (valid_reg[2] && rail_reg[2] && !mask_reg[2] && !((&sat_low_reg) && (&sat_high_reg))) begin
      sat_low_reg <= sat_low_reg + 1'b1;
      if (&sat_low_reg) begin
        sat_high_reg <= sat_high_reg + 1'b1;
      end
    end
  end

  assign sat_total = {sat_high_reg, sat_low_reg};

  // Running background for detection
  assign running_error = {afe_sample[SAMPLE_W-1], afe_sample, {RUN_FRACTION{1'b0}}} -
      {running_reg[RUN_W-1], running_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= {RUN_W{1'b0}};
      step_reg    <= {STEP_W{1'b0}};
    end else if (afe_valid) begin
      running_reg <= running_reg + {{(RUN_W - STEP_W) {step_reg[STEP_W-1]}}, step_reg};
      step_reg    <= running_error[ERROR_W-1:RUN_SHIFT];
    end
  end

  always @(posedge clk) begin
    det_diff_reg        <= {afe_sample[SAMPLE_W-1], afe_sample} -
        {running_reg[RUN_W-1], running_reg[RUN_W-1:RUN_FRACTION]};
    det_stage_index_reg <= afe_index;
  end

  // Quantize the detection sample
  assign det_rounded = {det_diff_reg[DIFF_W-1], det_diff_reg[DIFF_W-1:DET_SHIFT]} +
      {{(DET_ROUNDED_W - 1) {1'b0}}, det_diff_reg[DET_SHIFT-1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      det_stage_valid_reg <= 1'b0;
      det_valid           <= 1'b0;
    end else begin
      det_stage_valid_reg <= afe_valid;
      det_valid           <= det_stage_valid_reg;
    end
  end

  always @(posedge clk) begin
    det_sample <= (det_rounded[DET_ROUNDED_W-1] && !(&det_rounded[DET_ROUNDED_W-2:DET_W-1])) ?
        DET_MIN : (!det_rounded[DET_ROUNDED_W-1] && (|det_rounded[DET_ROUNDED_W-2:DET_W-1])) ?
        DET_MAX : det_rounded[DET_W-1:0];
    det_index <= det_stage_index_reg;
  end

  // Carry the epoch sideband to both outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_pipe_reg      <= 4'd0;
      afe_epoch           <= 1'b0;
      det_stage_epoch_reg <= 1'b0;
      det_epoch           <= 1'b0;
    end else begin
      epoch_pipe_reg      <= {epoch_pipe_reg[3:1], sample_epoch};
      afe_epoch           <= epoch_pipe_reg[4];
      det_stage_epoch_reg <= afe_epoch;
      det_epoch           <= det_stage_epoch_reg;
    end
  end

  // Frame tracking, background and fine gain
  pvl_afe_track #(
      .ACO_BUILD(ACO_BUILD)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .s_valid        (afe_valid),
      .s_sample       (afe_sample),
      .s_index        (afe_index),
      .s_epoch        (afe_epoch),
      .s_mask         (out_mask_reg),
      .s_rail         (out_rail_reg),
      .s_high         (out_high_reg),
      .frame_start    (frame_start),
      .frame_boundary (frame_boundary),
      .frame_end      (frame_end),
      .frame_end_index(frame_end_index),
      .measure_valid  (measure_valid),
      .measure_count  (measure_count),
      .measure_high   (measure_high),
      .measure_sat    (measure_sat),
      .lutp_valid     (lutp_valid),
      .lutp_index     (lutp_index),
      .lutp_background(lutp_background),
      .lutp_fine_gain (lutp_fine_gain),
      .sat_frame      (sat_frame),
      .background     (background),
      .ambient        (ambient)
  );

endmodule
