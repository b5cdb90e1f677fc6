// FFT twiddle lookup
module pvl_fft_twiddle (
    input  wire        clk,
    input  wire [ 9:0] index,
    output reg  [15:0] cos_value,
    output reg  [15:0] sin_value,
    output reg  [15:0] cos_copy,
    output reg  [15:0] sin_copy
);

  localparam [9:0] QUARTER = 10'd256;

  wire [ 8:0] near_index;
  wire [ 8:0] far_index;
  wire [14:0] near_value;
  wire [14:0] far_value;

  reg  [ 1:0] quadrant_reg;
  reg  [15:0] near_reg;
  reg  [15:0] far_reg;
  reg  [15:0] cos_next;
  reg  [15:0] sin_next;

  assign near_index = {1'b0, index[7:0]};
  assign far_index  = QUARTER[8:0] - near_index;

  pvl_fft_cos_table u_near (
      .index(near_index),
      .value(near_value)
  );

  pvl_fft_cos_table u_far (
      .index(far_index),
      .value(far_value)
  );

  // Look up both quarter-wave entries
  always @(posedge clk) begin
    quadrant_reg <= index[9:8];
    near_reg     <= {1'b0, near_value};
    far_reg      <= {1'b0, far_value};
  end

  // Fold the quadrant into signs
  always @(*) begin
    case (quadrant_reg)
      2'd0: begin
        cos_next = near_reg;
        sin_next = far_reg;
      end
      2'd1: begin
        cos_next = -far_reg;
        sin_next = near_reg;
      end
      2'd2: begin
        cos_next = -near_reg;
        sin_next = -far_reg;
      end
      default: begin
        cos_next = far_reg;
        sin_next = -near_reg;
      end
    endcase
  end

  // Register one copy per multiplier
  // Each value feeds two multipliers, and one register that drives both is too
  // slow a start for the partial products. The attribute keeps synthesis from
  // joining the copies, or the bits that the short tables make equal, again.
  (* keep *)
  always @(posedge clk) begin
    cos_value <= cos_next;
    sin_value <= sin_next;
    cos_copy  <= cos_next;
    sin_copy  <= sin_next;
  end

endmodule
