// Statistics bank reuse proof harness
`include "pvl_defs.vh"

// Logarithm cut out: its value is free, its timing does not steer control
module pvl_stats_log #(
    parameter integer VALUE_W = 24,
    parameter integer LOG_W   = 14,
    parameter integer FLOAT   = 0
) (
    input  wire               clk,
    input  wire [VALUE_W-1:0] s_value,
    output wire [  LOG_W-1:0] m_log
);

  wire [LOG_W-1:0] free_log;

  assign m_log = free_log;

endmodule

// Interpolated logarithm cut out the same way
module pvl_stats_log_fine (
    input  wire        clk,
    input  wire [28:0] s_value,
    output wire [19:0] m_base,
    output wire [ 8:0] m_step
);

  wire [19:0] free_base;
  wire [ 8:0] free_step;

  assign m_base = free_base;
  assign m_step = free_step;

endmodule

// Bank RAMs cut out: read data is free, and a scrub ends at any time while it is requested
module pvl_stats_bank (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                s_acc_valid,
    input  wire                s_acc_bank,
    input  wire [`PVL_K_W-1:0] s_acc_k,
    input  wire [        37:0] s_acc_energy,
    input  wire                s_snr_valid,
    input  wire                s_snr_bank,
    input  wire [`PVL_K_W-1:0] s_snr_k,
    input  wire [        15:0] s_snr_value,
    input  wire                s_rd_valid,
    input  wire                s_rd_bank,
    input  wire [`PVL_K_W-1:0] s_rd_k,
    output wire                m_rd_touched,
    output wire [        28:0] m_rd_sum,
    output wire [        15:0] m_rd_snr,
    input  wire [         1:0] scrub_request,
    output wire [         1:0] scrub_done
);

  wire        free_touched;
  wire [28:0] free_sum;
  wire [15:0] free_snr;
  wire [ 1:0] free_done;

  assign m_rd_touched = free_touched;
  assign m_rd_sum     = free_sum;
  assign m_rd_snr     = free_snr;
  assign scrub_done   = free_done & scrub_request;

endmodule

module pvl_stats_formal #(
    parameter ACO_BUILD = 0
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       hdr_done,
    input wire                       hdr_ok,
    input wire [  `PVL_HDR_BITS-1:0] hdr_bits,
    input wire                       err_valid,
    input wire [       `PVL_K_W-1:0] err_k,
    input wire [               37:0] err_energy,
    input wire [    `PVL_STAG_W-1:0] err_tag,
    input wire                       eq_valid,
    input wire [       `PVL_K_W-1:0] eq_k,
    input wire [               15:0] eq_snr,
    input wire [    `PVL_STAG_W-1:0] eq_tag,
    input wire                       fr_valid,
    input wire [               15:0] fr_status,
    input wire [`PVL_TIMEBASE_W-1:0] fr_timestamp,
    input wire [   `PVL_INDEX_W-1:0] fr_boundary,
    input wire [               15:0] fr_fine,
    input wire [  `PVL_HDR_BITS-1:0] fr_header,
    input wire [    `PVL_GAIN_W-1:0] gain_code,
    input wire [               15:0] ambient,
    input wire [               15:0] sat_frame,
    input wire [               23:0] sco_rate,
    input wire                       ev_slip,
    input wire                       ev_insert,
    input wire                       m_rpt_tready
);

  wire        m_rpt_tvalid;
  wire        m_rpt_tlast;
  wire [63:0] m_rpt_tdata;
  wire [ 0:0] m_rpt_tuser;

  pvl_stats_report #(
      .ACO_BUILD(ACO_BUILD)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .hdr_done      (hdr_done),
      .hdr_ok        (hdr_ok),
      .hdr_bits      (hdr_bits),
      .err_valid     (err_valid),
      .err_k         (err_k),
      .err_energy    (err_energy),
      .err_tag       (err_tag),
      .eq_valid      (eq_valid),
      .eq_k          (eq_k),
      .eq_snr        (eq_snr),
      .eq_tag        (eq_tag),
      .fr_valid      (fr_valid),
      .fr_status     (fr_status),
      .fr_timestamp  (fr_timestamp),
      .fr_boundary   (fr_boundary),
      .fr_fine       (fr_fine),
      .fr_header     (fr_header),
      .gain_code     (gain_code),
      .ambient       (ambient),
      .sat_frame     (sat_frame),
      .sco_rate      (sco_rate),
      .ev_slip       (ev_slip),
      .ev_insert     (ev_insert),
      .m_rpt_tdata   (m_rpt_tdata),
      .m_rpt_tuser   (m_rpt_tuser),
      .m_rpt_tlast   (m_rpt_tlast),
      .m_rpt_tvalid  (m_rpt_tvalid),
      .m_rpt_tready  (m_rpt_tready),
      .ev_rpt_discard(),
      .ev_no_stats   (),
      .rpt_idle      ()
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Ghost owner of each bank: none, a collecting frame or a report
  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_FRAME = 2'd1;
  localparam [1:0] OWN_REPORT = 2'd2;

  reg  [1:0] owner_reg        [0:1];
  wire       claim = hdr_done && hdr_ok && !flush;
  wire       claim_bank = u_dut.free_bank;
  wire       claim_any = u_dut.any_free;
  wire       collect_valid = u_dut.collect_valid_reg;
  wire       collect_bank = u_dut.collect_bank_reg;
  wire       holds = fr_status[`PVL_ST_HDR_OK] && !fr_status[`PVL_ST_ABORTED] && collect_valid;
  wire       last_taken = m_rpt_tvalid && m_rpt_tready && m_rpt_tlast && u_dut.out_release_reg;
  wire       discard = u_dut.cap_discard && u_dut.cap_desc_reg[u_dut.D_HAS_BANK];
  wire       discard_bank = u_dut.cap_desc_reg[u_dut.D_BANK];
  wire       report_read = u_dut.u_bank.s_rd_valid;
  wire       report_read_bank = u_dut.u_bank.s_rd_bank;

  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg[0] <= OWN_NONE;
      owner_reg[1] <= OWN_NONE;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (fr_valid && collect_valid && collect_bank == b) begin
          owner_reg[b] <= holds ? OWN_REPORT : OWN_NONE;
        end
        if (claim && collect_valid && !fr_valid && collect_bank == b) owner_reg[b] <= OWN_NONE;
        if (claim && claim_any && claim_bank == b) owner_reg[b] <= OWN_FRAME;
        if (discard && discard_bank == b) owner_reg[b] <= OWN_NONE;
        if (last_taken && u_dut.out_bank_reg == b) owner_reg[b] <= OWN_NONE;
        if (flush) owner_reg[b] <= OWN_NONE;
      end
    end
  end

  // Claim only a bank that nobody owns, scrub only such a bank, and read a
  // bank for a report only while that report owns it
  always @(*) begin
    if (rst_n && started_reg) begin
      if (claim && claim_any) assert (owner_reg[claim_bank] == OWN_NONE);
      if (u_dut.bank_state_reg[0] == 2'd0) assert (owner_reg[0] == OWN_NONE);
      if (u_dut.bank_state_reg[1] == 2'd0) assert (owner_reg[1] == OWN_NONE);
      if (report_read) assert (owner_reg[report_read_bank] == OWN_REPORT);
      if (report_read) assert (u_dut.bank_state_reg[report_read_bank] == 2'd3);
      if (last_taken) assert (owner_reg[u_dut.out_bank_reg] == OWN_REPORT);
    end
  end

  // Tie each owner to the bank state, and each bank a report holds to the
  // one place its report waits in
  wire [3:0] holder_0;
  wire [3:0] holder_1;
  wire       cap_holds = u_dut.cap_valid_reg && u_dut.cap_desc_reg[u_dut.D_HAS_BANK];
  wire       queue_holds = u_dut.queue_valid_reg && u_dut.queue_desc_reg[u_dut.D_HAS_BANK];
  wire       send_holds = u_dut.send_valid_reg && u_dut.send_desc_reg[u_dut.D_HAS_BANK];
  wire       out_holds = (u_dut.next_valid_reg && u_dut.next_release_reg)
      || (u_dut.out_valid_reg && u_dut.out_release_reg);
  wire       out_bank = (u_dut.out_valid_reg && u_dut.out_release_reg) ? u_dut.out_bank_reg
      : u_dut.next_bank_reg;

  assign holder_0 = {
    cap_holds && !u_dut.cap_desc_reg[u_dut.D_BANK],
    queue_holds && !u_dut.queue_desc_reg[u_dut.D_BANK],
    send_holds && !u_dut.send_desc_reg[u_dut.D_BANK],
    out_holds && !out_bank
  };
  assign holder_1 = {
    cap_holds && u_dut.cap_desc_reg[u_dut.D_BANK],
    queue_holds && u_dut.queue_desc_reg[u_dut.D_BANK],
    send_holds && u_dut.send_desc_reg[u_dut.D_BANK],
    out_holds && out_bank
  };

  function automatic at_most_one(input [3:0] bits);
    at_most_one = (bits & (bits - 4'd1)) == 4'd0;
  endfunction

  always @(*) begin
    if (rst_n && started_reg) begin
      assert ((owner_reg[0] == OWN_REPORT) == (u_dut.bank_state_reg[0] == 2'd3));
      assert ((owner_reg[1] == OWN_REPORT) == (u_dut.bank_state_reg[1] == 2'd3));
      assert ((owner_reg[0] == OWN_FRAME) == (u_dut.bank_state_reg[0] == 2'd2));
      assert ((owner_reg[1] == OWN_FRAME) == (u_dut.bank_state_reg[1] == 2'd2));
      if (collect_valid) assert (owner_reg[collect_bank] == OWN_FRAME);
      assert (at_most_one(holder_0) && at_most_one(holder_1));
      if (holder_0 != 4'd0) assert (owner_reg[0] == OWN_REPORT);
      if (holder_1 != 4'd0) assert (owner_reg[1] == OWN_REPORT);
      if (u_dut.scan_busy || u_dut.build_busy_reg) assert (u_dut.send_valid_reg);
    end
  end

endmodule
