// =============================================================================
// ks_pkg.sv
// Shared types, sizes and build configuration
// =============================================================================
package ks_pkg;

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES         = 4;
  localparam int unsigned NMAX          = 512;
  localparam int unsigned LOG2_NMAX     = 9;
  localparam int unsigned BEAT_W        = LOG2_NMAX - 2;
  localparam int unsigned SC_W          = LOG2_NMAX;
  localparam int unsigned ADC_W         = 12;
  localparam int unsigned SAMPLE_W      = 14;
  localparam int unsigned BIN_W         = 16;
  localparam int unsigned CSI_W         = 16;
  localparam int unsigned SHIFT_W       = 5;
  localparam int unsigned EXP_W         = 2;
  localparam int unsigned LLR_W         = 6;
  localparam int unsigned HDR_LLR_W     = 8;
  localparam int unsigned LLRS_PER_BEAT = 32;
  localparam int unsigned PILOT_MAX     = 32;
  localparam int unsigned PILOT_W       = 5;
  localparam int unsigned PILOT_GROUPS  = PILOT_MAX / LANES;
  localparam int unsigned PILOT_SYMBOLS = 32;
  localparam int unsigned ENTRY_W       = 5;
  localparam int unsigned STORE_BINS    = 6144;
  localparam int unsigned CONTEXTS      = 2;
  localparam int unsigned CTX_W         = 1;
  localparam int unsigned QMAX          = 4;
  localparam int unsigned PN_TAPS       = QMAX + 1;
  localparam int unsigned CHAN_LEN_W    = 8;
  localparam int unsigned BACKOFF_W     = 7;
  localparam int unsigned PHASE_W       = 32;
  localparam int unsigned ANGLE_W       = 16;
  localparam int unsigned TIME_W        = 32;
  localparam int unsigned NSYM_W        = 8;
  localparam int unsigned GAIN_W        = 6;
  localparam int unsigned TAG_W         = 8;
  localparam int unsigned SYNC_REF_LEN  = 192;
  localparam int unsigned SYNC_DET_LEN  = 64;
  localparam int unsigned HDR_FIELD_W   = 10;
  localparam int unsigned HDR_CODED     = 48;
  localparam int unsigned APB_ADDR_W    = 14;
  localparam int unsigned APB_DATA_W    = 32;
  localparam int unsigned STATUS_W      = 160;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        buffered;
    int unsigned nmax;
    int unsigned sample_w;
    int unsigned bin_w;
    int unsigned llr_w;
    int unsigned store_bins;
    int unsigned pilot_max;
    int unsigned pilot_symbols;
    int unsigned contexts;
    int unsigned qmax;
    int unsigned delay_line;
    int unsigned status_depth;
    int unsigned ram_flop_bits;
  } cfg_t;

  localparam cfg_t CFG_NOBUF = '{
    buffered:      1'b0,
    nmax:          NMAX,
    sample_w:      SAMPLE_W,
    bin_w:         BIN_W,
    llr_w:         LLR_W,
    store_bins:    STORE_BINS,
    pilot_max:     PILOT_MAX,
    pilot_symbols: PILOT_SYMBOLS,
    contexts:      CONTEXTS,
    qmax:          QMAX,
    delay_line:    384,
    status_depth:  4,
    ram_flop_bits: 4096
  };

  localparam cfg_t CFG_BUF = '{
    buffered:      1'b1,
    nmax:          NMAX,
    sample_w:      SAMPLE_W,
    bin_w:         BIN_W,
    llr_w:         LLR_W,
    store_bins:    STORE_BINS,
    pilot_max:     PILOT_MAX,
    pilot_symbols: PILOT_SYMBOLS,
    contexts:      CONTEXTS,
    qmax:          QMAX,
    delay_line:    384,
    status_depth:  4,
    ram_flop_bits: 4096
  };

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SYM_FULL_PILOT = 2'd0,
    SYM_HEADER     = 2'd1,
    SYM_DATA       = 2'd2
  } sym_kind_e;

  typedef enum logic [2:0] {
    MOD_BPSK   = 3'd0,
    MOD_QPSK   = 3'd1,
    MOD_QAM16  = 3'd2,
    MOD_QAM64  = 3'd3,
    MOD_QAM256 = 3'd4
  } mod_e;

  typedef enum logic [1:0] {
    SC_NULL  = 2'd0,
    SC_DATA  = 2'd1,
    SC_PILOT = 2'd2
  } sc_kind_e;

  typedef enum logic [2:0] {
    OUT_OK           = 3'd0,
    OUT_HEADER_ERROR = 3'd1,
    OUT_OVERFLOW     = 3'd2,
    OUT_TIMEOUT      = 3'd3,
    OUT_TRUNCATED    = 3'd4,
    OUT_DROPPED      = 3'd5,
    OUT_DISABLED     = 3'd6,
    OUT_EST_FAILED   = 3'd7
  } outcome_e;

  // ---------------------------------------------------------------------------
  // Complex values (I in the low half)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [ADC_W-1:0] q;
    logic signed [ADC_W-1:0] i;
  } adc_sample_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } sample_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] q;
    logic signed [BIN_W-1:0] i;
  } bin_t;

  typedef logic [TIME_W-1:0] time_stamp_t;

  // QPSK code: bit 0 set for negative I, bit 1 set for negative Q
  typedef logic [1:0] qpsk_t;

  // ---------------------------------------------------------------------------
  // Settings from the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]           log2n;
    logic                 cp_quarter;
    logic [BACKOFF_W-1:0] backoff;
    logic [5:0]           pilot_count;
    logic [NSYM_W-1:0]    max_nsym;
    logic [15:0]          timeout;
  } static_set_t;

  typedef struct packed {
    mod_e                  modulation;
    logic [1:0]            q_half;
    logic [CHAN_LEN_W-1:0] chan_len;
    logic                  two_fp;
    logic [7:0]            llr_scale;
  } pkt_set_t;

  typedef struct packed {
    logic                 energy_gate;
    logic [15:0]          energy_thresh;
    logic [15:0]          step_thresh;
    logic [15:0]          auto_thresh;
    logic [15:0]          xcorr_thresh;
    logic [11:0]          search_window;
  } sync_set_t;

  typedef struct packed {
    logic signed [ADC_W-1:0] dc_i;
    logic signed [ADC_W-1:0] dc_q;
    logic signed [15:0]      iq_gain;
    logic signed [15:0]      iq_phase;
    logic [GAIN_W-1:0]       gain;
    logic                    dc_en;
    logic                    dc_freeze;
    logic                    dc_train;
    logic [2:0]              dc_shift;
    logic                    iq_en;
    logic                    iq_freeze;
    logic [3:0]              iq_window;
    logic [2:0]              iq_shift;
    logic                    agc_en;
    logic                    agc_freeze;
    logic [8:0]              agc_target;
    logic [GAIN_W-1:0]       agc_coarse_max;
    logic [GAIN_W-1:0]       agc_fine_max;
    logic [GAIN_W-1:0]       agc_clip_step;
    logic [7:0]              agc_settle;
  } fe_set_t;

  typedef enum logic [2:0] {
    AGC_OFF    = 3'd0,
    AGC_LISTEN = 3'd1,
    AGC_COARSE = 3'd2,
    AGC_FINE   = 3'd3,
    AGC_FROZEN = 3'd4
  } agc_state_e;

  typedef struct packed {
    logic signed [ADC_W-1:0] dc_i;
    logic signed [ADC_W-1:0] dc_q;
    logic signed [15:0]      iq_gain;
    logic signed [15:0]      iq_phase;
    logic [GAIN_W-1:0]       gain;
    agc_state_e              agc_state;
    logic [8:0]              agc_level;
  } fe_status_t;

  typedef struct packed {
    sc_kind_e             kind;
    logic [PILOT_W-1:0]   pilot;
  } occ_entry_t;

  typedef struct packed {
    logic [SC_W-1:0]      position;
    qpsk_t                value;
  } pilot_entry_t;

  typedef occ_entry_t   [NMAX-1:0]         occ_table_t;
  typedef qpsk_t        [NMAX-1:0]         fp_table_t;
  typedef pilot_entry_t [PILOT_MAX-1:0]    pilot_table_t;
  typedef qpsk_t        [SYNC_REF_LEN-1:0] sync_ref_t;

  // ---------------------------------------------------------------------------
  // Sample side streams (valid only)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sample_t [LANES-1:0]  lane;
    logic [TIME_W-1:0]    time_stamp;
  } fe_beat_t;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    sym_kind_e            kind;
    logic [NSYM_W-1:0]    index;
    logic [BACKOFF_W-1:0] backoff;
  } sym_desc_t;

  typedef struct packed {
    sample_t [LANES-1:0]  lane;
    logic                 sop;
    logic                 eop;
    sym_desc_t            desc;
  } frame_beat_t;

  // Beat j carries bins bitrev(4j + l) on lane l
  typedef struct packed {
    bin_t [LANES-1:0]     lane;
    logic [BEAT_W-1:0]    beat;
    logic                 sop;
    logic                 eop;
    logic [EXP_W-1:0]     exponent;
    sym_desc_t            desc;
  } fft_beat_t;

  typedef struct packed {
    logic [TIME_W-1:0]         start;
    logic signed [PHASE_W-1:0] cfo;
    logic [15:0]               metric;
  } sync_det_t;

  // ---------------------------------------------------------------------------
  // Channel store writes from the joint estimator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bin_t                 mant;
    logic [SHIFT_W-1:0]   shift;
  } inv_t;

  typedef struct packed {
    inv_t                 inv;
    logic [CSI_W-1:0]     csi;
  } chan_entry_t;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [PILOT_W-1:0]   pilot;
    bin_t                 coef;
    logic                 last;
  } coef_wr_t;

  // Outcome of an estimate, valid with the last reciprocal beat
  typedef struct packed {
    logic                      fallback;
    logic                      failed;
  } est_flags_t;

  typedef struct packed {
    logic [CTX_W-1:0]          ctx;
    logic [BEAT_W-1:0]         beat;
    chan_entry_t [LANES-1:0]   entry;
    logic                      last;
    est_flags_t                est;
  } inv_wr_t;

  // ---------------------------------------------------------------------------
  // Pilot buffer port (CPE request, PN equalizer response)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [ENTRY_W-1:0]   entry;
    logic [2:0]           group;
  } pilot_req_t;

  typedef struct packed {
    bin_t [LANES-1:0]     pilot;
    bin_t [LANES-1:0]     coef;
  } pilot_rsp_t;

  typedef struct packed {
    sym_desc_t            desc;
    logic [ENTRY_W-1:0]   entry;
    logic [EXP_W-1:0]     exponent;
  } sym_avail_t;

  // Component q of the trajectory sits at index q + QMAX/2
  typedef struct packed {
    sym_desc_t            desc;
    bin_t [PN_TAPS-1:0]   comp;
  } traj_t;

  // ---------------------------------------------------------------------------
  // Equalized stream and LLRs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bin_t                 z;
    logic [CSI_W-1:0]     csi;
    sc_kind_e             kind;
  } eq_bin_t;

  typedef struct packed {
    eq_bin_t [LANES-1:0]  lane;
    logic [BEAT_W-1:0]    beat;
    logic                 sop;
    logic                 eop;
    sym_desc_t            desc;
  } eq_beat_t;

  typedef struct packed {
    logic [CTX_W-1:0]                       ctx;
    logic signed [LANES-1:0][HDR_LLR_W-1:0] llr;
    logic [LANES-1:0]                       mask;
    logic                                   sop;
    logic                                   eop;
  } hdr_llr_t;

  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic                     crc_ok;
    logic [1:0]               flags;
    logic [NSYM_W-1:0]        nsym;
  } hdr_result_t;

  typedef struct packed {
    logic                 aborted;
    logic [TAG_W-1:0]     tag;
    logic [NSYM_W-1:0]    symbol;
    logic [5:0]           count;
    logic                 last_of_symbol;
    logic                 first_of_symbol;
  } llr_user_t;

  localparam int unsigned LLR_USER_W = $bits(llr_user_t);

  // ---------------------------------------------------------------------------
  // Packet contexts and status
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 active;
    logic [TAG_W-1:0]     tag;
    pkt_set_t             set;
    logic                 framing_done;
    logic [NSYM_W-1:0]    last_framed;
    logic                 hdr_done;
    logic                 hdr_ok;
    logic [NSYM_W-1:0]    nsym;
    logic                 coef_ready;
    logic                 chan_ready;
    logic                 aborted;
  } ctx_state_t;

  typedef ctx_state_t [CONTEXTS-1:0] ctx_array_t;

  typedef struct packed {
    logic [STATUS_W-133:0]     reserved;
    logic                      est_fallback;
    logic [15:0]               evm;
    logic [15:0]               snr;
    logic [GAIN_W-1:0]         gain;
    logic [TIME_W-1:0]         timing;
    logic signed [PHASE_W-1:0] cfo;
    logic [NSYM_W-1:0]         delivered;
    logic [NSYM_W-1:0]         nsym;
    logic [1:0]                flags;
    outcome_e                  outcome;
    logic [TAG_W-1:0]          tag;
  } status_t;

  typedef struct packed {
    logic [15:0]          evm;
    logic [15:0]          snr;
  } quality_t;

  typedef struct packed {
    logic                 est_failed;
    logic                 est_fallback;
    logic                 missed;
    logic                 disabled;
    logic                 dropped;
    logic                 false_alarm;
    logic                 truncated;
    logic                 timeout;
    logic                 overflow;
    logic                 header_error;
    logic                 record;
  } seq_events_t;

  localparam int unsigned EVENT_COUNT = $bits(seq_events_t);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [SC_W-1:0] bitrev(input logic [SC_W-1:0] value, input logic [3:0] log2n);
    logic [SC_W-1:0] result;
    result = '0;
    for (int b = 0; b < SC_W; b++) begin
      if (b < int'(log2n)) result[int'(log2n)-1-b] = value[b];
    end
    return result;
  endfunction

endpackage
