// LLR beat packing ring
`include "pvl_defs.vh"

module pvl_llr_pack (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                clear,
    input  wire                                s_valid,
    input  wire [                         3:0] s_count,
    input  wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] s_llrs,
    input  wire                                s_first,
    input  wire                                s_last,
    input  wire                                s_final,
    input  wire [           `PVL_SYMNUM_W-1:0] s_symbol,
    input  wire [            `PVL_CYCLE_W-1:0] s_release,
    output wire                                m_valid,
    input  wire                                m_take,
    output wire [                        63:0] m_data,
    output wire [                         7:0] m_keep,
    output wire                                m_sos,
    output wire                                m_eos,
    output wire                                m_final,
    output wire [           `PVL_SYMNUM_W-1:0] m_symbol,
    output wire [            `PVL_CYCLE_W-1:0] m_release,
    output wire                                m_empty,
    output wire                                m_no_room,
    output wire                                m_overflow
);

  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam BYTES = SLOTS * 8;
  localparam POINTER_W = 6;
  localparam SYMBOL_W = `PVL_SYMNUM_W;
  localparam RELEASE_W = `PVL_CYCLE_W;

  // Ring storage
  reg [7:0] byte_reg[0:BYTES-1];
  reg [SLOTS-1:0] sos_reg;
  reg [SLOTS-1:0] eos_reg;
  reg [SLOTS-1:0] final_reg;
  reg [3:0] keep_count_reg[0:SLOTS-1];
  reg [SYMBOL_W-1:0] symbol_reg[0:SLOTS-1];
  reg [RELEASE_W-1:0] release_reg[0:SLOTS-1];

  // Pointers and symbol state
  reg [POINTER_W-1:0] write_reg;
  reg [SLOT_W:0] read_reg;
  reg open_reg;
  reg has_bytes_reg;

  wire [SLOT_W:0] write_slot_full;
  wire [SLOT_W-1:0] write_slot;
  wire [2:0] write_offset;
  wire [SLOT_W:0] complete;
  wire hold;
  wire [SLOT_W-1:0] read_slot;

  assign write_slot_full = write_reg[POINTER_W-1:3];
  assign write_slot      = write_reg[4:3];
  assign write_offset    = write_reg[2:0];
  assign complete        = write_slot_full - read_reg;
  assign read_slot       = read_reg[SLOT_W-1:0];

  // Hold the newest full beat while it may still become the EOS beat
  assign hold            = open_reg && (write_offset == 3'd0) && (complete != 0);
  assign m_valid         = (complete > {2'b00, hold});

  // Advance the write pointer
  wire [POINTER_W-1:0] write_advanced;
  wire [SLOT_W:0] advanced_slot_full;
  wire [2:0] advanced_offset;
  reg [POINTER_W-1:0] write_next;
  reg [SLOT_W-1:0] eos_slot;
  reg [3:0] eos_keep;
  wire accept;

  assign accept             = s_valid && !clear;
  assign write_advanced     = write_reg + {2'b00, s_count};
  assign advanced_slot_full = write_advanced[POINTER_W-1:3];
  assign advanced_offset    = write_advanced[2:0];

  always @(*) begin
    write_next = write_advanced;
    eos_slot   = advanced_slot_full[SLOT_W-1:0];
    eos_keep   = {1'b0, advanced_offset};
    if (s_last) begin
      if (advanced_offset != 3'd0) begin
        write_next = {advanced_slot_full + 3'd1, 3'd0};
      end else if (has_bytes_reg || (s_count != 4'd0)) begin
        eos_slot = advanced_slot_full[SLOT_W-1:0] - 2'd1;
        eos_keep = 4'd8;
      end else begin
        write_next = {advanced_slot_full + 3'd1, 3'd0};
      end
    end
  end

  // Write the new bytes, padding the group so every index is in range
  wire [BYTES*8-1:0] llrs_padded;

  assign llrs_padded = {{(BYTES * 8 - `PVL_MAX_BITS * `PVL_LLR_W) {1'b0}}, s_llrs};

  genvar position;
  generate
    for (position = 0; position < BYTES; position = position + 1) begin : g_ring_byte
      wire [4:0] relative;

      assign relative = position[4:0] - write_reg[4:0];

      always @(posedge clk) begin
        if (accept && (relative < {1'b0, s_count})) begin
          byte_reg[position] <= llrs_padded[relative*8+:8];
        end
      end
    end
  endgenerate

  // Update the slot markers
  integer slot;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sos_reg   <= {SLOTS{1'b0}};
      eos_reg   <= {SLOTS{1'b0}};
      final_reg <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (m_take && (read_slot == slot[SLOT_W-1:0])) begin
          sos_reg[slot]   <= 1'b0;
          eos_reg[slot]   <= 1'b0;
          final_reg[slot] <= 1'b0;
        end
        if (accept && s_first && (write_slot == slot[SLOT_W-1:0])) begin
          sos_reg[slot] <= 1'b1;
        end
        if (accept && s_last && (eos_slot == slot[SLOT_W-1:0])) begin
          eos_reg[slot]   <= 1'b1;
          final_reg[slot] <= s_final;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (accept && s_first && (write_slot == slot[SLOT_W-1:0])) begin
        symbol_reg[slot]  <= s_symbol;
        release_reg[slot] <= s_release;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!rst_n) begin
        keep_count_reg[slot] <= 4'd0;
      end else if (accept && s_last && (eos_slot == slot[SLOT_W-1:0])) begin
        keep_count_reg[slot] <= eos_keep;
      end
    end
  end

  // Pointers and symbol state
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_reg     <= {POINTER_W{1'b0}};
      read_reg      <= {(SLOT_W + 1) {1'b0}};
      open_reg      <= 1'b0;
      has_bytes_reg <= 1'b0;
    end else begin
      if (accept) begin
        write_reg     <= write_next;
        open_reg      <= !s_last;
        has_bytes_reg <= !s_last && (has_bytes_reg || (s_count != 4'd0));
      end
      if (m_take) begin
        read_reg <= read_reg + {{SLOT_W{1'b0}}, 1'b1};
      end
    end
  end

  // Present the oldest beat
  wire [63:0] slot_data;
  wire [ 3:0] keep_count;
  wire [ 7:0] keep_bytes;
  wire [63:0] keep_mask;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_byte
      assign slot_data[lane*8+:8] = byte_reg[{read_slot, lane[2:0]}];
      assign keep_mask[lane*8+:8] = {8{keep_bytes[lane]}};
    end
  endgenerate

  assign keep_count = eos_reg[read_slot] ? keep_count_reg[read_slot] : 4'd8;
  assign m_data     = slot_data & keep_mask;
  assign keep_bytes = (keep_count == 4'd8) ? 8'hFF : ((8'd1 << keep_count[2:0]) - 8'd1);
  assign m_keep     = keep_bytes;
  assign m_sos      = sos_reg[read_slot];
  assign m_eos      = eos_reg[read_slot];
  assign m_final    = final_reg[read_slot];
  assign m_symbol   = symbol_reg[read_slot];
  assign m_release  = release_reg[read_slot];
  assign m_empty    = (complete == 0) && (write_offset == 3'd0);

  // Flag a group that finds no room in the ring
  wire [SLOT_W:0] next_complete;
  wire [SLOT_W:0] next_read;

  assign next_read = read_reg + {{SLOT_W{1'b0}}, m_take};
  assign next_complete = write_next[POINTER_W-1:3] - next_read;
  assign m_no_room     = s_valid && ((next_complete > 3'd4) || ((next_complete == 3'd4) && (write_next[2:0] != 3'd0)));
  assign m_overflow = accept && m_no_room;

endmodule
