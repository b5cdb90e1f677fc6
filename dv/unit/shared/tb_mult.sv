// Pipelined multiplier unit test

module tb_mult;

  localparam int TRIALS = 4000;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [15:0] a16;
  logic [15:0] b16;
  logic [18:0] a19;
  logic [7:0] a8;
  logic [31:0] signed_16x16;
  logic [31:0] unsigned_16x16;
  logic [34:0] signed_19x16;
  logic [23:0] unsigned_8x16;

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_signed_16x16 (
      .clk    (clk),
      .a      (a16),
      .b      (b16),
      .product(signed_16x16)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_unsigned_16x16 (
      .clk    (clk),
      .a      (a16),
      .b      (b16),
      .product(unsigned_16x16)
  );

  pvl_mult #(
      .A_W   (19),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(3)
  ) u_signed_19x16 (
      .clk    (clk),
      .a      (a19),
      .b      (b16),
      .product(signed_19x16)
  );

  pvl_mult #(
      .A_W   (8),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_unsigned_8x16 (
      .clk    (clk),
      .a      (a8),
      .b      (b16),
      .product(unsigned_8x16)
  );

  longint expect_s16[$];
  longint expect_u16[$];
  longint expect_s19[$];
  longint expect_u8[$];
  int errors = 0;
  int checked = 0;

  // Compare one result with its expected value
  task automatic check(input string name, input longint got, input longint want);
    if (got != want) begin
      errors++;
      if (errors < 10) $display("  FAIL %s: got %0d, expected %0d", name, got, want);
    end
    checked++;
  endtask

  // Drive operands, corners first, and check each product after its latency
  initial begin
    static longint corner[6] = '{0, 1, -1, 32767, -32768, 12345};
    $display("tb_mult: %0d trials on four shapes", TRIALS);
    for (int t = 0; t < TRIALS + 3; t++) begin
      if (t < 36) begin
        a16 = 16'(corner[t/6]);
        b16 = 16'(corner[t%6]);
        a19 = 19'(corner[t/6] * 8);
        a8  = 8'(corner[t%6]);
      end else begin
        a16 = 16'($urandom);
        b16 = 16'($urandom);
        a19 = 19'($urandom);
        a8  = 8'($urandom);
      end
      expect_s16.push_back(longint'($signed(a16)) * longint'($signed(b16)));
      expect_u16.push_back(longint'(a16) * longint'(b16));
      expect_s19.push_back(longint'($signed(a19)) * longint'($signed(b16)));
      expect_u8.push_back(longint'(a8) * longint'(b16));
      @(posedge clk);
      #0.1;
      if (t >= 1) begin
        check("signed 16x16", longint'($signed(signed_16x16)), expect_s16.pop_front());
        check("unsigned 16x16", longint'(unsigned_16x16), expect_u16.pop_front());
        check("unsigned 8x16", longint'(unsigned_8x16), expect_u8.pop_front());
      end
      if (t >= 2) check("signed 19x16", longint'($signed(signed_19x16)), expect_s19.pop_front());
    end
    if (errors != 0) $error("tb_mult: %0d of %0d products wrong", errors, checked);
    else begin
      $display("tb_mult: %0d products match", checked);
      $display("TEST PASSED");
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_mult: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
