// =============================================================================
// ks_regs.sv
// APB registers, tables, interrupts and clock enables
// =============================================================================
module ks_regs
  import ks_pkg::*;
#(
  parameter cfg_t CFG = CFG_NOBUF
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          test_mode,
  input  logic                          psel,
  input  logic                          penable,
  input  logic                          pwrite,
  input  logic         [APB_ADDR_W-1:0] paddr,
  input  logic         [APB_DATA_W-1:0] pwdata,
  output logic         [APB_DATA_W-1:0] prdata,
  output logic                          pready,
  output logic                          pslverr,
  output logic                          irq,
  output logic                          rx_enable,
  input  logic                          rx_idle,
  output static_set_t                   static_set,
  output pkt_set_t                      pkt_set,
  output sync_set_t                     sync_set,
  output fe_set_t                       fe_set,
  input  fe_status_t                    fe_status,
  output occ_table_t                    occ_table,
  output fp_table_t                     fp_table,
  output pilot_table_t                  pilot_table,
  output sync_ref_t                     sync_ref,
  input  seq_events_t                   events,
  input  logic                          back_needed,
  input  logic                          est_needed,
  output logic                          en_back,
  output logic                          en_est
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [15:0] counter_t;

  // verilog_format: off
  localparam addr_t ADDR_CTRL        = 14'h0000;
  localparam addr_t ADDR_STATUS      = 14'h0004;
  localparam addr_t ADDR_BUILD       = 14'h0008;
  localparam addr_t ADDR_IRQ_STATUS  = 14'h0010;
  localparam addr_t ADDR_IRQ_ENABLE  = 14'h0014;
  localparam addr_t ADDR_FRAME       = 14'h0020;
  localparam addr_t ADDR_TIMEOUT     = 14'h0024;
  localparam addr_t ADDR_PACKET      = 14'h0030;
  localparam addr_t ADDR_SYNC_ENERGY = 14'h0040;
  localparam addr_t ADDR_SYNC_DETECT = 14'h0044;
  localparam addr_t ADDR_SYNC_SEARCH = 14'h0048;
  localparam addr_t ADDR_FE_DC       = 14'h0050;
  localparam addr_t ADDR_FE_IQ       = 14'h0054;
  localparam addr_t ADDR_FE_GAIN     = 14'h0058;
  localparam addr_t ADDR_FE_LOOP     = 14'h005C;
  localparam addr_t ADDR_FE_DC_LOOP  = 14'h0060;
  localparam addr_t ADDR_FE_IQ_LOOP  = 14'h0064;
  localparam addr_t ADDR_FE_AGC_LEVEL  = 14'h0068;
  localparam addr_t ADDR_FE_AGC_STEP   = 14'h006C;
  localparam addr_t ADDR_FE_AGC_SETTLE = 14'h0070;
  localparam addr_t ADDR_FE_DC_EST   = 14'h0074;
  localparam addr_t ADDR_FE_IQ_EST   = 14'h0078;
  localparam addr_t ADDR_FE_AGC_EST  = 14'h007C;
  localparam addr_t ADDR_COUNTERS    = 14'h0080;

  // Table bases, each aligned to its own size
  localparam addr_t ADDR_OCC_TABLE   = 14'h1000;
  localparam addr_t ADDR_FP_TABLE    = 14'h1200;
  localparam addr_t ADDR_PILOT_TABLE = 14'h1400;
  localparam addr_t ADDR_SYNC_REF    = 14'h1600;

  localparam int OCC_PER_WORD    = 4;
  localparam int CODES_PER_WORD  = 16;
  localparam int OCC_WORD_W      = $clog2(NMAX / OCC_PER_WORD);
  localparam int FP_WORD_W       = $clog2(NMAX / CODES_PER_WORD);
  localparam int PILOT_WORD_W    = $clog2(PILOT_MAX);
  localparam int SYNC_WORDS      = SYNC_REF_LEN / CODES_PER_WORD;
  localparam int SYNC_WORD_W     = $clog2(SYNC_WORDS);
  localparam int REGISTER_PAGE_W = 7;

  localparam logic [15:0] BUILD_ID = 16'h4B53;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam static_set_t STATIC_RESET = '{
    log2n: 4'd6,
    cp_quarter: 1'b0,
    backoff: '0,
    pilot_count: 6'd4,
    max_nsym: 8'd255,
    timeout: 16'h4000
  };

  localparam pkt_set_t PKT_RESET = '{
    modulation: MOD_BPSK,
    q_half: 2'd0,
    chan_len: 8'd8,
    two_fp: 1'b0,
    llr_scale: 8'd64
  };

  localparam sync_set_t SYNC_RESET = '{
    energy_gate: 1'b0,
    energy_thresh: '0,
    step_thresh: '0,
    auto_thresh: '0,
    xcorr_thresh: '0,
    search_window: 12'd2048
  };

  localparam fe_set_t FE_RESET = '{
    dc_i: '0,
    dc_q: '0,
    iq_gain: 16'h4000,
    iq_phase: '0,
    gain: '0,
    dc_en: 1'b0,
    dc_freeze: 1'b0,
    dc_train: 1'b0,
    dc_shift: 3'd3,
    iq_en: 1'b0,
    iq_freeze: 1'b0,
    iq_window: 4'd6,
    iq_shift: 3'd0,
    agc_en: 1'b0,
    agc_freeze: 1'b0,
    agc_target: 9'd228,
    agc_coarse_max: 6'd63,
    agc_fine_max: 6'd4,
    agc_clip_step: 6'd24,
    agc_settle: 8'd8
  };

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                           pready_q;
  word_t                          read_data_q;
  logic                           error_q;
  logic                           write_settings_q;
  logic                           write_tables_q;
  logic                           write_events_q;
  logic                           rx_enable_q;
  logic                           force_back_q;
  logic                           force_est_q;
  static_set_t                    static_q;
  pkt_set_t                       pkt_q;
  sync_set_t                      sync_q;
  fe_set_t                        fe_q;
  occ_table_t                     occ_q;
  fp_table_t                      fp_q;
  pilot_table_t                   pilot_q;
  sync_ref_t                      sync_ref_q;
  logic         [EVENT_COUNT-1:0] irq_status_q;
  logic         [EVENT_COUNT-1:0] irq_enable_q;
  logic                           irq_q;
  counter_t     [EVENT_COUNT-1:0] counter_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic                           transfer_open;
  logic                           transfer_done;
  logic                           write_done;
  logic                           hit_occ;
  logic                           hit_fp;
  logic                           hit_pilot;
  logic                           hit_sync_ref;
  logic         [SYNC_WORD_W-1:0] sync_word;
  logic                           hit_counter;
  logic         [            3:0] counter_index;
  logic                           hit_register;
  logic                           hit_settings;
  logic                           hit_table;
  logic                           hit_events;
  logic                           hit_locked;
  logic                           unlocked;
  logic                           access_error;

  function automatic logic in_block(addr_t addr, addr_t base, int low_bits);
    return (addr >> low_bits) == (base >> low_bits);
  endfunction

  // A transfer is open from its setup cycle to the cycle before it completes
  assign transfer_open = psel && !(penable && pready_q);
  assign transfer_done = psel && penable && pready_q;
  assign write_done    = transfer_done && pwrite && !error_q;

  assign hit_occ       = in_block(paddr, ADDR_OCC_TABLE, OCC_WORD_W + 2);
  assign hit_fp        = in_block(paddr, ADDR_FP_TABLE, FP_WORD_W + 2);
  assign hit_pilot     = in_block(paddr, ADDR_PILOT_TABLE, PILOT_WORD_W + 2);
  // The reference fills only part of its aligned block, and the words past it are unmapped
  assign sync_word     = paddr[SYNC_WORD_W+1:2];
  assign hit_sync_ref  = in_block(paddr, ADDR_SYNC_REF, SYNC_WORD_W + 2)
                         && int'(sync_word) < SYNC_WORDS;
  assign counter_index = paddr[5:2];
  assign hit_counter   = in_block(paddr, ADDR_COUNTERS, 6) && int'(counter_index) < EVENT_COUNT;

  // Address groups of the clock gates
  assign hit_settings  = in_block(paddr, ADDR_CTRL, REGISTER_PAGE_W);
  assign hit_table     = hit_occ || hit_fp || hit_pilot || hit_sync_ref;
  assign hit_events    = hit_counter || paddr == ADDR_IRQ_STATUS || paddr == ADDR_IRQ_ENABLE;

  always_comb begin
    case (paddr)
      ADDR_CTRL, ADDR_STATUS, ADDR_BUILD, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_PACKET,
      ADDR_SYNC_ENERGY, ADDR_SYNC_DETECT, ADDR_SYNC_SEARCH, ADDR_FE_DC, ADDR_FE_IQ,
      ADDR_FE_GAIN, ADDR_FE_LOOP, ADDR_FE_DC_LOOP, ADDR_FE_IQ_LOOP, ADDR_FE_AGC_LEVEL,
      ADDR_FE_AGC_STEP, ADDR_FE_AGC_SETTLE, ADDR_FE_DC_EST, ADDR_FE_IQ_EST, ADDR_FE_AGC_EST,
      ADDR_FRAME, ADDR_TIMEOUT:
      hit_register = 1'b1;
      default: hit_register = 1'b0;
    endcase
  end

  assign hit_locked = paddr == ADDR_FRAME || paddr == ADDR_TIMEOUT || hit_occ || hit_fp
                      || hit_pilot || hit_sync_ref;

  // Unaligned addresses fall outside every word and so are unmapped
  assign unlocked = !rx_enable_q && rx_idle;
  assign access_error = paddr[1:0] != 2'b00
                        || !(hit_register || hit_counter || hit_occ || hit_fp || hit_pilot
                             || hit_sync_ref)
                        || (pwrite && hit_locked && !unlocked);

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  word_t read_value;

  always_comb begin
    read_value = '0;
    if (!access_error) begin
      if (hit_occ) begin
        for (int e = 0; e < OCC_PER_WORD; e++) begin
          read_value[8*e+:8] = 8'(occ_q[OCC_PER_WORD*int'(paddr[OCC_WORD_W+1:2])+e]);
        end
      end else if (hit_fp) begin
        read_value = fp_q[CODES_PER_WORD*int'(paddr[FP_WORD_W+1:2])+:CODES_PER_WORD];
      end else if (hit_pilot) begin
        read_value[SC_W-1:0] = pilot_q[paddr[PILOT_WORD_W+1:2]].position;
        read_value[17:16]    = pilot_q[paddr[PILOT_WORD_W+1:2]].value;
      end else if (hit_sync_ref) begin
        for (int w = 0; w < SYNC_WORDS; w++) begin
          if (int'(sync_word) == w) read_value = sync_ref_q[CODES_PER_WORD*w+:CODES_PER_WORD];
        end
      end else if (hit_counter) begin
        for (int i = 0; i < EVENT_COUNT; i++) begin
          if (int'(counter_index) == i) read_value = 32'(counter_q[i]);
        end
      end else begin
        case (paddr)
          ADDR_CTRL:          read_value[2:0] = {force_est_q, force_back_q, rx_enable_q};
          ADDR_STATUS:        read_value[2:0] = {en_est, en_back, rx_idle};
          ADDR_BUILD: begin
            read_value[11:0]  = 12'(CFG.nmax);
            read_value[12]    = CFG.buffered;
            read_value[31:16] = BUILD_ID;
          end
          ADDR_IRQ_STATUS:    read_value = 32'(irq_status_q);
          ADDR_IRQ_ENABLE:    read_value = 32'(irq_enable_q);
          ADDR_FRAME: begin
            read_value[3:0]   = static_q.log2n;
            read_value[4]     = static_q.cp_quarter;
            read_value[14:8]  = static_q.backoff;
            read_value[21:16] = static_q.pilot_count;
            read_value[31:24] = static_q.max_nsym;
          end
          ADDR_TIMEOUT:       read_value[15:0] = static_q.timeout;
          ADDR_PACKET: begin
            read_value[2:0]   = pkt_q.modulation;
            read_value[5:4]   = pkt_q.q_half;
            read_value[8]     = pkt_q.two_fp;
            read_value[23:16] = pkt_q.chan_len;
            read_value[31:24] = pkt_q.llr_scale;
          end
          ADDR_SYNC_ENERGY:   read_value = {sync_q.step_thresh, sync_q.energy_thresh};
          ADDR_SYNC_DETECT:   read_value = {sync_q.xcorr_thresh, sync_q.auto_thresh};
          ADDR_SYNC_SEARCH: begin
            read_value[11:0] = sync_q.search_window;
            read_value[16]   = sync_q.energy_gate;
          end
          ADDR_FE_DC: begin
            read_value[ADC_W-1:0] = fe_q.dc_i;
            read_value[16+:ADC_W] = fe_q.dc_q;
          end
          ADDR_FE_IQ:         read_value = {fe_q.iq_phase, fe_q.iq_gain};
          ADDR_FE_GAIN:       read_value[GAIN_W-1:0] = fe_q.gain;
          ADDR_FE_LOOP: begin
            read_value[2:0] = {fe_q.dc_train, fe_q.dc_freeze, fe_q.dc_en};
            read_value[5:4] = {fe_q.iq_freeze, fe_q.iq_en};
            read_value[9:8] = {fe_q.agc_freeze, fe_q.agc_en};
          end
          ADDR_FE_DC_LOOP:    read_value[2:0] = fe_q.dc_shift;
          ADDR_FE_IQ_LOOP: begin
            read_value[3:0]  = fe_q.iq_window;
            read_value[10:8] = fe_q.iq_shift;
          end
          ADDR_FE_AGC_LEVEL:  read_value[8:0] = fe_q.agc_target;
          ADDR_FE_AGC_STEP: begin
            read_value[GAIN_W-1:0] = fe_q.agc_coarse_max;
            read_value[8+:GAIN_W]  = fe_q.agc_fine_max;
            read_value[16+:GAIN_W] = fe_q.agc_clip_step;
          end
          ADDR_FE_AGC_SETTLE: read_value[7:0] = fe_q.agc_settle;
          ADDR_FE_DC_EST: begin
            read_value[ADC_W-1:0] = fe_status.dc_i;
            read_value[16+:ADC_W] = fe_status.dc_q;
          end
          ADDR_FE_IQ_EST:     read_value = {fe_status.iq_phase, fe_status.iq_gain};
          ADDR_FE_AGC_EST: begin
            read_value[GAIN_W-1:0] = fe_status.gain;
            read_value[10:8]       = fe_status.agc_state;
            read_value[24:16]      = fe_status.agc_level;
          end
          default:            ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  // Read data, the error and the write flags are registered while the
  // transfer is open and used when it completes, so the access phase sees no
  // decode logic. The write itself lands at the completing edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q         <= 1'b0;
      read_data_q      <= '0;
      error_q          <= 1'b0;
      write_settings_q <= 1'b0;
      write_tables_q   <= 1'b0;
      write_events_q   <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (transfer_open) begin
        read_data_q      <= pwrite ? '0 : read_value;
        error_q          <= access_error;
        write_settings_q <= pwrite && !access_error && hit_settings;
        write_tables_q   <= pwrite && !access_error && hit_table;
        write_events_q   <= pwrite && !access_error && hit_events;
      end else if (transfer_done) begin
        read_data_q      <= '0;
        error_q          <= 1'b0;
        write_settings_q <= 1'b0;
        write_tables_q   <= 1'b0;
        write_events_q   <= 1'b0;
      end
    end
  end

  assign pready  = pready_q;
  assign prdata  = read_data_q;
  assign pslverr = transfer_done && error_q;

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  // Each gate opens for the completing edge of an accepted write to its
  // registers, from a flag set in the setup phase. The events are registered
  // by the sequencer.
  logic clk_settings;
  logic clk_tables;
  logic clk_events;
  logic events_enable;

  assign events_enable = |events || write_events_q;

  ks_clock_gate u_gate_settings (
    .clk_i (clk),
    .en_i  (write_settings_q),
    .test_i(test_mode),
    .clk_o (clk_settings)
  );

  ks_clock_gate u_gate_tables (
    .clk_i (clk),
    .en_i  (write_tables_q),
    .test_i(test_mode),
    .clk_o (clk_tables)
  );

  ks_clock_gate u_gate_events (
    .clk_i (clk),
    .en_i  (events_enable),
    .test_i(test_mode),
    .clk_o (clk_events)
  );

  // ---------------------------------------------------------------------------
  // Control and settings
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_settings or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q  <= 1'b0;
      force_back_q <= 1'b0;
      force_est_q  <= 1'b0;
      static_q     <= STATIC_RESET;
      pkt_q        <= PKT_RESET;
      sync_q       <= SYNC_RESET;
      fe_q         <= FE_RESET;
    end else if (write_done) begin
      case (paddr)
        ADDR_CTRL: begin
          rx_enable_q  <= pwdata[0];
          force_back_q <= pwdata[1];
          force_est_q  <= pwdata[2];
        end
        ADDR_FRAME: begin
          static_q.log2n       <= pwdata[3:0];
          static_q.cp_quarter  <= pwdata[4];
          static_q.backoff     <= pwdata[14:8];
          static_q.pilot_count <= pwdata[21:16];
          static_q.max_nsym    <= pwdata[31:24];
        end
        ADDR_TIMEOUT:       static_q.timeout <= pwdata[15:0];
        ADDR_PACKET: begin
          pkt_q.modulation <= mod_e'(pwdata[2:0]);
          pkt_q.q_half     <= pwdata[5:4];
          pkt_q.two_fp     <= pwdata[8];
          pkt_q.chan_len   <= pwdata[23:16];
          pkt_q.llr_scale  <= pwdata[31:24];
        end
        ADDR_SYNC_ENERGY: begin
          sync_q.energy_thresh <= pwdata[15:0];
          sync_q.step_thresh   <= pwdata[31:16];
        end
        ADDR_SYNC_DETECT: begin
          sync_q.auto_thresh  <= pwdata[15:0];
          sync_q.xcorr_thresh <= pwdata[31:16];
        end
        ADDR_SYNC_SEARCH: begin
          sync_q.search_window <= pwdata[11:0];
          sync_q.energy_gate   <= pwdata[16];
        end
        ADDR_FE_DC: begin
          fe_q.dc_i <= pwdata[ADC_W-1:0];
          fe_q.dc_q <= pwdata[16+:ADC_W];
        end
        ADDR_FE_IQ: begin
          fe_q.iq_gain  <= pwdata[15:0];
          fe_q.iq_phase <= pwdata[31:16];
        end
        ADDR_FE_GAIN:       fe_q.gain <= pwdata[GAIN_W-1:0];
        ADDR_FE_LOOP: begin
          fe_q.dc_en      <= pwdata[0];
          fe_q.dc_freeze  <= pwdata[1];
          fe_q.dc_train   <= pwdata[2];
          fe_q.iq_en      <= pwdata[4];
          fe_q.iq_freeze  <= pwdata[5];
          fe_q.agc_en     <= pwdata[8];
          fe_q.agc_freeze <= pwdata[9];
        end
        ADDR_FE_DC_LOOP:    fe_q.dc_shift <= pwdata[2:0];
        ADDR_FE_IQ_LOOP: begin
          fe_q.iq_window <= pwdata[3:0];
          fe_q.iq_shift  <= pwdata[10:8];
        end
        ADDR_FE_AGC_LEVEL:  fe_q.agc_target <= pwdata[8:0];
        ADDR_FE_AGC_STEP: begin
          fe_q.agc_coarse_max <= pwdata[GAIN_W-1:0];
          fe_q.agc_fine_max   <= pwdata[8+:GAIN_W];
          fe_q.agc_clip_step  <= pwdata[16+:GAIN_W];
        end
        ADDR_FE_AGC_SETTLE: fe_q.agc_settle <= pwdata[7:0];
        default:            ;
      endcase
    end
  end

  assign rx_enable  = rx_enable_q;
  assign static_set = static_q;
  assign pkt_set    = pkt_q;
  assign sync_set   = sync_q;
  assign fe_set     = fe_q;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      occ_q      <= '0;
      fp_q       <= '0;
      pilot_q    <= '0;
      sync_ref_q <= '0;
    end else if (write_done) begin
      if (hit_occ) begin
        for (int e = 0; e < OCC_PER_WORD; e++) begin
          occ_q[OCC_PER_WORD*int'(paddr[OCC_WORD_W+1:2])+e] <= occ_entry_t'(pwdata[8*e+:7]);
        end
      end
      if (hit_fp) begin
        fp_q[CODES_PER_WORD*int'(paddr[FP_WORD_W+1:2])+:CODES_PER_WORD] <= pwdata;
      end
      if (hit_pilot) begin
        pilot_q[paddr[PILOT_WORD_W+1:2]].position <= pwdata[SC_W-1:0];
        pilot_q[paddr[PILOT_WORD_W+1:2]].value    <= pwdata[17:16];
      end
      if (hit_sync_ref) begin
        for (int w = 0; w < SYNC_WORDS; w++) begin
          if (int'(sync_word) == w) sync_ref_q[CODES_PER_WORD*w+:CODES_PER_WORD] <= pwdata;
        end
      end
    end
  end

  assign occ_table   = occ_q;
  assign fp_table    = fp_q;
  assign pilot_table = pilot_q;
  assign sync_ref    = sync_ref_q;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [EVENT_COUNT-1:0] event_bits;
  logic [EVENT_COUNT-1:0] status_clear;
  logic [EVENT_COUNT-1:0] status_next;
  logic [EVENT_COUNT-1:0] enable_next;

  // An event in the cycle of its own W1C write wins, so no event is lost
  assign event_bits = events;
  assign status_clear = write_done && paddr == ADDR_IRQ_STATUS ? pwdata[EVENT_COUNT-1:0] : '0;
  assign status_next = (irq_status_q & ~status_clear) | event_bits;
  assign enable_next  = write_done && paddr == ADDR_IRQ_ENABLE ? pwdata[EVENT_COUNT-1:0]
                                                                : irq_enable_q;

  // irq_q holds the OR of the enabled status bits, so it keeps its value
  // while the events gate is shut
  always_ff @(posedge clk_events or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= status_next;
      irq_enable_q <= enable_next;
      irq_q        <= |(status_next & enable_next);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  // A clearing write in the cycle of an event leaves the count at one
  always_ff @(posedge clk_events or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < EVENT_COUNT; i++) counter_q[i] <= '0;
    end else begin
      for (int i = 0; i < EVENT_COUNT; i++) begin
        if (write_done && hit_counter && int'(counter_index) == i) begin
          counter_q[i] <= counter_t'(event_bits[i]);
        end else if (event_bits[i] && counter_q[i] != '1) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clock enables
  // ---------------------------------------------------------------------------
  // Combinational from the registered requests, so a gated unit sees the edge
  // after the one that raised its request
  assign en_back = back_needed | force_back_q;
  assign en_est  = est_needed | force_est_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_access_after_setup : assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable |-> $past(psel));

  a_transfer_stable : assert property (@(posedge clk) disable iff (!rst_n)
    transfer_open |=> psel && $stable(paddr) && $stable(pwrite) && (!pwrite || $stable(pwdata)));

  a_ready_after_reset : assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> pready);

  a_error_in_access : assert property (@(posedge clk) disable iff (!rst_n)
    pslverr |-> psel && penable && pready);

  a_locked_hold : assert property (@(posedge clk) disable iff (!rst_n)
    rx_enable_q || !rx_idle |=> $stable(static_q) && $stable(occ_q) && $stable(fp_q)
                                && $stable(pilot_q) && $stable(sync_ref_q));

  a_event_kept : assert property (@(posedge clk) disable iff (!rst_n)
    |event_bits |=> (irq_status_q & $past(event_bits)) == $past(event_bits));

  a_irq_level : assert property (@(posedge clk) disable iff (!rst_n)
    irq == |(irq_status_q & irq_enable_q));

  a_enables : assert property (@(posedge clk) disable iff (!rst_n)
    (back_needed |-> en_back) and (est_needed |-> en_est));

  // The write flags rely on a setup phase before every access phase
  a_setup_after_done : assert property (@(posedge clk) disable iff (!rst_n)
    transfer_done |=> !(psel && penable));

  a_settings_gate : assert property (@(posedge clk) disable iff (!rst_n)
    write_done && hit_settings |-> write_settings_q);

  a_tables_gate : assert property (@(posedge clk) disable iff (!rst_n)
    write_done && hit_table |-> write_tables_q);

  a_events_gate : assert property (@(posedge clk) disable iff (!rst_n)
    write_done && hit_events |-> write_events_q);

  // With test_mode set the clocks run, and these show that a shut gate
  // would have held every register of its domain
  a_settings_hold : assert property (@(posedge clk) disable iff (!rst_n)
    !write_settings_q |=> $stable({rx_enable_q, force_back_q, force_est_q, static_q, pkt_q, sync_q,
                                   fe_q}));

  a_tables_hold : assert property (@(posedge clk) disable iff (!rst_n)
    !write_tables_q |=> $stable({occ_q, fp_q, pilot_q, sync_ref_q}));

  a_events_hold : assert property (@(posedge clk) disable iff (!rst_n)
    !events_enable |=> $stable({irq_status_q, irq_enable_q, irq_q, counter_q}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
