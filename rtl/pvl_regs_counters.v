// Event counters of the register file
`include "pvl_defs.vh"

module pvl_regs_counters #(
    parameter COUNTERS = `PVL_COUNTERS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [       COUNTERS-1:0] s_events,
    input  wire [`PVL_APB_ADDR_W-1:0] s_addr,
    output reg  [               31:0] m_view
);

  localparam HALF_W = 16;
  localparam [HALF_W-1:0] HALF_BELOW_MAX = 16'hFFFE;

  // Saturating counters in 16-bit halves with registered carry look-ahead
  // Some events settle late in the clock of the unit that raises them, so
  // every event is registered before it counts. A read returns the next
  // count, which holds the event still pending, so reads see the same values
  // as with unregistered events.
  reg [COUNTERS-1:0] count_pending_reg;
  wire [COUNTERS-1:0] count_step;
  reg [HALF_W-1:0] count_low_reg[0:COUNTERS-1];
  reg [HALF_W-1:0] count_high_reg[0:COUNTERS-1];
  reg [COUNTERS-1:0] low_max_reg;
  reg [COUNTERS-1:0] high_max_reg;
  reg [HALF_W-1:0] count_low_next[0:COUNTERS-1];
  reg [HALF_W-1:0] count_high_next[0:COUNTERS-1];
  integer counter;
  integer slot;

  assign count_step = count_pending_reg & ~(low_max_reg & high_max_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_pending_reg <= {COUNTERS{1'b0}};
    end else begin
      count_pending_reg <= s_events;
    end
  end

  // Step each counter
  always @(*) begin
    for (slot = 0; slot < COUNTERS; slot = slot + 1) begin
      count_low_next[slot] = count_low_reg[slot] + {{(HALF_W - 1) {1'b0}}, count_step[slot]};
      count_high_next[slot] = count_high_reg[slot]
          + {{(HALF_W - 1) {1'b0}}, count_step[slot] && low_max_reg[slot]};
    end
  end

  always @(posedge clk) begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      if (!rst_n) begin
        count_low_reg[counter] <= {HALF_W{1'b0}};
        count_high_reg[counter] <= {HALF_W{1'b0}};
        low_max_reg[counter] <= 1'b0;
        high_max_reg[counter] <= 1'b0;
      end else if (count_step[counter]) begin
        count_low_reg[counter] <= count_low_next[counter];
        low_max_reg[counter]   <= (count_low_reg[counter] == HALF_BELOW_MAX);
        if (low_max_reg[counter]) begin
          count_high_reg[counter] <= count_high_next[counter];
          high_max_reg[counter]   <= (count_high_reg[counter] == HALF_BELOW_MAX);
        end
      end
    end
  end

  // Counter addressed by the read

  always @(*) begin
    case (s_addr)
      `PVL_REG_CNT_HDR_ERR:
      m_view = {count_high_next[`PVL_COUNT_HDR_ERR], count_low_next[`PVL_COUNT_HDR_ERR]};
      `PVL_REG_CNT_LLR_DROP:
      m_view = {count_high_next[`PVL_COUNT_LLR_DROP], count_low_next[`PVL_COUNT_LLR_DROP]};
      `PVL_REG_CNT_RPT_DROP:
      m_view = {count_high_next[`PVL_COUNT_RPT_DROP], count_low_next[`PVL_COUNT_RPT_DROP]};
      `PVL_REG_CNT_FALSE: m_view = {count_high_next[`PVL_COUNT_FALSE], count_low_next[`PVL_COUNT_FALSE]};
      `PVL_REG_CNT_REJECT: m_view = {count_high_next[`PVL_COUNT_REJECT], count_low_next[`PVL_COUNT_REJECT]};
      `PVL_REG_CNT_NO_STATS:
      m_view = {count_high_next[`PVL_COUNT_NO_STATS], count_low_next[`PVL_COUNT_NO_STATS]};
      `PVL_REG_SLIPS: m_view = {count_high_next[`PVL_COUNT_SLIPS], count_low_next[`PVL_COUNT_SLIPS]};
      `PVL_REG_INSERTS: m_view = {count_high_next[`PVL_COUNT_INSERTS], count_low_next[`PVL_COUNT_INSERTS]};
      `PVL_REG_CNT_CAND_DROP:
      m_view = {count_high_next[`PVL_COUNT_CAND_DROP], count_low_next[`PVL_COUNT_CAND_DROP]};
      default: m_view = {count_high_next[`PVL_COUNT_FRAMES], count_low_next[`PVL_COUNT_FRAMES]};
    endcase
  end

endmodule
