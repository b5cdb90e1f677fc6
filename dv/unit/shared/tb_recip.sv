// Reciprocal unit test
`include "pvl_defs.vh"

module tb_recip;

  import "DPI-C" function int model_recip(input int value);

  localparam int TAG_W = 24;
  localparam int LATENCY = `PVL_RECIP_LAT;
  localparam real ERROR_BOUND = 0.75;
  localparam int WATCHDOG_CYCLES = 4_000_000;

`include "tb_random.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [23:0] s_value = 24'd1;
  logic [TAG_W-1:0] s_tag = '0;
  logic m_valid;
  logic [15:0] m_recip;
  logic [4:0] m_shift;
  logic [TAG_W-1:0] m_tag;

  always #1 clk = ~clk;

  pvl_recip #(
      .TAG_W(TAG_W)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_value(s_value),
      .s_tag  (s_tag),
      .m_valid(m_valid),
      .m_recip(m_recip),
      .m_shift(m_shift),
      .m_tag  (m_tag)
  );

  longint cycle = 0;
  longint sent_cycle[$];
  int sent_value[$];
  int checked = 0;
  int errors = 0;
  real worst_error = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  // Check every result against the model and the exact reciprocal
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      int value;
      longint when;
      int expected;
      real exact;
      real error;
      if (sent_value.size() == 0) begin
        $error("result with no input pending");
        errors++;
      end else begin
        value = sent_value.pop_front();
        when = sent_cycle.pop_front();
        expected = model_recip(value);
        exact = 32768.0 * (2.0 ** (expected >> 16)) / real'(value);
        error = real'(m_recip) - exact;
        if (error < 0) error = -error;
        if (error > worst_error) worst_error = error;
        if (cycle - when != longint'(LATENCY)) begin
          $error("value %0d: latency %0d", value, cycle - when);
          errors++;
        end
        if (m_tag != value[TAG_W-1:0] || m_recip != expected[15:0] || m_shift != expected[20:16]
            || error > ERROR_BOUND) begin
          $error("value %0d: got recip %h shift %0d tag %h, expected %h shift %0d, error %f",
                 value, m_recip, m_shift, m_tag, expected[15:0], expected[20:16], error);
          errors++;
        end
        checked++;
      end
    end
  end

  // Present one value for a clock
  // Every input is assigned once a clock: a second nonblocking assignment in the
  // same time step is lost in Verilator's suspended processes.
  task automatic send(input int value);
    s_valid <= 1'b1;
    s_value <= value[23:0];
    s_tag   <= value[TAG_W-1:0];
    sent_value.push_back(value);
    sent_cycle.push_back(cycle + 1);
    @(posedge clk);
  endtask

  // Hold the input idle
  task automatic idle(input int clocks);
    s_valid <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  initial begin
    int value;
    tb_random random;
    random = new(tb_seed());
    $display("recip: seed %0d", tb_seed());
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("recip: every value below 2^16");
    for (value = 1; value < 65536; value++) send(value);

    $display("recip: every 5th mantissa at the top exponent");
    for (value = 'h800000; value <= 'hFFFFFF; value += 5) send(value);

    $display("recip: random values with idle clocks");
    repeat (200000) begin
      if (random.range(3) == 0) idle(1);
      value = random.range('hFFFFFF, 1);
      value = value >> random.range(23);
      if (value == 0) value = 1;
      send(value);
    end

    $display("recip: corners");
    send(1);
    send(2);
    send('hFFFFFF);
    send('h800000);
    send('h800001);
    send('hC00000);

    // Reset in mid-traffic drops what is in flight
    $display("recip: reset with values in flight");
    send(3);
    send(5);
    rst_n <= 1'b0;
    idle(1);
    sent_value.delete();
    sent_cycle.delete();
    rst_n <= 1'b1;
    idle(LATENCY + 2);
    send(7);
    send('h123456);
    idle(LATENCY + 4);

    if (sent_value.size() != 0) begin
      $error("%0d results missing", sent_value.size());
      errors++;
    end
    $display("recip: %0d results checked, worst error %f LSB", checked, worst_error);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
