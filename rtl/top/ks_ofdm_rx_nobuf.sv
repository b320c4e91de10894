// =============================================================================
// ks_ofdm_rx_nobuf.sv
// Receiver top, no-buffer build
// =============================================================================
module ks_ofdm_rx_nobuf
  import ks_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic test_mode,

  // ADC sample stream
  input  logic                     s_axis_tvalid,
  output logic                     s_axis_tready,
  input  logic [LANES*2*ADC_W-1:0] s_axis_tdata,

  // RF gain word
  output logic [GAIN_W-1:0] rf_gain,

  // LLR stream
  output logic                           m_axis_tvalid,
  input  logic                           m_axis_tready,
  output logic [LLRS_PER_BEAT*LLR_W-1:0] m_axis_tdata,
  output logic                           m_axis_tlast,
  output logic [         LLR_USER_W-1:0] m_axis_tuser,

  // Status records
  output logic                m_axis_status_tvalid,
  input  logic                m_axis_status_tready,
  output logic [STATUS_W-1:0] m_axis_status_tdata,

  // APB
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [APB_DATA_W-1:0] pwdata,
  output logic [APB_DATA_W-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,

  output logic irq
);

  ks_ofdm_rx #(
    .CFG(CFG_NOBUF)
  ) u_rx (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (test_mode),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .s_axis_tdata        (s_axis_tdata),
    .rf_gain             (rf_gain),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tlast        (m_axis_tlast),
    .m_axis_tuser        (m_axis_tuser),
    .m_axis_status_tvalid(m_axis_status_tvalid),
    .m_axis_status_tready(m_axis_status_tready),
    .m_axis_status_tdata (m_axis_status_tdata),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq)
  );

endmodule
