// Register file interrupt assertions
`include "pvl_defs.vh"

module pvl_regs_checker #(
    parameter int IRQ_W        = 9,
    parameter int LLR_DROP_BIT = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ev_llr_drop,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic             irq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Set LLR_DROP in the clock after the drop clock, which is the clock of
  // ev_llr_drop (interface specification, Dropped frames)
  a_llr_drop_status :
  assert property (ev_llr_drop |=> irq_status[LLR_DROP_BIT])
  else $error("IRQ_STATUS.LLR_DROP not set in the clock after the drop clock");

  // Follow the enabled status bits one clock later
  a_irq_registered :
  assert property ($past(rst_n) |-> irq == |$past(irq_status & irq_enable))
  else $error("irq is not the registered OR of the enabled status bits");

endmodule

bind pvl_regs pvl_regs_checker #(
    .IRQ_W       (IRQ_W),
    .LLR_DROP_BIT(IRQ_LLR_DROP)
) u_regs_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .ev_llr_drop(ev_llr_drop),
    .irq_status (irq_status_reg),
    .irq_enable (irq_enable_reg),
    .irq        (irq)
);
