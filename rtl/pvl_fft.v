// Real-input FFT
`include "pvl_defs.vh"

module pvl_fft (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     s_valid,
    input  wire [`PVL_SAMPLE_W-1:0] s_sample,
    input  wire                     s_first,
    // The body length comes from the sample count, so s_last is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     s_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `PVL_STAG_W-1:0] s_tag,
    output reg                      m_valid,
    output reg  [     `PVL_K_W-1:0] m_k,
    output reg  [   `PVL_BIN_W-1:0] m_re,
    output reg  [   `PVL_BIN_W-1:0] m_im,
    output reg                      m_pilot,
    output reg                      m_first,
    output reg                      m_last,
    output reg  [  `PVL_STAG_W-1:0] m_tag
);

  localparam SAMPLE_W = `PVL_SAMPLE_W;
  localparam TAG_W = `PVL_STAG_W;
  localparam K_W = `PVL_K_W;
  localparam POS_W = 9;
  localparam STORE_W = 18;
  localparam WORD_W = 2 * STORE_W;
  localparam HALF_DEPTH = 256;
  localparam HALF_ADDR_W = 8;
  localparam TAGS = 4;
  localparam TAG_PTR_W = 2;
  localparam SIDE_W = K_W + 3;
  localparam [POS_W-1:0] POS_LAST = 9'd511;
  localparam [STORE_W-1:0] STORE_MAX = 18'h1FFFF;
  localparam [STORE_W-1:0] STORE_MIN = 18'h20000;
  localparam [`PVL_BIN_W-1:0] BIN_MAX = 16'h7FFF;
  localparam [`PVL_BIN_W-1:0] BIN_MIN = 16'h8000;

  // Input register
  reg                 in_valid_reg;
  reg  [SAMPLE_W-1:0] in_sample_reg;
  reg                 in_first_reg;
  reg  [   TAG_W-1:0] in_tag_reg;
  reg  [         9:0] in_count_reg;
  wire [         9:0] in_index;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_sample_reg <= s_sample;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_first_reg <= 1'b0;
      in_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      in_first_reg <= s_first;
      in_tag_reg   <= s_tag;
    end
  end

  // Count samples within the body, restarting on the first
  assign in_index = in_first_reg ? 10'd0 : in_count_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_count_reg <= 10'd0;
    end else if (in_valid_reg) begin
      in_count_reg <= in_index + 10'd1;
    end
  end

  // Pair even and odd samples
  reg [SAMPLE_W-1:0] even_reg;
  reg                pair_valid_reg;
  reg [   POS_W-1:0] pair_pos_reg;
  reg [SAMPLE_W-1:0] pair_re_reg;
  reg [SAMPLE_W-1:0] pair_im_reg;

  always @(posedge clk) begin
    if (in_valid_reg && !in_index[0]) begin
      even_reg <= in_sample_reg;
    end
    pair_pos_reg <= in_index[9:1];
    pair_re_reg  <= even_reg;
    pair_im_reg  <= in_sample_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= in_valid_reg && in_index[0];
    end
  end

  // Tags of symbols in the pipeline
  reg     [    TAG_W-1:0] tag_queue_reg [0:TAGS-1];
  integer                 i;
  reg     [TAG_PTR_W-1:0] tag_write_reg;
  reg     [TAG_PTR_W-1:0] tag_read_reg;
  reg     [  TAG_PTR_W:0] tag_count_reg;
  wire                    tag_push;
  wire                    tag_pop;
  wire    [    TAG_W-1:0] tag_head;

  assign tag_push = in_valid_reg && in_first_reg;
  assign tag_head = tag_queue_reg[tag_read_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < TAGS; i = i + 1) begin
        tag_queue_reg[i] <= {TAG_W{1'b0}};
      end
    end else if (tag_push) begin
      tag_queue_reg[tag_write_reg] <= in_tag_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_write_reg <= {TAG_PTR_W{1'b0}};
      tag_read_reg  <= {TAG_PTR_W{1'b0}};
      tag_count_reg <= {(TAG_PTR_W + 1) {1'b0}};
    end else begin
      if (tag_push) begin
        tag_write_reg <= tag_write_reg + {{(TAG_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (tag_pop) begin
        tag_read_reg <= tag_read_reg + {{(TAG_PTR_W - 1) {1'b0}}, 1'b1};
      end
      case ({
        tag_push, tag_pop
      })
        2'b10:   tag_count_reg <= tag_count_reg + {{TAG_PTR_W{1'b0}}, 1'b1};
        2'b01:   tag_count_reg <= tag_count_reg - {{TAG_PTR_W{1'b0}}, 1'b1};
        default: tag_count_reg <= tag_count_reg;
      endcase
    end
  end

  // Complex pipeline
  wire             st9_valid;
  wire [POS_W-1:0] st9_pos;
  wire [     20:0] st9_re;
  wire [     20:0] st9_im;

  pvl_fft_pipeline u_pipeline (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(pair_valid_reg),
      .s_pos  (pair_pos_reg),
      .s_re   (pair_re_reg),
      .s_im   (pair_im_reg),
      .m_valid(st9_valid),
      .m_pos  (st9_pos),
      .m_re   (st9_re),
      .m_im   (st9_im)
  );

  // Saturate to the stored width
  function [STORE_W-1:0] store_saturate;
    input [20:0] value;
    begin
      if (!value[20] && (|value[19:17])) begin
        store_saturate = STORE_MAX;
      end else if (value[20] && !(&value[19:17])) begin
        store_saturate = STORE_MIN;
      end else begin
        store_saturate = value[STORE_W-1:0];
      end
    end
  endfunction

  reg              store_valid_reg;
  reg [ POS_W-1:0] store_pos_reg;
  reg [WORD_W-1:0] store_word_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      store_valid_reg <= 1'b0;
      store_pos_reg   <= {POS_W{1'b0}};
    end else begin
      store_valid_reg <= st9_valid;
      store_pos_reg   <= st9_pos;
    end
  end

  always @(posedge clk) begin
    store_word_reg <= {store_saturate(st9_re), store_saturate(st9_im)};
  end

  // Bank of each output block
  reg              bank_reg;
  reg              primed_reg;
  wire             store_bank;
  wire             block_start;
  wire             block_end;
  wire [POS_W-1:0] store_addr;

  assign block_start = store_valid_reg && (store_pos_reg == {POS_W{1'b0}});
  assign block_end   = store_valid_reg && (store_pos_reg == POS_LAST) && primed_reg;
  assign store_bank  = block_start ? !bank_reg : bank_reg;

  genvar b;
  generate
    for (b = 0; b < POS_W; b = b + 1) begin : g_reverse
      assign store_addr[b] = store_pos_reg[POS_W-1-b];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_reg   <= 1'b1;
      primed_reg <= 1'b0;
    end else if (block_start) begin
      bank_reg   <= !bank_reg;
      primed_reg <= 1'b1;
    end
  end

  // Start a pass for every symbol that has bins
  wire [`PVL_TYPE_W-1:0] head_type;
  wire                   head_has_bins;
  reg                    start_reg;
  reg                    read_bank_reg;
  reg  [      TAG_W-1:0] pass_tag_reg;
  wire                   busy;

  assign tag_pop = block_end && (tag_count_reg != {(TAG_PTR_W + 1) {1'b0}});
  assign head_type = tag_head[`PVL_STAG_TYPE];
  assign head_has_bins = (head_type == `PVL_TYPE_TRAIN1) || (head_type == `PVL_TYPE_TRAIN2)
      || (head_type == `PVL_TYPE_HEADER) || (head_type == `PVL_TYPE_DATA);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= tag_pop && head_has_bins && !busy;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bank_reg <= 1'b0;
    end else if (tag_pop && head_has_bins && !busy) begin
      read_bank_reg <= store_bank;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_tag_reg <= {TAG_W{1'b0}};
    end else if (tag_pop && head_has_bins && !busy) begin
      pass_tag_reg <= tag_head;
    end
  end

  wire           read_valid;
  wire [K_W-1:0] read_k;
  wire           read_pilot;
  wire           read_first;
  wire           read_last;

  pvl_fft_schedule u_schedule (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (start_reg),
      .read_valid(read_valid),
      .read_k    (read_k),
      .read_pilot(read_pilot),
      .read_first(read_first),
      .read_last (read_last),
      .busy      (busy)
  );

  // Reorder buffer, one bank per symbol and one macro per half bank
  // Bins k and 512 - k always lie in opposite halves or are the same word, so
  // both words of a pair read come from the two halves in one clock. A bank
  // is written only while the other one is read.
  wire [WORD_W-1:0] upper_word;
  wire [WORD_W-1:0] mirror_word;
  wire [   K_W-1:0] mirror_k;
  wire [WORD_W-1:0] half_word         [0:3];
  reg               read_bank_out_reg;
  reg               upper_half_reg;
  reg               mirror_half_reg;

  assign mirror_k = {K_W{1'b0}} - read_k;

  genvar h;
  generate
    for (h = 0; h < 4; h = h + 1) begin : g_half
      wire half_write;
      wire half_read;
      wire [HALF_ADDR_W-1:0] half_read_addr;

      assign half_write = store_valid_reg && (store_bank == h[1]) && (store_addr[POS_W-1] == h[0]);
      assign half_read = read_valid && (read_bank_reg == h[1]);
      assign half_read_addr = (read_k[K_W-1] == h[0]) ? read_k[HALF_ADDR_W-1:0]
          : mirror_k[HALF_ADDR_W-1:0];

      pvl_ram_1p #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WORD_W)
      ) u_half (
          .clk  (clk),
          .en   (half_write || half_read),
          .we   (half_write),
          .addr (half_write ? store_addr[HALF_ADDR_W-1:0] : half_read_addr),
          .wdata(store_word_reg),
          .rdata(half_word[h])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bank_out_reg <= 1'b0;
    end else if (read_valid) begin
      read_bank_out_reg <= read_bank_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      upper_half_reg  <= 1'b0;
      mirror_half_reg <= 1'b0;
    end else if (read_valid) begin
      upper_half_reg  <= read_k[K_W-1];
      mirror_half_reg <= mirror_k[K_W-1];
    end
  end

  assign upper_word  = half_word[{read_bank_out_reg, upper_half_reg}];
  assign mirror_word = half_word[{read_bank_out_reg, mirror_half_reg}];

  // Register the read pair
  reg              pair_read1_reg;
  reg              pair_read2_reg;
  reg [SIDE_W-1:0] side1_reg;
  reg [SIDE_W-1:0] side2_reg;
  reg [WORD_W-1:0] upper_reg;
  reg [WORD_W-1:0] mirror_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_read1_reg <= 1'b0;
      pair_read2_reg <= 1'b0;
    end else begin
      pair_read1_reg <= read_valid;
      pair_read2_reg <= pair_read1_reg;
    end
  end

  always @(posedge clk) begin
    side1_reg  <= {read_k, read_pilot, read_first, read_last};
    side2_reg  <= side1_reg;
    upper_reg  <= upper_word;
    mirror_reg <= mirror_word;
  end

  // Split into real-input bins
  wire              split_valid;
  wire [      20:0] split_re;
  wire [      20:0] split_im;
  wire [SIDE_W-1:0] split_side;

  pvl_fft_split #(
      .SIDE_W(SIDE_W)
  ) u_split (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(pair_read2_reg),
      .s_k    (side2_reg[SIDE_W-1:3]),
      .s_a_re (upper_reg[WORD_W-1:STORE_W]),
      .s_a_im (upper_reg[STORE_W-1:0]),
      .s_b_re (mirror_reg[WORD_W-1:STORE_W]),
      .s_b_im (mirror_reg[STORE_W-1:0]),
      .s_side (side2_reg),
      .m_valid(split_valid),
      .m_re   (split_re),
      .m_im   (split_im),
      .m_side (split_side)
  );

  // Saturate to the bin width
  function [`PVL_BIN_W-1:0] bin_saturate;
    input [20:0] value;
    begin
      if (!value[20] && (|value[19:15])) begin
        bin_saturate = BIN_MAX;
      end else if (value[20] && !(&value[19:15])) begin
        bin_saturate = BIN_MIN;
      end else begin
        bin_saturate = value[`PVL_BIN_W-1:0];
      end
    end
  endfunction

  // Output register
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid <= 1'b0;
      m_pilot <= 1'b0;
      m_first <= 1'b0;
      m_last  <= 1'b0;
    end else begin
      m_valid <= split_valid;
      m_pilot <= split_valid && split_side[2];
      m_first <= split_valid && split_side[1];
      m_last  <= split_valid && split_side[0];
    end
  end

  always @(posedge clk) begin
    m_k  <= split_side[SIDE_W-1:3];
    m_re <= bin_saturate(split_re);
    m_im <= bin_saturate(split_im);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tag <= {TAG_W{1'b0}};
    end else begin
      m_tag <= pass_tag_reg;
    end
  end

endmodule
