// Sine and cosine unit test
module tb_sincos;

  import "DPI-C" function int model_sincos(input int angle);

  localparam real ERROR_BOUND = 0.7;
  localparam real PI = 3.14159265358979323846;
  localparam int WATCHDOG_CYCLES = 1_000_000;

`include "tb_random.svh"

  logic clk = 1'b0;
  logic [15:0] angle = '0;
  logic [15:0] sin;
  logic [15:0] cos;

  always #1 clk = ~clk;

  pvl_sincos dut (
      .clk  (clk),
      .angle(angle),
      .sin  (sin),
      .cos  (cos)
  );

  int  angle_first;
  int  angle_second;
  bit  valid_first = 1'b0;
  bit  valid_second = 1'b0;
  int  sent_angle = 0;
  bit  sent_valid = 1'b0;
  int  checked = 0;
  int  errors = 0;
  real worst_error = 0.0;

  // Delay the sampled angle to the output clock and check the outputs
  always @(posedge clk) begin
    angle_first  <= sent_angle;
    valid_first  <= sent_valid;
    angle_second <= angle_first;
    valid_second <= valid_first;
    if (valid_second) begin
      int  expected;
      real theta;
      real sin_error;
      real cos_error;
      expected = model_sincos(angle_second);
      theta = 2.0 * PI * angle_second / 65536.0;
      sin_error = real'($signed(sin)) - 16384.0 * $sin(theta);
      cos_error = real'($signed(cos)) - 16384.0 * $cos(theta);
      if (sin_error < 0) sin_error = -sin_error;
      if (cos_error < 0) cos_error = -cos_error;
      if (sin_error > worst_error) worst_error = sin_error;
      if (cos_error > worst_error) worst_error = cos_error;
      if (sin != expected[15:0] || cos != expected[31:16] || sin_error > ERROR_BOUND
          || cos_error > ERROR_BOUND) begin
        $error("angle %0d: got sin %0d cos %0d, expected %0d and %0d", angle_second, $signed(sin),
               $signed(cos), $signed(expected[15:0]), $signed(expected[31:16]));
        errors++;
      end
      checked++;
    end
  end

  // Present one angle for a clock
  // Every input is assigned once a clock: a second nonblocking assignment in the
  // same time step is lost in Verilator's suspended processes.
  task automatic send(input int value);
    angle <= value[15:0];
    sent_angle <= value;
    sent_valid <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    tb_random random;
    random = new(tb_seed());
    $display("sincos: seed %0d", tb_seed());
    @(posedge clk);

    $display("sincos: every angle in order");
    for (int value = 0; value < 65536; value++) send(value);

    $display("sincos: random angles");
    repeat (65536) send(random.range(65535));

    sent_valid <= 1'b0;
    repeat (4) @(posedge clk);
    $display("sincos: %0d angles checked, worst error %f LSB", checked, worst_error);
    if (checked != 2 * 65536) begin
      $error("only %0d angles checked", checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
