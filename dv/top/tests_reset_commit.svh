// Commits written together with a flush

// Write CTRL with COMMIT and a flush request on a stalled ADC, after moving both bank
// selects in the shadow copy. The receiver ends up disabled, so the commit must be
// taken at once after the flush: COMMIT_PENDING reads clear and EPOCH toggled two
// clocks after the write, COMMIT_DONE is set and the windows address the other bank.
task automatic check_commit_with_flush(input string label, input logic [31:0] control,
                                       input bit to_bank1);
  logic [31:0] prior;
  logic [31:0] lut_word;
  logic [31:0] table_word;
  step(label);
  apb_write(`PVL_REG_IRQ_STATUS, 32'h0000_01FF);
  read_status(prior);
  if (prior[0] !== 1'b0) fail($sformatf("%s: commit pending before the write", label));
  apb_write(`PVL_REG_LUT_CTRL, to_bank1 ? 32'h2 : 32'h0);
  apb_write(`PVL_REG_TABLE_BANK, to_bank1 ? 32'h1 : 32'h0);
  expect_reg(`PVL_WIN_LUT_BASE + 16'h0100, to_bank1 ? 32'hA1A1_0001 : 32'hB2B2_0002, 32'hFFFF_FFFF,
             {label, ", LUT window before the write: "});
  apb_write(`PVL_REG_CTRL, control);
  check_flush_commit(label, prior);
  expect_reg(`PVL_REG_CTRL, 32'h0, 32'h7, {label, ", CTRL: "});
  expect_reg(`PVL_REG_IRQ_STATUS, 32'h20, 32'h20, {label, ", COMMIT_DONE: "});
  expect_reg(`PVL_REG_LUT_CTRL, to_bank1 ? 32'h2 : 32'h0, 32'h3, {label, ", LUT_CTRL shadow: "});

  // Bank 0 holds B2B2_0002 and 2222_2222, bank 1 A1A1_0001 and 1111_1111
  lut_word   = to_bank1 ? 32'hB2B2_0002 : 32'hA1A1_0001;
  table_word = to_bank1 ? 32'h2222_2222 : 32'h1111_1111;
  expect_reg(`PVL_WIN_LUT_BASE + 16'h0100, lut_word, 32'hFFFF_FFFF, {label, ", LUT window: "});
  expect_reg(`PVL_WIN_TABLE_BASE + 16'h0100, table_word, 32'hFFFF_FFFF,
             {label, ", table window: "});
  apb_write(`PVL_REG_IRQ_STATUS, 32'h0000_01FF);
endtask

// Enable without a commit and let samples run before stalling the ADC. End enabled
// with bank 0 selected.
task automatic test_commit_with_flush();
  step("enable without a commit");
  apb_write(`PVL_REG_CTRL, 32'h0000_0001);
  clocks(256);
  adc_on = 1'b0;
  clocks(4);

  // Enabled receiver: ENABLE cleared and COMMIT in one write
  check_commit_with_flush("ENABLE cleared and COMMIT in one write", 32'h0000_0004, 1'b1);

  // Disabled receiver: SOFT_RESET and COMMIT in one write
  check_commit_with_flush("SOFT_RESET and COMMIT in one write while disabled", 32'h0000_0006,
                          1'b0);
  adc_on = 1'b1;
  enable_receiver("after the flushed commits");
endtask

// Enable with a commit and flush with another one 10 clocks later
task automatic test_commit_after_enable();
  apb_write(`PVL_REG_CTRL, 32'h0000_0000);
  adc_on = 1'b0;
  clocks(4);
  enable_receiver("enable with a commit on a stalled ADC");
  check_commit_with_flush("SOFT_RESET, ENABLE cleared and COMMIT in one write", 32'h0000_0006,
                          1'b1);
  check_commit_with_flush("COMMIT while disabled", 32'h0000_0004, 1'b0);
  adc_on = 1'b1;
  enable_receiver("after the flushed commits");
endtask

// Write COMMIT right behind a soft reset on a running link. The receiver stays
// enabled, so the AFE takes the commit at a later sample, and the tagged sample
// must pass the 2048-sample buffer before COMMIT_PENDING clears.
task automatic test_commit_behind_soft_reset();
  logic [31:0] status;
  longint start;
  int buffer_samples = 2048;
  adc_on = 1'b1;
  enable_receiver("commit behind a soft reset");
  clocks(64);

  step("COMMIT written in the access right after a soft reset");
  apb_write(`PVL_REG_IRQ_STATUS, 32'h0000_01FF);
  apb_write(`PVL_REG_CTRL, 32'h0000_0003);
  apb_write(`PVL_REG_CTRL, 32'h0000_0005);
  start = cycle;
  do begin
    read_status(status);
  end while (status[0] === 1'b1 && cycle - start < buffer_samples);
  if (status[0] !== 1'b1) begin
    fail($sformatf("COMMIT_PENDING clear %0d clocks after the write, before the tagged sample can have left the sample buffer",
                   cycle - start));
  end
  wait_commit_clear("commit behind a soft reset", start, CommitClocks + 16);
  expect_reg(`PVL_REG_IRQ_STATUS, 32'h20, 32'h20, "COMMIT_DONE after the commit behind a soft reset: ");
endtask

// Write the LUT window right after bank swaps that complete at once: one taken while
// the receiver is disabled, one completed by a soft reset. Samples of the old epoch
// still read the window's bank for a while, so each write must wait for the bank
// and then land.
task automatic check_lut_words(input string label, input logic [31:0] base_word);
  for (int i = 0; i < 8; i++) begin
    expect_reg(`PVL_WIN_LUT_BASE + 16'(4 * i), base_word + 32'(i), 32'hFFFF_FFFF,
               $sformatf("%s, LUT entry %0d: ", label, i));
  end
endtask

task automatic test_lut_write_after_swap();
  logic [31:0] status;
  apb_write(`PVL_REG_CTRL, 32'h0000_0000);
  adc_on = 1'b1;
  clocks(16);

  step("LUT_EN on bank 0, committed while disabled");
  apb_write(`PVL_REG_LUT_CTRL, 32'h1);
  apb_write(`PVL_REG_CTRL, 32'h0000_0004);
  clocks(3000);

  step("bank 1 committed while disabled, then LUT window writes at once");
  apb_write(`PVL_REG_LUT_CTRL, 32'h3);
  apb_write(`PVL_REG_CTRL, 32'h0000_0004);
  read_status(status);
  if (status[0] !== 1'b0) fail("commit while disabled still pending");
  for (int i = 0; i < 8; i++) apb_write(`PVL_WIN_LUT_BASE + 16'(4 * i), 32'h0001_1000 + 32'(i));
  clocks(3000);
  check_lut_words("writes after a swap taken while disabled", 32'h0001_1000);

  step("swap to bank 0 taken by the AFE, soft reset while pending, then LUT window writes");
  enable_receiver("LUT writes behind a soft reset");
  // Let the samples of the commit taken while disabled leave the sample buffer, so the
  // one-bit epoch of the next commit is not met by samples two epochs old
  clocks(2200);
  apb_write(`PVL_REG_LUT_CTRL, 32'h1);
  apb_write(`PVL_REG_CTRL, 32'h0000_0005);
  clocks(100);
  read_status(status);
  if (status[0] !== 1'b1) fail("commit no longer pending 100 clocks after it was written");
  apb_write(`PVL_REG_CTRL, 32'h0000_0003);
  for (int i = 0; i < 8; i++) apb_write(`PVL_WIN_LUT_BASE + 16'(4 * i), 32'h0002_2000 + 32'(i));
  clocks(3000);
  check_lut_words("writes after a soft reset completed the swap", 32'h0002_2000);

  step("LUT off again");
  apb_write(`PVL_REG_LUT_CTRL, 32'h0);
  apb_write(`PVL_REG_CTRL, 32'h0000_0005);
  wait_commit_clear("LUT off again", cycle, CommitClocks + 16);
endtask
