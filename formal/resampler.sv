// Resampler sample count proof harness
`include "pvl_defs.vh"

// Interpolator cut out: its valid pipeline is that of pvl_farrow, its sample is free
module pvl_farrow (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       s_valid,
    input  wire [9*`PVL_SAMPLE_W-1:0] s_taps,
    input  wire [               23:0] s_rate,
    input  wire [                9:0] s_position,
    output wire                       m_valid,
    output wire [  `PVL_SAMPLE_W-1:0] m_sample
);

  localparam integer LATENCY = 16;

  reg  [      LATENCY-1:0] valid_reg;
  wire [`PVL_SAMPLE_W-1:0] free_sample;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  assign m_valid  = valid_reg[LATENCY-1];
  assign m_sample = free_sample;

endmodule

module pvl_resampler_formal (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     flush,
    input wire [   `PVL_CFG_W-1:0] cfg_new,
    input wire [   `PVL_CFG_W-1:0] cfg_old,
    input wire                     cfg_epoch,
    input wire                     s_valid,
    input wire [`PVL_SAMPLE_W-1:0] s_sample,
    input wire [ `PVL_INDEX_W-1:0] s_index,
    input wire                     s_epoch,
    input wire [ `PVL_CYCLE_W-1:0] cycle_count,
    input wire                     frame_start,
    input wire [ `PVL_INDEX_W-1:0] frame_boundary,
    input wire [              1:0] frame_id,
    input wire                     hdr_done,
    input wire                     hdr_ok,
    input wire [`PVL_HDR_BITS-1:0] hdr_bits,
    input wire                     rs_stop,
    input wire                     sco_valid,
    input wire [             23:0] sco_phase,
    input wire [             23:0] sco_rate
);

  localparam [10:0] BODY = 11'd1024;
  localparam [10:0] CP = 11'd64;

  wire                     m_valid;
  wire                     m_first;
  wire                     m_last;
  wire                     ev_slip;
  wire                     ev_insert;
  wire [  `PVL_STAG_W-1:0] m_tag;

  pvl_resampler u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cfg_new       (cfg_new),
      .cfg_old       (cfg_old),
      .cfg_epoch     (cfg_epoch),
      .s_valid       (s_valid),
      .s_sample      (s_sample),
      .s_index       (s_index),
      .s_epoch       (s_epoch),
      .cycle_count   (cycle_count),
      .frame_start   (frame_start),
      .frame_boundary(frame_boundary),
      .frame_id      (frame_id),
      .hdr_done      (hdr_done),
      .hdr_ok        (hdr_ok),
      .hdr_bits      (hdr_bits),
      .rs_stop       (rs_stop),
      .sco_valid     (sco_valid),
      .sco_phase     (sco_phase),
      .sco_rate      (sco_rate),
      .m_valid       (m_valid),
      .m_sample      (),
      .m_first       (m_first),
      .m_last        (m_last),
      .m_tag         (m_tag),
      .ev_slip       (ev_slip),
      .ev_insert     (ev_insert)
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Input samples, counted as the unit takes them
  wire taken = u_dut.in_valid_reg;

  // Count the input samples from the first body sample of a symbol, and
  // check the count when the next symbol of the frame begins
  localparam integer LATENCY = 18;
  localparam [11:0] SPAN = 12'd1088;

  reg        counting_reg = 1'b0;
  reg [11:0] since_reg = 12'd0;
  wire       begin_body = u_dut.begin_body;
  wire       in_gap = u_dut.state_reg == 3'd4;
  wire       in_body = u_dut.state_reg == 3'd5;
  wire       slip = u_dut.pending_slip_reg;
  wire       insert = u_dut.pending_insert_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || !(in_gap || in_body)) begin
      counting_reg <= 1'b0;
      since_reg    <= 12'd0;
    end else if (begin_body) begin
      counting_reg <= 1'b1;
      since_reg    <= 12'd1;
    end else if (taken && counting_reg && since_reg != 12'hFFF) begin
      since_reg <= since_reg + 12'd1;
    end
  end

  // Follow each symbol start and its reported slip or insert to the output
  reg [LATENCY-1:0] begin_history_reg = {LATENCY{1'b0}};
  reg [LATENCY-1:0] slip_history_reg = {LATENCY{1'b0}};
  reg [LATENCY-1:0] insert_history_reg = {LATENCY{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      begin_history_reg  <= {LATENCY{1'b0}};
      slip_history_reg   <= {LATENCY{1'b0}};
      insert_history_reg <= {LATENCY{1'b0}};
    end else begin
      begin_history_reg  <= {begin_history_reg[LATENCY-2:0], begin_body};
      slip_history_reg   <= {slip_history_reg[LATENCY-2:0], begin_body && slip};
      insert_history_reg <= {insert_history_reg[LATENCY-2:0], begin_body && insert};
    end
  end

  // The next symbol of a frame begins 1,024 plus 64 samples after the one
  // before, one more with a slip and one fewer with an insert, and each
  // symbol leaves with the slip or insert it began with
  wire [11:0] cp_now = 12'd64 + {11'd0, slip} - {11'd0, insert};

  always @(*) begin
    if (rst_n && started_reg) begin
      if (begin_body && counting_reg) assert (since_reg == BODY + cp_now);
      if (in_body && counting_reg) assert (since_reg == {2'b00, u_dut.position_reg});
      if (in_body) assert (!slip && !insert);
      if (counting_reg) assert (since_reg <= BODY + 12'd65);
      if (in_gap && counting_reg) begin
        assert (u_dut.gap_count_reg <= 11'd65);
        assert (since_reg + {1'b0, u_dut.gap_count_reg} == BODY + cp_now);
        assert (!(slip && insert));
      end
      if (ev_slip || ev_insert) assert (m_valid && m_first);
      if (ev_slip) assert (!ev_insert);
      assert ((m_valid && m_first) == begin_history_reg[LATENCY-1]);
      assert (ev_slip == slip_history_reg[LATENCY-1]);
      assert (ev_insert == insert_history_reg[LATENCY-1]);
    end
  end

  // Tie the followed starts to the unit's own delay line, stage by stage
  integer stage;

  always @(*) begin
    if (rst_n && started_reg) begin
      assert (begin_history_reg[0] == (u_dut.t1_valid_reg && u_dut.t1_first_reg));
      assert (slip_history_reg[0] == (u_dut.t1_valid_reg && u_dut.t1_slip_reg));
      assert (insert_history_reg[0] == (u_dut.t1_valid_reg && u_dut.t1_insert_reg));
      assert ((u_dut.slip_delay_reg & ~u_dut.first_delay_reg & u_dut.u_farrow.valid_reg) == 0);
      assert ((u_dut.insert_delay_reg & ~u_dut.first_delay_reg & u_dut.u_farrow.valid_reg) == 0);
      assert ((u_dut.insert_delay_reg & u_dut.slip_delay_reg & u_dut.u_farrow.valid_reg) == 0);
      assert (!(u_dut.t1_valid_reg && u_dut.t1_slip_reg && u_dut.t1_insert_reg));
      assert (!(u_dut.out_slip_reg && u_dut.out_insert_reg));
      assert (!(slip && insert));
      assert (!(u_dut.next_slip_reg && u_dut.next_insert_reg));
      for (stage = 1; stage < LATENCY - 1; stage = stage + 1) begin
        assert (begin_history_reg[stage]
            == (u_dut.u_farrow.valid_reg[stage-1] && u_dut.first_delay_reg[stage-1]));
        assert (slip_history_reg[stage]
            == (u_dut.u_farrow.valid_reg[stage-1] && u_dut.slip_delay_reg[stage-1]));
        assert (insert_history_reg[stage]
            == (u_dut.u_farrow.valid_reg[stage-1] && u_dut.insert_delay_reg[stage-1]));
      end
    end
  end

endmodule
