// CORDIC unit test
`include "pvl_defs.vh"

module tb_cordic;

  import "DPI-C" function longint model_cordic(
    input int x,
    input int y
  );

  localparam int TAG_W = 32;
  localparam int LATENCY = `PVL_CORDIC_LAT;
  localparam real ANGLE_BOUND = 0.95;
  localparam real MAGNITUDE_BOUND = 0.75;
  localparam real PI = 3.14159265358979323846;
  localparam int SWEEP = 300;
  localparam int WATCHDOG_CYCLES = 4_000_000;

`include "tb_random.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [15:0] s_x = '0;
  logic [15:0] s_y = '0;
  logic [TAG_W-1:0] s_tag = '0;
  logic m_valid;
  logic [15:0] m_angle;
  logic [16:0] m_magnitude;
  logic [TAG_W-1:0] m_tag;

  always #1 clk = ~clk;

  pvl_cordic #(
      .TAG_W(TAG_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_x        (s_x),
      .s_y        (s_y),
      .s_tag      (s_tag),
      .m_valid    (m_valid),
      .m_angle    (m_angle),
      .m_magnitude(m_magnitude),
      .m_tag      (m_tag)
  );

  longint cycle = 0;
  longint sent_cycle[$];
  logic [31:0] sent_vector[$];
  int checked = 0;
  int errors = 0;
  real worst_angle = 0.0;
  real worst_magnitude = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  // Check every result against the model and exact geometry
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      logic [31:0] vector;
      longint when;
      longint expected;
      int x;
      int y;
      real angle_error;
      real magnitude_error;
      if (sent_vector.size() == 0) begin
        $error("result with no input pending");
        errors++;
      end else begin
        vector = sent_vector.pop_front();
        when = sent_cycle.pop_front();
        x = int'($signed(vector[15:0]));
        y = int'($signed(vector[31:16]));
        expected = model_cordic(x, y);
        if (cycle - when != longint'(LATENCY)) begin
          $error("(%0d, %0d): latency %0d", x, y, cycle - when);
          errors++;
        end
        if (m_tag != vector || m_angle != expected[15:0] || m_magnitude != expected[32:16]) begin
          $error("(%0d, %0d): got angle %0d magnitude %0d tag %h, expected %0d and %0d", x, y,
                 $signed(m_angle), m_magnitude, m_tag, $signed(expected[15:0]), expected[32:16]);
          errors++;
        end
        if (x != 0 || y != 0) begin
          angle_error = real'($signed(m_angle)) - $atan2(real'(y), real'(x)) * 32768.0 / PI;
          if (angle_error > 32768.0) angle_error -= 65536.0;
          if (angle_error < -32768.0) angle_error += 65536.0;
          if (angle_error < 0) angle_error = -angle_error;
          magnitude_error = real'(m_magnitude) - $sqrt(real'(x) * x + real'(y) * y);
          if (magnitude_error < 0) magnitude_error = -magnitude_error;
          if (angle_error > worst_angle) worst_angle = angle_error;
          if (magnitude_error > worst_magnitude) worst_magnitude = magnitude_error;
          if (angle_error > ANGLE_BOUND || magnitude_error > MAGNITUDE_BOUND) begin
            $error("(%0d, %0d): angle error %f, magnitude error %f", x, y, angle_error,
                   magnitude_error);
            errors++;
          end
        end
        checked++;
      end
    end
  end

  // Present one vector for a clock
  // Every input is assigned once a clock: a second nonblocking assignment in the
  // same time step is lost in Verilator's suspended processes.
  task automatic send(input int x, input int y);
    s_valid <= 1'b1;
    s_x <= x[15:0];
    s_y <= y[15:0];
    s_tag <= {y[15:0], x[15:0]};
    sent_vector.push_back({y[15:0], x[15:0]});
    sent_cycle.push_back(cycle + 1);
    @(posedge clk);
  endtask

  // Hold the input idle
  task automatic idle(input int clocks);
    s_valid <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  initial begin
    int x;
    int y;
    tb_random random;
    random = new(tb_seed());
    $display("cordic: seed %0d", tb_seed());
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("cordic: every vector with both components within %0d", SWEEP);
    for (x = -SWEEP; x <= SWEEP; x++) begin
      for (y = -SWEEP; y <= SWEEP; y++) send(x, y);
    end

    $display("cordic: corners");
    send(-32768, -32768);
    send(-32768, 0);
    send(-32768, 32767);
    send(32767, 32767);
    send(0, -32768);
    send(32767, -32768);
    send(-1, 0);
    send(0, 0);

    $display("cordic: random full-scale vectors with idle clocks");
    repeat (1000000) begin
      if (random.range(7) == 0) idle(1);
      x = int'($signed(16'(random.next())));
      y = int'($signed(16'(random.next())));
      if (random.range(3) == 0) begin
        x = x >>> random.range(15);
        y = y >>> random.range(15);
      end
      send(x, y);
    end

    $display("cordic: reset with vectors in flight");
    send(100, 200);
    send(-5, 7);
    rst_n <= 1'b0;
    idle(1);
    sent_vector.delete();
    sent_cycle.delete();
    rst_n <= 1'b1;
    send(3, -4);
    idle(LATENCY + 4);

    if (sent_vector.size() != 0) begin
      $error("%0d results missing", sent_vector.size());
      errors++;
    end
    $display("cordic: %0d results checked, worst angle error %f LSB, worst magnitude error %f LSB",
             checked, worst_angle, worst_magnitude);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
