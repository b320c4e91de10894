// =============================================================================
// tb_sequencer.sv
// Sequencer testbench with models of the surrounding units
// =============================================================================
module tb_sequencer;
  import ks_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings of the unit models, in cycles
  // ---------------------------------------------------------------------------
  localparam int SYM_BEATS = 4;
  localparam int SYM_GAP = 2;
  localparam int START_DELAY = 6;
  localparam int FFT_LATENCY = 8;
  localparam int EST_CYCLES = 24;
  localparam int PILOTS = 4;
  localparam int CHAN_BEATS = 4;
  localparam int PASS_CYCLES = 3;
  localparam int HDR_DEMAP = 2;
  localparam int OUT_BEATS = 2;
  localparam int SNR_TOLERANCE = 26;
  localparam int DEPTH = 4;
  localparam int MAX_NSYM = 40;
  localparam int GUARD = 20000;
  localparam int TENTATIVE = 4;

  // What a held estimate waits for before its last beat
  localparam int EST_FREE = 0;
  localparam int EST_AFTER_HEADER = 1;
  localparam int EST_AFTER_OVERFLOW = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     rx_enable;
  logic                     rx_idle;
  static_set_t              static_set;
  pkt_set_t                 pkt_set;
  logic        [GAIN_W-1:0] gain;
  logic                     det_valid;
  sync_det_t                det;
  logic                     false_alarm;
  logic                     power_step;
  logic                     locked;
  logic                     frame_start;
  logic        [ CTX_W-1:0] frame_ctx;
  sync_det_t                frame_det;
  logic                     frame_two_fp;
  logic                     frame_stop;
  logic                     frame_nsym_valid;
  logic        [NSYM_W-1:0] frame_nsym;
  logic                     framing;
  logic                     frame_valid;
  frame_beat_t              frame_beat;
  logic                     est_busy;
  logic                     coef_valid;
  coef_wr_t                 coef_wr;
  logic                     inv_valid;
  inv_wr_t                  inv_wr;
  logic                     hdr_valid;
  hdr_result_t              hdr_result;
  logic                     overflow_valid;
  logic        [ CTX_W-1:0] overflow_ctx;
  logic                     quality_valid;
  sym_desc_t                quality_desc;
  quality_t                 quality;
  logic                     sym_done_valid;
  sym_desc_t                sym_done_desc;
  logic                     sym_done_sent;
  logic                     out_stalled;
  logic                     units_busy;
  ctx_array_t               ctx_state;
  logic                     back_needed;
  logic                     est_needed;
  seq_events_t              events;
  logic                     status_valid;
  logic                     status_ready;
  status_t                  status_data;

  always #5 clk = ~clk;

  ks_sequencer #(
    .CFG(CFG_NOBUF)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (1'b0),
    .rx_enable           (rx_enable),
    .rx_idle             (rx_idle),
    .static_set          (static_set),
    .pkt_set             (pkt_set),
    .gain                (gain),
    .det_valid           (det_valid),
    .det                 (det),
    .false_alarm         (false_alarm),
    .power_step          (power_step),
    .locked              (locked),
    .frame_start         (frame_start),
    .frame_ctx           (frame_ctx),
    .frame_det           (frame_det),
    .frame_two_fp        (frame_two_fp),
    .frame_stop          (frame_stop),
    .frame_nsym_valid    (frame_nsym_valid),
    .frame_nsym          (frame_nsym),
    .framing             (framing),
    .frame_valid         (frame_valid),
    .frame_beat          (frame_beat),
    .est_busy            (est_busy),
    .coef_valid          (coef_valid),
    .coef_wr             (coef_wr),
    .inv_valid           (inv_valid),
    .inv_wr              (inv_wr),
    .hdr_valid           (hdr_valid),
    .hdr_result          (hdr_result),
    .overflow_valid      (overflow_valid),
    .overflow_ctx        (overflow_ctx),
    .quality_valid       (quality_valid),
    .quality_desc        (quality_desc),
    .quality             (quality),
    .sym_done_valid      (sym_done_valid),
    .sym_done_desc       (sym_done_desc),
    .sym_done_sent       (sym_done_sent),
    .out_stalled         (out_stalled),
    .units_busy          (units_busy),
    .ctx_state           (ctx_state),
    .back_needed         (back_needed),
    .est_needed          (est_needed),
    .events              (events),
    .m_axis_status_tvalid(status_valid),
    .m_axis_status_tready(status_ready),
    .m_axis_status_tdata (status_data)
  );

  // ---------------------------------------------------------------------------
  // Same unit with its clock gate held open
  // ---------------------------------------------------------------------------
  logic                     open_rx_idle;
  logic                     open_locked;
  logic                     open_frame_start;
  logic        [ CTX_W-1:0] open_frame_ctx;
  sync_det_t                open_frame_det;
  logic                     open_frame_two_fp;
  logic                     open_frame_stop;
  logic                     open_frame_nsym_valid;
  logic        [NSYM_W-1:0] open_frame_nsym;
  ctx_array_t               open_ctx_state;
  logic                     open_back_needed;
  logic                     open_est_needed;
  seq_events_t              open_events;
  logic                     open_status_valid;
  status_t                  open_status_data;

  ks_sequencer #(
    .CFG(CFG_NOBUF)
  ) dut_open (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (1'b1),
    .rx_enable           (rx_enable),
    .rx_idle             (open_rx_idle),
    .static_set          (static_set),
    .pkt_set             (pkt_set),
    .gain                (gain),
    .det_valid           (det_valid),
    .det                 (det),
    .false_alarm         (false_alarm),
    .power_step          (power_step),
    .locked              (open_locked),
    .frame_start         (open_frame_start),
    .frame_ctx           (open_frame_ctx),
    .frame_det           (open_frame_det),
    .frame_two_fp        (open_frame_two_fp),
    .frame_stop          (open_frame_stop),
    .frame_nsym_valid    (open_frame_nsym_valid),
    .frame_nsym          (open_frame_nsym),
    .framing             (framing),
    .frame_valid         (frame_valid),
    .frame_beat          (frame_beat),
    .est_busy            (est_busy),
    .coef_valid          (coef_valid),
    .coef_wr             (coef_wr),
    .inv_valid           (inv_valid),
    .inv_wr              (inv_wr),
    .hdr_valid           (hdr_valid),
    .hdr_result          (hdr_result),
    .overflow_valid      (overflow_valid),
    .overflow_ctx        (overflow_ctx),
    .quality_valid       (quality_valid),
    .quality_desc        (quality_desc),
    .quality             (quality),
    .sym_done_valid      (sym_done_valid),
    .sym_done_desc       (sym_done_desc),
    .sym_done_sent       (sym_done_sent),
    .out_stalled         (out_stalled),
    .units_busy          (units_busy),
    .ctx_state           (open_ctx_state),
    .back_needed         (open_back_needed),
    .est_needed          (open_est_needed),
    .events              (open_events),
    .m_axis_status_tvalid(open_status_valid),
    .m_axis_status_tready(status_ready),
    .m_axis_status_tdata (open_status_data)
  );

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------
  class packet;
    int          id;
    int unsigned start;
    int          cfo;
    int          gain;
    bit          two_fp;
    int          hdr_nsym;
    bit          hdr_crc;
    int          hdr_flags;
    int          lose_kind;
    int          lose_index;
    int          decode_latency;
    int          evm_low;
    int          evm_high;
    outcome_e    outcome;
    int          tag;
    bit          est_fallback;
    bit          est_failed;
    bit          early_header;
    int          est_wait;
    int          est_gap;
    bit          lose_first;
    // Filled in by the models
    int          delivered;
    bit          result_seen;
    bit          result_ok;
    longint      result_cycle;
    int          header_evm;
    bit          header_measured;
    bit          record_seen;
    bit          frame_begun;
    bit          frame_ended;
    bit          header_framed;
    bit          capture_framed;
    bit          header_sent;
    bit          channel_done;
    int          ctx;
    int          data_evm[int];
    longint      data_cycle[int];

    function new(int id_value);
      id             = id_value;
      start          = 1000 + 4096 * id_value;
      cfo            = $urandom;
      gain           = $urandom_range(0, 63);
      two_fp         = $urandom_range(0, 1);
      hdr_nsym       = $urandom_range(1, 12);
      hdr_crc        = 1'b1;
      hdr_flags      = $urandom_range(0, 3);
      lose_kind      = -1;
      lose_index     = 0;
      decode_latency = 10;
      evm_low        = 0;
      evm_high       = 16'hFFFF;
      outcome        = OUT_OK;
      ctx            = -1;
      est_wait       = EST_FREE;
    endfunction
  endclass

  class symbol;
    packet     pkt;
    int        ctx;
    sym_kind_e kind;
    int        index;
    longint    due;
  endclass

  packet  packets           [int];
  packet  by_start          [int unsigned];
  int     next_id;

  // ---------------------------------------------------------------------------
  // Bookkeeping and checks
  // ---------------------------------------------------------------------------
  longint cycle;
  int     errors;
  int     confirmed;
  int     received;
  int     missed_expected;
  int     missed_seen;
  int     record_events;
  int     outcome_events    [8];
  int     false_alarms_sent;
  int     false_alarms_seen;
  int     expected_tag;
  packet  expected_records  [$];
  int     outcome_counts    [8];
  int     fallback_events;
  int     fallback_records;
  int     estimate_records  [2]            [2];

  task automatic fail(input string message);
    $error("%s (cycle %0d)", message, cycle);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit header_valid(input packet p);
    return p.hdr_crc && p.hdr_nsym >= 1 && p.hdr_nsym <= int'(static_set.max_nsym);
  endfunction

  // Mean over the header and the packet's data symbols up to its count,
  // rounded. A data symbol measured before the header result is counted at
  // once, and those past the count are taken back only when the count is
  // below TENTATIVE and the symbol just past it was among them. A packet
  // whose header never reached the decoder keeps only its header.
  function automatic bit early(input packet p, input int index);
    return !p.result_seen || p.data_cycle[index] < p.result_cycle;
  endfunction

  function automatic void evm_tally(input packet p, output longint sum, output int count);
    int limit;
    bit take_back;
    sum       = 0;
    count     = 0;
    limit     = header_valid(p) ? p.hdr_nsym : 0;
    take_back = limit < TENTATIVE && p.data_evm.exists(limit + 1) && early(p, limit + 1);
    if (p.header_measured) begin
      sum += p.header_evm;
      count++;
    end
    foreach (p.data_evm[index]) begin
      bit counted;
      if (!p.header_sent) counted = 1'b0;
      else if (index <= limit) counted = 1'b1;
      else counted = early(p, index) && !take_back;
      if (counted) begin
        sum += p.data_evm[index];
        count++;
      end
    end
  endfunction

  function automatic int evm_mean(input packet p);
    longint sum;
    int     count;
    evm_tally(p, sum, count);
    if (count == 0) return 0;
    return int'((real'(sum) / real'(count)) + 0.5 - 1e-9);
  endfunction

  // -10 log10 of the mean EVM in Q8.8, 0x7fff for no error, 0 for no symbol
  function automatic int evm_snr(input packet p);
    longint sum;
    int     count;
    evm_tally(p, sum, count);
    if (count == 0) return 0;
    if (sum == 0) return 32767;
    return int'(256.0 * 10.0 * $log10(real'(count) * 65536.0 / real'(sum)));
  endfunction

  task automatic check_record(input status_t r, input packet p);
    int nsym_expected;
    int flags_expected;
    int snr_expected;
    int evm_expected;
    int snr_record;
    nsym_expected = p.header_sent && header_valid(p) && p.outcome != OUT_EST_FAILED ? p.hdr_nsym :
      0;
    flags_expected = p.header_sent && header_valid(p) && p.outcome != OUT_EST_FAILED ? p.hdr_flags :
      0;
    if (p.header_sent && !p.result_seen)
      fail($sformatf("packet %0d: record before its header result", p.id));
    if (p.capture_framed && !p.channel_done)
      fail($sformatf("packet %0d: record before its channel", p.id));
    snr_expected = evm_snr(p);
    evm_expected = evm_mean(p);
    snr_record   = int'($signed(r.snr));
    if (r.tag != TAG_W'(p.tag))
      fail($sformatf("packet %0d: tag %0d, expected %0d", p.id, r.tag, p.tag));
    if (r.outcome != p.outcome) begin
      fail($sformatf("packet %0d: outcome %0d, expected %0d", p.id, r.outcome, p.outcome));
    end
    if (r.nsym != NSYM_W'(nsym_expected) || r.flags != 2'(flags_expected)) begin
      fail($sformatf(
           "packet %0d: nsym %0d flags %0d, expected %0d %0d",
           p.id,
           r.nsym,
           r.flags,
           nsym_expected,
           flags_expected
           ));
    end
    if (r.delivered != NSYM_W'(p.delivered)) begin
      fail($sformatf("packet %0d: delivered %0d, expected %0d", p.id, r.delivered, p.delivered));
    end
    if (r.cfo != PHASE_W'(p.cfo) || r.timing != TIME_W'(p.start) || r.gain != GAIN_W'(p.gain)) begin
      fail($sformatf("packet %0d: detection fields differ", p.id));
    end
    if (snr_record > snr_expected + SNR_TOLERANCE || snr_record + SNR_TOLERANCE < snr_expected
        || r.evm > evm_expected + 1 || r.evm + 1 < evm_expected) begin
      fail($sformatf(
           "packet %0d: snr %0d evm %0d, expected %0d %0d",
           p.id,
           snr_record,
           r.evm,
           snr_expected,
           evm_expected
           ));
    end
    if (r.est_fallback != (p.channel_done && p.est_fallback)) begin
      fail($sformatf("packet %0d: est_fallback %0d", p.id, r.est_fallback));
    end
    if (p.outcome == OUT_EST_FAILED && p.delivered != 0) begin
      fail($sformatf("packet %0d: %0d symbols delivered after a failed estimate", p.id, p.delivered
           ));
    end
    if (r.reserved != '0) fail($sformatf("packet %0d: reserved bits set", p.id));
  endtask

  // Status port
  int status_mode;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_ready <= 1'b0;
    end else begin
      case (status_mode)
        0:       status_ready <= 1'b1;
        1:       status_ready <= $urandom_range(0, 2) != 0;
        default: status_ready <= 1'b0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n && status_valid && status_ready) begin
      received <= received + 1;
      if (expected_records.size() == 0) begin
        fail($sformatf("record with tag %0d not expected", status_data.tag));
      end else begin
        packet p;
        p = expected_records.pop_front();
        p.record_seen = 1'b1;
        check_record(status_data, p);
        outcome_counts[status_data.outcome]++;
        if (status_data.est_fallback) fallback_records++;
        if (p.ctx >= 0 && (status_data.est_fallback || status_data.outcome == OUT_EST_FAILED)) begin
          estimate_records[p.ctx][status_data.outcome==OUT_EST_FAILED]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (events.record) record_events <= record_events + 1;
      if (events.missed) missed_seen <= missed_seen + 1;
      if (events.false_alarm) false_alarms_seen <= false_alarms_seen + 1;
      if (events.header_error) outcome_events[OUT_HEADER_ERROR]++;
      if (events.overflow) outcome_events[OUT_OVERFLOW]++;
      if (events.timeout) outcome_events[OUT_TIMEOUT]++;
      if (events.truncated) outcome_events[OUT_TRUNCATED]++;
      if (events.dropped) outcome_events[OUT_DROPPED]++;
      if (events.disabled) outcome_events[OUT_DISABLED]++;
      if (events.est_failed) outcome_events[OUT_EST_FAILED]++;
      if (events.est_fallback) fallback_events++;
    end
  end

  // ---------------------------------------------------------------------------
  // Framer model
  // ---------------------------------------------------------------------------
  typedef enum int {
    FR_IDLE,
    FR_DELAY,
    FR_SYMBOL,
    FR_GAP
  } framer_state_e;

  framer_state_e fr_state;
  packet         fr_pkt;
  int            fr_ctx;
  int            fr_count;
  sym_kind_e     fr_kind;
  int            fr_index;
  bit            fr_end;
  int            fr_nsym;
  bit            fr_next_valid;
  packet         fr_next_pkt;
  int            fr_next_ctx;
  symbol         fft_queue     [$];

  function automatic void framer_begin(input packet p, input int ctx);
    p.frame_begun = 1'b1;
    p.ctx = ctx;
    fr_pkt = p;
    fr_ctx = ctx;
    fr_state = FR_DELAY;
    fr_count = START_DELAY;
    fr_kind = SYM_FULL_PILOT;
    fr_index = 0;
    fr_end = 1'b0;
    fr_nsym = -1;
    // A start that the framer cannot replay loses its first window
    if (p.lose_first) begin
      void'(framer_advance());
      fr_count = START_DELAY + SYM_BEATS + SYM_GAP;
    end
  endfunction

  // Next window of the packet, or the end
  function automatic bit framer_advance();
    if (fr_end) return 1'b0;
    if (fr_kind == SYM_FULL_PILOT && fr_index < int'(fr_pkt.two_fp)) begin
      fr_index++;
    end else if (fr_kind == SYM_FULL_PILOT) begin
      fr_kind  = SYM_HEADER;
      fr_index = 0;
    end else begin
      if (fr_kind == SYM_DATA && fr_nsym >= 0 && fr_index >= fr_nsym) return 1'b0;
      fr_kind  = SYM_DATA;
      fr_index = fr_index + 1;
      if (fr_index > 255) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_state      = FR_IDLE;
      fr_next_valid = 1'b0;
      framing     <= 1'b0;
      frame_valid <= 1'b0;
      frame_beat  <= '0;
      fft_queue.delete();
    end else begin
      frame_beat_t beat;
      bit          emit;
      emit = 1'b0;
      beat = '0;

      // Controls from the sequencer
      if (frame_stop) fr_end = 1'b1;
      if (frame_nsym_valid) begin
        fr_nsym = frame_nsym;
        // Between windows the index is that of the next symbol
        if (fr_kind == SYM_DATA && fr_index > fr_nsym && fr_state == FR_GAP) fr_end = 1'b1;
      end
      if (frame_start) begin
        packet p;
        if (!by_start.exists(frame_det.start)) begin
          fail("frame start for an unknown detection");
        end else begin
          p = by_start[frame_det.start];
          if (frame_two_fp != p.two_fp) fail("frame_two_fp differs from the packet setting");
          if (fr_state == FR_IDLE) begin
            framer_begin(p, frame_ctx);
          end else begin
            fr_end        = 1'b1;
            fr_next_valid = 1'b1;
            fr_next_pkt   = p;
            fr_next_ctx   = frame_ctx;
          end
        end
      end

      case (fr_state)
        FR_DELAY, FR_GAP: begin
          if (fr_end && (fr_state == FR_GAP || fr_count > 0)) begin
            fr_state = FR_IDLE;
            fr_pkt.frame_ended = 1'b1;
          end else if (fr_count > 0) begin
            fr_count--;
          end else begin
            fr_state = FR_SYMBOL;
            fr_count = 0;
          end
        end
        default: ;
      endcase

      if (fr_state == FR_SYMBOL) begin
        emit            = 1'b1;
        beat.sop        = fr_count == 0;
        beat.eop        = fr_count == SYM_BEATS - 1;
        beat.desc.ctx   = CTX_W'(fr_ctx);
        beat.desc.kind  = fr_kind;
        beat.desc.index = NSYM_W'(fr_index);
        fr_count++;
        if (beat.eop) begin
          symbol s;
          s       = new();
          s.pkt   = fr_pkt;
          s.ctx   = fr_ctx;
          s.kind  = fr_kind;
          s.index = fr_index;
          s.due   = cycle + FFT_LATENCY;
          fft_queue.push_back(s);
          if (fr_kind == SYM_HEADER) fr_pkt.header_framed = 1'b1;
          if (fr_kind == SYM_FULL_PILOT && fr_index == int'(fr_pkt.two_fp)) begin
            fr_pkt.capture_framed = 1'b1;
          end
          if (framer_advance()) begin
            fr_state = FR_GAP;
            fr_count = SYM_GAP;
          end else begin
            fr_state = FR_IDLE;
            fr_pkt.frame_ended = 1'b1;
          end
        end
      end

      if (fr_state == FR_IDLE && fr_next_valid) begin
        fr_next_valid = 1'b0;
        framer_begin(fr_next_pkt, fr_next_ctx);
      end

      framing     <= fr_state != FR_IDLE || emit;
      frame_valid <= emit;
      frame_beat  <= beat;
    end
  end

  // ---------------------------------------------------------------------------
  // FFT, store and estimator models
  // ---------------------------------------------------------------------------
  symbol eq_queue[$];
  symbol demap_queue[$];
  packet est_pkt;
  int    est_count;
  int    est_ctx;
  bit    est_running;
  int    est_cycles;
  int    est_release;
  bit    est_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_running = 1'b0;
      eq_queue.delete();
      est_busy       <= 1'b0;
      coef_valid     <= 1'b0;
      coef_wr        <= '0;
      inv_valid      <= 1'b0;
      inv_wr         <= '0;
      overflow_valid <= 1'b0;
      overflow_ctx   <= '0;
    end else begin
      coef_valid     <= 1'b0;
      inv_valid      <= 1'b0;
      overflow_valid <= 1'b0;

      if (fft_queue.size() != 0 && fft_queue[0].due <= cycle) begin
        symbol s;
        s = fft_queue.pop_front();
        if (s.kind == SYM_FULL_PILOT) begin
          if (s.index == int'(s.pkt.two_fp) && !est_running) begin
            est_running = 1'b1;
            est_pkt     = s.pkt;
            est_ctx     = s.ctx;
            est_count   = 0;
            est_release = -1;
          end
        end else if (s.kind == s.pkt.lose_kind && s.index == s.pkt.lose_index) begin
          overflow_valid <= 1'b1;
          overflow_ctx   <= CTX_W'(s.ctx);
        end else begin
          eq_queue.push_back(s);
        end
      end

      // A held estimate writes its last beat a set number of cycles after the
      // header result or the lost symbol of its context
      est_hold = 1'b0;
      if (est_running && est_pkt.est_wait != EST_FREE
          && est_count == est_cycles + PILOTS + CHAN_BEATS - 1) begin
        if (est_release < 0
            && ((est_pkt.est_wait == EST_AFTER_HEADER && hdr_valid
                 && int'(hdr_result.ctx) == est_ctx)
                || (est_pkt.est_wait == EST_AFTER_OVERFLOW && overflow_valid
                    && int'(overflow_ctx) == est_ctx))) begin
          est_release = est_pkt.est_gap;
        end
        if (est_release != 0) begin
          est_hold = 1'b1;
          if (est_release > 0) est_release--;
        end
      end

      if (est_running && !est_hold) begin
        est_count++;
        if (est_count > est_cycles && est_count <= est_cycles + PILOTS) begin
          coef_valid   <= 1'b1;
          coef_wr      <= '0;
          coef_wr.ctx  <= CTX_W'(est_ctx);
          coef_wr.last <= est_count == est_cycles + PILOTS;
        end
        if (est_count > est_cycles + PILOTS) begin
          inv_valid   <= 1'b1;
          inv_wr      <= '0;
          inv_wr.ctx  <= CTX_W'(est_ctx);
          inv_wr.last <= est_count == est_cycles + PILOTS + CHAN_BEATS;
          // The flags carry meaning only on the last beat
          if (est_count == est_cycles + PILOTS + CHAN_BEATS) begin
            inv_wr.est.fallback <= est_pkt.est_fallback;
            inv_wr.est.failed   <= est_pkt.est_failed;
          end else begin
            inv_wr.est <= 2'(est_count);
          end
        end
      end
      est_busy <= est_running;
      if (est_running && est_count == est_cycles + PILOTS + CHAN_BEATS) begin
        est_running          = 1'b0;
        est_pkt.channel_done = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Equalizer model
  // ---------------------------------------------------------------------------
  bit eq_freeze;
  int eq_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_count = 0;
      demap_queue.delete();
      quality_valid <= 1'b0;
      quality_desc  <= '0;
      quality       <= '0;
    end else begin
      quality_valid <= 1'b0;
      // A header may go ahead of the last 1/H beat, as at N of 256 and more,
      // and an aborted context does not wait for its channel
      if (!eq_freeze && eq_queue.size() != 0
          && ((ctx_state[eq_queue[0].ctx].coef_ready
               && (ctx_state[eq_queue[0].ctx].chan_ready
                   || (eq_queue[0].kind == SYM_HEADER && eq_queue[0].pkt.early_header)))
              || ctx_state[eq_queue[0].ctx].aborted)) begin
        eq_count++;
        if (eq_count == PASS_CYCLES) begin
          symbol s;
          int    evm;
          eq_count = 0;
          s = eq_queue.pop_front();
          evm = $urandom_range(s.pkt.evm_low, s.pkt.evm_high);
          if (s.kind == SYM_HEADER) begin
            s.pkt.header_evm      = evm;
            s.pkt.header_measured = 1'b1;
          end else begin
            s.pkt.data_evm[s.index]   = evm;
            s.pkt.data_cycle[s.index] = cycle;
          end
          quality_valid      <= 1'b1;
          quality_desc       <= '0;
          quality_desc.ctx   <= CTX_W'(s.ctx);
          quality_desc.kind  <= s.kind;
          quality_desc.index <= NSYM_W'(s.index);
          quality.snr        <= 16'($urandom());
          quality.evm        <= 16'(evm);
          demap_queue.push_back(s);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Demapper, output port and decoder models
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      due;
    hdr_result_t result;
    packet       pkt;
  } result_t;

  result_t results   [$];
  int      sink_mode;
  logic    m_valid;
  logic    m_ready;
  bit      offer;
  int      dm_count;
  bit      dm_last;
  longint  last_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_ready <= 1'b0;
    else begin
      case (sink_mode)
        0:       m_ready <= 1'b1;
        1:       m_ready <= $urandom_range(0, 3) != 0;
        default: m_ready <= 1'b0;
      endcase
    end
  end

  assign out_stalled = m_valid && !m_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer    = 1'b0;
      dm_count = 0;
      dm_last  = 1'b0;
      last_due = 0;
      results.delete();
      m_valid        <= 1'b0;
      sym_done_valid <= 1'b0;
      sym_done_desc  <= '0;
      sym_done_sent  <= 1'b0;
      hdr_valid      <= 1'b0;
      hdr_result     <= '0;
    end else begin
      bit    finish;
      bit    sent;
      symbol s;
      ctx_state_t cs;

      sym_done_valid <= 1'b0;
      hdr_valid      <= 1'b0;
      finish = 1'b0;
      sent   = 1'b0;

      // Output beat handshake
      if (m_valid && m_ready) begin
        offer = 1'b0;
        dm_count++;
      end

      if (demap_queue.size() != 0) begin
        s  = demap_queue[0];
        cs = ctx_state[s.ctx];
        if (s.kind == SYM_HEADER) begin
          if (cs.aborted) begin
            finish = 1'b1;
          end else begin
            dm_count++;
            if (dm_count == HDR_DEMAP) begin
              result_t r;
              finish = 1'b1;
              sent   = 1'b1;
              r.due  = cycle + s.pkt.decode_latency;
              if (r.due <= last_due) r.due = last_due + 1;
              last_due        = r.due;
              r.result.ctx    = CTX_W'(s.ctx);
              r.result.crc_ok = s.pkt.hdr_crc;
              r.result.nsym   = NSYM_W'(s.pkt.hdr_nsym);
              r.result.flags  = 2'(s.pkt.hdr_flags);
              r.pkt           = s.pkt;
              results.push_back(r);
              s.pkt.header_sent = 1'b1;
            end
          end
        end else if (!dm_last && (cs.aborted
                                  || (cs.hdr_done && (!cs.hdr_ok || s.index > int'(cs.nsym))))) begin
          // Dropped at a beat boundary
          if (!offer) finish = 1'b1;
        end else if (cs.hdr_done) begin
          // As in the demapper, the last symbol is sent in full once started
          if (s.index == int'(cs.nsym)) dm_last = 1'b1;
          if (dm_count == OUT_BEATS && !offer) begin
            finish = 1'b1;
            sent   = 1'b1;
          end else if (!offer) begin
            offer = 1'b1;
            if (s.pkt.est_failed && s.pkt.outcome == OUT_EST_FAILED) begin
              fail($sformatf("packet %0d: LLRs after a failed estimate", s.pkt.id));
            end
          end
        end
      end

      if (finish) begin
        s = demap_queue.pop_front();
        if (s.kind == SYM_DATA && sent) s.pkt.delivered++;
        sym_done_valid      <= 1'b1;
        sym_done_desc       <= '0;
        sym_done_desc.ctx   <= CTX_W'(s.ctx);
        sym_done_desc.kind  <= s.kind;
        sym_done_desc.index <= NSYM_W'(s.index);
        sym_done_sent       <= sent;
        dm_count = 0;
        dm_last  = 1'b0;
      end
      m_valid <= offer;

      if (results.size() != 0 && results[0].due <= cycle) begin
        result_t r;
        r = results.pop_front();
        r.pkt.result_seen = 1'b1;
        r.pkt.result_cycle = cycle;
        r.pkt.result_ok   = r.pkt.hdr_crc && r.pkt.hdr_nsym >= 1
                         && r.pkt.hdr_nsym <= int'(static_set.max_nsym);
        hdr_valid  <= 1'b1;
        hdr_result <= r.result;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) units_busy <= 1'b0;
    else
      units_busy <= eq_queue.size() != 0 || demap_queue.size() != 0 || fft_queue.size() != 0
                    || results.size() != 0;
  end

  // ---------------------------------------------------------------------------
  // Invariants seen at the ports
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (est_busy && !est_needed) fail("estimator busy without est_needed");
      if ((ctx_state[0].active || ctx_state[1].active) && !back_needed && cycle > 2) begin
        fail("context active without back_needed");
      end
      if ((ctx_state[0].active || ctx_state[1].active) && rx_idle)
        fail("rx_idle with a context active");
      if (frame_start && frame_stop) fail("start and stop in one cycle");
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctx_state[c].hdr_done && !ctx_state[c].chan_ready) begin
          fail($sformatf("context %0d shows its header before its estimate", c));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clock gate transparency
  // ---------------------------------------------------------------------------
  // Every output of the gated unit must equal that of the unit whose gate is
  // held open, in every cycle of every scenario. The status data is compared
  // while valid only, since the FIFO's unwritten slots start unknown.
  longint compared_cycles = 0;
  longint stopped_cycles = 0;

  always @(negedge clk) begin
    compared_cycles <= compared_cycles + 1;
    if (!dut.packet_en) stopped_cycles <= stopped_cycles + 1;
    if ({rx_idle, locked, frame_start, frame_ctx, frame_det, frame_two_fp, frame_stop,
         frame_nsym_valid, frame_nsym, ctx_state, back_needed, est_needed, events, status_valid}
        !== {open_rx_idle, open_locked, open_frame_start, open_frame_ctx, open_frame_det,
             open_frame_two_fp, open_frame_stop, open_frame_nsym_valid, open_frame_nsym,
             open_ctx_state, open_back_needed, open_est_needed, open_events, open_status_valid}
        || (status_valid && status_data !== open_status_data)) begin
      fail("outputs differ from the unit with its clock gate open");
    end
  end

  // Listening with nothing in flight stops the packet clock
  task automatic check_idle_stopped(input int cycles);
    repeat (cycles) begin
      step();
      if (dut.packet_en) fail("packet clock enabled while idle");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic packet new_packet();
    packet p;
    p = new(next_id);
    packets[next_id] = p;
    by_start[p.start] = p;
    next_id++;
    return p;
  endfunction

  // Drives one detection in the coming cycle. The entries in use are the
  // confirmations not yet taken from the status port.
  task automatic detect(input packet p, input outcome_e immediate = OUT_OK);
    step();
    det_valid          = 1'b1;
    det.start          = TIME_W'(p.start);
    det.cfo            = PHASE_W'(p.cfo);
    det.metric         = 16'($urandom);
    gain               = GAIN_W'(p.gain);
    pkt_set            = '0;
    pkt_set.two_fp     = p.two_fp;
    pkt_set.modulation = MOD_QPSK;
    if (confirmed - received >= DEPTH) begin
      missed_expected++;
      p.tag = -1;
    end else begin
      p.tag = expected_tag;
      expected_tag = (expected_tag + 1) % 256;
      confirmed++;
      if (immediate != OUT_OK) p.outcome = immediate;
      expected_records.push_back(p);
    end
    step();
    det_valid = 1'b0;
    pkt_set   = $urandom;
  endtask

  // Drives a detection that starts inside the packet being framed, which must
  // count as a false alarm and take no tag
  task automatic detect_inside(input int unsigned start);
    step();
    det_valid  = 1'b1;
    det.start  = TIME_W'(start);
    det.cfo    = PHASE_W'($urandom);
    det.metric = 16'($urandom);
    false_alarms_sent++;
    step();
    det_valid = 1'b0;
  endtask

  // First sample after the last data body of a packet with a valid header
  function automatic int unsigned packet_end(input packet p);
    int unsigned body;
    int unsigned prefix;
    body   = 1 << static_set.log2n;
    prefix = static_set.cp_quarter ? body / 4 : body / 8;
    return p.start + (p.hdr_nsym + 1 + p.two_fp) * (body + prefix) + body;
  endfunction

  // Waits until every expected record has arrived and the models are idle
  task automatic settle();
    int guard;
    guard = 0;
    while ((expected_records.size() != 0 || units_busy || fr_state != FR_IDLE || est_running
            || status_valid) && guard < GUARD) begin
      step();
      guard++;
    end
    if (guard >= GUARD) begin
      fail($sformatf("did not settle, %0d records outstanding", expected_records.size()));
      expected_records.delete();
    end
    step(4);
  endtask

  task automatic wait_framing_done(input packet p);
    int guard;
    guard = 0;
    while (!p.frame_ended && guard < GUARD) begin
      step();
      guard++;
    end
    if (!p.frame_ended) fail($sformatf("packet %0d: framing did not end", p.id));
    step(3);
  endtask

  task automatic wait_estimate_done(input packet p);
    int guard;
    guard = 0;
    while (!p.channel_done && guard < GUARD) begin
      step();
      guard++;
    end
    if (!p.channel_done) fail($sformatf("packet %0d: no channel estimate", p.id));
    step(2);
  endtask

  task automatic wait_header_framed(input packet p);
    int guard;
    guard = 0;
    while (!p.header_framed && guard < GUARD) begin
      step();
      guard++;
    end
    if (!p.header_framed) fail($sformatf("packet %0d: header not framed", p.id));
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic scenario_ok();
    packet p;
    for (int n = 0; n < 6; n++) begin
      p = new_packet();
      p.hdr_nsym = n == 0 ? 1 : $urandom_range(2, 20);
      detect(p);
      settle();
    end
  endtask

  // The record's SNR follows the EVM sum and not the symbol SNRs, which the
  // equalizer model draws at random: a packet with no error, one near 48 dB,
  // one near 0 dB and one whose symbols span 0 to 43 dB
  task automatic scenario_record_snr();
    packet p;
    for (int n = 0; n < 4; n++) begin
      p          = new_packet();
      p.hdr_nsym = $urandom_range(1, 8);
      p.evm_low  = n == 0 ? 0 : n == 1 ? 1 : n == 2 ? 60000 : 3;
      p.evm_high = n == 0 ? 0 : n == 1 ? 8 : 16'hFFFF;
      detect(p);
      settle();
    end
  endtask

  task automatic scenario_lock();
    packet p;
    int    high_cycles;
    p = new_packet();
    p.decode_latency = 40;
    detect(p);
    step(3);
    if (!locked) fail("locked low after allocation");
    high_cycles = 0;
    while (!p.result_seen && high_cycles < GUARD) begin
      step();
      high_cycles++;
      if (!p.result_seen && !locked) begin
        fail("locked fell before the header result");
        break;
      end
    end
    step(3);
    if (locked) fail("locked high after the header result");
    settle();
  endtask

  task automatic scenario_back_to_back();
    packet first;
    packet second;
    sink_mode = 1;
    first = new_packet();
    first.hdr_nsym = 30;
    detect(first);
    wait_framing_done(first);
    second = new_packet();
    second.hdr_nsym = 5;
    detect(second);
    settle();
    sink_mode = 0;
  endtask

  task automatic scenario_header_errors();
    packet p;
    p = new_packet();
    p.hdr_crc = 1'b0;
    p.outcome = OUT_HEADER_ERROR;
    detect(p);
    settle();
    p = new_packet();
    p.hdr_nsym = 0;
    p.outcome = OUT_HEADER_ERROR;
    detect(p);
    settle();
    p = new_packet();
    p.hdr_nsym = MAX_NSYM + 1;
    p.outcome = OUT_HEADER_ERROR;
    detect(p);
    settle();
  endtask

  task automatic scenario_overflow();
    packet p;
    p = new_packet();
    p.hdr_nsym   = 8;
    p.lose_kind  = SYM_DATA;
    p.lose_index = 3;
    p.outcome    = OUT_OVERFLOW;
    detect(p);
    settle();
    p = new_packet();
    p.hdr_nsym   = 4;
    p.lose_kind  = SYM_HEADER;
    p.lose_index = 0;
    p.outcome    = OUT_OVERFLOW;
    detect(p);
    settle();
  endtask

  // Static settings change only while reception is disabled
  task automatic set_timeout(input int cycles);
    rx_enable = 1'b0;
    step(2);
    static_set.timeout = 16'(cycles);
    step(2);
    rx_enable = 1'b1;
    step(2);
  endtask

  task automatic scenario_timeout();
    packet p;
    set_timeout(60);

    // Output port stalled
    p = new_packet();
    p.hdr_nsym = 6;
    p.outcome = OUT_TIMEOUT;
    detect(p);
    while (!(demap_queue.size() != 0 && m_valid && demap_queue[0].kind == SYM_DATA)) step();
    sink_mode = 2;
    step(200);
    sink_mode = 0;
    settle();

    // No progress: the equalizer holds still after the framing has ended
    p                = new_packet();
    p.hdr_nsym       = 6;
    p.decode_latency = 30;
    p.outcome        = OUT_TIMEOUT;
    eq_freeze        = 1'b1;
    detect(p);
    wait_header_framed(p);
    power_step = 1'b1;
    step();
    power_step = 1'b0;
    wait_framing_done(p);
    step(200);
    eq_freeze = 1'b0;
    settle();
    set_timeout(0);
  endtask

  // Two packets behind a stalled output port time out oldest first
  task automatic scenario_timeout_order();
    packet first;
    packet second;
    set_timeout(60);
    first = new_packet();
    first.hdr_nsym = 4;
    first.outcome = OUT_TIMEOUT;
    detect(first);
    while (!(demap_queue.size() != 0 && m_valid && demap_queue[0].kind == SYM_DATA)) step();
    sink_mode = 2;
    wait_framing_done(first);
    wait_estimate_done(first);
    second = new_packet();
    second.hdr_nsym = 3;
    second.outcome = OUT_TIMEOUT;
    detect(second);
    step(300);
    sink_mode = 0;
    settle();
    set_timeout(0);
  endtask

  // Aborted after the header went to the decoder: the record waits for the
  // result and carries its fields
  task automatic scenario_owed_header();
    packet p;
    p                = new_packet();
    p.hdr_nsym       = 12;
    p.two_fp         = 1'b0;
    p.decode_latency = 90;
    p.lose_kind      = SYM_DATA;
    p.lose_index     = 8;
    p.outcome        = OUT_OVERFLOW;
    detect(p);
    settle();
    if (!p.header_sent) fail("owed-header scenario: header not sent");
  endtask

  task automatic scenario_truncated();
    packet first;
    packet second;

    // Power step while the header is pending
    first                = new_packet();
    first.hdr_nsym       = 12;
    first.decode_latency = 80;
    first.outcome        = OUT_TRUNCATED;
    detect(first);
    wait_header_framed(first);
    step(10);
    power_step = 1'b1;
    step();
    power_step = 1'b0;
    settle();

    // New detection while the header is pending
    first                = new_packet();
    first.hdr_nsym       = 12;
    first.two_fp         = 1'b0;
    first.decode_latency = 80;
    first.outcome        = OUT_TRUNCATED;
    detect(first);
    wait_header_framed(first);
    wait_estimate_done(first);
    second = new_packet();
    second.hdr_nsym = 3;
    detect(second);
    settle();

    // Framing ended before the header symbol
    first = new_packet();
    first.two_fp = 1'b1;
    first.outcome = OUT_TRUNCATED;
    detect(first);
    step(START_DELAY + 3);
    power_step = 1'b1;
    step();
    power_step = 1'b0;
    settle();

    // Framing ended after the capture but before the header: the record
    // waits for the estimate
    first = new_packet();
    first.two_fp = 1'b0;
    first.outcome = OUT_TRUNCATED;
    detect(first);
    while (!(first.frame_begun && fr_pkt == first && fr_state == FR_SYMBOL)) step();
    power_step = 1'b1;
    step();
    power_step = 1'b0;
    settle();
    if (!first.capture_framed || first.header_framed) fail("capture-only scenario not as intended");

    // A header within the framed symbols is not truncated
    first                = new_packet();
    first.hdr_nsym       = 1;
    first.decode_latency = 60;
    detect(first);
    wait_header_framed(first);
    step(3 * (SYM_BEATS + SYM_GAP));
    power_step = 1'b1;
    step();
    power_step = 1'b0;
    settle();
  endtask

  task automatic scenario_dropped();
    packet first;
    packet second;
    packet third;

    // Estimator busy with the previous packet
    first = new_packet();
    first.hdr_nsym = 4;
    first.two_fp = 1'b0;
    detect(first);
    step(START_DELAY + SYM_BEATS + FFT_LATENCY + 4);
    if (!est_running) fail("estimator model not running");
    second = new_packet();
    detect(second, OUT_DROPPED);
    settle();

    // Previous packet waiting for its channel, estimator not yet busy
    first = new_packet();
    first.hdr_nsym = 2;
    detect(first);
    step(2);
    if (est_running) fail("estimator model already running");
    second = new_packet();
    detect(second, OUT_DROPPED);
    settle();

    // Header passed and still framing
    first = new_packet();
    first.hdr_nsym = 30;
    detect(first);
    while (!first.result_seen) step();
    step(4);
    second = new_packet();
    detect(second, OUT_DROPPED);
    settle();

    // Triggers on the data of a packet whose header passed, and a detection
    // just past its end
    first = new_packet();
    first.hdr_nsym = 30;
    detect(first);
    while (!first.result_seen) step();
    step(8);
    detect_inside(first.start + 1200);
    detect_inside(packet_end(first) - 1);
    second = new_packet();
    by_start.delete(second.start);
    second.start = packet_end(first);
    by_start[second.start] = second;
    detect(second, OUT_DROPPED);
    if (fr_state == FR_IDLE) fail("framing ended before the inside detections");
    settle();

    // Both contexts busy, records in confirmation order
    sink_mode = 2;
    first = new_packet();
    first.hdr_nsym = 6;
    detect(first);
    wait_framing_done(first);
    wait_estimate_done(first);
    second = new_packet();
    second.hdr_nsym = 2;
    detect(second);
    wait_framing_done(second);
    wait_estimate_done(second);
    third = new_packet();
    detect(third, OUT_DROPPED);
    step(30);
    sink_mode = 0;
    settle();
  endtask

  task automatic scenario_disabled();
    packet first;
    packet second;
    first = new_packet();
    first.hdr_nsym = 20;
    first.outcome = OUT_DISABLED;
    detect(first);
    while (!first.result_seen) step();
    step(20);
    rx_enable = 1'b0;
    step(5);
    second = new_packet();
    detect(second, OUT_DISABLED);
    settle();
    rx_enable = 1'b1;
    step(5);

    // Disabled before the full-pilot symbol is framed, once after the start
    // and once while the start is on its way
    for (int wait_cycles = 2; wait_cycles >= 0; wait_cycles -= 2) begin
      first = new_packet();
      first.outcome = OUT_DISABLED;
      detect(first);
      step(wait_cycles);
      rx_enable = 1'b0;
      step(5);
      rx_enable = 1'b1;
      settle();
    end
  endtask

  // A disable or a timeout after the last data symbol was sent in full, while
  // the symbols framed past nsym before the header result are held in the
  // equalizer. The packet stays ok, its record leaves without waiting for
  // them, and the context is freed only once they have drained.
  task automatic scenario_after_last();
    packet p;
    int    guard;
    for (int cause = 0; cause < 2; cause++) begin
      if (cause == 1) set_timeout(40);
      p                = new_packet();
      p.hdr_nsym       = 2 + cause;
      p.decode_latency = 60;
      detect(p);

      // Hold every symbol behind the last one in the equalizer
      while (!p.data_evm.exists(p.hdr_nsym)) step();
      eq_freeze = 1'b1;
      while (p.delivered < p.hdr_nsym) step();
      step(4);
      if (int'(ctx_state[p.ctx].last_framed) <= p.hdr_nsym) begin
        fail($sformatf("packet %0d: framing did not run past nsym", p.id));
      end

      if (cause == 0) begin
        rx_enable = 1'b0;
        step(5);
        rx_enable = 1'b1;
      end

      // The record may not wait for the held symbols
      guard = 0;
      while (!p.record_seen && guard < 300) begin
        step();
        guard++;
      end
      if (!p.record_seen) begin
        fail($sformatf("packet %0d: record held by the symbols past nsym", p.id));
      end else if (!ctx_state[p.ctx].active) begin
        fail($sformatf("packet %0d: context freed before it drained", p.id));
      end

      // A disable while it drains
      rx_enable = 1'b0;
      step(5);
      rx_enable = 1'b1;
      step(20);
      eq_freeze = 1'b0;
      settle();
      if (ctx_state[p.ctx].active) fail($sformatf("packet %0d: context not freed", p.id));
      if (cause == 1) set_timeout(0);
    end
  endtask

  // A timeout or a disable while the output port stalls on the last data
  // symbol, which the demapper sends in full once it has started it
  task automatic scenario_last_started();
    packet p;
    for (int cause = 0; cause < 2; cause++) begin
      if (cause == 0) set_timeout(40);
      p          = new_packet();
      p.hdr_nsym = 3;
      detect(p);
      while (!(dm_last && m_valid && demap_queue[0].pkt == p)) step();
      sink_mode = 2;
      if (cause == 1) begin
        step(10);
        rx_enable = 1'b0;
        step(5);
        rx_enable = 1'b1;
      end
      step(200);
      if (!ctx_state[p.ctx].aborted) fail($sformatf("packet %0d: not aborted during the stall", p.id));
      sink_mode = 0;
      settle();
      if (p.delivered != p.hdr_nsym) fail($sformatf("packet %0d: last symbol not sent", p.id));
      if (cause == 0) set_timeout(0);
    end
  endtask

  // Estimate results alone, in either context, against a header result, an
  // overflow and a disable
  task automatic scenario_estimate();
    packet first;
    packet second;
    int    coincidences;
    int    guard;

    // Alone, in context 0
    first              = new_packet();
    first.hdr_nsym     = 5;
    first.est_fallback = 1'b1;
    detect(first);
    settle();
    first            = new_packet();
    first.hdr_nsym   = 5;
    first.est_failed = 1'b1;
    first.outcome    = OUT_EST_FAILED;
    detect(first);
    settle();

    // In context 1 behind a stalled packet of context 0
    for (int failed = 0; failed < 2; failed++) begin
      sink_mode      = 2;
      first          = new_packet();
      first.hdr_nsym = 6;
      detect(first);
      wait_framing_done(first);
      wait_estimate_done(first);
      second              = new_packet();
      second.hdr_nsym     = 3;
      second.est_fallback = !failed;
      second.est_failed   = failed;
      if (failed) second.outcome = OUT_EST_FAILED;
      detect(second);
      wait_estimate_done(second);
      step(20);
      sink_mode = 0;
      settle();
      if (first.ctx != 0 || second.ctx != 1) fail("estimate in context 1 not as intended");
    end

    // Header result ahead of the estimate result, or with it at the context
    coincidences = 0;
    for (int n = 0; n < 5; n++) begin
      first              = new_packet();
      first.hdr_nsym     = 4;
      first.early_header = 1'b1;
      first.est_wait     = EST_AFTER_HEADER;
      first.est_gap      = n == 1 || n == 2 ? 0 : 5;
      first.hdr_crc      = n != 2 && n != 3;
      first.est_failed   = n != 4;
      first.est_fallback = n == 4;
      first.outcome      = n == 3 ? OUT_HEADER_ERROR : n == 4 ? OUT_OK : OUT_EST_FAILED;
      detect(first);
      guard = 0;
      while (!first.channel_done && guard < GUARD) begin
        step();
        guard++;
        if (dut.g_ctx[0].u_context.header_hit && dut.g_ctx[0].u_context.est_failed) begin
          coincidences++;
        end
      end
      settle();
      if (!first.result_seen) fail("early header without a result");
    end
    if (coincidences != 2) fail($sformatf("header and estimate met %0d times", coincidences));

    // Header lost before the failure, a data symbol lost in the cycle of the
    // failure, and a fallback packet that overflows later
    first            = new_packet();
    first.hdr_nsym   = 4;
    first.est_failed = 1'b1;
    first.lose_kind  = SYM_HEADER;
    first.outcome    = OUT_OVERFLOW;
    detect(first);
    settle();
    first            = new_packet();
    first.hdr_nsym   = 10;
    first.two_fp     = 1'b0;
    first.est_failed = 1'b1;
    first.lose_kind  = SYM_DATA;
    first.lose_index = 6;
    first.est_wait   = EST_AFTER_OVERFLOW;
    first.est_gap    = 0;
    first.outcome    = OUT_OVERFLOW;
    detect(first);
    settle();
    first              = new_packet();
    first.hdr_nsym     = 8;
    first.est_fallback = 1'b1;
    first.lose_kind    = SYM_DATA;
    first.lose_index   = 5;
    first.outcome      = OUT_OVERFLOW;
    detect(first);
    settle();

    // Timed out while the estimate is late, after the header has passed
    set_timeout(60);
    first              = new_packet();
    first.hdr_nsym     = 2;
    first.early_header = 1'b1;
    first.est_wait     = EST_AFTER_HEADER;
    first.est_gap      = 200;
    first.est_failed   = 1'b1;
    first.outcome      = OUT_TIMEOUT;
    detect(first);
    settle();
    set_timeout(0);

    // Disabled before the failure, and in its cycle
    first            = new_packet();
    first.hdr_nsym   = 4;
    first.est_failed = 1'b1;
    first.outcome    = OUT_DISABLED;
    detect(first);
    while (!first.capture_framed) step();
    rx_enable = 1'b0;
    step(5);
    rx_enable = 1'b1;
    settle();
    first            = new_packet();
    first.hdr_nsym   = 4;
    first.est_failed = 1'b1;
    first.outcome    = OUT_EST_FAILED;
    detect(first);
    while (!(inv_valid && inv_wr.last)) step();
    rx_enable = 1'b0;
    step(5);
    rx_enable = 1'b1;
    settle();
  endtask

  // A start that the framer could not replay: with one full-pilot symbol the
  // capture is lost and the packet is dropped, with two it is received
  task automatic scenario_lost_first();
    packet p;
    for (int two_fp = 0; two_fp < 2; two_fp++) begin
      p            = new_packet();
      p.hdr_nsym   = 4;
      p.two_fp     = two_fp;
      p.lose_first = 1'b1;
      p.outcome    = two_fp ? OUT_OK : OUT_DROPPED;
      detect(p);
      settle();
      if (p.capture_framed != two_fp) fail("lost first window not as intended");
      if (two_fp && p.delivered != 4) fail("packet without its first window not received");
    end
  endtask

  task automatic scenario_missed();
    packet p;
    int    missed_before;
    missed_before = missed_expected;
    status_mode = 2;
    rx_enable = 1'b0;
    for (int n = 0; n < DEPTH + 3; n++) begin
      p = new_packet();
      detect(p, OUT_DISABLED);
      step(3);
    end
    if (missed_expected - missed_before != 3) fail("missed count of the scenario");
    step(10);
    status_mode = 0;
    rx_enable   = 1'b1;
    settle();
  endtask

  task automatic scenario_tags();
    packet p;
    rx_enable = 1'b0;
    for (int n = 0; n < 300; n++) begin
      p = new_packet();
      detect(p, OUT_DISABLED);
      step(2);
    end
    rx_enable = 1'b1;
    settle();
  endtask

  task automatic scenario_false_alarms();
    for (int n = 0; n < 5; n++) begin
      step();
      false_alarm = 1'b1;
      false_alarms_sent++;
      step();
      false_alarm = 1'b0;
      step(3);
    end
  endtask

  // Random packets, each detected once the previous one has its estimate and
  // framing behind it and the one before has its record, so that a context is
  // always free.
  task automatic scenario_random(input int count);
    packet history[$];
    packet p;
    for (int n = 0; n < count; n++) begin
      int guard;
      p                = new_packet();
      p.hdr_nsym       = $urandom_range(1, 24);
      p.decode_latency = $urandom_range(6, 14);
      case ($urandom_range(
        0, 9
      ))
        0: begin
          p.hdr_crc = 1'b0;
          p.outcome = OUT_HEADER_ERROR;
        end
        1: begin
          p.lose_kind  = SYM_DATA;
          p.lose_index = $urandom_range(1, p.hdr_nsym);
          p.outcome    = OUT_OVERFLOW;
        end
        default: ;
      endcase
      sink_mode = $urandom_range(0, 1);
      guard = 0;
      while (history.size() >= 2 && !history[history.size()-2].record_seen && guard < GUARD) begin
        step();
        guard++;
      end
      detect(p);
      history.push_back(p);
      wait_framing_done(p);
      wait_estimate_done(p);
      step($urandom_range(0, 40));
    end
    sink_mode = 0;
    settle();
  endtask

  // Records left in the status FIFO with ready low keep the packet clock
  // running into idle, and are then taken one at a time with idle cycles
  // between, the last one stopping the clock
  task automatic scenario_gate_edges();
    packet p;
    int    guard;
    status_mode = 2;
    for (int n = 0; n < 3; n++) begin
      p = new_packet();
      p.hdr_nsym = 2;
      detect(p);
      guard = 0;
      while (int'(dut.record_count) != n + 1 && guard < GUARD) begin
        step();
        guard++;
      end
      if (guard >= GUARD) fail("record did not reach the status FIFO");
    end
    step(40);
    if (!dut.packet_en) fail("packet clock stopped with records queued");
    for (int n = 0; n < 3; n++) begin
      status_mode = 0;
      step();
      status_mode = 2;
      step(12);
    end
    status_mode = 0;
    settle();
    check_idle_stopped(10);
  endtask

  // Reset while packets are in flight, then a detection and a status read in
  // the first cycle after it
  task automatic scenario_reset();
    packet p;
    sink_mode = 1;
    p = new_packet();
    p.hdr_nsym = 20;
    detect(p);
    while (!p.result_seen) step();
    step(15);
    status_mode = 2;
    p = new_packet();
    detect(p, OUT_DROPPED);
    step(3);
    rst_n = 1'b0;
    step(3);
    expected_records.delete();
    confirmed    = 0;
    received     = 0;
    expected_tag = 0;
    if (status_valid) fail("status valid in reset");
    if (ctx_state[0].active || ctx_state[1].active) fail("context active in reset");
    if (frame_start || frame_stop || locked) fail("framer control in reset");
    sink_mode = 0;
    status_mode = 0;
    p = new_packet();
    p.hdr_nsym = 3;
    // Release the reset and detect in the cycle after
    @(negedge clk);
    rst_n          = 1'b1;
    det_valid      = 1'b1;
    det.start      = TIME_W'(p.start);
    det.cfo        = PHASE_W'(p.cfo);
    gain           = GAIN_W'(p.gain);
    pkt_set        = '0;
    pkt_set.two_fp = p.two_fp;
    p.tag          = 0;
    expected_tag   = 1;
    confirmed      = 1;
    expected_records.push_back(p);
    step();
    det_valid = 1'b0;
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    errors            = 0;
    confirmed         = 0;
    received          = 0;
    missed_expected   = 0;
    missed_seen       = 0;
    record_events     = 0;
    false_alarms_sent = 0;
    false_alarms_seen = 0;
    expected_tag      = 0;
    next_id           = 0;
    status_mode       = 0;
    sink_mode         = 0;
    eq_freeze         = 1'b0;
    est_cycles        = EST_CYCLES;
    foreach (outcome_events[k]) outcome_events[k] = 0;
    foreach (outcome_counts[k]) outcome_counts[k] = 0;
    foreach (estimate_records[c, failed]) estimate_records[c][failed] = 0;
    fallback_events     = 0;
    fallback_records    = 0;

    rst_n               = 1'b0;
    rx_enable           = 1'b0;
    static_set          = '0;
    static_set.log2n    = 4'd6;
    static_set.max_nsym = NSYM_W'(MAX_NSYM);
    static_set.timeout  = '0;
    pkt_set             = '0;
    gain                = '0;
    det_valid           = 1'b0;
    det                 = '0;
    false_alarm         = 1'b0;
    power_step          = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(2);
    rx_enable = 1'b1;
    step(2);
    check_idle_stopped(20);

    scenario_ok();
    scenario_record_snr();
    scenario_lock();
    scenario_back_to_back();
    scenario_header_errors();
    scenario_overflow();
    scenario_timeout();
    scenario_timeout_order();
    scenario_owed_header();
    scenario_truncated();
    scenario_dropped();
    scenario_disabled();
    scenario_after_last();
    scenario_last_started();
    scenario_estimate();
    scenario_lost_first();
    scenario_missed();
    scenario_false_alarms();
    scenario_random(60);
    scenario_tags();
    scenario_gate_edges();
    step(10);
    check_idle_stopped(20);

    // Counters before the reset
    if (missed_seen != missed_expected) begin
      fail($sformatf("missed events %0d, expected %0d", missed_seen, missed_expected));
    end
    if (record_events != received) begin
      fail($sformatf("record events %0d, records %0d", record_events, received));
    end
    if (false_alarms_seen != false_alarms_sent) fail("false alarm events");
    for (int k = 1; k < 8; k++) begin
      if (outcome_events[k] != outcome_counts[k]) begin
        fail($sformatf(
             "outcome %0d: %0d events, %0d records", k, outcome_events[k], outcome_counts[k]));
      end
    end
    for (int k = 0; k < 8; k++) begin
      if (outcome_counts[k] == 0) fail($sformatf("no record with outcome %0d", k));
    end
    if (fallback_events != fallback_records) begin
      fail($sformatf("fallback events %0d, records %0d", fallback_events, fallback_records));
    end
    foreach (estimate_records[c, failed]) begin
      if (estimate_records[c][failed] == 0) begin
        fail($sformatf("context %0d: no record with failed %0d", c, failed));
      end
    end
    $display(
      "records %0d, missed %0d, outcomes ok %0d hdr %0d ovf %0d tmo %0d trunc %0d drop %0d dis %0d",
      received, missed_seen, outcome_counts[0], outcome_counts[1], outcome_counts[2],
      outcome_counts[3], outcome_counts[4], outcome_counts[5], outcome_counts[6]);
    $display("estimates failed %0d, fell back %0d", outcome_counts[7], fallback_records);

    scenario_reset();
    scenario_ok();

    if (expected_records.size() != 0) fail("records outstanding at the end");
    if (stopped_cycles == 0 || stopped_cycles == compared_cycles) begin
      fail($sformatf("packet clock stopped in %0d of %0d cycles", stopped_cycles, compared_cycles));
    end
    $display("packet clock stopped in %0d of %0d cycles, outputs equal to the open gate",
             stopped_cycles, compared_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
