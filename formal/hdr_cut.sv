// Header decoder cut for the sequencer proofs
`include "pvl_defs.vh"

// Header decoder cut out: its decisions come at any time the rules allow
module pvl_hdr_decode #(
    parameter SUM_W = 11
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     s_abort,
    input  wire                     s_valid,
    input  wire [   `PVL_LLR_W-1:0] s_llr,
    input  wire [              5:0] s_index,
    input  wire                     s_last,
    output wire                     m_done,
    output wire                     m_ok,
    output wire                     m_crc_error,
    output wire                     m_field_error,
    output wire [`PVL_HDR_BITS-1:0] m_bits
);

  // Drive no output, so every output is a free input of the proof
  wire                     free_done;
  wire                     free_ok;
  wire                     free_crc_error;
  wire                     free_field_error;
  wire [`PVL_HDR_BITS-1:0] free_bits;

  assign m_done        = free_done;
  assign m_ok          = free_ok;
  assign m_crc_error   = free_crc_error;
  assign m_field_error = free_field_error;
  assign m_bits        = free_bits;

endmodule
