// APB4 protocol checker
`include "pvl_defs.vh"

module pvl_apb_checker #(
    parameter int ADDR_W   = 16,
    parameter int CONFIG_W = 1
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
    input logic              pslverr,
    input logic              lut_rd,
    input logic              lut_wr,
    input logic              lut_ready,
    input logic              cfg_epoch,
    input logic              commit_req,
    input logic              commit_take,
    input logic              commit_drained,
    input logic              flush,
    input logic              rx_enable,
    input logic [CONFIG_W-1:0] config_new,
    input logic [CONFIG_W-1:0] config_old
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

  // Completion bound: registers without a wait state, windows with one, and
  // a LUT read one more for each clock in which the datapath holds it
  a_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_of_reset && psel && penable && paddr[1:0] == 2'b00
                   && paddr[15:12] != 4'h4 && paddr[15:10] != 6'b1000_00 |-> pready)
  else $error("APB register access took a wait state");

  a_window_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_of_reset && psel && penable && !pready && !((lut_rd || lut_wr) && !lut_ready)
                   |=> pready)
  else $error("APB window access took more than its wait state");

  // Epoch swaps: only at a commit taken by the AFE, a flush or a disabled
  // receiver, never again before the epoch before has drained, and the
  // configuration of the epoch that ends becomes the old one unchanged
  logic draining;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !rx_enable || commit_drained) begin
      draining <= 1'b0;
    end else if (cfg_epoch != $past(cfg_epoch) && !$past(flush) && $past(rx_enable)) begin
      draining <= 1'b1;
    end
  end

  a_epoch_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_of_reset && $changed(cfg_epoch) |->
                   $past((commit_req && commit_take) || flush || !rx_enable))
  else $error("configuration epoch changed without a commit, flush or disable");

  a_epoch_swap_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_of_reset && $changed(cfg_epoch) |-> !draining)
  else $error("configuration epoch changed before the epoch before had drained");

  // Judge only known configurations, because a netlist run from unknown flip-flops
  // holds unknown data in the configuration until the first commit loads it
  a_epoch_config_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_of_reset && $past(rst_n) &&
                   !$isunknown({config_new, config_old, $past(config_new), $past(config_old)}) |->
                   ($changed(cfg_epoch) ? config_old == $past(config_new)
                                        : $stable(config_new) && $stable(config_old)))
  else $error("configuration of a live epoch changed");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) completion && pslverr |-> prdata == 32'd0)
  else $error("APB refused access returned data");

endmodule

bind pvl_regs pvl_apb_checker #(
    .ADDR_W  (`PVL_APB_ADDR_W),
    .CONFIG_W(`PVL_CFG_W + `PVL_TIA_BUS_W + `PVL_CAL_BUS_W)
) u_apb_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .paddr       (s_apb_paddr),
    .pwdata      (s_apb_pwdata),
    .pstrb       (s_apb_pstrb),
    .prdata      (s_apb_prdata),
    .pready      (s_apb_pready),
    .pslverr     (s_apb_pslverr),
    .lut_rd      (lut_rd),
    .lut_wr      (lut_wr),
    .lut_ready   (lut_ready),
    .cfg_epoch   (cfg_epoch),
    .commit_req  (commit_req),
    .commit_take (commit_take),
    .commit_drained(commit_drained),
    .flush       (flush),
    .rx_enable   (rx_enable),
    .config_new  ({cfg_new, tia_new, cal_new}),
    .config_old  ({cfg_old, tia_old, cal_old})
);
