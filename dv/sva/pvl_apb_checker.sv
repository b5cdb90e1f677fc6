// APB4 protocol checker
`include "pvl_defs.vh"

module pvl_apb_checker #(
    parameter int ADDR_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  logic out_of_reset;
  logic completion;

  assign completion = psel && penable && pready;

  // Track the first clock after reset
  always_ff @(posedge clk) out_of_reset <= rst_n;

  // Requester rules
  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && psel && penable && !pready |=>
                   psel && penable && $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB request changed while waiting");

  a_enable_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && completion |=> !penable)
  else $error("APB penable held after completion");

  // Completer rules
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n || !out_of_reset |-> !pready && !pslverr)
  else $error("APB pready during reset or the clock after it");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("APB pready outside an access phase");

  a_error_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> completion)
  else $error("APB pslverr outside a completion");

  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else $error("APB response is unknown");

  a_known_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completion && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("APB read data is unknown");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) completion && pslverr |-> prdata == 32'd0)
  else $error("APB refused access returned data");

endmodule

bind pvl_regs pvl_apb_checker #(
    .ADDR_W(`PVL_APB_ADDR_W)
) u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);
