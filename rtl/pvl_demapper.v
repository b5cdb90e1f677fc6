// Soft demapper
`include "pvl_defs.vh"

module pvl_demapper #(
    parameter ACO_BUILD = 0
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                flush,
    input  wire [              `PVL_CFG_W-1:0] cfg_new,
    input  wire [              `PVL_CFG_W-1:0] cfg_old,
    input  wire                                cfg_epoch,
    input  wire                                hdr_done,
    input  wire                                hdr_ok,
    // Only MOD, TABLE and NSYM are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `PVL_HDR_BITS-1:0] hdr_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                tbl_wr,
    input  wire                                tbl_rd,
    input  wire [       `PVL_TABLE_ADDR_W-1:0] tbl_addr,
    input  wire [                        31:0] tbl_wdata,
    output wire [                        31:0] tbl_rdata,
    input  wire                                s_valid,
    input  wire [                `PVL_K_W-1:0] s_k,
    input  wire [                        15:0] s_re,
    input  wire [                        15:0] s_im,
    input  wire [                        15:0] s_snr,
    input  wire                                s_first,
    input  wire                                s_last,
    input  wire [             `PVL_STAG_W-1:0] s_tag,
    output wire                                m_valid,
    output wire [                         3:0] m_count,
    output wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] m_llrs,
    output wire                                m_first,
    output wire                                m_last,
    output wire [             `PVL_STAG_W-1:0] m_tag,
    output wire                                hdr_llr_valid,
    output wire [              `PVL_LLR_W-1:0] hdr_llr,
    output wire [                         5:0] hdr_llr_index,
    output wire                                hdr_llr_last,
    output wire                                err_valid,
    output wire [                `PVL_K_W-1:0] err_k,
    output wire [                        37:0] err_energy,
    output wire [             `PVL_STAG_W-1:0] err_tag
);

  localparam K_W = `PVL_K_W;
  localparam TAG_W = `PVL_STAG_W;
  localparam LLR_W = `PVL_LLR_W;
  localparam LANES = `PVL_MAX_BITS;
  localparam AXIS_BITS = 5;
  localparam HDR_SUBCARRIERS = `PVL_HDR_BITS * (ACO_BUILD ? `PVL_HDR_COPIES_ACO : `PVL_HDR_COPIES_DCO);
  localparam HDR_COUNT_W = 9;
  localparam [4:0] PILOT_RESIDUE = `PVL_PILOT_FIRST;
  localparam [3:0] MAX_BITS = `PVL_MAX_BITS;
  localparam GROUP_W = 6;
  localparam NSYM_W = `PVL_SYMNUM_W;

  // Header fields
  localparam HDR_MOD_LSB = 56;
  localparam HDR_TABLE_LSB = 54;
  localparam HDR_NSYM_LSB = 43;

  // Pipeline depths
  localparam EARLY_STAGES = 4;
  localparam LATE_FIRST = 5;
  localparam LATE_LAST = 18;

  // ---------------------------------------------------------------------------
  // Frame values from the header

  reg [3:0] mod_reg;
  reg [1:0] table_reg;
  reg [NSYM_W-1:0] nsym_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mod_reg   <= 4'd0;
      table_reg <= 2'd0;
      nsym_reg  <= {NSYM_W{1'b0}};
    end else if (flush) begin
      nsym_reg <= {NSYM_W{1'b0}};
    end else if (hdr_done) begin
      if (hdr_ok) begin
        mod_reg   <= hdr_bits[HDR_MOD_LSB+:4];
        table_reg <= hdr_bits[HDR_TABLE_LSB+:2];
        nsym_reg  <= hdr_bits[HDR_NSYM_LSB+:NSYM_W];
      end else begin
        nsym_reg <= {NSYM_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input register

  reg             in_valid_reg;
  reg [  K_W-1:0] in_k_reg;
  reg [     15:0] in_re_reg;
  reg [     15:0] in_im_reg;
  reg [     15:0] in_snr_reg;
  reg             in_first_reg;
  reg             in_last_reg;
  reg [TAG_W-1:0] in_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid && !flush;
    end
  end

  always @(posedge clk) begin
    in_k_reg   <= s_k;
    in_re_reg  <= s_re;
    in_im_reg  <= s_im;
    in_snr_reg <= s_snr;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_first_reg <= 1'b0;
      in_last_reg  <= 1'b0;
      in_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      in_first_reg <= s_first;
      in_last_reg  <= s_last;
      in_tag_reg   <= s_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Classify the bin

  // Only LLR_SCALE and TABLE_BANK are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `PVL_CFG_W-1:0] cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           15:0] llr_scale;
  wire                   table_bank;
  wire [`PVL_TYPE_W-1:0] bin_type;
  wire [     NSYM_W-1:0] symbol;
  wire                   active;
  wire                   data_subcarrier;
  wire                   header_bin;
  wire                   data_bin;

  assign cfg             = (in_tag_reg[`PVL_STAG_EPOCH] == cfg_epoch) ? cfg_new : cfg_old;
  assign llr_scale       = cfg[`PVL_CFG_LLR_SCALE];
  assign table_bank      = cfg[`PVL_CFG_TABLE_BANK];
  assign bin_type        = in_tag_reg[`PVL_STAG_TYPE];
  assign symbol          = in_tag_reg[`PVL_STAG_SYMBOL];
  assign active          = (in_k_reg != {K_W{1'b0}}) && (ACO_BUILD == 0 || in_k_reg[0]);
  assign data_subcarrier = active && (in_k_reg[4:0] != PILOT_RESIDUE);
  assign header_bin      = in_valid_reg && (bin_type == `PVL_TYPE_HEADER);
  assign data_bin        = in_valid_reg && (bin_type == `PVL_TYPE_DATA) && (symbol < nsym_reg);

  // Count header data subcarriers
  reg  [HDR_COUNT_W-1:0] hdr_count_reg;
  wire [HDR_COUNT_W-1:0] hdr_count;
  wire                   hdr_emit;
  wire                   hdr_final;

  assign hdr_count = in_first_reg ? {HDR_COUNT_W{1'b0}} : hdr_count_reg;
  assign hdr_emit  = header_bin && data_subcarrier && (hdr_count < HDR_SUBCARRIERS);
  assign hdr_final = (hdr_count == HDR_SUBCARRIERS - 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_count_reg <= {HDR_COUNT_W{1'b0}};
    end else if (header_bin) begin
      hdr_count_reg <= hdr_count + {{(HDR_COUNT_W - 1) {1'b0}}, data_subcarrier};
    end
  end

  // ---------------------------------------------------------------------------
  // Loading-table fetch

  reg  [          GROUP_W-1:0] group_reg;
  reg                          retry_reg;
  reg                          retry_bank_reg;
  reg  [`PVL_TABLE_ADDR_W-1:0] retry_addr_reg;
  wire                         table_needed;
  wire                         fetch;
  wire                         request;
  wire                         request_bank;
  wire [`PVL_TABLE_ADDR_W-1:0] request_addr;
  wire [`PVL_TABLE_ADDR_W-1:0] fetch_addr;
  wire                         grant;
  wire                         fetch_early;
  wire [                 31:0] read_data;

  assign table_needed = data_bin && (mod_reg == 4'd0);
  assign fetch        = table_needed && (in_first_reg || (in_k_reg[K_W-1:3] != group_reg));
  assign fetch_addr   = {table_reg, in_k_reg[K_W-1:3]};
  assign request      = retry_reg || fetch;
  assign request_bank = retry_reg ? retry_bank_reg : table_bank;
  assign request_addr = retry_reg ? retry_addr_reg : fetch_addr;
  assign fetch_early  = fetch && !retry_reg && grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_reg <= {GROUP_W{1'b0}};
      retry_reg <= 1'b0;
    end else begin
      if (in_valid_reg) begin
        group_reg <= in_k_reg[K_W-1:3];
      end
      retry_reg <= fetch && !fetch_early && !flush;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_bank_reg <= 1'b0;
    end else begin
      retry_bank_reg <= table_bank;
    end
    retry_addr_reg <= fetch_addr;
  end

  pvl_demapper_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_bank (~cfg_new[`PVL_CFG_TABLE_BANK]),
      .tbl_wr      (tbl_wr),
      .tbl_rd      (tbl_rd),
      .tbl_addr    (tbl_addr),
      .tbl_wdata   (tbl_wdata),
      .tbl_rdata   (tbl_rdata),
      .read_request(request),
      .read_bank   (request_bank),
      .read_addr   (request_addr),
      .read_grant  (grant),
      .read_data   (read_data)
  );

  // ---------------------------------------------------------------------------
  // Early pipeline up to the bit count

  localparam EARLY_W = 4 + 3 + 1 + 6 + 1 + K_W + TAG_W + 16 + 16;
  localparam E_MOD = EARLY_W - 1;
  localparam E_NIBBLE = E_MOD - 4;
  localparam E_FIRST = E_NIBBLE - 3;
  localparam E_HDR_INDEX = E_FIRST - 1;
  localparam E_HDR_LAST = E_HDR_INDEX - 6;
  localparam E_K = E_HDR_LAST - 1;
  localparam E_TAG = E_K - K_W;
  localparam E_RE = 31;
  localparam E_IM = 15;

  reg [EARLY_STAGES:1] early_valid_reg;
  reg [EARLY_STAGES:1] early_hdr_reg;
  reg [EARLY_STAGES:1] early_group_reg;
  reg [EARLY_STAGES:1] early_last_reg;
  reg [3:1] early_fetch_reg;
  reg [3:1] early_fetch_early_reg;
  reg [EARLY_W-1:0] early_data_reg[1:EARLY_STAGES];

  wire [EARLY_W-1:0] early_data_in;

  assign early_data_in = {
    mod_reg,
    in_k_reg[2:0],
    in_first_reg,
    hdr_count[5:0],
    hdr_final,
    in_k_reg,
    in_tag_reg,
    in_re_reg,
    in_im_reg
  };

  integer e;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      early_valid_reg <= {EARLY_STAGES{1'b0}};
    end else begin
      early_valid_reg <= {early_valid_reg[EARLY_STAGES-1:1], hdr_emit || data_bin};
    end
  end

  always @(posedge clk) begin
    early_hdr_reg         <= {early_hdr_reg[EARLY_STAGES-1:1], hdr_emit};
    early_group_reg       <= {early_group_reg[EARLY_STAGES-1:1], data_bin && data_subcarrier};
    early_last_reg        <= {early_last_reg[EARLY_STAGES-1:1], data_bin && in_last_reg};
    early_fetch_reg       <= {early_fetch_reg[2:1], fetch};
    early_fetch_early_reg <= {early_fetch_early_reg[2:1], fetch_early};
    early_data_reg[1]     <= early_data_in;
    for (e = 2; e <= EARLY_STAGES; e = e + 1) begin
      early_data_reg[e] <= early_data_reg[e-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Bit count of the bin
  wire [ 3:0] stage3_mod;
  wire [ 2:0] stage3_nibble;
  reg  [31:0] capture_word_reg;
  reg  [31:0] last_word_reg;
  wire [31:0] word;
  wire [ 3:0] entry;
  reg  [ 3:0] bits_next;
  assign stage3_mod = early_data_reg[3][E_MOD-:4];
  assign stage3_nibble = early_data_reg[3][E_NIBBLE-:3];
  assign word          = !early_fetch_reg[3] ? last_word_reg :
                         early_fetch_early_reg[3] ? capture_word_reg : read_data;
  assign entry = word[{stage3_nibble, 2'b00}+:4];

  always @(*) begin
    if (early_hdr_reg[3]) begin
      bits_next = 4'd1;
    end else if (stage3_mod != 4'd0) begin
      bits_next = stage3_mod;
    end else if (entry <= MAX_BITS) begin
      bits_next = entry;
    end else begin
      bits_next = 4'd0;
    end
  end

  always @(posedge clk) begin
    if (early_fetch_reg[2] && early_fetch_early_reg[2]) begin
      capture_word_reg <= read_data;
    end
    if (early_valid_reg[3] && early_fetch_reg[3]) begin
      last_word_reg <= word;
    end
  end

  reg [3:0] bits_reg;

  always @(posedge clk) begin
    bits_reg <= bits_next;
  end

  // ---------------------------------------------------------------------------
  // Group framing

  wire [EARLY_W-1:0] stage4;
  wire               stage4_first;
  wire               group_out;
  wire               group_full;
  wire               first_out;
  reg                first_pending_reg;

  assign stage4       = early_data_reg[4];
  assign stage4_first = stage4[E_FIRST];
  assign group_full   = early_group_reg[4] && (bits_reg != 4'd0);
  assign group_out    = early_valid_reg[4] && (group_full || early_last_reg[4]);
  assign first_out    = group_out && (first_pending_reg || stage4_first);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      first_pending_reg <= 1'b0;
    end else if (early_valid_reg[4] && !early_hdr_reg[4]) begin
      first_pending_reg <= (first_pending_reg || stage4_first) && !group_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Late pipeline of the outputs

  localparam LATE_W = K_W + TAG_W + 4 + 6 + 1 + 1 + 1;
  localparam L_K = LATE_W - 1;
  localparam L_TAG = L_K - K_W;
  localparam L_COUNT = L_TAG - TAG_W;
  localparam L_HDR_INDEX = L_COUNT - 4;
  localparam L_HDR_LAST = L_HDR_INDEX - 6;
  localparam L_FIRST = 1;
  localparam L_LAST = 0;

  reg [LATE_LAST:LATE_FIRST] late_group_reg;
  reg [LATE_LAST:LATE_FIRST] late_hdr_reg;
  reg [LATE_LAST:LATE_FIRST] late_err_reg;
  reg [LATE_W-1:0] late_data_reg[LATE_FIRST:LATE_LAST];
  wire [LATE_W-1:0] late_data_in;

  assign late_data_in = {
    stage4[E_K-:K_W],
    stage4[E_TAG-:TAG_W],
    group_full ? bits_reg : 4'd0,
    stage4[E_HDR_INDEX-:6],
    stage4[E_HDR_LAST],
    first_out,
    early_last_reg[4]
  };

  integer s;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      late_group_reg <= {(LATE_LAST - LATE_FIRST + 1) {1'b0}};
      late_hdr_reg   <= {(LATE_LAST - LATE_FIRST + 1) {1'b0}};
      late_err_reg   <= {(LATE_LAST - LATE_FIRST + 1) {1'b0}};
    end else begin
      late_group_reg <= {late_group_reg[LATE_LAST-1:LATE_FIRST], group_out};
      late_hdr_reg <= {
        late_hdr_reg[LATE_LAST-1:LATE_FIRST], early_valid_reg[4] && early_hdr_reg[4]
      };
      late_err_reg <= {late_err_reg[LATE_LAST-1:LATE_FIRST], early_valid_reg[4] && group_full};
    end
  end

  always @(posedge clk) begin
    late_data_reg[LATE_FIRST] <= late_data_in;
    for (s = LATE_FIRST + 1; s <= LATE_LAST; s = s + 1) begin
      late_data_reg[s] <= late_data_reg[s-1];
    end
  end

  // Stage 5 registers
  reg [15:0] re_reg;
  reg [15:0] im_reg;
  reg [ 2:0] bits_re_reg;
  reg [ 2:0] bits_im_reg;

  always @(posedge clk) begin
    bits_re_reg <= bits_reg[3:1] + {2'b00, bits_reg[0]};
    bits_im_reg <= bits_reg[3:1];
    re_reg      <= stage4[E_RE-:16];
    im_reg      <= stage4[E_IM-:16];
  end

  // Constants of the bit count
  wire [15:0] scale;
  wire [15:0] scale_copy;
  wire [ 3:0] fraction;
  wire [ 5:0] exponent;
  wire [15:0] mantissa;
  wire [20:0] point_scale;

  pvl_demapper_constants u_constants (
      .clk        (clk),
      .bits       (bits_reg),
      .scale      (scale),
      .scale_copy (scale_copy),
      .fraction   (fraction),
      .exponent   (exponent),
      .mantissa   (mantissa),
      .point_scale(point_scale)
  );

  // Weight of the bin, one copy per lane
  wire [2*AXIS_BITS*16-1:0] weights;
  wire [               4:0] weight_shift;

  pvl_demapper_weight #(
      .COPIES(2 * AXIS_BITS)
  ) u_weight (
      .clk       (clk),
      .s_snr     (in_snr_reg),
      .s_scale   (llr_scale),
      .s_mantissa(mantissa),
      .s_exponent(exponent),
      .m_weights (weights),
      .m_shift   (weight_shift)
  );

  // ---------------------------------------------------------------------------
  // Axis slicers

  wire [ 6:0] level_re;
  wire [ 6:0] level_im;
  wire [21:0] distance_re[0:AXIS_BITS-1];
  wire [21:0] distance_im[0:AXIS_BITS-1];

  pvl_demapper_axis u_axis_re (
      .clk         (clk),
      .s_x         (re_reg),
      .s_scale     (scale),
      .s_fraction  (fraction),
      .s_bits      (bits_re_reg),
      .m_level     (level_re),
      .m_distance_0(distance_re[0]),
      .m_distance_1(distance_re[1]),
      .m_distance_2(distance_re[2]),
      .m_distance_3(distance_re[3]),
      .m_distance_4(distance_re[4])
  );

  pvl_demapper_axis u_axis_im (
      .clk         (clk),
      .s_x         (im_reg),
      .s_scale     (scale_copy),
      .s_fraction  (fraction),
      .s_bits      (bits_im_reg),
      .m_level     (level_im),
      .m_distance_0(distance_im[0]),
      .m_distance_1(distance_im[1]),
      .m_distance_2(distance_im[2]),
      .m_distance_3(distance_im[3]),
      .m_distance_4(distance_im[4])
  );

  // ---------------------------------------------------------------------------
  // LLR lanes

  wire [LLR_W-1:0] llr_re[0:AXIS_BITS-1];
  wire [LLR_W-1:0] llr_im[0:AXIS_BITS-1];

  genvar a;
  generate
    for (a = 0; a < AXIS_BITS; a = a + 1) begin : g_lane
      pvl_demapper_lane u_lane_re (
          .clk       (clk),
          .s_weight  (weights[2*a*16+:16]),
          .s_shift   (weight_shift),
          .s_distance(distance_re[a]),
          .m_llr     (llr_re[a])
      );

      pvl_demapper_lane u_lane_im (
          .clk       (clk),
          .s_weight  (weights[(2*a+1)*16+:16]),
          .s_shift   (weight_shift),
          .s_distance(distance_im[a]),
          .m_llr     (llr_im[a])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Error energy

  reg [20:0] point_d[6:10];
  reg [15:0] re_d[6:10];
  reg [15:0] im_d[6:10];
  wire [37:0] energy;

  integer p;
  always @(posedge clk) begin
    point_d[6] <= point_scale;
    re_d[6]    <= re_reg;
    im_d[6]    <= im_reg;
    for (p = 7; p <= 10; p = p + 1) begin
      point_d[p] <= point_d[p-1];
      re_d[p]    <= re_d[p-1];
      im_d[p]    <= im_d[p-1];
    end
  end

  pvl_demapper_error u_error (
      .clk          (clk),
      .s_level_re   (level_re),
      .s_level_im   (level_im),
      .s_point_scale(point_d[10]),
      .s_re         (re_d[10]),
      .s_im         (im_d[10]),
      .m_energy     (energy)
  );

  // ---------------------------------------------------------------------------
  // Pack the lanes and register the outputs

  wire [     LATE_W-1:0] stage18;
  wire [            3:0] stage18_count;
  reg  [            2:0] count_re;
  reg  [LANES*LLR_W-1:0] llrs_next;

  assign stage18       = late_data_reg[LATE_LAST];
  assign stage18_count = stage18[L_COUNT-:4];

  // Flatten the Q lanes with zero padding so every index is in range
  wire [16*LLR_W-1:0] im_bus;
  reg  [         3:0] im_index;

  genvar q;
  generate
    for (q = 0; q < 16; q = q + 1) begin : g_im_bus
      if (q < AXIS_BITS) begin : g_im_lane
        assign im_bus[q*LLR_W+:LLR_W] = llr_im[q];
      end else begin : g_pad
        assign im_bus[q*LLR_W+:LLR_W] = {LLR_W{1'b0}};
      end
    end
  endgenerate

  integer lane;
  always @(*) begin
    count_re  = stage18_count[3:1] + {2'b00, stage18_count[0]};
    llrs_next = {(LANES * LLR_W) {1'b0}};
    im_index  = 4'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      im_index = lane[3:0] - {1'b0, count_re};
      if (lane < AXIS_BITS && lane < count_re) begin
        llrs_next[lane*LLR_W+:LLR_W] = llr_re[lane%AXIS_BITS];
      end else if (lane < stage18_count) begin
        llrs_next[lane*LLR_W+:LLR_W] = im_bus[im_index*LLR_W+:LLR_W];
      end
    end
  end

  reg                   out_valid_reg;
  reg [            3:0] out_count_reg;
  reg [LANES*LLR_W-1:0] out_llrs_reg;
  reg                   out_first_reg;
  reg                   out_last_reg;
  reg [      TAG_W-1:0] out_tag_reg;
  reg                   out_hdr_valid_reg;
  reg [      LLR_W-1:0] out_hdr_llr_reg;
  reg [            5:0] out_hdr_index_reg;
  reg                   out_hdr_last_reg;
  reg                   out_err_valid_reg;
  reg [        K_W-1:0] out_err_k_reg;
  reg [           37:0] out_err_energy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg     <= 1'b0;
      out_hdr_valid_reg <= 1'b0;
      out_err_valid_reg <= 1'b0;
      out_count_reg     <= 4'd0;
      out_first_reg     <= 1'b0;
      out_last_reg      <= 1'b0;
      out_hdr_last_reg  <= 1'b0;
    end else begin
      out_valid_reg     <= late_group_reg[LATE_LAST];
      out_hdr_valid_reg <= late_hdr_reg[LATE_LAST];
      out_err_valid_reg <= late_err_reg[LATE_LAST];
      out_count_reg     <= stage18_count;
      out_first_reg     <= stage18[L_FIRST];
      out_last_reg      <= stage18[L_LAST];
      out_hdr_last_reg  <= stage18[L_HDR_LAST];
    end
  end

  always @(posedge clk) begin
    out_llrs_reg       <= llrs_next;
    out_tag_reg        <= stage18[L_TAG-:TAG_W];
    out_hdr_llr_reg    <= -llr_re[0];
    out_hdr_index_reg  <= stage18[L_HDR_INDEX-:6];
    out_err_k_reg      <= stage18[L_K-:K_W];
    out_err_energy_reg <= energy;
  end

  assign m_valid       = out_valid_reg;
  assign m_count       = out_count_reg;
  assign m_llrs        = out_llrs_reg;
  assign m_first       = out_first_reg;
  assign m_last        = out_last_reg;
  assign m_tag         = out_tag_reg;
  assign hdr_llr_valid = out_hdr_valid_reg;
  assign hdr_llr       = out_hdr_llr_reg;
  assign hdr_llr_index = out_hdr_index_reg;
  assign hdr_llr_last  = out_hdr_last_reg;
  assign err_valid     = out_err_valid_reg;
  assign err_k         = out_err_k_reg;
  assign err_energy    = out_err_energy_reg;
  assign err_tag       = out_tag_reg;

endmodule
