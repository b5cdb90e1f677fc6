// AXI4-Stream master checker
module pvl_axis_checker #(
    parameter int DATA_W = 64,
    parameter int KEEP_W = 8,
    parameter int USER_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [KEEP_W-1:0] tkeep,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  logic out_of_reset;
  logic reset_seen;

  // Track the first clock after reset
  always_ff @(posedge clk) out_of_reset <= rst_n;

  // Check nothing before the first reset, since a random start state may present anything
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) reset_seen && (!rst_n || !out_of_reset) |-> !tvalid)
  else $error("AXI4-Stream tvalid during reset or the clock after it");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(tvalid))
  else $error("AXI4-Stream tvalid is unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tvalid |-> !$isunknown(
      {tdata, tkeep, tuser, tlast}
  ))
  else $error("AXI4-Stream beat is unknown");

  a_beat_not_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && tvalid && !tready |=> tvalid)
  else $error("AXI4-Stream beat withdrawn");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("AXI4-Stream beat changed while stalled");

endmodule
