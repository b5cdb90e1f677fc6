// FFT stream checker
`include "pvl_defs.vh"

module pvl_fft_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   s_valid,
    input wire                   s_first,
    input wire                   s_last,
    input wire                   m_valid,
    input wire [   `PVL_K_W-1:0] m_k,
    input wire                   m_pilot,
    input wire                   m_first,
    input wire                   m_last,
    input wire [`PVL_STAG_W-1:0] m_tag,
    input wire                   in_valid_reg,
    input wire                   in_first_reg,
    input wire [            9:0] in_count_reg,
    input wire                   tag_push,
    input wire                   tag_pop,
    input wire [            2:0] tag_count_reg,
    input wire                   block_end,
    input wire                   head_has_bins,
    input wire                   busy,
    input wire                   store_valid_reg,
    input wire                   store_bank,
    input wire                   read_valid,
    input wire                   read_bank_reg
);

  localparam PILOT_GAP = 64;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A flush acts in the clock after it is sampled, so the state seen in the
  // flush clock is still the state before it and every single-clock check
  // holds there too. A check of the next clock excludes a flush in its first
  // clock, and one that reaches further is disabled by a flush, which ends
  // the pass.

  // Input bodies are whole
  reg [10:0] seen_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seen_reg <= 11'd0;
    end else if (s_valid) begin
      seen_reg <= s_first ? 11'd1 : seen_reg + 11'd1;
    end
  end

  a_first_at_start :
  assert property (s_valid && s_first |-> seen_reg == 11'd0 || seen_reg == 11'd1024)
  else $error("pvl_fft: s_first before the previous body ended");

  a_last_at_end :
  assert property (s_valid && s_last |-> !s_first && seen_reg == 11'd1023)
  else $error("pvl_fft: s_last not on sample 1023");

  a_count_matches :
  assert property (in_valid_reg && in_first_reg |-> in_count_reg == 10'd0)
  else $error("pvl_fft: sample count out of step with s_first");

  a_no_unknown_input :
  assert property (s_valid |-> !$isunknown({s_first, s_last}))
  else $error("pvl_fft: unknown input control");

  // Symbol bookkeeping
  a_tag_queue_room :
  assert property (tag_push && !tag_pop |-> tag_count_reg < 3'd4)
  else $error("pvl_fft: more than four symbols in the pipeline");

  a_pass_not_busy :
  assert property (block_end && head_has_bins |-> !busy)
  else $error("pvl_fft: a symbol completed while the previous pass was still running");

  // Output order and cadence
  a_no_unknown_output :
  assert property (m_valid |-> !$isunknown({m_k, m_pilot, m_first, m_last, m_tag}))
  else $error("pvl_fft: unknown output control");

  a_first_is_pilot :
  assert property (m_valid && m_first |-> m_pilot && m_k == 9'd17)
  else $error("pvl_fft: m_first not on pilot 17");

  a_pilot_run :
  assert property (m_valid && !flush && m_pilot && m_k != 9'd497 |=> m_valid && m_pilot && m_k == $past(
      m_k
  ) + 9'd32)
  else $error("pvl_fft: pilot bins not consecutive");

  a_pilot_gap :
  assert property (disable iff (!rst_n || flush) m_valid && !flush && m_pilot && m_k == 9'd497 |=> (!m_valid) [* PILOT_GAP] ##1 (m_valid && !m_pilot && m_k == 9'd1))
  else $error("pvl_fft: data did not start 64 clocks after the last pilot");

  a_data_group :
  assert property (m_valid && !flush && !m_pilot && m_k[1:0] != 2'd0 && m_k != 9'd511 |=> m_valid && !m_pilot
      && m_k == $past(
      m_k
  ) + 9'd1)
  else $error("pvl_fft: four-in-five cadence broken inside a group");

  a_data_idle :
  assert property (disable iff (!rst_n || flush) m_valid && !flush && !m_pilot && m_k[1:0] == 2'd0 |=> !m_valid ##1 (m_valid && !m_pilot && m_k == $past(
      m_k, 2
  ) + 9'd1))
  else $error("pvl_fft: four-in-five cadence broken between groups");

  a_last_bin :
  assert property (m_valid |-> m_last == (!m_pilot && m_k == 9'd511))
  else $error("pvl_fft: m_last not on k = 511");

  // A flush ends the pass and forgets every symbol in the pipeline, so no bin
  // leaves before a whole new body has come in
  a_flush_ends_pass :
  assert property (flush |=> !m_valid [* 1024])
  else $error("pvl_fft: bin left within 1024 clocks of a flush");

  a_tag_steady :
  assert property (m_valid && !flush && !m_last |=> m_tag == $past(m_tag))
  else $error("pvl_fft: tag changed within a pass");

  // The reorder bank being read is never written
  a_bank_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(store_valid_reg && read_valid && store_bank == read_bank_reg))
  else $error("pvl_fft: reorder bank read and written in the same clock");

  c_pass_done :
  cover property (m_valid && m_last);

endmodule

bind pvl_fft pvl_fft_checker u_pvl_fft_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .s_valid        (s_valid),
    .s_first        (s_first),
    .s_last         (s_last),
    .m_valid        (m_valid),
    .m_k            (m_k),
    .m_pilot        (m_pilot),
    .m_first        (m_first),
    .m_last         (m_last),
    .m_tag          (m_tag),
    .in_valid_reg   (in_valid_reg),
    .in_first_reg   (in_first_reg),
    .in_count_reg   (in_count_reg),
    .tag_push       (tag_push),
    .tag_pop        (tag_pop),
    .tag_count_reg  (tag_count_reg),
    .block_end      (block_end),
    .head_has_bins  (head_has_bins),
    .busy           (busy),
    .store_valid_reg(store_valid_reg),
    .store_bank     (store_bank),
    .read_valid     (read_valid),
    .read_bank_reg  (read_bank_reg)
);
