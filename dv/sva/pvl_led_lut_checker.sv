// LED post-distortion checker
`include "pvl_defs.vh"

module pvl_led_lut_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic       m_valid,
    input logic       lutp_valid,
    input logic [2:0] queue_level,
    input logic       queue_push,
    input logic       queue_pop,
    input logic       lut_wr,
    input logic       lut_rd,
    input logic       lut_ready,
    input logic       datapath_read,
    input logic       datapath_bank,
    input logic       apb_bank
);

  localparam LATENCY = `PVL_LAT_LUT;

  // Queue level stays within its depth
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 3'd4)
  else $error("LUT queue level above four");

  // No pop from an empty queue
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_level != 3'd0)
  else $error("LUT queue popped while empty");

  logic [4:0] reset_age;

  // Count clocks since reset, so a check never spans one
  always_ff @(posedge clk) begin
    if (!rst_n) reset_age <= 5'd0;
    else if (reset_age != 5'd31) reset_age <= reset_age + 5'd1;
  end

  // Fixed latency through the LUT
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > LATENCY && $past(
      s_valid, LATENCY
  ) |-> m_valid)
  else $error("LUT output missing");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("LUT output without an input");

  // The window and the datapath never share a bank in one clock
  wire datapath_in_apb_bank = datapath_read && (datapath_bank == apb_bank);

  assert property (@(posedge clk) disable iff (!rst_n) (lut_rd || lut_wr) && lut_ready |-> !datapath_in_apb_bank)
  else $error("LUT window access taken while the datapath reads that bank");

  assert property (@(posedge clk) disable iff (!rst_n) (lut_rd || lut_wr) && !lut_ready |-> datapath_in_apb_bank)
  else $error("LUT window access held while the datapath leaves that bank alone");

  // Held window reads and writes are visible in coverage
  cover property (@(posedge clk) disable iff (!rst_n) lut_rd && !lut_ready);
  cover property (@(posedge clk) disable iff (!rst_n) lut_wr && !lut_ready);

  // Dropped entries are visible in coverage
  cover property (@(posedge clk) disable iff (!rst_n) lutp_valid && !queue_push);

endmodule

bind pvl_led_lut pvl_led_lut_checker u_led_lut_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .m_valid    (m_valid),
    .lutp_valid (lutp_valid),
    .queue_level(queue_level_reg),
    .queue_push (queue_push),
    .queue_pop  (queue_pop),
    .lut_wr     (lut_wr),
    .lut_rd     (lut_rd),
    .lut_ready  (lut_ready),
    .datapath_read(lut_read),
    .datapath_bank(bank_reg[5]),
    .apb_bank   (apb_bank)
);
