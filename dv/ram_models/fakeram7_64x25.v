// Simulation model of fakeram7_64x25
module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output reg  [24:0] rd_out
);

  reg [24:0] memory[0:63];

  // Fill every word and the output with random values under +ram_random_fill=SEED, each
  // instance from its own stream, so no test relies on a RAM starting at zero or X
  integer fill_seed;
  integer fill_index;
  integer fill_char;
  reg [8*256-1:0] fill_name;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] fill_word;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    if ($value$plusargs("ram_random_fill=%d", fill_seed)) begin
      $sformat(fill_name, "%m");
      for (fill_char = 0; fill_char < 256; fill_char = fill_char + 1) begin
        fill_seed = fill_seed * 31 + {24'h0, fill_name[8*fill_char+:8]};
      end
      for (fill_index = 0; fill_index < 64; fill_index = fill_index + 1) begin
        fill_word = {$random(fill_seed), $random(fill_seed)};
        memory[fill_index] = fill_word[24:0];
      end
      fill_word = {$random(fill_seed), $random(fill_seed)};
      rd_out = fill_word[24:0];
    end
  end

  // Write, or read into the output, on the rising edge
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
