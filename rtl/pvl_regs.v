// APB register file
`include "pvl_defs.vh"

module pvl_regs #(
    parameter ACO_BUILD = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [  `PVL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                 31:0] s_apb_pwdata,
    input  wire [                  3:0] s_apb_pstrb,
    input  wire [                  2:0] s_apb_pprot,
    output wire [                 31:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire [       `PVL_CFG_W-1:0] cfg_new,
    output wire [       `PVL_CFG_W-1:0] cfg_old,
    output wire                         cfg_epoch,
    output wire [   `PVL_TIA_BUS_W-1:0] tia_new,
    output wire [   `PVL_TIA_BUS_W-1:0] tia_old,
    output wire [   `PVL_CAL_BUS_W-1:0] cal_new,
    output wire [   `PVL_CAL_BUS_W-1:0] cal_old,
    output wire                         rx_enable,
    output wire                         flush,
    output wire                         commit_req,
    input  wire                         commit_take,
    input  wire                         commit_drained,
    output wire                         lut_wr,
    output wire                         lut_rd,
    input  wire                         lut_ready,
    output wire [  `PVL_LUT_ADDR_W-1:0] lut_addr,
    output wire [  `PVL_LUT_DATA_W-1:0] lut_wdata,
    input  wire [  `PVL_LUT_DATA_W-1:0] lut_rdata,
    output wire                         tbl_wr,
    output wire                         tbl_rd,
    output wire [`PVL_TABLE_ADDR_W-1:0] tbl_addr,
    output wire [                 31:0] tbl_wdata,
    input  wire [                 31:0] tbl_rdata,
    input  wire                         seq_busy,
    input  wire                         ev_frame_ok,
    input  wire                         ev_hdr_err,
    input  wire                         ev_llr_drop,
    input  wire                         ev_rpt_discard,
    input  wire                         ev_false_alarm,
    input  wire                         ev_reject,
    input  wire                         ev_no_stats,
    input  wire                         ev_cand_drop,
    input  wire                         ev_slip,
    input  wire                         ev_insert,
    input  wire [                 31:0] sat_total,
    input  wire [                 15:0] sat_frame,
    input  wire [      `PVL_GAIN_W-1:0] gain_code,
    input  wire [                 15:0] background,
    input  wire [                 15:0] ambient,
    input  wire [                 23:0] sco_rate,
    input  wire                         fr_valid,
    input  wire [                 15:0] fr_fine,
    input  wire [  `PVL_TIMEBASE_W-1:0] fr_timestamp,
    output wire                         irq
);

  localparam CFG_W = `PVL_CFG_W;
  localparam USED_CFG_W = `PVL_CFG_W;
  localparam TIA_BUS_W = `PVL_TIA_BUS_W;
  localparam TIA_W = `PVL_TIA_W;
  localparam CAL_BUS_W = `PVL_CAL_BUS_W;
  localparam CAL_W = `PVL_CAL_W;
  localparam ADDR_W = `PVL_APB_ADDR_W;

  // CTRL fields
  localparam CTRL_ENABLE = 0;
  localparam CTRL_SOFT_RESET = 1;
  localparam CTRL_COMMIT = 2;

  // Interrupt bits
  localparam IRQ_W = 9;
  localparam IRQ_FRAME_DONE = 0;
  localparam IRQ_HDR_ERR = 1;
  localparam IRQ_LLR_DROP = 2;
  localparam IRQ_RPT_DROP = 3;
  localparam IRQ_FALSE_ALARM = 4;
  localparam IRQ_COMMIT_DONE = 5;
  localparam IRQ_REJECT = 6;
  localparam IRQ_NO_STATS = 7;
  localparam IRQ_CAND_DROP = 8;

  // Table entries above this many bits are refused
  localparam [`PVL_TABLE_ENTRY_W-1:0] TABLE_ENTRY_MAX = 4'd10;
  localparam TABLE_ENTRIES_PER_WORD = 8;

  localparam [15:0] TIA_RESET = 16'h4000;
  localparam [15:0] CAL_RESET = 16'h0000;
  localparam [15:0] L_FIX = `PVL_L_FIX;

  // VERSION fields
  localparam [7:0] VERSION_MAJOR = `PVL_VERSION_MAJOR;
  localparam [7:0] VERSION_MINOR = `PVL_VERSION_MINOR;
  localparam [31:0] VERSION_VALUE = {16'd0, VERSION_MAJOR, VERSION_MINOR};

  // Reset values of the shadowed registers
  localparam [31:0] RESET_ADC_OFFSET = 32'h0000_0000;
  localparam [31:0] RESET_GAIN_TIMING = 32'h0000_2010;
  localparam [31:0] RESET_AGC_CTRL = 32'h0000_0000;
  localparam [31:0] RESET_AGC_TARGET = 32'h0000_0800;
  localparam [31:0] RESET_AGC_LIMITS = 32'h0010_3F00;
  localparam [31:0] RESET_DET_THRESH = 32'h4000_8000;
  localparam [31:0] RESET_XCORR_THRESH = {
    16'h0000, (ACO_BUILD != 0) ? `PVL_XCORR_RESET_ACO : `PVL_XCORR_RESET_DCO
  };
  localparam [31:0] RESET_LUT_CTRL = 32'h0000_0000;
  localparam [31:0] RESET_LUT_BIAS = 32'h0000_8000;
  localparam [31:0] RESET_FINE_REF = 32'h0000_0800;
  localparam [31:0] RESET_BACKOFF = 32'h0000_0008;
  localparam [31:0] RESET_SCO_GAINS = 32'h0040_0400;
  localparam [31:0] RESET_CHEST_CTRL = 32'h0000_0002;
  localparam [31:0] RESET_CLIP_LEVELS = 32'h7FFF_8000;
  localparam [31:0] RESET_BIAS = 32'h0000_0000;
  localparam [31:0] RESET_LLR_SCALE = 32'h0000_0100;
  localparam [31:0] RESET_TABLE_BANK = 32'h0000_0000;
  localparam [31:0] RESET_EQ_CTRL = 32'h0000_2002;

  // Map a shadowed register onto the configuration bus
  function automatic [CFG_W-1:0] store_field;
    input [CFG_W-1:0] cfg;
    input [ADDR_W-1:0] field_address;
    input [31:0] value;
    begin
      store_field = cfg;
      case (field_address)
        `PVL_REG_ADC_OFFSET: store_field[`PVL_CFG_ADC_OFFSET] = value[11:0];
        `PVL_REG_GAIN_TIMING: begin
          store_field[`PVL_CFG_GAIN_DELAY] = value[7:0];
          store_field[`PVL_CFG_SETTLE] = value[15:8];
        end
        `PVL_REG_AGC_CTRL: begin
          store_field[`PVL_CFG_AGC_EN] = value[0];
          store_field[`PVL_CFG_MANUAL_CODE] = value[13:8];
        end
        `PVL_REG_AGC_TARGET: store_field[`PVL_CFG_AGC_TARGET] = value[15:0];
        `PVL_REG_AGC_LIMITS: begin
          store_field[`PVL_CFG_AGC_MIN_CODE] = value[5:0];
          store_field[`PVL_CFG_AGC_MAX_CODE] = value[13:8];
          store_field[`PVL_CFG_SAT_LIMIT] = value[31:16];
        end
        `PVL_REG_DET_THRESH: begin
          store_field[`PVL_CFG_DET_THRESH]  = value[15:0];
          store_field[`PVL_CFG_DET_RELEASE] = value[31:16];
        end
        `PVL_REG_XCORR_THRESH: store_field[`PVL_CFG_XCORR_THRESH] = value[15:0];
        `PVL_REG_LUT_CTRL: begin
          store_field[`PVL_CFG_LUT_EN]   = value[0];
          store_field[`PVL_CFG_LUT_BANK] = value[1];
        end
        `PVL_REG_LUT_BIAS: store_field[`PVL_CFG_LUT_BIAS] = value[15:0];
        `PVL_REG_FINE_REF: store_field[`PVL_CFG_FINE_REF] = value[15:0];
        `PVL_REG_BACKOFF: store_field[`PVL_CFG_BACKOFF] = value[5:0];
        `PVL_REG_SCO_GAINS: begin
          store_field[`PVL_CFG_SCO_KP] = value[15:0];
          store_field[`PVL_CFG_SCO_KI] = value[31:16];
        end
        `PVL_REG_CHEST_CTRL: begin
          store_field[`PVL_CFG_SMOOTH] = value[2:0];
          store_field[`PVL_CFG_CAL_EN] = value[8];
        end
        `PVL_REG_CLIP_LEVELS: begin
          store_field[`PVL_CFG_CLIP_LOW]  = value[15:0];
          store_field[`PVL_CFG_CLIP_HIGH] = value[31:16];
        end
        `PVL_REG_BIAS: store_field[`PVL_CFG_BIAS] = value[15:0];
        `PVL_REG_LLR_SCALE: store_field[`PVL_CFG_LLR_SCALE] = value[15:0];
        `PVL_REG_TABLE_BANK: store_field[`PVL_CFG_TABLE_BANK] = value[0];
        `PVL_REG_EQ_CTRL: begin
          store_field[`PVL_CFG_MMSE_EN] = value[0];
          store_field[`PVL_CFG_SCO_EN] = value[1];
          store_field[`PVL_CFG_TRACK_DEPTH] = value[13:8];
        end
        default: store_field = cfg;
      endcase
    end
  endfunction

  // Read a shadowed register back from the configuration bus
  function automatic [31:0] load_field;
    input [USED_CFG_W-1:0] cfg;
    input [ADDR_W-1:0] field_address;
    begin
      load_field = 32'd0;
      case (field_address)
        `PVL_REG_ADC_OFFSET: load_field[11:0] = cfg[`PVL_CFG_ADC_OFFSET];
        `PVL_REG_GAIN_TIMING: begin
          load_field[7:0]  = cfg[`PVL_CFG_GAIN_DELAY];
          load_field[15:8] = cfg[`PVL_CFG_SETTLE];
        end
        `PVL_REG_AGC_CTRL: begin
          load_field[0]    = cfg[`PVL_CFG_AGC_EN];
          load_field[13:8] = cfg[`PVL_CFG_MANUAL_CODE];
        end
        `PVL_REG_AGC_TARGET: load_field[15:0] = cfg[`PVL_CFG_AGC_TARGET];
        `PVL_REG_AGC_LIMITS: begin
          load_field[5:0]   = cfg[`PVL_CFG_AGC_MIN_CODE];
          load_field[13:8]  = cfg[`PVL_CFG_AGC_MAX_CODE];
          load_field[31:16] = cfg[`PVL_CFG_SAT_LIMIT];
        end
        `PVL_REG_DET_THRESH: begin
          load_field[15:0]  = cfg[`PVL_CFG_DET_THRESH];
          load_field[31:16] = cfg[`PVL_CFG_DET_RELEASE];
        end
        `PVL_REG_XCORR_THRESH: load_field[15:0] = cfg[`PVL_CFG_XCORR_THRESH];
        `PVL_REG_LUT_CTRL: begin
          load_field[0] = cfg[`PVL_CFG_LUT_EN];
          load_field[1] = cfg[`PVL_CFG_LUT_BANK];
        end
        `PVL_REG_LUT_BIAS: load_field[15:0] = cfg[`PVL_CFG_LUT_BIAS];
        `PVL_REG_FINE_REF: load_field[15:0] = cfg[`PVL_CFG_FINE_REF];
        `PVL_REG_BACKOFF: load_field[5:0] = cfg[`PVL_CFG_BACKOFF];
        `PVL_REG_SCO_GAINS: begin
          load_field[15:0]  = cfg[`PVL_CFG_SCO_KP];
          load_field[31:16] = cfg[`PVL_CFG_SCO_KI];
        end
        `PVL_REG_CHEST_CTRL: begin
          load_field[2:0] = cfg[`PVL_CFG_SMOOTH];
          load_field[8]   = cfg[`PVL_CFG_CAL_EN];
        end
        `PVL_REG_CLIP_LEVELS: begin
          load_field[15:0]  = cfg[`PVL_CFG_CLIP_LOW];
          load_field[31:16] = cfg[`PVL_CFG_CLIP_HIGH];
        end
        `PVL_REG_BIAS: load_field[15:0] = cfg[`PVL_CFG_BIAS];
        `PVL_REG_LLR_SCALE: load_field[15:0] = cfg[`PVL_CFG_LLR_SCALE];
        `PVL_REG_TABLE_BANK: load_field[0] = cfg[`PVL_CFG_TABLE_BANK];
        `PVL_REG_EQ_CTRL: begin
          load_field[0] = cfg[`PVL_CFG_MMSE_EN];
          load_field[1] = cfg[`PVL_CFG_SCO_EN];
          load_field[13:8] = cfg[`PVL_CFG_TRACK_DEPTH];
        end
        default: load_field = 32'd0;
      endcase
    end
  endfunction

  // Build the reset configuration
  function automatic [CFG_W-1:0] reset_config;
    input [CFG_W-1:0] base;
    reg [CFG_W-1:0] cfg;
    begin
      cfg = base;
      cfg = store_field(cfg, `PVL_REG_ADC_OFFSET, RESET_ADC_OFFSET);
      cfg = store_field(cfg, `PVL_REG_GAIN_TIMING, RESET_GAIN_TIMING);
      cfg = store_field(cfg, `PVL_REG_AGC_CTRL, RESET_AGC_CTRL);
      cfg = store_field(cfg, `PVL_REG_AGC_TARGET, RESET_AGC_TARGET);
      cfg = store_field(cfg, `PVL_REG_AGC_LIMITS, RESET_AGC_LIMITS);
      cfg = store_field(cfg, `PVL_REG_DET_THRESH, RESET_DET_THRESH);
      cfg = store_field(cfg, `PVL_REG_XCORR_THRESH, RESET_XCORR_THRESH);
      cfg = store_field(cfg, `PVL_REG_LUT_CTRL, RESET_LUT_CTRL);
      cfg = store_field(cfg, `PVL_REG_LUT_BIAS, RESET_LUT_BIAS);
      cfg = store_field(cfg, `PVL_REG_FINE_REF, RESET_FINE_REF);
      cfg = store_field(cfg, `PVL_REG_BACKOFF, RESET_BACKOFF);
      cfg = store_field(cfg, `PVL_REG_SCO_GAINS, RESET_SCO_GAINS);
      cfg = store_field(cfg, `PVL_REG_CHEST_CTRL, RESET_CHEST_CTRL);
      cfg = store_field(cfg, `PVL_REG_CLIP_LEVELS, RESET_CLIP_LEVELS);
      cfg = store_field(cfg, `PVL_REG_BIAS, RESET_BIAS);
      cfg = store_field(cfg, `PVL_REG_LLR_SCALE, RESET_LLR_SCALE);
      cfg = store_field(cfg, `PVL_REG_TABLE_BANK, RESET_TABLE_BANK);
      cfg = store_field(cfg, `PVL_REG_EQ_CTRL, RESET_EQ_CTRL);
      reset_config = cfg;
    end
  endfunction

  localparam [CFG_W-1:0] CFG_RESET = reset_config({CFG_W{1'b0}});

  // Decode the address
  wire [ADDR_W-1:0] address;
  wire              aligned;
  wire              in_lut_window;
  wire              in_table_window;
  wire              in_tia_window;
  wire              in_cal_window;
  wire              in_window;
  wire              is_shadow;
  wire              is_ctrl;
  wire              is_irq_status;
  wire              is_irq_enable;
  wire              is_read_only;
  wire [       5:0] tia_index;
  wire [       5:0] cal_index;

  assign address = s_apb_paddr;
  assign aligned = (address[1:0] == 2'b00);
  assign in_lut_window = aligned && (address[15:12] == 4'h4);
  assign in_table_window = aligned && (address[15:10] == 6'b1000_00);
  assign in_tia_window = aligned && (address[15:8] == 8'h02);
  assign in_cal_window = aligned && (address[15:8] == 8'h03);
  assign in_window = in_lut_window || in_table_window;
  assign tia_index = address[7:2];
  assign cal_index = address[7:2];
  assign is_ctrl = (address == `PVL_REG_CTRL);
  assign is_irq_status = (address == `PVL_REG_IRQ_STATUS);
  assign is_irq_enable = (address == `PVL_REG_IRQ_ENABLE);
  assign is_shadow = aligned && (address >= `PVL_REG_ADC_OFFSET) && (address <= `PVL_REG_EQ_CTRL);

  reg is_read_only_decode;
  always @(*) begin
    case (address)
      `PVL_REG_ID, `PVL_REG_BUILD, `PVL_REG_VERSION, `PVL_REG_STATUS, `PVL_REG_CNT_FRAMES, `PVL_REG_CNT_HDR_ERR,
      `PVL_REG_CNT_LLR_DROP, `PVL_REG_CNT_RPT_DROP, `PVL_REG_CNT_FALSE, `PVL_REG_CNT_REJECT,
      `PVL_REG_CNT_NO_STATS, `PVL_REG_SAT_TOTAL, `PVL_REG_SAT_FRAME, `PVL_REG_SLIPS,
      `PVL_REG_INSERTS, `PVL_REG_GAIN_NOW, `PVL_REG_BACKGROUND, `PVL_REG_AMBIENT,
      `PVL_REG_SCO_RATE, `PVL_REG_FINE_OFFSET, `PVL_REG_STAMP_LO, `PVL_REG_STAMP_HI,
      `PVL_REG_CNT_CAND_DROP:
      is_read_only_decode = 1'b1;
      default: is_read_only_decode = 1'b0;
    endcase
  end
  assign is_read_only = is_read_only_decode;

  wire mapped;
  assign mapped = is_read_only || is_ctrl || is_irq_status || is_irq_enable || is_shadow
      || in_tia_window || in_cal_window || in_window;

  // Byte-lane mask of the write
  wire [31:0] strobe_mask;
  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Control and commit state
  reg                        active_reg;
  reg                        window_wait_reg;
  reg                        window_error_reg;
  reg                        enable_reg;
  reg                        flush_reg;
  reg                        pending_reg;
  reg                        taken_reg;
  reg                        epoch_reg;
  reg  [          CFG_W-1:0] shadow_reg;
  reg  [          CFG_W-1:0] cfg_new_reg;
  reg  [          CFG_W-1:0] cfg_old_reg;
  reg  [      TIA_BUS_W-1:0] tia_shadow_reg;
  reg  [      TIA_BUS_W-1:0] tia_new_reg;
  reg  [      TIA_BUS_W-1:0] tia_old_reg;
  reg  [      CAL_BUS_W-1:0] cal_shadow_reg;
  reg  [      CAL_BUS_W-1:0] cal_new_reg;
  reg  [      CAL_BUS_W-1:0] cal_old_reg;
  reg  [          IRQ_W-1:0] irq_status_reg;
  reg  [          IRQ_W-1:0] irq_enable_reg;
  reg                        irq_reg;
  reg  [               15:0] fine_offset_reg;
  reg  [`PVL_TIMEBASE_W-1:0] stamp_reg;
  reg  [               31:0] read_data_reg;

  // Refuse what the interface does not allow
  wire                       access;
  wire                       write_commit;
  wire                       table_entry_too_large;
  wire                       access_error;
  wire                       complete_error;
  wire                       complete;
  wire                       register_write;

  assign access = s_apb_psel && s_apb_penable && active_reg && rst_n;
  assign write_commit = is_ctrl && s_apb_pstrb[0] && s_apb_pwdata[CTRL_COMMIT];

  reg table_check;
  integer entry;
  always @(*) begin
    table_check = 1'b0;
    for (entry = 0; entry < TABLE_ENTRIES_PER_WORD; entry = entry + 1) begin
      if (s_apb_pwdata[entry*`PVL_TABLE_ENTRY_W+:`PVL_TABLE_ENTRY_W] > TABLE_ENTRY_MAX) begin
        table_check = 1'b1;
      end
    end
  end
  assign table_entry_too_large = table_check;

  assign access_error = !mapped
      || (s_apb_pwrite && (is_read_only
      || ((is_shadow || in_tia_window || in_cal_window || in_window) && pending_reg)
      || (write_commit && pending_reg)
      || (in_window && (s_apb_pstrb != 4'hF))
      || (in_table_window && table_entry_too_large)));

  // Windows take one wait state, registers none. A LUT read or write repeats
  // its strobe while the datapath reads the addressed bank, and completes in
  // the clock after the LUT has taken it. After a bank swap taken while the
  // receiver is disabled or at a flush, the samples of the old epoch still read
  // the window's bank for up to about 2,100 clocks.
  wire window_start;
  wire lut_held;

  assign complete = access && (!in_window || window_wait_reg);
  assign register_write = complete && s_apb_pwrite && !access_error;
  assign window_start = access && in_window && !window_wait_reg && !access_error;
  assign lut_held = window_start && in_lut_window && !lut_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      window_wait_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
      window_wait_reg <= access && in_window && !window_wait_reg && !lut_held;
    end
  end

  // Keep a window access's verdict from the clock of its strobe to its completion,
  // because COMMIT_PENDING can clear in between
  always @(posedge clk) begin
    if (!rst_n) begin
      window_error_reg <= 1'b0;
    end else if (access && in_window && !window_wait_reg) begin
      window_error_reg <= access_error;
    end
  end

  assign complete_error = in_window ? window_error_reg : access_error;

  // Window strobes in the first access clock
  assign lut_wr = window_start && in_lut_window && s_apb_pwrite;
  assign lut_rd = window_start && in_lut_window && !s_apb_pwrite;
  assign tbl_wr = window_start && in_table_window && s_apb_pwrite;
  assign tbl_rd = window_start && in_table_window && !s_apb_pwrite;
  assign lut_addr = address[`PVL_LUT_ADDR_W+1:2];
  assign tbl_addr = address[`PVL_TABLE_ADDR_W+1:2];
  assign lut_wdata = s_apb_pwdata;
  assign tbl_wdata = s_apb_pwdata;

  // Writes that start a flush or a commit
  wire ctrl_write;
  wire enable_next;
  wire request_flush;
  wire request_commit;
  wire self_take;
  wire unit_take;
  wire take;
  wire commit_done;

  assign ctrl_write = register_write && is_ctrl && s_apb_pstrb[0];
  assign enable_next = ctrl_write ? s_apb_pwdata[CTRL_ENABLE] : enable_reg;
  assign request_flush = ctrl_write && (s_apb_pwdata[CTRL_SOFT_RESET] || (enable_reg && !enable_next));
  assign request_commit = ctrl_write && s_apb_pwdata[CTRL_COMMIT];

  // A disabled receiver takes the commit at once. A flush takes it if the AFE has not,
  // and a commit written together with a soft reset waits for that flush.
  assign self_take = request_commit && !enable_reg && !request_flush;
  assign unit_take = pending_reg && !taken_reg && (commit_take || flush_reg);
  assign take = self_take || unit_take;
  assign commit_done = self_take || (pending_reg && (flush_reg || (taken_reg && commit_drained)));

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg  <= 1'b0;
      flush_reg   <= 1'b0;
      pending_reg <= 1'b0;
      taken_reg   <= 1'b0;
      epoch_reg   <= 1'b0;
      cfg_new_reg <= CFG_RESET;
      cfg_old_reg <= CFG_RESET;
      tia_new_reg <= {`PVL_TIA_ENTRIES{TIA_RESET}};
      tia_old_reg <= {`PVL_TIA_ENTRIES{TIA_RESET}};
      cal_new_reg <= {`PVL_CAL_ENTRIES{CAL_RESET}};
      cal_old_reg <= {`PVL_CAL_ENTRIES{CAL_RESET}};
    end else begin
      enable_reg <= enable_next;
      flush_reg  <= request_flush;

      if (commit_done) begin
        pending_reg <= 1'b0;
        taken_reg   <= 1'b0;
      end else begin
        if (request_commit) begin
          pending_reg <= 1'b1;
        end
        if (unit_take) begin
          taken_reg <= 1'b1;
        end
      end

      if (take) begin
        epoch_reg   <= !epoch_reg;
        cfg_old_reg <= cfg_new_reg;
        cfg_new_reg <= shadow_reg;
        tia_old_reg <= tia_new_reg;
        tia_new_reg <= tia_shadow_reg;
        cal_old_reg <= cal_new_reg;
        cal_new_reg <= cal_shadow_reg;
      end
    end
  end

  // Shadow copies
  wire [31:0] shadow_view;
  wire [31:0] tia_view;
  wire [31:0] cal_view;

  assign shadow_view = load_field(shadow_reg[USED_CFG_W-1:0], address);
  assign tia_view = {{(32 - TIA_W) {1'b0}}, tia_shadow_reg[tia_index*TIA_W+:TIA_W]};
  assign cal_view = {{(32 - CAL_W) {1'b0}}, cal_shadow_reg[cal_index*CAL_W+:CAL_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= CFG_RESET;
      tia_shadow_reg <= {`PVL_TIA_ENTRIES{TIA_RESET}};
      cal_shadow_reg <= {`PVL_CAL_ENTRIES{CAL_RESET}};
    end else if (register_write) begin
      if (is_shadow) begin
        shadow_reg <= store_field(shadow_reg, address,
                                  (shadow_view & ~strobe_mask) | (s_apb_pwdata & strobe_mask));
      end
      if (in_tia_window) begin
        tia_shadow_reg[tia_index*TIA_W+:TIA_W] <= (tia_view[TIA_W-1:0] & ~strobe_mask[TIA_W-1:0])
            | (s_apb_pwdata[TIA_W-1:0] & strobe_mask[TIA_W-1:0]);
      end
      if (in_cal_window) begin
        cal_shadow_reg[cal_index*CAL_W+:CAL_W] <= (cal_view[CAL_W-1:0] & ~strobe_mask[CAL_W-1:0])
            | (s_apb_pwdata[CAL_W-1:0] & strobe_mask[CAL_W-1:0]);
      end
    end
  end

  // Interrupts, set wins over clear
  wire [IRQ_W-1:0] irq_events;
  wire [IRQ_W-1:0] irq_clear;
  wire [IRQ_W-1:0] irq_status_next;

  assign irq_events[IRQ_FRAME_DONE] = fr_valid;
  assign irq_events[IRQ_HDR_ERR] = ev_hdr_err;
  assign irq_events[IRQ_LLR_DROP] = ev_llr_drop;
  assign irq_events[IRQ_RPT_DROP] = ev_rpt_discard;
  assign irq_events[IRQ_FALSE_ALARM] = ev_false_alarm;
  assign irq_events[IRQ_COMMIT_DONE] = commit_done;
  assign irq_events[IRQ_REJECT] = ev_reject;
  assign irq_events[IRQ_NO_STATS] = ev_no_stats;
  assign irq_events[IRQ_CAND_DROP] = ev_cand_drop;
  assign irq_clear = (register_write && is_irq_status) ? (s_apb_pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  assign irq_status_next = (irq_status_reg & ~irq_clear) | irq_events;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      if (register_write && is_irq_enable) begin
        irq_enable_reg <= (irq_enable_reg & ~strobe_mask[IRQ_W-1:0])
            | (s_apb_pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]);
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Frame results
  always @(posedge clk) begin
    if (!rst_n) begin
      fine_offset_reg <= 16'd0;
      stamp_reg <= {`PVL_TIMEBASE_W{1'b0}};
    end else if (fr_valid) begin
      fine_offset_reg <= fr_fine;
      stamp_reg <= fr_timestamp;
    end
  end

  // Event counters
  wire [`PVL_COUNTERS-1:0] count_events;
  wire [             31:0] count_view;

  assign count_events[`PVL_COUNT_FRAMES] = ev_frame_ok;
  assign count_events[`PVL_COUNT_HDR_ERR] = ev_hdr_err;
  assign count_events[`PVL_COUNT_LLR_DROP] = ev_llr_drop;
  assign count_events[`PVL_COUNT_RPT_DROP] = ev_rpt_discard;
  assign count_events[`PVL_COUNT_FALSE] = ev_false_alarm;
  assign count_events[`PVL_COUNT_REJECT] = ev_reject;
  assign count_events[`PVL_COUNT_NO_STATS] = ev_no_stats;
  assign count_events[`PVL_COUNT_SLIPS] = ev_slip;
  assign count_events[`PVL_COUNT_INSERTS] = ev_insert;
  assign count_events[`PVL_COUNT_CAND_DROP] = ev_cand_drop;

  pvl_regs_counters #(
      .COUNTERS(`PVL_COUNTERS)
  ) u_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(count_events),
      .s_addr  (address),
      .m_view  (count_view)
  );

  // Read multiplexer
  reg [31:0] read_mux;
  always @(*) begin
    read_mux = 32'd0;
    if (is_shadow) begin
      read_mux = shadow_view;
    end else if (in_tia_window) begin
      read_mux = tia_view;
    end else if (in_cal_window) begin
      read_mux = cal_view;
    end else begin
      case (address)
        `PVL_REG_ID: read_mux = `PVL_ID_VALUE;
        `PVL_REG_BUILD: read_mux = {L_FIX, 15'd0, ACO_BUILD != 0};
        `PVL_REG_VERSION: read_mux = VERSION_VALUE;
        `PVL_REG_CTRL: read_mux = {31'd0, enable_reg};
        `PVL_REG_STATUS: read_mux = {29'd0, seq_busy, epoch_reg, pending_reg};
        `PVL_REG_IRQ_STATUS: read_mux = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
        `PVL_REG_IRQ_ENABLE: read_mux = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
        `PVL_REG_CNT_FRAMES, `PVL_REG_CNT_HDR_ERR, `PVL_REG_CNT_LLR_DROP, `PVL_REG_CNT_RPT_DROP,
        `PVL_REG_CNT_FALSE, `PVL_REG_CNT_REJECT, `PVL_REG_CNT_NO_STATS, `PVL_REG_SLIPS,
        `PVL_REG_INSERTS, `PVL_REG_CNT_CAND_DROP:
        read_mux = count_view;
        `PVL_REG_SAT_TOTAL: read_mux = sat_total;
        `PVL_REG_SAT_FRAME: read_mux = {16'd0, sat_frame};
        `PVL_REG_GAIN_NOW: read_mux = {{(32 - `PVL_GAIN_W) {1'b0}}, gain_code};
        `PVL_REG_BACKGROUND: read_mux = {{16{background[15]}}, background};
        `PVL_REG_AMBIENT: read_mux = {{16{ambient[15]}}, ambient};
        `PVL_REG_SCO_RATE: read_mux = {{8{sco_rate[23]}}, sco_rate};
        `PVL_REG_FINE_OFFSET: read_mux = {{16{fine_offset_reg[15]}}, fine_offset_reg};
        `PVL_REG_STAMP_LO: read_mux = stamp_reg[31:0];
        `PVL_REG_STAMP_HI: read_mux = stamp_reg[63:32];
        default: read_mux = 32'd0;
      endcase
    end
  end

  // Register the read data while the access waits for its completion
  always @(posedge clk) begin
    if (s_apb_psel && !complete) begin
      read_data_reg <= read_mux;
    end
  end

  // APB outputs
  reg [31:0] prdata_select;
  always @(*) begin
    prdata_select = 32'd0;
    if (complete && !s_apb_pwrite && !complete_error) begin
      if (in_lut_window) begin
        prdata_select = lut_rdata;
      end else if (in_table_window) begin
        prdata_select = tbl_rdata;
      end else begin
        prdata_select = read_data_reg;
      end
    end
  end

  assign s_apb_prdata = prdata_select;
  assign s_apb_pready = complete;
  assign s_apb_pslverr = complete && complete_error;

  assign cfg_new = cfg_new_reg;
  assign cfg_old = cfg_old_reg;
  assign cfg_epoch = epoch_reg;
  assign tia_new = tia_new_reg;
  assign tia_old = tia_old_reg;
  assign cal_new = cal_new_reg;
  assign cal_old = cal_old_reg;
  assign rx_enable = enable_reg;
  assign flush = flush_reg;
  assign commit_req = pending_reg && !taken_reg;
  assign irq = irq_reg;

  // Inputs the register file does not use
  wire unused_inputs;
  assign unused_inputs = ^s_apb_pprot;

endmodule
