// =============================================================================
// ks_tb_if.sv
// Receiver port bundle with stream protocol checks
// =============================================================================
interface ks_tb_if (
  input logic clk
);

  import ks_pkg::*;

  logic                           rst_n;
  logic                           test_mode;

  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic [LANES*2*ADC_W-1:0]       s_axis_tdata;

  logic [GAIN_W-1:0]              rf_gain;

  logic                           m_axis_tvalid;
  logic                           m_axis_tready;
  logic [LLRS_PER_BEAT*LLR_W-1:0] m_axis_tdata;
  logic                           m_axis_tlast;
  logic [LLR_USER_W-1:0]          m_axis_tuser;

  logic                           m_axis_status_tvalid;
  logic                           m_axis_status_tready;
  logic [STATUS_W-1:0]            m_axis_status_tdata;

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic [APB_ADDR_W-1:0]          paddr;
  logic [APB_DATA_W-1:0]          pwdata;
  logic [APB_DATA_W-1:0]          prdata;
  logic                           pready;
  logic                           pslverr;

  logic                           irq;

  // Rising edges since time zero
  longint unsigned                cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  // An offered beat stays, unchanged, until it is taken
  llr_hold : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
    else $error("LLR beat withdrawn before it was taken");

  llr_stable : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> $stable(m_axis_tdata) && $stable(m_axis_tuser)
                                         && $stable(m_axis_tlast))
    else $error("LLR beat changed before it was taken");

  status_hold : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid && !m_axis_status_tready |=> m_axis_status_tvalid)
    else $error("status record withdrawn before it was taken");

  status_stable : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid && !m_axis_status_tready |=> $stable(m_axis_status_tdata))
    else $error("status record changed before it was taken");

  // Outputs known out of reset
  outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({s_axis_tready, m_axis_tvalid, m_axis_status_tvalid, pready, irq, rf_gain}))
    else $error("control output unknown out of reset");

  llr_data_known : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tuser, m_axis_tlast}))
    else $error("LLR beat with unknown bits");

  status_data_known : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid |-> !$isunknown(m_axis_status_tdata))
    else $error("status record with unknown bits");

  // Ports quiet in reset
  reset_quiet : assert property (@(posedge clk)
    !rst_n |-> !s_axis_tready && !m_axis_tvalid && !m_axis_status_tvalid && !pready)
    else $error("port active in reset");

endinterface
