// Pilot value probe

// Pass every raw pilot gain and slope that the channel estimator gives to the testbench
module tb_pilot_probe (
    input logic        clk,
    input logic        rst_n,
    input logic        pg_valid,
    input logic [15:0] pg_gain_re,
    input logic [15:0] pg_gain_im,
    input logic [15:0] pg_slope
);

  // Stay silent under +no_pilot_probe, which the coverage run passes to the tests that
  // do not name this probe, because its build holds every probe
  bit enabled;

  initial enabled = !$test$plusargs("no_pilot_probe");

  always @(posedge clk) begin
    if (enabled && rst_n && pg_valid)
      tb_top.note_pilot_values(int'($signed(pg_gain_re)), int'($signed(pg_gain_im)),
                               int'($signed(pg_slope)));
  end

endmodule

bind pvl_symbol_path tb_pilot_probe u_pilot_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .pg_valid  (pg_valid),
    .pg_gain_re(pg_gain_re),
    .pg_gain_im(pg_gain_im),
    .pg_slope  (pg_slope)
);
