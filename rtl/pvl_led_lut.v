// LED post-distortion LUT
`include "pvl_defs.vh"

module pvl_led_lut (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire [     `PVL_CFG_W-1:0] cfg_new,
    input  wire [     `PVL_CFG_W-1:0] cfg_old,
    input  wire                       cfg_epoch,
    input  wire                       s_valid,
    input  wire [  `PVL_SAMPLE_W-1:0] s_sample,
    input  wire [   `PVL_INDEX_W-1:0] s_index,
    input  wire                       s_epoch,
    input  wire                       lutp_valid,
    input  wire [   `PVL_INDEX_W-1:0] lutp_index,
    input  wire [  `PVL_SAMPLE_W-1:0] lutp_background,
    input  wire [  `PVL_SAMPLE_W-1:0] lutp_fine_gain,
    input  wire                       lut_wr,
    input  wire                       lut_rd,
    output wire                       lut_ready,
    input  wire [`PVL_LUT_ADDR_W-1:0] lut_addr,
    input  wire [`PVL_LUT_DATA_W-1:0] lut_wdata,
    output wire [`PVL_LUT_DATA_W-1:0] lut_rdata,
    output reg                        m_valid,
    output reg  [  `PVL_SAMPLE_W-1:0] m_sample,
    output reg  [   `PVL_INDEX_W-1:0] m_index,
    output reg                        m_epoch
);

  localparam SAMPLE_W = `PVL_SAMPLE_W;
  localparam INDEX_W = `PVL_INDEX_W;
  localparam HALF_W = INDEX_W / 2;
  localparam ADDR_W = `PVL_LUT_ADDR_W;
  localparam DATA_W = `PVL_LUT_DATA_W;
  localparam ENTRIES = `PVL_LUT_ENTRIES;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_PTR_W = 2;
  localparam ENTRY_W = INDEX_W + 2 * SAMPLE_W;
  localparam DIFF_W = SAMPLE_W + 1;
  localparam GAIN_SHIFT = 14;
  // A gain below 4 on a 17-bit difference, plus the bias, fits in 20 bits
  localparam SUM_W = 20;
  localparam LOW_SPLIT = 10;
  localparam HIGH_SPLIT_W = SAMPLE_W - LOW_SPLIT;
  localparam LOW_PRODUCT_W = DIFF_W + LOW_SPLIT + 1;
  localparam HIGH_PRODUCT_W = DIFF_W + HIGH_SPLIT_W + 1;
  localparam ALIGN_SHIFT = GAIN_SHIFT - LOW_SPLIT;
  localparam ALIGNED_W = SUM_W + ALIGN_SHIFT;
  localparam POSITION_W = 16;
  localparam FRACTION_W = 6;
  localparam SLOPE_PRODUCT_W = SAMPLE_W + FRACTION_W + 1;
  localparam OUT_SUM_W = SAMPLE_W + 2;
  localparam [SAMPLE_W-1:0] UNITY_GAIN = 16'h4000;
  localparam [SAMPLE_W-1:0] SAMPLE_MAX = 16'h7FFF;
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = 16'h8000;
  localparam [POSITION_W-1:0] POSITION_MAX = 16'hFFFF;

  // Parameter queue
  reg     [        ENTRY_W-1:0] queue_entry_reg       [0:QUEUE_DEPTH-1];
  reg     [    QUEUE_PTR_W-1:0] queue_read_reg;
  reg     [    QUEUE_PTR_W-1:0] queue_write_reg;
  reg     [      QUEUE_PTR_W:0] queue_level_reg;
  wire    [        ENTRY_W-1:0] queue_head;
  wire                          queue_empty;
  wire                          queue_full;
  wire                          queue_push;
  wire                          queue_pop;
  wire    [        INDEX_W-1:0] head_index;
  wire    [       SAMPLE_W-1:0] head_background;
  wire    [       SAMPLE_W-1:0] head_fine_gain;

  // Input stage
  reg                           in_valid_reg;
  reg     [       SAMPLE_W-1:0] in_sample_reg;
  reg     [        INDEX_W-1:0] in_index_reg;
  reg                           in_epoch_reg;
  reg                           compare_valid_reg;
  reg                           compare_borrow_reg;
  reg     [         HALF_W-1:0] compare_high_reg;
  wire    [         HALF_W-1:0] compare_high_final;
  wire    [           HALF_W:0] compare_low;
  wire                          head_due;

  // Active parameters
  reg     [       SAMPLE_W-1:0] active_background_reg;
  reg     [       SAMPLE_W-1:0] active_fine_gain_reg;
  wire    [       SAMPLE_W-1:0] use_background;
  wire    [       SAMPLE_W-1:0] use_fine_gain;
  // Only the LUT fields of the configuration are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     `PVL_CFG_W-1:0] in_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Datapath stages
  reg     [                8:2] valid_reg;
  reg     [        INDEX_W-1:0] index_reg             [            2:8];
  reg     [                8:2] epoch_reg;
  reg     [       SAMPLE_W-1:0] sample_reg            [            2:8];
  reg     [                8:2] enable_reg;
  reg     [                6:2] bank_reg;
  reg     [         DIFF_W-1:0] diff_reg;
  reg     [       SAMPLE_W-1:0] gain_reg;
  reg     [       SAMPLE_W-1:0] bias_reg              [            2:4];
  wire    [ HIGH_PRODUCT_W-1:0] high_product;
  // The bits below the position are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  LOW_PRODUCT_W-1:0] low_product;
  wire    [      ALIGNED_W-1:0] aligned_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [     POSITION_W-1:0] position_reg;
  reg     [     FRACTION_W-1:0] fraction_reg          [            6:7];
  reg     [       SAMPLE_W-1:0] value_reg;
  reg     [       SAMPLE_W-1:0] slope_reg;
  reg     [       SAMPLE_W-1:0] value_delay_reg;
  reg     [SLOPE_PRODUCT_W-1:0] slope_product_reg;
  wire    [          SUM_W-1:0] position_sum;
  wire    [     POSITION_W-1:0] position_clamped;
  wire    [      OUT_SUM_W-1:0] out_sum;
  wire    [       SAMPLE_W-1:0] out_lut;

  // Banks
  reg                           apb_read_bank_reg;
  wire                          apb_bank;
  wire                          lut_read;
  wire    [         DATA_W-1:0] bank_rdata            [            0:1];
  wire    [         DATA_W-1:0] lut_word;

  integer                       i;

  // Queue control
  assign queue_head = queue_entry_reg[queue_read_reg];
  assign queue_empty = (queue_level_reg == {(QUEUE_PTR_W + 1) {1'b0}});
  assign queue_full = queue_level_reg[QUEUE_PTR_W];
  assign queue_push = lutp_valid && !queue_full && !flush;
  assign queue_pop = head_due;
  assign head_index = queue_head[ENTRY_W-1-:INDEX_W];
  assign head_background = queue_head[2*SAMPLE_W-1-:SAMPLE_W];
  assign head_fine_gain = queue_head[SAMPLE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_read_reg  <= {QUEUE_PTR_W{1'b0}};
      queue_write_reg <= {QUEUE_PTR_W{1'b0}};
      queue_level_reg <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else if (flush) begin
      queue_read_reg  <= {QUEUE_PTR_W{1'b0}};
      queue_write_reg <= {QUEUE_PTR_W{1'b0}};
      queue_level_reg <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      if (queue_push) begin
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_read_reg <= queue_read_reg + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_level_reg <= queue_level_reg + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_level_reg <= queue_level_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_entry_reg[queue_write_reg] <= {lutp_index, lutp_background, lutp_fine_gain};
    end
  end

  // Compare the head index in two halves
  assign compare_low = {1'b0, s_index[HALF_W-1:0]} - {1'b0, head_index[HALF_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_reg <= 1'b0;
    end else begin
      compare_valid_reg <= !queue_empty && !queue_pop && !flush;
    end
  end

  always @(posedge clk) begin
    compare_borrow_reg <= compare_low[HALF_W];
    compare_high_reg   <= s_index[INDEX_W-1:HALF_W] - head_index[INDEX_W-1:HALF_W];
  end

  assign compare_high_final = compare_high_reg - {{(HALF_W - 1) {1'b0}}, compare_borrow_reg};
  assign head_due = in_valid_reg && compare_valid_reg && !flush && !compare_high_final[HALF_W-1];

  // Input register
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_epoch_reg <= 1'b0;
    end else begin
      in_epoch_reg <= s_epoch;
    end
  end

  always @(posedge clk) begin
    in_sample_reg <= s_sample;
    in_index_reg  <= s_index;
  end

  // Active background and fine gain
  assign use_background = head_due ? head_background : active_background_reg;
  assign use_fine_gain  = head_due ? head_fine_gain : active_fine_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_background_reg <= {SAMPLE_W{1'b0}};
      active_fine_gain_reg  <= UNITY_GAIN;
    end else if (queue_pop) begin
      active_background_reg <= head_background;
      active_fine_gain_reg  <= head_fine_gain;
    end
  end

  // Configuration of the sample epoch
  assign in_cfg = (in_epoch_reg == cfg_epoch) ? cfg_new : cfg_old;

  // Valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 7'd0;
    end else begin
      valid_reg <= {valid_reg[7:2], in_valid_reg};
    end
  end

  // Sideband pipeline
  always @(posedge clk) begin
    index_reg[2]  <= in_index_reg;
    sample_reg[2] <= in_sample_reg;
    for (i = 3; i <= 8; i = i + 1) begin
      index_reg[i]  <= index_reg[i-1];
      sample_reg[i] <= sample_reg[i-1];
    end
  end

  // Clear the epoch, enable and bank pipelines
  // The bank select reaches lut_ready and the read mux, so it must be
  // known before the first sample arrives.
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg  <= 7'd0;
      enable_reg <= 7'd0;
      bank_reg   <= 5'd0;
    end else begin
      epoch_reg  <= {epoch_reg[7:2], in_epoch_reg};
      enable_reg <= {enable_reg[7:2], in_cfg[`PVL_CFG_LUT_EN]};
      bank_reg   <= {bank_reg[5:2], in_cfg[`PVL_CFG_LUT_BANK]};
    end
  end

  // Remove the background
  always @(posedge clk) begin
    diff_reg      <= {in_sample_reg[SAMPLE_W-1], in_sample_reg} - {use_background[SAMPLE_W-1], use_background};
    gain_reg <= use_fine_gain;
    bias_reg[2] <= in_cfg[`PVL_CFG_LUT_BIAS];
    for (i = 3; i <= 4; i = i + 1) begin
      bias_reg[i] <= bias_reg[i-1];
    end
  end

  // Apply the fine gain in two narrow products
  pvl_mult #(
      .A_W   (DIFF_W),
      .B_W   (LOW_SPLIT + 1),
      .SIGNED(1),
      .STAGES(2)
  ) u_gain_low (
      .clk    (clk),
      .a      (diff_reg),
      .b      ({1'b0, gain_reg[LOW_SPLIT-1:0]}),
      .product(low_product)
  );

  pvl_mult #(
      .A_W   (DIFF_W),
      .B_W   (HIGH_SPLIT_W + 1),
      .SIGNED(1),
      .STAGES(2)
  ) u_gain_high (
      .clk    (clk),
      .a      (diff_reg),
      .b      ({1'b0, gain_reg[SAMPLE_W-1:LOW_SPLIT]}),
      .product(high_product)
  );

  // Form the LUT position
  // Add both parts, the bias and the rounding half at the alignment of the high product
  assign aligned_sum = {{(ALIGNED_W - HIGH_PRODUCT_W) {high_product[HIGH_PRODUCT_W-1]}}, high_product} +
      {{(ALIGNED_W - LOW_PRODUCT_W + LOW_SPLIT) {low_product[LOW_PRODUCT_W-1]}},
       low_product[LOW_PRODUCT_W-1:LOW_SPLIT]} +
      {{(SUM_W - SAMPLE_W) {1'b0}}, bias_reg[4], 1'b1, {(ALIGN_SHIFT - 1) {1'b0}}};
  assign position_sum = aligned_sum[ALIGNED_W-1:ALIGN_SHIFT];
  assign position_clamped = position_sum[SUM_W-1] ? {POSITION_W{1'b0}} :
      (|position_sum[SUM_W-2:POSITION_W]) ? POSITION_MAX : position_sum[POSITION_W-1:0];

  always @(posedge clk) begin
    position_reg <= position_clamped;
  end

  // Read the active bank
  // The datapath wins a bank over the window. They meet only in the clocks after a bank
  // swap, and the register file holds a window read or write until lut_ready.
  assign lut_read = valid_reg[5] && enable_reg[5];
  assign apb_bank = ~cfg_new[`PVL_CFG_LUT_BANK];
  assign lut_ready = !(lut_read && (bank_reg[5] == apb_bank));

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire              datapath_owns;
      wire              apb_owns;
      wire              bank_en;
      wire              bank_we;
      wire [ADDR_W-1:0] bank_addr;

      assign datapath_owns = lut_read && (bank_reg[5] == b);
      assign apb_owns = (apb_bank == b) && (lut_wr || lut_rd) && !datapath_owns;
      assign bank_en = datapath_owns || apb_owns;
      assign bank_we = apb_owns && lut_wr;
      assign bank_addr = datapath_owns ? position_reg[POSITION_W-1:FRACTION_W] : lut_addr;

      pvl_ram_1p #(
          .DEPTH(ENTRIES),
          .WIDTH(DATA_W)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(lut_wdata),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_read_bank_reg <= 1'b0;
    end else if (lut_rd && lut_ready) begin
      apb_read_bank_reg <= apb_bank;
    end
  end

  assign lut_rdata = bank_rdata[apb_read_bank_reg];
  assign lut_word  = bank_rdata[bank_reg[6]];

  // Register the entry
  always @(posedge clk) begin
    fraction_reg[6] <= position_reg[FRACTION_W-1:0];
    fraction_reg[7] <= fraction_reg[6];
    value_reg       <= lut_word[SAMPLE_W-1:0];
    slope_reg       <= lut_word[DATA_W-1:SAMPLE_W];
  end

  // Interpolate
  always @(posedge clk) begin
    slope_product_reg <= $signed(slope_reg) * $signed({1'b0, fraction_reg[7]});
    value_delay_reg   <= value_reg;
  end

  assign out_sum = {{2{value_delay_reg[SAMPLE_W-1]}}, value_delay_reg} +
      {slope_product_reg[SLOPE_PRODUCT_W-1], slope_product_reg[SLOPE_PRODUCT_W-1:FRACTION_W]} +
      {{(OUT_SUM_W - 1) {1'b0}}, slope_product_reg[FRACTION_W-1]};
  assign out_lut = (out_sum[OUT_SUM_W-1] && !(&out_sum[OUT_SUM_W-2:SAMPLE_W-1])) ? SAMPLE_MIN :
      (!out_sum[OUT_SUM_W-1] && (|out_sum[OUT_SUM_W-2:SAMPLE_W-1])) ? SAMPLE_MAX :
      out_sum[SAMPLE_W-1:0];

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_epoch <= 1'b0;
    end else begin
      m_valid <= valid_reg[8];
      m_epoch <= epoch_reg[8];
    end
  end

  always @(posedge clk) begin
    m_sample <= enable_reg[8] ? out_lut : sample_reg[8];
    m_index  <= index_reg[8];
  end

endmodule
