// APB completion bound proof harness
`include "pvl_defs.vh"

module pvl_apb_formal #(
    parameter ACO_BUILD = 0
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         psel,
    input wire                         penable,
    input wire                         pwrite,
    input wire [  `PVL_APB_ADDR_W-1:0] paddr,
    input wire [                 31:0] pwdata,
    input wire [                  3:0] pstrb,
    input wire [                  2:0] pprot,
    input wire                         commit_take,
    input wire                         commit_drained,
    input wire                         lut_ready,
    input wire [  `PVL_LUT_DATA_W-1:0] lut_rdata,
    input wire [                 31:0] tbl_rdata,
    input wire                         seq_busy,
    input wire [                 10:0] events,
    input wire [                 31:0] sat_total,
    input wire [                 15:0] sat_frame,
    input wire [      `PVL_GAIN_W-1:0] gain_code,
    input wire [                 15:0] background,
    input wire [                 15:0] ambient,
    input wire [                 23:0] sco_rate,
    input wire                         fr_valid,
    input wire [                 15:0] fr_fine,
    input wire [  `PVL_TIMEBASE_W-1:0] fr_timestamp
);

  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        lut_rd;
  wire        lut_wr;
  wire [    `PVL_CFG_W-1:0] cfg_new;
  wire [    `PVL_CFG_W-1:0] cfg_old;
  wire                      cfg_epoch;
  wire [`PVL_TIA_BUS_W-1:0] tia_new;
  wire [`PVL_TIA_BUS_W-1:0] tia_old;
  wire [`PVL_CAL_BUS_W-1:0] cal_new;
  wire [`PVL_CAL_BUS_W-1:0] cal_old;
  wire                      rx_enable;
  wire                      flush;
  wire                      commit_req;

  pvl_regs #(
      .ACO_BUILD(ACO_BUILD)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_pstrb   (pstrb),
      .s_apb_pprot   (pprot),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
      .cfg_new       (cfg_new),
      .cfg_old       (cfg_old),
      .cfg_epoch     (cfg_epoch),
      .tia_new       (tia_new),
      .tia_old       (tia_old),
      .cal_new       (cal_new),
      .cal_old       (cal_old),
      .rx_enable     (rx_enable),
      .flush         (flush),
      .commit_req    (commit_req),
      .commit_take   (commit_take),
      .commit_drained(commit_drained),
      .lut_wr        (lut_wr),
      .lut_rd        (lut_rd),
      .lut_ready     (lut_ready),
      .lut_addr      (),
      .lut_wdata     (),
      .lut_rdata     (lut_rdata),
      .tbl_wr        (),
      .tbl_rd        (),
      .tbl_addr      (),
      .tbl_wdata     (),
      .tbl_rdata     (tbl_rdata),
      .seq_busy      (seq_busy),
      .ev_frame_ok   (events[0]),
      .ev_hdr_err    (events[1]),
      .ev_llr_drop   (events[2]),
      .ev_rpt_discard(events[3]),
      .ev_false_alarm(events[4]),
      .ev_reject     (events[5]),
      .ev_no_stats   (events[6]),
      .ev_cand_drop  (events[7]),
      .ev_slip       (events[8]),
      .ev_insert     (events[9]),
      .sat_total     (sat_total),
      .sat_frame     (sat_frame),
      .gain_code     (gain_code),
      .background    (background),
      .ambient       (ambient),
      .sco_rate      (sco_rate),
      .fr_valid      (fr_valid),
      .fr_fine       (fr_fine),
      .fr_timestamp  (fr_timestamp),
      .irq           ()
  );

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // Requester rules of APB4
  reg                       setup_reg = 1'b0;
  reg                       waiting_reg = 1'b0;
  reg                       past_write_reg;
  reg [`PVL_APB_ADDR_W-1:0] past_addr_reg;
  reg [               31:0] past_wdata_reg;
  reg [                3:0] past_strb_reg;

  // The requester holds its access through a reset
  always @(posedge clk) begin
    setup_reg      <= psel && !penable;
    waiting_reg    <= psel && penable && !pready;
    past_write_reg <= pwrite;
    past_addr_reg  <= paddr;
    past_wdata_reg <= pwdata;
    past_strb_reg  <= pstrb;
  end

  always @(*) begin
    if (penable) assume (psel);
    if (started_reg && setup_reg) assume (psel && penable);
    if (started_reg && (setup_reg || waiting_reg)) begin
      assume (pwrite == past_write_reg && paddr == past_addr_reg);
      assume (pwdata == past_wdata_reg && pstrb == past_strb_reg);
    end
    if (started_reg && penable) assume (setup_reg || waiting_reg);
  end

  // Count the wait states of the access and the clocks the LUT holds it
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};

  reg                out_of_reset_reg = 1'b0;

  always @(posedge clk) begin
    out_of_reset_reg <= rst_n;
  end

  wire               access = rst_n && out_of_reset_reg && psel && penable;
  wire               window = (paddr[15:12] == 4'h4) || (paddr[15:10] == 6'b1000_00);
  reg  [COUNT_W-1:0] waits_reg = {COUNT_W{1'b0}};
  reg  [COUNT_W-1:0] holds_reg = {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!access || pready) begin
      waits_reg <= {COUNT_W{1'b0}};
      holds_reg <= {COUNT_W{1'b0}};
    end else begin
      if (waits_reg != COUNT_TOP) waits_reg <= waits_reg + 1'b1;
      if (holds_reg != COUNT_TOP && (lut_rd || lut_wr) && !lut_ready) holds_reg <= holds_reg + 1'b1;
    end
  end

  // Registers take no wait state, windows one, and a LUT read one more for each held clock
  always @(*) begin
    if (started_reg && access && paddr[1:0] == 2'b00 && !window) assert (pready);
    if (started_reg && access && !pready && holds_reg != COUNT_TOP) assert (waits_reg <= holds_reg);
    if (started_reg && pready) assert (access);
  end

`ifdef APB_EPOCH
  // Configuration of each epoch: the new one belongs to the current epoch
  // and the old one to the epoch before
  reg                      past_epoch_reg;
  reg [    `PVL_CFG_W-1:0] past_cfg_new_reg;
  reg [    `PVL_CFG_W-1:0] past_cfg_old_reg;
  reg [`PVL_TIA_BUS_W-1:0] past_tia_new_reg;
  reg [`PVL_TIA_BUS_W-1:0] past_tia_old_reg;
  reg [`PVL_CAL_BUS_W-1:0] past_cal_new_reg;
  reg [`PVL_CAL_BUS_W-1:0] past_cal_old_reg;
  reg                      past_take_reg = 1'b0;
  reg                      past_commit_reg = 1'b0;
  reg                      past_started_reg = 1'b0;
  reg                      draining_reg = 1'b0;
  wire                     swap = cfg_epoch != past_epoch_reg;

  always @(posedge clk) begin
    past_started_reg <= started_reg && rst_n;
    past_epoch_reg   <= cfg_epoch;
    past_cfg_new_reg <= cfg_new;
    past_cfg_old_reg <= cfg_old;
    past_tia_new_reg <= tia_new;
    past_tia_old_reg <= tia_old;
    past_cal_new_reg <= cal_new;
    past_cal_old_reg <= cal_old;
    past_take_reg    <= rst_n && ((commit_req && commit_take) || flush || !rx_enable);
    past_commit_reg  <= !flush && rx_enable;
    if (!rst_n || flush || !rx_enable || commit_drained) begin
      draining_reg <= 1'b0;
    end else if (swap && past_commit_reg) begin
      draining_reg <= 1'b1;
    end
  end

  // Swap only at a commit taken by the AFE, a flush or a disabled receiver,
  // never twice before the data of the epoch before have drained, and keep
  // the configuration of every epoch that may still be in flight
  always @(*) begin
    if (started_reg && rst_n && past_started_reg) begin
      if (swap) begin
        assert (past_take_reg);
        assert (!draining_reg);
        assert (cfg_old == past_cfg_new_reg && tia_old == past_tia_new_reg);
        assert (cal_old == past_cal_new_reg);
      end else begin
        assert (cfg_new == past_cfg_new_reg && cfg_old == past_cfg_old_reg);
        assert (tia_new == past_tia_new_reg && tia_old == past_tia_old_reg);
        assert (cal_new == past_cal_new_reg && cal_old == past_cal_old_reg);
      end
      if (draining_reg) assert (u_dut.pending_reg && u_dut.taken_reg);
    end
  end

`endif

endmodule
