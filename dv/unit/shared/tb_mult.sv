// Pipelined multiplier unit test

module tb_mult;

  localparam int TRIALS = 4000;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int CORNERS = 6;
  localparam int SHAPES = 53;

  // Shape fields
  localparam int A_WIDTH = 0;
  localparam int B_WIDTH = 1;
  localparam int A_SIGNED = 2;
  localparam int B_SIGNED = 3;
  localparam int STAGES = 4;
  localparam int SPLIT_BOTH = 5;
  localparam int A_LOW = 6;
  localparam int REGISTERED = 7;
  localparam int FIELDS = 8;

  // Shapes: A width, B width, A signed, B signed, stages, split both, low
  // width of A (0 to let the multiplier choose), last sum registered
  localparam bit [0:SHAPES-1][0:FIELDS-1][7:0] SHAPE = '{
      // One operand split, forced
      '{16, 16, 1, 1, 2, 0, 0, 1},
      '{16, 16, 0, 0, 2, 0, 0, 1},
      '{19, 16, 1, 1, 3, 0, 0, 1},
      '{8, 16, 0, 0, 2, 0, 0, 1},
      '{17, 16, 1, 1, 2, 0, 0, 1},
      '{16, 20, 1, 1, 2, 0, 0, 1},
      '{24, 12, 0, 0, 2, 0, 0, 1},
      '{18, 24, 1, 1, 3, 0, 0, 1},
      '{12, 24, 1, 1, 2, 0, 0, 1},
      '{20, 12, 0, 1, 2, 0, 0, 1},
      '{12, 19, 0, 0, 2, 0, 0, 0},
      '{18, 24, 1, 1, 3, 0, 0, 0},
      // Both operands split where the sums allow it
      '{20, 12, 0, 1, 2, 1, 0, 1},
      '{16, 22, 0, 1, 2, 1, 0, 1},
      '{17, 16, 1, 1, 2, 1, 0, 0},
      // Every shape the design uses
      '{6, 24, 1, 1, 2, 1, 0, 1},
      '{7, 21, 1, 0, 2, 1, 0, 1},
      '{7, 24, 1, 1, 2, 1, 0, 1},
      '{8, 18, 1, 1, 2, 1, 0, 1},
      '{8, 20, 1, 1, 2, 1, 0, 1},
      '{9, 18, 1, 1, 2, 1, 0, 1},
      '{9, 20, 1, 1, 2, 1, 0, 1},
      '{10, 16, 1, 1, 2, 1, 0, 1},
      '{12, 19, 0, 0, 2, 1, 0, 0},
      '{13, 17, 1, 1, 2, 1, 0, 1},
      '{14, 14, 0, 0, 2, 1, 0, 1},
      '{16, 16, 0, 0, 2, 1, 0, 1},
      '{16, 16, 0, 0, 3, 1, 8, 1},
      '{16, 16, 0, 1, 3, 1, 8, 0},
      '{16, 16, 1, 1, 2, 1, 0, 1},
      '{16, 17, 1, 1, 2, 1, 0, 1},
      '{16, 22, 0, 1, 3, 1, 8, 1},
      '{16, 24, 1, 1, 3, 1, 0, 1},
      '{17, 7, 1, 1, 2, 1, 0, 1},
      '{17, 11, 1, 1, 2, 1, 0, 1},
      '{17, 16, 0, 0, 2, 1, 0, 1},
      '{17, 16, 1, 1, 3, 1, 0, 1},
      '{17, 17, 1, 1, 2, 1, 0, 1},
      '{18, 16, 1, 1, 3, 1, 0, 1},
      '{18, 18, 0, 0, 3, 1, 0, 1},
      '{19, 12, 0, 0, 2, 1, 0, 1},
      '{19, 16, 1, 1, 3, 1, 10, 1},
      '{20, 17, 1, 1, 3, 1, 0, 1},
      '{21, 16, 1, 1, 3, 1, 10, 1},
      '{21, 17, 1, 1, 3, 1, 0, 1},
      '{22, 14, 1, 1, 2, 1, 0, 1},
      '{23, 17, 1, 1, 3, 1, 0, 1},
      '{24, 10, 1, 1, 3, 1, 0, 1},
      '{24, 12, 1, 1, 2, 1, 0, 1},
      '{24, 16, 0, 0, 3, 1, 0, 1},
      '{24, 18, 0, 0, 3, 1, 0, 1},
      '{24, 18, 1, 1, 3, 1, 0, 1},
      '{28, 18, 0, 0, 3, 1, 0, 1}
  };

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Operands of each shape, in the low bits of a word
  logic [31:0] a_word[SHAPES];
  logic [31:0] b_word[SHAPES];
  logic [63:0] product[SHAPES];

  // Clocks from operands to product
  function automatic int latency(int s);
    return SHAPE[s][REGISTERED] ? SHAPE[s][STAGES] : SHAPE[s][STAGES] - 1;
  endfunction

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int AW = SHAPE[s][A_WIDTH];
    localparam int BW = SHAPE[s][B_WIDTH];
    wire [AW+BW-1:0] result;

    // Give equal signs through SIGNED alone, as most instances do
    if (SHAPE[s][A_SIGNED] == SHAPE[s][B_SIGNED]) begin : g_one_sign
      pvl_mult #(
          .A_W             (AW),
          .B_W             (BW),
          .SIGNED          (SHAPE[s][A_SIGNED]),
          .STAGES          (SHAPE[s][STAGES]),
          .SPLIT_BOTH      (SHAPE[s][SPLIT_BOTH]),
          .A_LOW_W         (SHAPE[s][A_LOW]),
          .REGISTER_PRODUCT(SHAPE[s][REGISTERED])
      ) u_mult (
          .clk    (clk),
          .a      (a_word[s][AW-1:0]),
          .b      (b_word[s][BW-1:0]),
          .product(result)
      );
    end else begin : g_two_signs
      pvl_mult #(
          .A_W             (AW),
          .B_W             (BW),
          .A_SIGNED        (SHAPE[s][A_SIGNED]),
          .B_SIGNED        (SHAPE[s][B_SIGNED]),
          .STAGES          (SHAPE[s][STAGES]),
          .SPLIT_BOTH      (SHAPE[s][SPLIT_BOTH]),
          .A_LOW_W         (SHAPE[s][A_LOW]),
          .REGISTER_PRODUCT(SHAPE[s][REGISTERED])
      ) u_mult (
          .clk    (clk),
          .a      (a_word[s][AW-1:0]),
          .b      (b_word[s][BW-1:0]),
          .product(result)
      );
    end

    // Sign-extend a signed product for comparison
    always_comb begin
      if (SHAPE[s][A_SIGNED] || SHAPE[s][B_SIGNED]) product[s] = 64'($signed(result));
      else product[s] = 64'(result);
    end
  end

  longint expected[SHAPES][$];
  int errors = 0;
  int checked = 0;

  // The value of an operand of the given width and sign
  function automatic longint operand(logic [31:0] word, int width, bit is_signed);
    longint value;
    value = longint'(word & ((64'd1 << width) - 1));
    if (is_signed && value >= (64'sd1 <<< (width - 1))) value -= 64'sd1 <<< width;
    return value;
  endfunction

  // The extreme values of a width: zero, one, all ones, the top bit alone,
  // all but the top bit, and a mixed pattern
  function automatic logic [31:0] corner(int index, int width);
    logic [31:0] mask;
    mask = 32'((64'd1 << width) - 1);
    case (index)
      0: return 32'd0;
      1: return 32'd1;
      2: return mask;
      3: return 32'd1 << (width - 1);
      4: return mask >> 1;
      default: return 32'h5A5A_C3A5 & mask;
    endcase
  endfunction

  // Compare one result with its expected value
  task automatic check(int s, longint got, longint want);
    if (got != want) begin
      errors++;
      if (errors < 10)
        $display(
            "  FAIL shape %0d, %0dx%0d: got %0d, expected %0d",
            s,
            SHAPE[s][A_WIDTH],
            SHAPE[s][B_WIDTH],
            got,
            want
        );
    end
    checked++;
  endtask

  // Drive operands, corners first, and check each product after its latency
  initial begin
    $display("tb_mult: %0d corner pairs and %0d random trials on %0d shapes", CORNERS * CORNERS,
             TRIALS, SHAPES);
    for (int t = 0; t < CORNERS * CORNERS + TRIALS + 3; t++) begin
      for (int s = 0; s < SHAPES; s++) begin
        if (t < CORNERS * CORNERS) begin
          a_word[s] = corner(t / CORNERS, SHAPE[s][A_WIDTH]);
          b_word[s] = corner(t % CORNERS, SHAPE[s][B_WIDTH]);
        end else begin
          a_word[s] = $urandom;
          b_word[s] = $urandom;
        end
        expected[s].push_back(operand(a_word[s], SHAPE[s][A_WIDTH], SHAPE[s][A_SIGNED]) *
                              operand(b_word[s], SHAPE[s][B_WIDTH], SHAPE[s][B_SIGNED]));
      end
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
