// LLR symbol release queue
`include "pvl_defs.vh"

module pvl_llr_release #(
    parameter DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire [ `PVL_CYCLE_W-1:0] cycle_count,
    input  wire                     push,
    input  wire [`PVL_SYMNUM_W-1:0] push_symbol,
    input  wire [ `PVL_CYCLE_W-1:0] push_release,
    input  wire                     pop,
    output wire                     head_valid,
    output wire [`PVL_SYMNUM_W-1:0] head_symbol,
    output wire                     head_due,
    output wire                     full
);

  localparam INDEX_W = $clog2(DEPTH);
  localparam SYMBOL_W = `PVL_SYMNUM_W;
  localparam CYCLE_W = `PVL_CYCLE_W;
  // With a sample in every clock a release tag lies at most L_FIX + 1023 clocks ahead
  localparam AHEAD_W = 13;

  reg  [SYMBOL_W-1:0] symbol_reg    [0:DEPTH-1];
  reg  [ CYCLE_W-1:0] load_cycle_reg[0:DEPTH-1];
  reg  [   DEPTH-1:0] due_reg;
  reg  [   INDEX_W:0] write_reg;
  reg  [   INDEX_W:0] read_reg;

  wire [ INDEX_W-1:0] write_index;
  wire [ INDEX_W-1:0] read_index;
  wire [   INDEX_W:0] level;

  assign write_index = write_reg[INDEX_W-1:0];
  assign read_index  = read_reg[INDEX_W-1:0];
  assign level       = write_reg - read_reg;
  assign full        = (level == DEPTH);
  assign head_valid  = (level != 0);

  // Store the clock before the release, in which the output register loads
  always @(posedge clk) begin
    if (push) begin
      symbol_reg[write_index]     <= push_symbol;
      load_cycle_reg[write_index] <= push_release - {{(CYCLE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Mark an entry due at once when its load clock is not ahead by 1 to 2^AHEAD_W - 1
  // clocks. A pause of the ADC port inside a symbol delays its beats past the release
  // tag, which assumes a sample in every clock, and a long pause wraps the 16-bit
  // count, so a tag further ahead than any unpaused symbol can be is a passed one.
  wire [CYCLE_W-1:0] push_wait;
  wire               push_late;

  assign push_wait = push_release - cycle_count - {{(CYCLE_W - 1) {1'b0}}, 1'b1};
  assign push_late = (|push_wait[CYCLE_W-1:AHEAD_W]) || (push_wait == {CYCLE_W{1'b0}});

  // Mark every entry whose load clock has come
  integer entry;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      due_reg <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (load_cycle_reg[entry] == cycle_count) begin
          due_reg[entry] <= 1'b1;
        end
      end
      if (push) begin
        due_reg[write_index] <= push_late;
      end
    end
  end

  // Pointers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_reg <= {(INDEX_W + 1) {1'b0}};
      read_reg  <= {(INDEX_W + 1) {1'b0}};
    end else begin
      if (push) begin
        write_reg <= write_reg + {{INDEX_W{1'b0}}, 1'b1};
      end
      if (pop) begin
        read_reg <= read_reg + {{INDEX_W{1'b0}}, 1'b1};
      end
    end
  end

  assign head_symbol = symbol_reg[read_index];
  assign head_due    = head_valid && (due_reg[read_index] || (load_cycle_reg[read_index] == cycle_count));

endmodule
