// Pipelined multiplier unit test
//
// Each shape is checked against the exact product after its latency. The
// shapes cover both operand orders, signed and unsigned operands, a low part
// that is widened to keep the second-stage sum within 24 bits, and the
// three-stage form.

module tb_mult;

  localparam int TRIALS = 4000;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int SHAPES = 9;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Operands: one random word, cut to each shape's widths
  logic [31:0] a_word;
  logic [31:0] b_word;
  logic [63:0] product[SHAPES];

  // Shapes: A width, B width, signed, stages
  localparam int A_WIDTH[SHAPES] = '{16, 16, 19, 8, 17, 16, 24, 18, 12};
  localparam int B_WIDTH[SHAPES] = '{16, 16, 16, 16, 16, 20, 12, 24, 24};
  localparam bit SIGNED[SHAPES] = '{1, 0, 1, 0, 1, 1, 0, 1, 1};
  localparam int STAGES[SHAPES] = '{2, 2, 3, 2, 2, 2, 2, 3, 2};

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int AW = A_WIDTH[s];
    localparam int BW = B_WIDTH[s];
    wire [AW+BW-1:0] result;

    pvl_mult #(
        .A_W   (AW),
        .B_W   (BW),
        .SIGNED(SIGNED[s] ? 1 : 0),
        .STAGES(STAGES[s])
    ) u_mult (
        .clk    (clk),
        .a      (a_word[AW-1:0]),
        .b      (b_word[BW-1:0]),
        .product(result)
    );

    // Sign-extend the product for comparison
    always_comb begin
      if (SIGNED[s]) product[s] = 64'($signed(result));
      else product[s] = 64'(result);
    end
  end

  longint expected[SHAPES][$];
  int errors = 0;
  int checked = 0;

  // The exact product of one shape's operands
  function automatic longint exact(int s, logic [31:0] a, logic [31:0] b);
    longint av, bv;
    av = longint'(a & ((64'd1 << A_WIDTH[s]) - 1));
    bv = longint'(b & ((64'd1 << B_WIDTH[s]) - 1));
    if (SIGNED[s]) begin
      if (av >= (64'sd1 <<< (A_WIDTH[s] - 1))) av -= 64'sd1 <<< A_WIDTH[s];
      if (bv >= (64'sd1 <<< (B_WIDTH[s] - 1))) bv -= 64'sd1 <<< B_WIDTH[s];
    end
    return av * bv;
  endfunction

  // Compare one result with its expected value
  task automatic check(int s, longint got, longint want);
    if (got != want) begin
      errors++;
      if (errors < 10)
        $display("  FAIL %0dx%0d signed=%0d stages=%0d: got %0d, expected %0d", A_WIDTH[s],
                 B_WIDTH[s], SIGNED[s], STAGES[s], got, want);
    end
    checked++;
  endtask

  // Drive operands, corners first, and check each product after its latency
  initial begin
    static logic [31:0] corner[6] = '{32'h0, 32'h1, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h8000_0000, 32'h0001_2345};
    $display("tb_mult: %0d trials on %0d shapes", TRIALS, SHAPES);
    for (int t = 0; t < TRIALS + 3; t++) begin
      if (t < 36) begin
        a_word = corner[t/6];
        b_word = corner[t%6];
        // Put the corners at the top of every width as well
        if (t >= 18) begin
          a_word = {a_word[0], a_word[31:1]};
          b_word = {b_word[0], b_word[31:1]};
        end
      end else begin
        a_word = $urandom;
        b_word = $urandom;
      end
      for (int s = 0; s < SHAPES; s++) expected[s].push_back(exact(s, a_word, b_word));
      @(posedge clk);
      #0.1;
      for (int s = 0; s < SHAPES; s++) begin
        if (t >= STAGES[s] - 1) check(s, product[s], expected[s].pop_front());
      end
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
