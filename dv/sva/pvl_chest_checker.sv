// Channel estimation checker
`include "pvl_defs.vh"

module pvl_chest_checker (
    input wire                clk,
    input wire                rst_n,
    input wire                flush,
    input wire                forward_bin,
    input wire                angles_valid,
    input wire                pass_done,
    input wire                pilot_bin,
    input wire                in_data,
    input wire                in_header,
    input wire                first_pilot,
    input wire                frame_start,
    input wire                m_valid,
    input wire [`PVL_K_W-1:0] m_k,
    input wire                m_first,
    input wire                m_last,
    input wire [        15:0] m_h_re,
    input wire [        15:0] m_h_im,
    input wire [        15:0] m_noise,
    input wire                pg_valid,
    input wire [        15:0] pg_gain_re,
    input wire [        15:0] pg_gain_im,
    input wire [        15:0] pg_slope,
    input wire                sco_err_valid,
    input wire [        15:0] sco_err,
    input wire                sco_init_valid,
    input wire [        23:0] sco_init_rate,
    input wire                fine_valid,
    input wire [        15:0] fine_offset,
    input wire [        15:0] fine_rate
);

  localparam FORWARD_LATENCY = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Pilot estimate ahead of the data
  reg pilot_ready_reg;
  reg [`PVL_K_W-1:0] next_k_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pilot_ready_reg <= 1'b0;
      next_k_reg      <= 9'd1;
    end else begin
      if (pg_valid) pilot_ready_reg <= 1'b1;
      else if (m_valid && m_first) pilot_ready_reg <= 1'b0;
      if (m_valid) next_k_reg <= m_last ? 9'd1 : m_k + 9'd1;
    end
  end

  a_pilot_before_data :
  assert property (m_valid && m_first |-> pilot_ready_reg)
  else $error("pvl_chest: first data bin forwarded before the pilot estimate of its symbol");

  a_pilot_not_late :
  assert property (pg_valid |-> !(m_valid && m_first))
  else $error("pvl_chest: pilot estimate in the clock of the first data bin");

  // Forwarded bins in order
  a_k_order :
  assert property (m_valid |-> m_k == next_k_reg)
  else $error("pvl_chest: forwarded k=%0d, expected %0d", m_k, next_k_reg);

  a_markers :
  assert property (m_valid |-> (m_first == (m_k == 9'd1)) && (m_last == (m_k == 9'd511)))
  else $error("pvl_chest: first or last marker off k=1 or k=511");

  a_forward_latency :
  assert property (forward_bin ##1 (!flush) [* FORWARD_LATENCY] |-> m_valid)
  else $error("pvl_chest: bin did not leave after %0d clocks", FORWARD_LATENCY);

  // A bin presented with flush is never taken
  a_flush_ignores_bin :
  assert property (flush |-> !forward_bin && !pilot_bin)
  else $error("pvl_chest: bin taken in the clock of a flush");

  a_no_extra :
  assert property (m_valid |-> $past(forward_bin, FORWARD_LATENCY))
  else $error("pvl_chest: output without an accepted bin %0d clocks earlier", FORWARD_LATENCY);

  // Timing error follows the pilot estimate
  a_sco_err_valid :
  assert property (sco_err_valid == pg_valid)
  else $error("pvl_chest: sco_err_valid does not match pg_valid");

  a_sco_err :
  assert property (pg_valid |-> sco_err == pg_slope)
  else $error("pvl_chest: sco_err does not match pg_slope");

  // Second pass ends before the first data symbol
  reg pass_active_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) pass_active_reg <= 1'b0;
    else if (angles_valid) pass_active_reg <= 1'b1;
    else if (pass_done) pass_active_reg <= 1'b0;
  end

  a_pass_before_data :
  assert property (pilot_bin && in_data |-> !pass_active_reg)
  else $error("pvl_chest: data pilots arrived before the second pass ended");

  // Header pilots measured once the channel is written, predicted before
  reg written_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) written_reg <= 1'b0;
    else if (frame_start) written_reg <= 1'b0;
    else if (pass_done) written_reg <= 1'b1;
  end

  a_header_predicted :
  assert property (disable iff (!rst_n || flush)
                   pilot_bin && in_header && first_pilot && !written_reg |-> ##6 pg_valid)
  else $error("pvl_chest: no predicted header estimate 6 clocks after its first pilot");

  a_header_measured :
  assert property (pilot_bin && in_header && first_pilot && written_reg |-> ##1 (!pg_valid) [* 20])
  else $error("pvl_chest: header estimate predicted although the channel was written");

  // A flush returns the estimator to idle and abandons any pass, so no
  // estimate, rate or fit of a pass from before it follows
  a_flush_abandons :
  assert property (flush |=> (!pg_valid && !sco_init_valid && !fine_valid) [* 64])
  else $error("pvl_chest: estimate of a pass from before a flush left after it");

  // Known values on every output
  a_known :
  assert property (m_valid |-> !$isunknown({m_h_re, m_h_im, m_noise}))
  else $error("pvl_chest: unknown channel forwarded");

  a_pilot_known :
  assert property (pg_valid |-> !$isunknown({pg_gain_re, pg_gain_im, pg_slope}))
  else $error("pvl_chest: unknown pilot estimate");

  a_rate_known :
  assert property (sco_init_valid |-> !$isunknown(sco_init_rate))
  else $error("pvl_chest: unknown initial rate");

  a_fine_known :
  assert property (fine_valid |-> !$isunknown(fine_offset))
  else $error("pvl_chest: unknown fine offset");

  a_fine_rate_known :
  assert property (fine_valid |-> !$isunknown(fine_rate))
  else $error("pvl_chest: unknown fit rate");

endmodule

bind pvl_chest pvl_chest_checker u_pvl_chest_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .forward_bin   (forward_bin),
    .angles_valid  (angles_valid),
    .pass_done     (pass_done),
    .pilot_bin     (pilot_bin),
    .in_data       (in_data),
    .in_header     (in_header),
    .first_pilot   (s_first),
    .frame_start   (train_bin && in_train1 && s_k == 9'd1),
    .m_valid       (m_valid),
    .m_k           (m_k),
    .m_first       (m_first),
    .m_last        (m_last),
    .m_h_re        (m_h_re),
    .m_h_im        (m_h_im),
    .m_noise       (m_noise),
    .pg_valid      (pg_valid),
    .pg_gain_re    (pg_gain_re),
    .pg_gain_im    (pg_gain_im),
    .pg_slope      (pg_slope),
    .sco_err_valid (sco_err_valid),
    .sco_err       (sco_err),
    .sco_init_valid(sco_init_valid),
    .sco_init_rate (sco_init_rate),
    .fine_valid    (fine_valid),
    .fine_offset   (fine_offset),
    .fine_rate     (fine_rate)
);

// Second-pass checker
module pvl_chest_pass_checker (
    input wire                clk,
    input wire                rst_n,
    input wire                flush,
    input wire                s_start,
    input wire                m_done,
    input wire                issue,
    input wire                bin_valid,
    input wire [`PVL_K_W-1:0] bin_k,
    input wire                smooth_in_valid,
    input wire                smooth_advance,
    input wire                ram_wr_en,
    input wire [        16:0] slope_free_re,
    input wire [        16:0] slope_free_im,
    input wire                ls_negative,
    input wire [        15:0] ls_re,
    input wire [        15:0] ls_im
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Bins leave the delay RAM in the order they were issued
  a_bin_order :
  assert property (bin_valid && $past(bin_valid) |-> bin_k == $past(bin_k) + 9'd1)
  else $error("pvl_chest_pass: bin k=%0d after k=%0d at the kernel output", bin_k, $past(bin_k));

  a_first_bin :
  assert property (bin_valid && !$past(bin_valid) |-> bin_k == 9'd1)
  else $error("pvl_chest_pass: first bin of a pass at the kernel output is k=%0d", bin_k);

  // The smoothing window takes a bin only on an advance
  a_smooth_advance :
  assert property (smooth_in_valid |-> smooth_advance)
  else $error("pvl_chest_pass: bin offered to the smoothing without an advance");

  // Every bin is read once and every pass ends once
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) busy_reg <= 1'b0;
    else if (s_start) busy_reg <= 1'b1;
    else if (m_done) busy_reg <= 1'b0;
  end

  a_done_once :
  assert property (m_done |-> busy_reg)
  else $error("pvl_chest_pass: end of a pass that was not started");

  a_issue_in_pass :
  assert property (issue |-> busy_reg)
  else $error("pvl_chest_pass: RAM read outside a pass");

  a_write_in_pass :
  assert property (ram_wr_en |-> busy_reg)
  else $error("pvl_chest_pass: channel RAM written outside a pass");

  // LS estimate Hd = sat16(X[k] rnd(S, 1)) of the channel estimation section
  function automatic logic [15:0] ls_value(input logic [16:0] sum, input logic negative);
    longint value;
    value = (longint'($signed(sum)) + 1) >>> 1;
    if (negative) value = -value;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return value[15:0];
  endfunction

  a_ls_estimate :
  assert property (!$isunknown({$past(slope_free_re), $past(slope_free_im), $past(ls_negative)}) |->
      ls_re == ls_value($past(slope_free_re), $past(ls_negative)) &&
      ls_im == ls_value($past(slope_free_im), $past(ls_negative)))
  else $error("pvl_chest_pass: LS estimate %0d %0d, expected %0d %0d", $signed(ls_re), $signed(ls_im),
              $signed(ls_value($past(slope_free_re), $past(ls_negative))),
              $signed(ls_value($past(slope_free_im), $past(ls_negative))));

endmodule

bind pvl_chest_pass pvl_chest_pass_checker u_pvl_chest_pass_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .s_start        (s_start),
    .m_done         (m_done),
    .issue          (issue),
    .bin_valid      (front_valid_reg[FRONT_LAT-1]),
    .bin_k          (hold_k_reg[HOLD_LAT-1]),
    .smooth_in_valid(smooth_in_valid),
    .smooth_advance (smooth_advance),
    .ram_wr_en      (ram_wr_en),
    .slope_free_re  (slope_free_re),
    .slope_free_im  (slope_free_im),
    .ls_negative    (hold_negative_reg[HOLD_LAT-2]),
    .ls_re          (ls_re_reg),
    .ls_im          (ls_im_reg)
);

// Leakage kernel checker
module pvl_chest_leak_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        flush,
    input wire        s_last,
    input wire [14:0] s_p_re,
    input wire [14:0] s_p_im,
    input wire        mirror_take,
    input wire        mirror_use,
    input wire [ 6:0] mirror_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The mirror follows the last bin with sources 513 to 607, unless a flush
  // ends the pass
  a_mirror_length :
  assert property (disable iff (!rst_n || flush) s_last |=> mirror_take [* 95] ##1 !mirror_take)
  else $error("pvl_chest_leak: mirrored sources do not follow the last bin for 95 clocks");

  // A mirrored source only ever replaces the zeros after a pass
  a_mirror_free_slot :
  assert property (mirror_use |-> s_p_re == 15'd0 && s_p_im == 15'd0 && !s_last)
  else $error("pvl_chest_leak: mirrored source meets a live source");

  // The mirror count stops one past its last source, so the read at line
  // position 2 x count never passes the 193-entry line
  a_mirror_count_range :
  assert property (mirror_count <= 7'd95)
  else $error("pvl_chest_leak: mirror count %0d above 95", mirror_count);

  a_mirror_count_taken :
  assert property (mirror_take |-> mirror_count <= 7'd94)
  else $error("pvl_chest_leak: mirrored source read at count %0d", mirror_count);

endmodule

bind pvl_chest_leak pvl_chest_leak_checker u_pvl_chest_leak_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .s_last      (s_last),
    .s_p_re      (s_p_re),
    .s_p_im      (s_p_im),
    .mirror_take (mirror_take_reg),
    .mirror_use  (mirror_use_reg),
    .mirror_count(mirror_count_reg)
);
