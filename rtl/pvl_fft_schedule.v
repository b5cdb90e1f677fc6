// FFT output pass schedule
`include "pvl_defs.vh"

module pvl_fft_schedule (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                start,
    output reg                 read_valid,
    output reg  [`PVL_K_W-1:0] read_k,
    output reg                 read_pilot,
    output reg                 read_first,
    output reg                 read_last,
    output wire                busy
);

  localparam K_W = `PVL_K_W;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PILOT = 2'd1;
  localparam [1:0] STATE_GAP = 2'd2;
  localparam [1:0] STATE_DATA = 2'd3;
  localparam [3:0] PILOT_LAST = 4'd15;
  localparam [5:0] GAP_LAST = 6'd63;
  localparam [2:0] SLOT_IDLE = 3'd4;
  localparam [K_W-1:0] K_FIRST = 9'd1;
  localparam [K_W-1:0] K_LAST = 9'd511;
  localparam [4:0] PILOT_OFFSET = 5'd17;

  reg [    1:0] state_reg;
  reg [    1:0] state_next;
  reg [    3:0] pilot_reg;
  reg [    5:0] gap_reg;
  reg [    2:0] slot_reg;
  reg [K_W-1:0] k_reg;

  assign busy = (state_reg != STATE_IDLE);

  // Pass state
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE:  if (start) state_next = STATE_PILOT;
      STATE_PILOT: if (pilot_reg == PILOT_LAST) state_next = STATE_GAP;
      STATE_GAP:   if (gap_reg == GAP_LAST) state_next = STATE_DATA;
      default: begin
        if (slot_reg != SLOT_IDLE && k_reg == K_LAST) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= STATE_IDLE;
      pilot_reg <= 4'd0;
      gap_reg   <= 6'd0;
      slot_reg  <= 3'd0;
      k_reg     <= K_FIRST;
    end else begin
      state_reg <= state_next;
      if (state_reg == STATE_IDLE) begin
        pilot_reg <= 4'd0;
        gap_reg   <= 6'd0;
        slot_reg  <= 3'd0;
        k_reg     <= K_FIRST;
      end
      if (state_reg == STATE_PILOT) begin
        pilot_reg <= pilot_reg + 4'd1;
      end
      if (state_reg == STATE_GAP) begin
        gap_reg <= gap_reg + 6'd1;
      end
      if (state_reg == STATE_DATA) begin
        slot_reg <= (slot_reg == SLOT_IDLE) ? 3'd0 : slot_reg + 3'd1;
        if (slot_reg != SLOT_IDLE) begin
          k_reg <= k_reg + 9'd1;
        end
      end
    end
  end

  // Read requests
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid <= 1'b0;
      read_pilot <= 1'b0;
      read_first <= 1'b0;
      read_last  <= 1'b0;
      read_k     <= {K_W{1'b0}};
    end else begin
      read_valid <= (state_reg == STATE_PILOT) || (state_reg == STATE_DATA && slot_reg != SLOT_IDLE);
      read_pilot <= (state_reg == STATE_PILOT);
      read_first <= (state_reg == STATE_PILOT) && (pilot_reg == 4'd0);
      read_last <= (state_reg == STATE_DATA) && (slot_reg != SLOT_IDLE) && (k_reg == K_LAST);
      read_k <= (state_reg == STATE_PILOT) ? {pilot_reg, PILOT_OFFSET} : k_reg;
    end
  end

endmodule
