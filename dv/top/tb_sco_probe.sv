// SCO loop error probe

// Pass every pilot timing error that reaches the loop to the testbench
module tb_sco_probe (
    input logic        clk,
    input logic        rst_n,
    input logic        sco_err_valid,
    input logic [15:0] sco_err
);

  // Stay silent under +no_sco_probe, which the coverage run passes to the tests that
  // do not name this probe, because its build holds every probe
  bit enabled;

  initial enabled = !$test$plusargs("no_sco_probe");

  always @(posedge clk) begin
    if (enabled && rst_n && sco_err_valid) tb_top.note_sco_error(int'($signed(sco_err)));
  end

endmodule

bind pvl_sco tb_sco_probe u_sco_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .sco_err_valid(sco_err_valid),
    .sco_err      (sco_err)
);
