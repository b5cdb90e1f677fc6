// Pipelined multiplier unit test

module tb_mult;

  localparam int TRIALS = 4000;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int SHAPES = 17;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Operands: one random word, cut to each shape's widths
  logic [31:0] a_word;
  logic [31:0] b_word;
  logic [63:0] product[SHAPES];

  // Shapes: widths, operand signs, stages, split of both operands, the low
  // width of A in that form and whether the last sum is registered. The
  // four-part shapes are the FFT's twiddle products (19 x 16, 21 x 16), the
  // demapper's LLR and weight products (16 x 22, 16 x 16) and the SCO loop's
  // gain products (16 x 16, last sum unregistered). Shape 13 has mixed signs
  // in the one-operand split, shape 15 is the reciprocal's Newton product and
  // shape 16 is the three-stage form with its last sum unregistered.
  localparam int A_WIDTH[SHAPES] = '{16, 16, 19, 8, 17, 16, 24, 18, 12, 19, 21, 16, 16, 20, 16, 12, 18};
  localparam int B_WIDTH[SHAPES] = '{16, 16, 16, 16, 16, 20, 12, 24, 24, 16, 16, 22, 16, 12, 16, 19, 24};
  localparam bit A_SIGNED[SHAPES] = '{1, 0, 1, 0, 1, 1, 0, 1, 1, 1, 1, 0, 0, 0, 0, 0, 1};
  localparam bit B_SIGNED[SHAPES] = '{1, 0, 1, 0, 1, 1, 0, 1, 1, 1, 1, 1, 0, 1, 1, 0, 1};
  localparam int STAGES[SHAPES] = '{2, 2, 3, 2, 2, 2, 2, 3, 2, 3, 3, 3, 3, 2, 3, 2, 3};
  localparam bit SPLIT_BOTH[SHAPES] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 0, 1, 0, 0};
  localparam int A_LOW_WIDTH[SHAPES] = '{8, 8, 9, 4, 8, 8, 12, 9, 6, 10, 10, 8, 8, 10, 8, 6, 9};
  localparam bit REGISTERED[SHAPES] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0};

  // Clocks from operands to product
  function automatic int latency(int s);
    return REGISTERED[s] ? STAGES[s] : STAGES[s] - 1;
  endfunction

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int AW = A_WIDTH[s];
    localparam int BW = B_WIDTH[s];
    wire [AW+BW-1:0] result;

    // Give equal signs through SIGNED alone, as most instances do
    if (A_SIGNED[s] == B_SIGNED[s]) begin : g_one_sign
      pvl_mult #(
          .A_W             (AW),
          .B_W             (BW),
          .SIGNED          (A_SIGNED[s] ? 1 : 0),
          .STAGES          (STAGES[s]),
          .SPLIT_BOTH      (SPLIT_BOTH[s] ? 1 : 0),
          .A_LOW_W         (A_LOW_WIDTH[s]),
          .REGISTER_PRODUCT(REGISTERED[s] ? 1 : 0)
      ) u_mult (
          .clk    (clk),
          .a      (a_word[AW-1:0]),
          .b      (b_word[BW-1:0]),
          .product(result)
      );
    end else begin : g_two_signs
      pvl_mult #(
          .A_W             (AW),
          .B_W             (BW),
          .A_SIGNED        (A_SIGNED[s] ? 1 : 0),
          .B_SIGNED        (B_SIGNED[s] ? 1 : 0),
          .STAGES          (STAGES[s]),
          .SPLIT_BOTH      (SPLIT_BOTH[s] ? 1 : 0),
          .A_LOW_W         (A_LOW_WIDTH[s]),
          .REGISTER_PRODUCT(REGISTERED[s] ? 1 : 0)
      ) u_mult (
          .clk    (clk),
          .a      (a_word[AW-1:0]),
          .b      (b_word[BW-1:0]),
          .product(result)
      );
    end

    // Sign-extend a signed product for comparison
    always_comb begin
      if (A_SIGNED[s] || B_SIGNED[s]) product[s] = 64'($signed(result));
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
    if (A_SIGNED[s] && av >= (64'sd1 <<< (A_WIDTH[s] - 1))) av -= 64'sd1 <<< A_WIDTH[s];
    if (B_SIGNED[s] && bv >= (64'sd1 <<< (B_WIDTH[s] - 1))) bv -= 64'sd1 <<< B_WIDTH[s];
    return av * bv;
  endfunction

  // Compare one result with its expected value
  task automatic check(int s, longint got, longint want);
    if (got != want) begin
      errors++;
      if (errors < 10)
        $display(
            "  FAIL shape %0d, %0dx%0d: got %0d, expected %0d", s, A_WIDTH[s], B_WIDTH[s], got, want
        );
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
        if (t >= latency(s) - 1) check(s, product[s], expected[s].pop_front());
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
