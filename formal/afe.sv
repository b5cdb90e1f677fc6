// AFE front epoch tag proof harness
`include "pvl_defs.vh"

module pvl_afe_formal (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      flush,
    input wire                      rx_enable,
    input wire [    `PVL_ADC_W-1:0] s_adc_data,
    input wire                      s_adc_valid,
    input wire [    `PVL_CFG_W-1:0] cfg_new,
    input wire [    `PVL_CFG_W-1:0] cfg_old,
    input wire                      cfg_epoch,
    input wire [`PVL_TIA_BUS_W-1:0] tia_new,
    input wire [`PVL_TIA_BUS_W-1:0] tia_old,
    input wire                      commit_req,
    input wire                      gap_open,
    input wire                      frame_start,
    input wire [  `PVL_INDEX_W-1:0] frame_boundary,
    input wire                      frame_end,
    input wire [  `PVL_INDEX_W-1:0] frame_end_index
);

  localparam LATENCY = `PVL_LAT_AFE;
  localparam DET_LATENCY = LATENCY + 2;

  wire commit_take;
  wire afe_valid;
  wire afe_epoch;
  wire det_valid;
  wire det_epoch;

  pvl_afe_front u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .rx_enable         (rx_enable),
      .s_adc_data        (s_adc_data),
      .s_adc_valid       (s_adc_valid),
      .m_gain_code       (),
      .m_gain_apply      (),
      .cfg_new           (cfg_new),
      .cfg_old           (cfg_old),
      .cfg_epoch         (cfg_epoch),
      .tia_new           (tia_new),
      .tia_old           (tia_old),
      .commit_req        (commit_req),
      .commit_take       (commit_take),
      .gap_open          (gap_open),
      .frame_start       (frame_start),
      .frame_boundary    (frame_boundary),
      .frame_end         (frame_end),
      .frame_end_index   (frame_end_index),
      .afe_valid         (afe_valid),
      .afe_sample        (),
      .afe_index         (),
      .afe_epoch         (afe_epoch),
      .det_valid         (det_valid),
      .det_sample        (),
      .det_index         (),
      .det_epoch         (det_epoch),
      .gain_settled_index(),
      .lutp_valid        (),
      .lutp_index        (),
      .lutp_background   (),
      .lutp_fine_gain    (),
      .cycle_count       (),
      .sat_total         (),
      .sat_frame         (),
      .background        (),
      .ambient           ()
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Delay each clock's accepted sample and the epoch it must carry: the
  // configuration epoch, or the new one on the sample that takes a commit
  reg [DET_LATENCY:1] taken_reg = {DET_LATENCY{1'b0}};
  reg [DET_LATENCY:1] epoch_reg;
  wire                taken = rst_n && u_dut.accept;
  integer             stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= {DET_LATENCY{1'b0}};
    end else begin
      taken_reg[1] <= taken;
      for (stage = 2; stage <= DET_LATENCY; stage = stage + 1) taken_reg[stage] <= taken_reg[stage-1];
    end
    epoch_reg[1] <= cfg_epoch ^ commit_take;
    for (stage = 2; stage <= DET_LATENCY; stage = stage + 1) epoch_reg[stage] <= epoch_reg[stage-1];
  end

  // Every accepted sample leaves the AFE output LATENCY clocks later and the
  // detection output two clocks after that, each with the epoch of its
  // acceptance clock, and a commit is taken only on an accepted sample in a gap
  always @(*) begin
    if (rst_n && started_reg) begin
      assert (!commit_take || (taken && commit_req && gap_open));
      assert (afe_valid == taken_reg[LATENCY] && det_valid == taken_reg[DET_LATENCY]);
      if (afe_valid) assert (afe_epoch == epoch_reg[LATENCY]);
      if (det_valid) assert (det_epoch == epoch_reg[DET_LATENCY]);
    end
  end

endmodule
