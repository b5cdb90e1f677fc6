// Equalizer clip requests
`include "pvl_defs.vh"

module pvl_eq_clip_request (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    input  wire                   cfg_epoch,
    input  wire                   mv_valid,
    input  wire [           31:0] mv_var,
    input  wire [`PVL_STAG_W-1:0] mv_tag,
    input  wire                   header_epoch,
    input  wire                   sums_done,
    input  wire                   start_frame,
    input  wire                   start_data,
    output wire                   frame_request,
    output wire                   data_request,
    output wire                   data_settled,
    output wire                   header_pulse,
    output wire [`PVL_STAG_W-1:0] header_tag,
    output wire [           16:0] header_upper,
    output wire [           16:0] header_lower,
    output wire [           31:0] train_var,
    output wire [           31:0] data_var,
    output wire [`PVL_STAG_W-1:0] data_tag,
    output wire                   data_mmse,
    output wire [           16:0] data_upper,
    output wire [           16:0] data_lower
);

  // Measure the rails from the bias, zero when a rail is on the wrong side
  // verilator lint_off UNUSEDSIGNAL
  function [16:0] distance_above;
    input [47:0] rails;
    reg [15:0] rail;
    reg [15:0] bias;
    reg [16:0] difference;
    begin
      rail = rails[47:32];
      bias = rails[15:0];
      difference = {rail[15], rail} - {bias[15], bias};
      distance_above = difference[16] ? 17'd0 : difference;
    end
  endfunction

  function [16:0] distance_below;
    input [47:0] rails;
    reg [15:0] rail;
    reg [15:0] bias;
    reg [16:0] difference;
    begin
      rail = rails[31:16];
      bias = rails[15:0];
      difference = {bias[15], bias} - {rail[15], rail};
      distance_below = difference[16] ? 17'd0 : difference;
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Average the training variances and queue the requests
  wire mv_train1 = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN1;
  wire mv_train2 = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN2;
  wire mv_header = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER;
  wire mv_data = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;
  reg [31:0] train1_var_reg;
  // Bit 0 of the sum falls away in the halving.
  // verilator lint_off UNUSEDSIGNAL
  reg [16:0] train_low_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [15:0] train_high_a_reg;
  reg [15:0] train_high_b_reg;
  reg train_add_reg;
  reg [31:0] train_var_reg;
  wire [16:0] train_high_sum = {1'b0, train_high_a_reg} + {1'b0, train_high_b_reg} + {16'd0, train_low_reg[16]};

  always @(posedge clk) begin
    if (!rst_n) begin
      train1_var_reg   <= 32'd0;
      train_add_reg    <= 1'b0;
      train_low_reg    <= 17'd0;
      train_high_a_reg <= 16'd0;
      train_high_b_reg <= 16'd0;
      train_var_reg    <= 32'd0;
    end else begin
      if (mv_train1) train1_var_reg <= mv_var;
      train_add_reg    <= mv_train2;
      train_low_reg    <= {1'b0, train1_var_reg[15:0]} + {1'b0, mv_var[15:0]} + 17'd1;
      train_high_a_reg <= train1_var_reg[31:16];
      train_high_b_reg <= mv_var[31:16];
      if (train_add_reg) begin
        train_var_reg <= {train_high_sum, train_low_reg[15:1]};
      end
    end
  end

  reg frame_request_reg;
  reg data_request_reg;
  reg [31:0] data_var_reg;
  reg [`PVL_STAG_W-1:0] data_tag_reg;
  reg header_pulse_reg;
  reg [`PVL_STAG_W-1:0] header_tag_reg;
  reg data_settled_reg;
  // Only the clip fields and MMSE_EN of the configuration are used.
  // verilator lint_off UNUSEDSIGNAL
  wire [`PVL_CFG_W-1:0] header_cfg = (header_epoch == cfg_epoch) ? cfg_new : cfg_old;
  wire [`PVL_CFG_W-1:0] data_cfg = (data_tag_reg[`PVL_STAG_EPOCH] == cfg_epoch) ? cfg_new : cfg_old;
  // verilator lint_on UNUSEDSIGNAL
  reg [47:0] header_rails_reg;
  reg [47:0] data_rails_reg;
  reg mv_data_hold_reg;
  reg [16:0] header_upper_reg;
  reg [16:0] header_lower_reg;
  reg [16:0] data_upper_reg;
  reg [16:0] data_lower_reg;
  reg data_mmse_reg;

  // Take the rails and then their distances ahead of their use
  always @(posedge clk) begin
    mv_data_hold_reg <= mv_data;
    data_settled_reg <= !mv_data && !mv_data_hold_reg;
    header_rails_reg <= {
      header_cfg[`PVL_CFG_CLIP_HIGH], header_cfg[`PVL_CFG_CLIP_LOW], header_cfg[`PVL_CFG_BIAS]
    };
    data_rails_reg <= {
      data_cfg[`PVL_CFG_CLIP_HIGH], data_cfg[`PVL_CFG_CLIP_LOW], data_cfg[`PVL_CFG_BIAS]
    };
    data_mmse_reg <= data_cfg[`PVL_CFG_MMSE_EN];
    header_upper_reg <= distance_above(header_rails_reg);
    header_lower_reg <= distance_below(header_rails_reg);
    data_upper_reg <= distance_above(data_rails_reg);
    data_lower_reg <= distance_below(data_rails_reg);
  end

  always @(posedge clk) begin
    if (!rst_n || flush || mv_train1) begin
      frame_request_reg <= 1'b0;
      data_request_reg  <= 1'b0;
      header_pulse_reg  <= 1'b0;
    end else begin
      header_pulse_reg <= mv_header;
      if (sums_done) frame_request_reg <= 1'b1;
      else if (start_frame) frame_request_reg <= 1'b0;
      if (mv_data) data_request_reg <= 1'b1;
      else if (start_data) data_request_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mv_data) begin
      data_var_reg <= mv_var;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      header_tag_reg <= {`PVL_STAG_W{1'b0}};
      data_tag_reg   <= {`PVL_STAG_W{1'b0}};
    end else begin
      header_tag_reg <= mv_tag;
      if (mv_data) data_tag_reg <= mv_tag;
    end
  end

  assign frame_request = frame_request_reg;
  assign data_request  = data_request_reg;
  assign data_settled  = data_settled_reg;
  assign header_pulse  = header_pulse_reg;
  assign header_tag    = header_tag_reg;
  assign header_upper  = header_upper_reg;
  assign header_lower  = header_lower_reg;
  assign train_var     = train_var_reg;
  assign data_var      = data_var_reg;
  assign data_tag      = data_tag_reg;
  assign data_mmse     = data_mmse_reg;
  assign data_upper    = data_upper_reg;
  assign data_lower    = data_lower_reg;

endmodule
