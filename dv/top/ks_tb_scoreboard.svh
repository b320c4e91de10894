// =============================================================================
// ks_tb_scoreboard.svh
// Status, sideband and LLR checks against the reference receiver
// =============================================================================

// -----------------------------------------------------------------------------
// Tolerances
// -----------------------------------------------------------------------------
// A start may cost at most 0.5 dB of SINR, a timing loss of 0.12 times the
// noise-to-signal ratio. The bound never exceeds 1e-3, which it reaches
// below 21 dB SNR.
localparam real TIMING_NOISE_SHARE = 0.12;
localparam real TIMING_LOSS_CAP    = 1.0e-3;
// The reference takes the design's timing and CFO up to this loss. It only
// picks the reception that the LLRs are compared with and accepts no start.
localparam real REFERENCE_LOSS     = 1.0e-3;
localparam real CFO_TOLERANCE      = 0.02;
localparam real CFO_DEVIATIONS     = 5.0;
localparam int  CFO_LAG            = 16;
localparam int  CFO_PRODUCTS       = 512;
localparam real EQ_TOLERANCE       = 0.02;
// The derotator rounds every sample to whole LSBs, which the reference does
// not copy, so the range also allows three deviations of that rounding
localparam real ROUNDING_SIGMAS    = 3.0;
localparam real CSI_TOLERANCE      = 0.05;
localparam real QUALITY_DB         = 3.0;
localparam real QUALITY_FLOOR      = 1.0e-4;
localparam real QUALITY_WEAK       = 0.1;
localparam real SINR_TOLERANCE     = 0.5;
localparam real MEASURE_LOSS_DB    = 0.25;
localparam real CLEAN_SNR_DB       = 40.0;
localparam int  REPORT_LIMIT       = 5;
localparam real LLR_FAULT_WEIGHT   = 1.0e9;

typedef enum int {
  EXPECT_OK,
  EXPECT_HEADER_ERROR,
  EXPECT_OVERFLOW,
  EXPECT_TIMEOUT,
  EXPECT_EST_FAILED,
  EXPECT_NONE
} expect_e;

function automatic string expect_name(expect_e value);
  case (value)
    EXPECT_OK:           return "ok";
    EXPECT_HEADER_ERROR: return "header error";
    EXPECT_OVERFLOW:     return "overflow";
    EXPECT_TIMEOUT:      return "timeout";
    EXPECT_EST_FAILED:   return "estimate failed";
    default:             return "no record";
  endcase
endfunction

// Standard deviation in cycles per sample of the lag-16 CFO estimate over
// 512 consecutive products at a per-sample SNR. Inside the sum each noise
// sample meets the signal twice with opposite phase, so the first-order
// term comes from the first and last 16 samples only.
function automatic real cfo_sigma(real snr_db);
  real ratio = 10.0 ** (snr_db / 10.0);
  real variance = CFO_LAG / (ratio * CFO_PRODUCTS * CFO_PRODUCTS)
                + 1.0 / (2.0 * ratio * ratio * CFO_PRODUCTS);
  return $sqrt(variance) / (2.0 * PI * CFO_LAG);
endfunction

function automatic int llr_of(logic [LLRS_PER_BEAT*LLR_W-1:0] data, int index);
  logic signed [LLR_W-1:0] value = data[LLR_W*index +: LLR_W];
  return int'(value);
endfunction

// Axis value y of one axis from its LLRs, first bit first. Up to a distance
// of one from a boundary of its bit, the max-log metric is 4 (y - boundary) in
// magnitude, and every y is that close to some boundary, so one unsaturated
// LLR places y and the others pick the boundary. With every LLR saturated, y
// is put where the nearest LLR saturates and the value is reported as
// censored.
function automatic real axis_from_llrs(int llrs[], real unit, output bit censored);
  int count = llrs.size();
  int levels = 1 << count;
  real reach = (LLR_MAX - 0.5) / (4.0 * unit);
  real candidates[$];
  int placed = 0;
  int best_cost = -1;
  real best = 0.0;

  // Placed by an unsaturated LLR first, then the saturation points
  censored = 1'b1;
  for (int pass = 0; pass < 2; pass++) begin
    for (int position = 0; position < count; position++) begin
      int shift = count - 1 - position;
      bit open = llrs[position] > -LLR_MAX && llrs[position] < LLR_MAX;
      for (int index = 0; index + 1 < levels; index++) begin
        int below = ((index ^ (index >> 1)) >> shift) & 1;
        int above = (((index + 1) ^ ((index + 1) >> 1)) >> shift) & 1;
        real boundary = 2 * index + 2 - levels;
        real slope = above ? 4.0 : -4.0;
        if (below == above) continue;
        if (pass == 0 && open) candidates.push_back(boundary + llrs[position] / (slope * unit));
        if (pass == 1) begin
          candidates.push_back(boundary + reach);
          candidates.push_back(boundary - reach);
        end
      end
    end
    if (pass == 0) placed = candidates.size();
  end

  foreach (candidates[i]) begin
    int cost = 0;
    for (int position = 0; position < count; position++) begin
      int predicted = ks_tb_reception::saturate(unit * axis_metric(candidates[i], count, position));
      cost += (predicted - llrs[position]) * (predicted - llrs[position]);
    end
    if (best_cost < 0 || cost < best_cost) begin
      best_cost = cost;
      best      = candidates[i];
      censored  = i >= placed;
    end
  end
  return best;
endfunction

// =============================================================================
// Cover points
// =============================================================================
covergroup ks_tb_packet_cg with function sample(int n, bit quarter, int modulation, int q,
                                                int fp, int outcome, int nsym, bit window_edge,
                                                bit cpe_wrap, bit stalled, bit partial_abort,
                                                int scenario, bit est_fallback);
  cp_n : coverpoint n {bins size[] = {64, 128, 256, 512};}
  cp_prefix : coverpoint quarter;
  cp_modulation : coverpoint modulation {bins value[] = {[MOD_BPSK : MOD_QAM256]};}
  cp_q : coverpoint q {bins value[] = {0, 2, 4};}
  cp_fp : coverpoint fp {bins value[] = {1, 2};}
  cp_outcome : coverpoint outcome {
    bins ok = {OUT_OK};
    bins header_error = {OUT_HEADER_ERROR};
    bins overflow = {OUT_OVERFLOW};
    bins timeout = {OUT_TIMEOUT};
    bins est_failed = {OUT_EST_FAILED};
  }
  cp_nsym : coverpoint nsym {
    bins one = {1};
    bins short_packet = {[2 : 15]};
    bins long_packet = {[100 : 255]};
  }
  cp_window_edge : coverpoint window_edge {bins at_prefix = {1};}
  cp_cpe_wrap : coverpoint cpe_wrap {bins crossed = {1};}
  cp_stalled : coverpoint stalled {bins stalled = {1};}
  cp_partial_abort : coverpoint partial_abort {bins partial = {1};}
  cp_scenario : coverpoint scenario {
    bins back_to_back = {SCENARIO_BACK_TO_BACK};
    bins long_back_to_back = {SCENARIO_LONG_BACK_TO_BACK};
    bins store_depth = {SCENARIO_STORE_DEPTH};
    bins stronger_second = {SCENARIO_STRONGER_SECOND};
    bins burst_before = {SCENARIO_BURST_BEFORE};
    bins buffered_short = {SCENARIO_BUFFERED_SHORT};
    bins backoff = {SCENARIO_BACKOFF};
    bins accuracy = {SCENARIO_ACCURACY};
  }
  cp_est_fallback : coverpoint est_fallback {bins fallen_back = {1};}
  modulation_q : cross cp_modulation, cp_q;
endgroup

// =============================================================================
// One transmitted packet and what came back for it
// =============================================================================
class ks_tb_expected;

  ks_tb_packet  packet;
  expect_e      outcome;
  int           epoch;
  bit           matched;

  // Record outcomes accepted besides the expected one
  int           also_accepted[$];

  // Near a tie of the window rule, the model's start as the record decides
  // it, and the starts whose estimate checks agree with the record
  int           window_start;
  int           window_agreeing[$];

  bit           have_record;
  status_item_t item;
  llr_beat_t    beats[$];
  bit           stream_done;
  bit           finished;

  function new(ks_tb_packet packet, expect_e outcome, int epoch);
    this.packet      = packet;
    this.outcome     = outcome;
    this.epoch       = epoch;
    this.matched     = 1'b0;
    this.window_start = WINDOW_FREE;
    this.have_record = 1'b0;
    this.stream_done = 1'b0;
    this.finished    = 1'b0;
  endfunction

endclass

// =============================================================================
// Scoreboard
// =============================================================================
class ks_tb_scoreboard;

  bit             buffered;
  ks_tb_source    source;
  ks_tb_llr_sink  llr_sink;
  ks_tb_status_sink status_sink;

  ks_tb_expected  expected[$];
  int             epoch;
  int             next_tag;

  // Beats of tags whose record has not arrived yet
  llr_beat_t      orphan[int][$];

  int             errors;
  int             records;
  int             packets_ok;
  int             llrs_checked;
  int             latency[$];
  string          latency_text[$];
  real            sinr_pairs[$];
  ks_tb_packet_cg packet_cover;

  // Accuracy figures per packet, in dB
  real            accuracy_design[$];
  real            accuracy_reference[$];
  real            accuracy_exact[$];
  int             accuracy_censored;
  int             accuracy_axes;

  function new(bit buffered, ks_tb_source source, ks_tb_llr_sink llr_sink,
               ks_tb_status_sink status_sink);
    this.buffered     = buffered;
    this.source       = source;
    this.llr_sink     = llr_sink;
    this.status_sink  = status_sink;
    this.epoch        = 0;
    this.next_tag     = 0;
    this.errors       = 0;
    this.records      = 0;
    this.packets_ok   = 0;
    this.llrs_checked = 0;
    this.packet_cover = new();
    this.accuracy_censored = 0;
    this.accuracy_axes     = 0;
  endfunction

  function void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function void add(ks_tb_packet packet, expect_e outcome);
    ks_tb_expected entry = new(packet, outcome, epoch);
    expected.push_back(entry);
  endfunction

  // A reset discards every packet in flight without a record
  function void reset_epoch();
    foreach (expected[i]) begin
      if (expected[i].epoch == epoch && !expected[i].finished) begin
        if (expected[i].have_record && expected[i].outcome != EXPECT_NONE) begin
          fail($sformatf("%s: reset before its LLR stream ended", expected[i].packet.describe()));
        end
        expected[i].outcome  = EXPECT_NONE;
        expected[i].finished = 1'b1;
      end
    end
    orphan.delete();
    epoch++;
    next_tag = 0;
    llr_sink.epoch    = epoch;
    status_sink.epoch = epoch;
  endfunction

  function int pending();
    int count = 0;
    foreach (expected[i]) begin
      if (!expected[i].finished && expected[i].outcome != EXPECT_NONE) count++;
    end
    return count;
  endfunction

  task automatic run();
    fork
      forever begin
        llr_beat_t beat;
        llr_sink.beats.get(beat);
        take_beat(beat);
      end
      forever begin
        status_item_t item;
        status_sink.records.get(item);
        take_record(item);
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Arrivals
  // ---------------------------------------------------------------------------
  function ks_tb_expected owner_of_tag(int tag);
    foreach (expected[i]) begin
      if (expected[i].have_record && expected[i].epoch == epoch && !expected[i].stream_done
          && expected[i].item.record.tag == tag) begin
        return expected[i];
      end
    end
    return null;
  endfunction

  function void take_beat(llr_beat_t beat);
    ks_tb_expected owner;
    if (beat.epoch != epoch) return;
    owner = owner_of_tag(beat.user.tag);
    if (owner == null) begin
      orphan[beat.user.tag].push_back(beat);
      return;
    end
    owner.beats.push_back(beat);
    if (beat.last) begin
      owner.stream_done = 1'b1;
      finish(owner);
    end
  endfunction

  function void take_record(status_item_t item);
    status_t record = item.record;
    ks_tb_expected best = null;
    int best_error = 0;
    int air_timing;

    if (item.epoch != epoch) return;
    records++;
    if (record.tag != next_tag[TAG_W-1:0]) begin
      fail($sformatf("record tag %0d, expected %0d (tags count confirmations from reset)",
                     record.tag, next_tag));
    end
    next_tag = record.tag + 1;

    // Match by the reported timing
    air_timing = int'(record.timing) + source.reset_base;
    foreach (expected[i]) begin
      ks_tb_expected entry = expected[i];
      int error = air_timing - entry.packet.air_fp_body;
      if (entry.epoch != epoch || entry.matched) continue;
      if (error < 0) error = -error;
      if (error <= entry.packet.cfg.prefix && (best == null || error < best_error)) begin
        best = entry;
        best_error = error;
      end
    end
    if (best == null) begin
      fail($sformatf("record tag %0d outcome %0d timing %0d matches no transmitted packet",
                     record.tag, record.outcome, record.timing));
      return;
    end
    best.matched     = 1'b1;
    best.have_record = 1'b1;
    best.item        = item;

    // Beats that came before the record
    if (orphan.exists(record.tag)) begin
      for (int b = 0; b < orphan[record.tag].size(); b++) begin
        best.beats.push_back(orphan[record.tag][b]);
        if (orphan[record.tag][b].last) best.stream_done = 1'b1;
      end
      orphan.delete(record.tag);
    end
    if (!header_passed(record) || record.outcome == OUT_DROPPED) best.stream_done = 1'b1;
    finish(best);
  endfunction

  static function bit header_passed(status_t record);
    return record.outcome inside {OUT_OK, OUT_OVERFLOW, OUT_TIMEOUT, OUT_TRUNCATED, OUT_DISABLED}
           && record.nsym != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one packet, once its record and its whole stream are in
  // ---------------------------------------------------------------------------
  function void finish(ks_tb_expected entry);
    ks_tb_packet packet = entry.packet;
    status_t record = entry.item.record;
    int delivered;
    ks_tb_reception reference = null;
    ks_tb_reception estimate = null;

    if (!entry.have_record || !entry.stream_done || entry.finished) return;
    entry.finished = 1'b1;

    // Estimate checks of the model, before the outcome is known
    if (record.outcome != OUT_DROPPED && entry.outcome != EXPECT_NONE) estimate = model_estimate(entry);
    check_record(entry, estimate);
    delivered = check_sideband(entry);
    if (record.delivered != delivered) begin
      fail($sformatf("%s: record delivered %0d, %0d symbols received in full", packet.describe(),
                     record.delivered, delivered));
    end
    if (record.outcome == OUT_OK && delivered != packet.header_nsym) begin
      fail($sformatf("%s: ok with %0d of %0d symbols", packet.describe(), delivered,
                     packet.header_nsym));
    end

    if (header_passed(record) && record.outcome != OUT_DROPPED) begin
      reference = receive(entry, 1'b1, 1'b0, estimate != null && estimate.fallback,
                          entry.window_start);
      if (estimate != null && estimate.window_tie()) begin
        reference = nearest_start(entry, estimate, reference, delivered);
      end
      $display("  %s: tag %0d outcome %0d delivered %0d, timing %0d, CFO %0.3g of spacing, gain %0d, SNR %0.2f dB, EVM %0.3g (reference %0.3g)",
               packet.describe(), record.tag, record.outcome, record.delivered,
               int'(record.timing) + source.reset_base - packet.air_fp_body,
               (real'(record.cfo) / 4294967296.0 - packet.pkt.cfo_hz / SAMPLE_RATE) * packet.cfg.n,
               record.gain, $signed(record.snr) / 256.0, record.evm / 65536.0, reference.evm());
      check_quality(entry, reference);
      check_llrs(entry, reference, delivered);
      measure_latency(entry, delivered);
      if (packet.pkt.scenario == SCENARIO_ACCURACY && record.outcome == OUT_OK) begin
        measure_accuracy(entry, reference, delivered);
      end
    end
    if (record.outcome == OUT_HEADER_ERROR && entry.outcome == EXPECT_OK) explain_header(entry);
    if (record.outcome == OUT_OK) packets_ok++;
    sample_cover(entry, reference);
  endfunction

  function void sample_cover(ks_tb_expected entry, ks_tb_reception reference);
    ks_tb_packet packet = entry.packet;
    bit cpe_wrap = 1'b0;
    bit stalled = 1'b0;
    bit partial_abort = 1'b0;
    if (reference != null) begin
      for (int m = 1; m < reference.cpe.size(); m++) begin
        if (wrap_angle(reference.cpe[m]) * wrap_angle(reference.cpe[m-1]) < 0.0
            && abs_real(wrap_angle(reference.cpe[m]) - wrap_angle(reference.cpe[m-1])) > PI) begin
          cpe_wrap = 1'b1;
        end
      end
    end
    for (int b = 1; b < entry.beats.size(); b++) begin
      if (entry.beats[b].cycle - entry.beats[b-1].cycle > 100) stalled = 1'b1;
    end
    // The demapper places an abort beat only between symbols, so a partial
    // symbol is one whose last beat is partly filled
    if (entry.beats.size() > 1 && entry.beats[$].user.aborted
        && entry.beats[entry.beats.size()-2].user.last_of_symbol
        && entry.beats[entry.beats.size()-2].user.count != LLRS_PER_BEAT) begin
      partial_abort = 1'b1;
    end
    packet_cover.sample(packet.cfg.n, packet.cfg.prefix == packet.cfg.n / 4, packet.pkt.modulation,
                 packet.pkt.q, packet.pkt.fp_count(), entry.item.record.outcome,
                 packet.header_nsym, packet.pkt.chan_len + packet.cfg.backoff == packet.cfg.prefix,
                 cpe_wrap, stalled, partial_abort, packet.pkt.scenario,
                 entry.item.record.est_fallback);
  endfunction

  // Reference decode of a header that the design refused
  function void explain_header(ks_tb_expected entry);
    ks_tb_packet packet = entry.packet;
    ks_tb_static_cfg cfg = packet.cfg;
    ks_tb_reception reference = receive(entry, 1'b1, 1'b0, 1'b0, entry.window_start);
    int wrong = 0;
    int used = 0;
    real weakest = 1.0e30;
    real strongest = 0.0;

    // Raw BPSK decisions of the subcarriers the decoder reads
    foreach (cfg.data_pos[d]) begin
      int k = cfg.data_pos[d];
      if (cfg.n >= 256 && k >= cfg.n / 2) continue;
      used++;
      if ((reference.equalized[0][k].re > 0.0) != (packet.header_coded[d % HDR_CODED] == 1)) begin
        wrong++;
      end
      if (reference.csi[k] < weakest) weakest = reference.csi[k];
      if (reference.csi[k] > strongest) strongest = reference.csi[k];
    end
    $display("  %s: the reference decodes nsym %0d flags %0d, CRC %s, EVM %0.3g, %0d of %0d raw header decisions wrong, CSI %0.3g to %0.3g, from the design's timing and CFO",
             packet.describe(), reference.nsym, reference.flags, reference.crc_ok ? "ok" : "bad",
             reference.evm(), wrong, used, weakest, strongest);
  endfunction

  // Reference reception with the design's timing and CFO, or the true ones.
  // With estimate_only set, the symbols after the header are left out.
  function ks_tb_reception receive(ks_tb_expected entry, bit design_sync,
                                   bit estimate_only = 1'b0, bit fallback = 1'b0,
                                   int window_start = WINDOW_FREE);
    ks_tb_packet packet = entry.packet;
    status_t record = entry.item.record;
    ks_tb_ref_rx receiver = new(packet.cfg, buffered);
    int fp_body = packet.air_fp_body;
    real cfo = packet.pkt.cfo_hz / SAMPLE_RATE;
    int dut_fp_body = int'(record.timing) + source.reset_base;
    int symbols = packet.symbols_sent;
    int first;
    int count;
    if (design_sync && packet.timing_loss(dut_fp_body - fp_body) <= REFERENCE_LOSS) begin
      fp_body = dut_fp_body;
      cfo = real'(record.cfo) / 4294967296.0;
    end
    if (packet.header_nsym < symbols) symbols = packet.header_nsym;
    if (estimate_only) symbols = 0;

    // Only the packet's own span is converted, which keeps long runs linear
    first = fp_body - SHORT_LENGTH - packet.cfg.prefix - packet.cfg.backoff;
    if (first < 0) first = 0;
    count = fp_body - first + (packet.pkt.fp_count() + 1 + symbols) * packet.cfg.period();
    return receiver.receive(source.samples(first, count), fp_body - first, cfo, packet.pkt,
                            symbols, fallback, window_start);
  endfunction

  // Model of the estimate checks. The fallback reception is taken when the
  // model calls for a fallback, or may and the record shows one. Near a tie
  // of the window rule the rule's own start is kept while its checks agree
  // with the record. Otherwise every start that the design can take is
  // tried, those that agree are kept, and the first of them is taken.
  function ks_tb_reception model_estimate(ks_tb_expected entry);
    ks_tb_reception result = estimate_from(entry, WINDOW_FREE);
    ks_tb_reception first = null;
    entry.window_agreeing.delete();
    if (!result.window_tie() || agrees(entry, result)) return result;

    foreach (result.window_choices[c]) begin
      int start = result.window_choices[c];
      if (start != result.window_start) begin
        ks_tb_reception option = estimate_from(entry, start);
        if (agrees(entry, option)) begin
          entry.window_agreeing.push_back(start);
          if (first == null) first = option;
        end
      end
    end
    if (first == null) return result;
    entry.window_start = first.window_start;
    return first;
  endfunction

  function ks_tb_reception estimate_from(ks_tb_expected entry, int window_start);
    ks_tb_reception result = receive(entry, 1'b1, 1'b1, 1'b0, window_start);
    verdict_e verdict = result.fallback_verdict();
    if (verdict == VERDICT_YES || (verdict == VERDICT_EITHER && entry.item.record.est_fallback)) begin
      result = receive(entry, 1'b1, 1'b1, 1'b1, window_start);
    end
    return result;
  endfunction

  // Fallback and failure checks of an estimate against the record
  static function bit agrees(ks_tb_expected entry, ks_tb_reception estimate);
    status_t record = entry.item.record;
    verdict_e fallback = estimate.fallback_verdict();
    verdict_e failed = estimate.failed_verdict();
    bit settled = record.outcome inside {OUT_OK, OUT_HEADER_ERROR, OUT_OVERFLOW, OUT_TIMEOUT,
                                         OUT_EST_FAILED};
    if (settled && fallback != VERDICT_EITHER && record.est_fallback != (fallback == VERDICT_YES)) begin
      return 1'b0;
    end
    if (settled && failed == VERDICT_YES && !(record.outcome inside {OUT_EST_FAILED, OUT_HEADER_ERROR})) begin
      return 1'b0;
    end
    return !(failed == VERDICT_NO && record.outcome == OUT_EST_FAILED);
  endfunction

  // Near a tie of the window rule, a reference that leaves some of the
  // design's LLRs out of range gives way to the start whose LLRs lie nearest
  // the design's, from those that agree with the record when there are any
  function ks_tb_reception nearest_start(ks_tb_expected entry, ks_tb_reception estimate,
                                         ks_tb_reception reference, int delivered);
    int starts[$] = entry.window_agreeing;
    real best = llr_distance(entry, reference, delivered);
    if (best < LLR_FAULT_WEIGHT) return reference;
    if (starts.size() == 0) starts = estimate.window_choices;
    foreach (starts[c]) begin
      if (starts[c] != reference.window_start) begin
        ks_tb_reception option = receive(entry, 1'b1, 1'b0, estimate.fallback, starts[c]);
        real distance = llr_distance(entry, option, delivered);
        if (distance < best) begin
          best = distance;
          reference = option;
          entry.window_start = starts[c];
        end
      end
    end
    return reference;
  endfunction

  // Fit of the design's LLRs to a reference. The LLRs outside their range or
  // against the slicer count first, and the squared distance from the
  // unrounded LLRs breaks ties.
  function real llr_distance(ks_tb_expected entry, ks_tb_reception reference, int delivered);
    ks_tb_packet packet = entry.packet;
    int per_symbol = packet.cfg.data_count() * packet.pkt.bits();
    int checked = delivered;
    int index = 0;
    int faults = 0;
    real distance = 0.0;

    if (buffered && entry.item.record.outcome != OUT_OK) checked = delivered - 1;
    for (int i = 1; i <= checked; i++) begin
      for (int c = 0; c < per_symbol; c++) begin
        llr_beat_t beat = entry.beats[index + c / LLRS_PER_BEAT];
        int dut = llr_of(beat.data, c % LLRS_PER_BEAT);
        real exact = reference.llr_exact(i, c);
        real low;
        real high;
        reference.llr_range(i, c, eq_tolerance(reference), CSI_TOLERANCE, low, high);
        if (dut < ks_tb_reception::saturate(low) - 1 || dut > ks_tb_reception::saturate(high) + 1
            || (low > 0.0 && dut < 0) || (high < 0.0 && dut > 0)) begin
          faults++;
        end
        if (exact > LLR_MAX) exact = LLR_MAX;
        if (exact < -LLR_MAX) exact = -LLR_MAX;
        distance += (dut - exact) ** 2;
      end
      index += packet.beats_per_symbol();
    end
    return LLR_FAULT_WEIGHT * faults + distance;
  endfunction

  // Equalized-value tolerance of the LLR range
  static function real eq_tolerance(ks_tb_reception reference);
    if (reference.symbol_energy <= 0.0) return EQ_TOLERANCE;
    return EQ_TOLERANCE + ROUNDING_SIGMAS * $sqrt(1.0 / (12.0 * reference.symbol_energy));
  endfunction

  // Channel noise power over the received power of the unit-power training
  static function real noise_ratio(ks_tb_packet packet);
    real energy = 0.0;
    foreach (packet.taps[t]) energy += cabs2(packet.taps[t]);
    if (energy <= 0.0) return 1.0e30;
    return 10.0 ** (-(packet.pkt.snr_db + packet.pkt.level_db) / 10.0) / energy;
  endfunction

  static function real timing_bound(ks_tb_packet packet);
    real bound = TIMING_NOISE_SHARE * noise_ratio(packet);
    return bound < TIMING_LOSS_CAP ? bound : TIMING_LOSS_CAP;
  endfunction

  // Any start whose timing loss of interface.rst Section 8.2 is within
  // bound. Such a start also keeps the strong paths within the prefix, so
  // the error needs no bound of its own.
  static function bit timing_ok(ks_tb_packet packet, int error);
    return packet.timing_loss(error) <= timing_bound(packet);
  endfunction

  function void check_record(ks_tb_expected entry, ks_tb_reception estimate);
    ks_tb_packet packet = entry.packet;
    status_t record = entry.item.record;
    int timing_error = int'(record.timing) + source.reset_base - packet.air_fp_body;
    real cfo_true = packet.pkt.cfo_hz / SAMPLE_RATE;
    real cfo_error = real'(record.cfo) / 4294967296.0 - cfo_true;
    real cfo_limit;
    int outcome_expected;
    int gains[$];
    bit gain_seen = 1'b0;
    string name = packet.describe();

    int accepted[$];
    int passing;
    verdict_e failed = VERDICT_NO;
    verdict_e fallback = VERDICT_NO;

    case (entry.outcome)
      EXPECT_OK:           outcome_expected = OUT_OK;
      EXPECT_HEADER_ERROR: outcome_expected = OUT_HEADER_ERROR;
      EXPECT_OVERFLOW:     outcome_expected = OUT_OVERFLOW;
      EXPECT_TIMEOUT:      outcome_expected = OUT_TIMEOUT;
      EXPECT_EST_FAILED:   outcome_expected = OUT_EST_FAILED;
      default:             outcome_expected = -1;
    endcase

    // A failed estimate aborts the packet whatever else was expected. From
    // N = 256 on the header result can come first, and a header error then
    // keeps its outcome. Where the model's failure check says either, the
    // outcome of a passing estimate is accepted too, which is ok for a
    // packet that the test expects to fail. A fallback packet, or one that
    // the test expects to fail, passes or fails its header as the model
    // decodes it.
    if (estimate != null) begin
      failed   = estimate.failed_verdict();
      fallback = estimate.fallback_verdict();
      $display("  %s: model estimate %s", name, estimate.estimate_text());
      if (entry.outcome == EXPECT_EST_FAILED && failed == VERDICT_NO) begin
        fail($sformatf("%s: the model does not fail this estimate (%s)", name,
                       estimate.estimate_text()));
      end
      passing = outcome_expected == OUT_EST_FAILED ? OUT_OK : outcome_expected;
      if (passing == OUT_OK && !estimate.header_valid
          && (estimate.fallback || entry.outcome == EXPECT_EST_FAILED)) begin
        passing = OUT_HEADER_ERROR;
      end
      if (failed != VERDICT_YES) accepted.push_back(passing);
      if (failed != VERDICT_NO) begin
        accepted.push_back(OUT_EST_FAILED);
        if (!estimate.header_valid && packet.cfg.n >= 256) accepted.push_back(OUT_HEADER_ERROR);
      end
      if (record.outcome inside {OUT_OK, OUT_HEADER_ERROR, OUT_OVERFLOW, OUT_TIMEOUT,
                                 OUT_EST_FAILED}
          && fallback != VERDICT_EITHER && record.est_fallback != (fallback == VERDICT_YES)) begin
        fail($sformatf("%s: record est_fallback %0d, model %0d (%s)", name, record.est_fallback,
                       fallback == VERDICT_YES, estimate.estimate_text()));
      end
      if (record.outcome == OUT_DISABLED && record.est_fallback) begin
        fail($sformatf("%s: disabled record with est_fallback set", name));
      end
    end else begin
      accepted.push_back(outcome_expected);
      if (record.est_fallback) begin
        fail($sformatf("%s: record est_fallback set with outcome %0d", name, record.outcome));
      end
    end

    foreach (entry.also_accepted[i]) accepted.push_back(entry.also_accepted[i]);
    if (!(record.outcome inside {accepted})) begin
      fail($sformatf("%s: record tag %0d outcome %0d (flags %0d nsym %0d delivered %0d), expected one of %p (test expects %s)",
                     name, record.tag, record.outcome, record.flags, record.nsym, record.delivered,
                     accepted, expect_name(entry.outcome)));
    end

    // Header fields
    if (header_passed(record)) begin
      if (record.flags != packet.pkt.flags || record.nsym != packet.header_nsym) begin
        fail($sformatf("%s: record flags %0d nsym %0d, sent flags %0d nsym %0d", name,
                       record.flags, record.nsym, packet.pkt.flags, packet.header_nsym));
      end
    end else if (record.flags != 0 || record.nsym != 0 || record.delivered != 0) begin
      fail($sformatf("%s: record of outcome %0d with flags %0d nsym %0d delivered %0d", name,
                     record.outcome, record.flags, record.nsym, record.delivered));
    end
    if (record.reserved != 0) fail($sformatf("%s: reserved record bits set", name));

    // Measurements
    if (!timing_ok(packet, timing_error)) begin
      fail($sformatf(
          "%s: timing %0d is %0d samples from the first full-pilot body sample, a timing loss of %0.2g over its bound of %0.2g (b %0d, taps %s dB)",
          name, record.timing, timing_error, packet.timing_loss(timing_error),
          timing_bound(packet), packet.cfg.backoff, packet.tap_profile()));
    end
    cfo_limit = CFO_TOLERANCE / packet.cfg.n;
    if (CFO_DEVIATIONS * cfo_sigma(packet.pkt.snr_db) > cfo_limit) begin
      cfo_limit = CFO_DEVIATIONS * cfo_sigma(packet.pkt.snr_db);
    end
    cfo_limit += 4.0 * $sqrt(2.0 * PI * packet.pkt.pn_bandwidth / SAMPLE_RATE * 512.0)
                 / (2.0 * PI * 512.0);
    if (abs_real(cfo_error) > cfo_limit) begin
      fail($sformatf("%s: CFO word %0d is %0.3g cycles per sample off (limit %0.3g)", name,
                     record.cfo, cfo_error, cfo_limit));
    end

    // Gain word held between the training and the confirmation deadline
    source.gains_between(source.taken[packet.air_start],
                         source.taken[packet.air_fp_body + 256] + 64, gains);
    foreach (gains[i]) if (gains[i] == record.gain) gain_seen = 1'b1;
    if (!gain_seen) begin
      fail($sformatf("%s: record gain %0d never on rf_gain during detection (%p)", name,
                     record.gain, gains));
    end
  endfunction

  // Sideband of the packet's beats; returns the symbols received in full
  function int check_sideband(ks_tb_expected entry);
    ks_tb_packet packet = entry.packet;
    status_t record = entry.item.record;
    string name = packet.describe();
    int per_symbol = packet.cfg.data_count() * packet.pkt.bits();
    int beats_per_symbol = packet.beats_per_symbol();
    int symbol = 1;
    int beat_in_symbol = 0;
    int complete = 0;
    int faults = 0;

    if (!header_passed(record) || record.outcome == OUT_DROPPED) begin
      if (entry.beats.size() != 0) begin
        fail($sformatf("%s: %0d LLR beats for a packet whose header did not pass", name,
                       entry.beats.size()));
      end
      return 0;
    end

    foreach (entry.beats[b]) begin
      llr_beat_t beat = entry.beats[b];
      llr_user_t user = beat.user;
      bit final_beat = b == entry.beats.size() - 1;
      string where = $sformatf("%s: beat %0d (symbol %0d)", name, b, user.symbol);

      if (user.aborted) begin
        if (!final_beat || !beat.last || user.count != 0 || beat.data != 0
            || user.first_of_symbol || user.last_of_symbol) begin
          faults++;
          fail($sformatf("%s: malformed abort beat (count %0d tlast %0d)", where, user.count,
                         beat.last));
        end
        if (record.outcome == OUT_OK) fail($sformatf("%s: abort beat in an ok packet", where));
        continue;
      end

      begin
        int expected_count = beat_in_symbol == beats_per_symbol - 1 ?
            per_symbol - LLRS_PER_BEAT * (beats_per_symbol - 1) : LLRS_PER_BEAT;
        bit expected_last = beat_in_symbol == beats_per_symbol - 1;
        bit expected_tlast = expected_last && symbol == packet.header_nsym;
        bit tail_zero = 1'b1;
        for (int l = user.count; l < LLRS_PER_BEAT; l++) if (llr_of(beat.data, l) != 0) tail_zero = 0;
        for (int l = 0; l < LLRS_PER_BEAT; l++) begin
          if (llr_of(beat.data, l) == -32) begin
            faults++;
            fail($sformatf("%s: LLR %0d is -32", where, l));
          end
        end
        if (user.tag != record.tag || user.symbol != symbol
            || user.first_of_symbol != (beat_in_symbol == 0) || user.last_of_symbol != expected_last
            || user.count != expected_count || beat.last != expected_tlast || !tail_zero) begin
          faults++;
          if (faults <= REPORT_LIMIT) begin
            fail($sformatf(
                "%s: sideband tag %0d symbol %0d first %0d last %0d count %0d tlast %0d zero tail %0d, expected tag %0d symbol %0d first %0d last %0d count %0d tlast %0d",
                where, user.tag, user.symbol, user.first_of_symbol, user.last_of_symbol,
                user.count, beat.last, tail_zero, record.tag, symbol, beat_in_symbol == 0,
                expected_last, expected_count, expected_tlast));
          end
        end
        beat_in_symbol++;
        if (expected_last) begin
          complete++;
          symbol++;
          beat_in_symbol = 0;
        end
      end
    end
    if (entry.beats.size() == 0 || !entry.beats[$].last) begin
      fail($sformatf("%s: LLR stream has no tlast", name));
    end
    return complete;
  endfunction

  // ---------------------------------------------------------------------------
  // LLR values
  // ---------------------------------------------------------------------------
  function void check_llrs(ks_tb_expected entry, ks_tb_reception reference, int delivered);
    ks_tb_packet packet = entry.packet;
    string name = packet.describe();
    int per_symbol = packet.cfg.data_count() * packet.pkt.bits();
    bit clean = packet.pkt.pn_bandwidth == 0.0 && packet.pkt.drift == 0.0
                && packet.pkt.snr_db >= CLEAN_SNR_DB;
    int range_faults = 0;
    int sign_faults = 0;
    int decision_faults = 0;
    int index = 0;
    real dut_error = 0.0;
    real ref_error = 0.0;
    real weight_sum = 0.0;
    real rounding = 0.0;
    int saturated = 0;
    int compared = 0;

    int checked = delivered;

    // In the buffered build the last symbol delivered before an abort may or
    // may not have used the next symbol's CPE, so it is left out. Every
    // earlier one had its next symbol in full.
    if (buffered && entry.item.record.outcome != OUT_OK) checked = delivered - 1;

    for (int i = 1; i <= checked; i++) begin
      for (int c = 0; c < per_symbol; c++) begin
        llr_beat_t beat = entry.beats[index + c / LLRS_PER_BEAT];
        int dut = llr_of(beat.data, c % LLRS_PER_BEAT);
        real exact = reference.llr_exact(i, c);
        real low;
        real high;
        int low_bound;
        int high_bound;
        int sent = packet.coded[i-1][c];

        reference.llr_range(i, c, eq_tolerance(reference), CSI_TOLERANCE, low, high);
        low_bound  = ks_tb_reception::saturate(low) - 1;
        high_bound = ks_tb_reception::saturate(high) + 1;
        llrs_checked++;
        if (dut < low_bound || dut > high_bound) begin
          range_faults++;
          if (range_faults <= REPORT_LIMIT) begin
            bit_place_t place = coded_bit_place(packet.cfg, packet.pkt.modulation, c);
            fail($sformatf(
                "%s: symbol %0d bit %0d LLR %0d outside %0d to %0d (reference %0.2f, y %0.3f, w %0.3f, subcarrier %0d)",
                name, i, c, dut, low_bound, high_bound, exact, reference.axis_value(i, place),
                reference.csi[place.subcarrier], place.subcarrier));
          end
        end
        if ((low > 0.0 && dut < 0) || (high < 0.0 && dut > 0)) begin
          sign_faults++;
          if (sign_faults <= REPORT_LIMIT) begin
            fail($sformatf("%s: symbol %0d bit %0d LLR %0d against the reference slicer (%0.2f)",
                           name, i, c, dut, exact));
          end
        end
        if (clean && abs_real(exact) >= 1.0 && (dut > 0) != (sent == 1)) begin
          decision_faults++;
          if (decision_faults <= REPORT_LIMIT) begin
            fail($sformatf("%s: symbol %0d bit %0d LLR %0d, coded bit %0d", name, i, c, dut, sent));
          end
        end

        // LLR-domain error of BPSK and QPSK, where D = 4y
        if (packet.pkt.modulation <= MOD_QPSK) begin
          bit_place_t place = coded_bit_place(packet.cfg, packet.pkt.modulation, c);
          real weight = reference.csi[place.subcarrier];
          real unit = 4.0 * packet.pkt.llr_scale * weight / 64.0;
          int ref_llr = reference.llr(i, c);
          real truth = sent ? 1.0 : -1.0;
          if (dut > -LLR_MAX && dut < LLR_MAX && ref_llr > -LLR_MAX && ref_llr < LLR_MAX) begin
            dut_error += weight * (dut / unit - truth) ** 2;
            ref_error += weight * (ref_llr / unit - truth) ** 2;
            weight_sum += weight;
            rounding += weight / (12.0 * unit * unit);
            compared++;
          end else begin
            saturated++;
          end
        end
      end
      index += packet.beats_per_symbol();
    end

    if (range_faults > REPORT_LIMIT || sign_faults > REPORT_LIMIT || decision_faults > REPORT_LIMIT) begin
      fail($sformatf("%s: %0d LLRs out of range, %0d against the slicer, %0d wrong decisions",
                     name, range_faults, sign_faults, decision_faults));
    end

    // SINR seen through the LLRs, design against reference. It is compared only
    // when few LLRs saturate and the noise is well above the LLR rounding.
    if (compared > 0 && saturated * 100 < compared && dut_error > 0.0 && ref_error > 0.0) begin
      real dut_db = db10(weight_sum / dut_error);
      real ref_db = db10(weight_sum / ref_error);
      bit comparable = ref_error > 4.0 * rounding;
      sinr_pairs.push_back(dut_db - ref_db);
      $display("  %s: SINR from LLRs %0.2f dB, reference %0.2f dB%s", name, dut_db, ref_db,
               comparable ? "" : " (rounding-limited, not compared)");
      if (comparable && abs_real(dut_db - ref_db) > SINR_TOLERANCE) begin
        fail($sformatf("%s: SINR from LLRs %0.2f dB, reference %0.2f dB", name, dut_db, ref_db));
      end
    end
  endfunction

  // Pilot EVM and SNR of the record against the reference pilots. A pilot in
  // a deep fade dominates an unweighted EVM, so such a packet is checked only
  // for an SNR that agrees with its own EVM.
  function void check_quality(ks_tb_expected entry, ks_tb_reception reference);
    status_t record = entry.item.record;
    ks_tb_static_cfg cfg = entry.packet.cfg;
    string name = entry.packet.describe();
    real evm_ref = reference.evm();
    real evm_dut = record.evm / 65536.0;
    real snr_dut = $signed(record.snr) / 256.0;
    real weakest = 1.0e30;

    if (record.outcome != OUT_OK) return;
    foreach (cfg.pilot_pos[p]) begin
      if (reference.csi[cfg.pilot_pos[p]] < weakest) weakest = reference.csi[cfg.pilot_pos[p]];
    end

    if (weakest < QUALITY_WEAK) begin
      if (evm_dut > QUALITY_FLOOR && abs_real(snr_dut + db10(evm_dut)) > QUALITY_DB) begin
        fail($sformatf("%s: record SNR %0.2f dB against its own EVM %0.3g (pilot weight %0.3g)",
                       name, snr_dut, evm_dut, weakest));
      end
      return;
    end

    if (evm_ref > QUALITY_FLOOR) begin
      if (evm_dut <= 0.0 || abs_real(db10(evm_dut / evm_ref)) > QUALITY_DB) begin
        fail($sformatf("%s: record EVM %0.3g, reference %0.3g", name, evm_dut, evm_ref));
      end
      if (abs_real(snr_dut + db10(evm_ref)) > QUALITY_DB) begin
        fail($sformatf("%s: record SNR %0.2f dB, reference pilot SNR %0.2f dB", name, snr_dut,
                       -db10(evm_ref)));
      end
    end else begin
      if (evm_dut > 2.0 * QUALITY_FLOOR) begin
        fail($sformatf("%s: record EVM %0.3g, reference %0.3g below %0.1g", name, evm_dut,
                       evm_ref, QUALITY_FLOOR));
      end
      if (snr_dut < -db10(QUALITY_FLOOR) - QUALITY_DB) begin
        fail($sformatf("%s: record SNR %0.2f dB, reference pilot SNR above %0.1f dB", name,
                       snr_dut, -db10(QUALITY_FLOOR)));
      end
    end
  endfunction

  // Last input sample of each data symbol to its last LLR
  function void measure_latency(ks_tb_expected entry, int delivered);
    ks_tb_packet packet = entry.packet;
    int index = 0;
    for (int i = 1; i <= delivered; i++) begin
      llr_beat_t beat;
      longint unsigned input_cycle = source.taken[packet.air_data_end(i)];
      index += packet.beats_per_symbol();
      beat = entry.beats[index - 1];
      latency.push_back(int'(beat.cycle - input_cycle));
      latency_text.push_back($sformatf("packet %0d symbol %0d", packet.id, i));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Accuracy
  // ---------------------------------------------------------------------------
  // Post-equalizer SINR of algorithm.rst Section 6 from the design's LLRs and
  // from the reference's rounded LLRs, through the same reconstruction, and
  // the reference's own figure from its equalized values. The reference's CSI
  // weights stand in for the design's, which are not visible at the ports.
  function void measure_accuracy(ks_tb_expected entry, ks_tb_reception reference, int delivered);
    ks_tb_packet packet = entry.packet;
    ks_tb_static_cfg cfg = packet.cfg;
    int m = packet.pkt.bits();
    int axes = m > 1 ? 2 : 1;
    int axis_bits = m / axes;
    int fp = packet.pkt.fp_count();
    real d = axis_scale(packet.pkt.modulation);
    real signal = 0.0;
    real design_error = 0.0;
    real reference_error = 0.0;
    int censored = 0;
    int total = 0;
    int index = 0;

    for (int i = 1; i <= delivered; i++) begin
      for (int j = 0; j < cfg.data_count(); j++) begin
        int k = cfg.order[j];
        real weight = reference.csi[k];
        real unit = packet.pkt.llr_scale * (weight > 1.0e-6 ? weight : 1.0e-6) / 64.0;
        cplx_t sent = packet.values[fp + i][k];
        real design_axis[2] = '{0.0, 0.0};
        real reference_axis[2] = '{0.0, 0.0};

        for (int a = 0; a < axes; a++) begin
          int design_llrs[] = new[axis_bits];
          int reference_llrs[] = new[axis_bits];
          bit design_censored;
          bit reference_censored;
          for (int p = 0; p < axis_bits; p++) begin
            int c = j * m + (a * axis_bits + p + j % m) % m;
            llr_beat_t beat = entry.beats[index + c / LLRS_PER_BEAT];
            design_llrs[p]    = llr_of(beat.data, c % LLRS_PER_BEAT);
            reference_llrs[p] = reference.llr(i, c);
          end
          design_axis[a]    = axis_from_llrs(design_llrs, unit, design_censored);
          reference_axis[a] = axis_from_llrs(reference_llrs, unit, reference_censored);
          censored += design_censored;
          total++;
        end

        signal          += weight * cabs2(sent);
        design_error    += weight * cabs2(csub(cx(d * design_axis[0], d * design_axis[1]), sent));
        reference_error += weight * cabs2(csub(cx(d * reference_axis[0], d * reference_axis[1]),
                                               sent));
      end
      index += packet.beats_per_symbol();
    end

    if (design_error <= 0.0 || reference_error <= 0.0) begin
      fail($sformatf("%s: no error power to measure the SINR with", packet.describe()));
      return;
    end
    accuracy_design.push_back(db10(signal / design_error));
    accuracy_reference.push_back(db10(signal / reference_error));
    accuracy_exact.push_back(ks_tb_ref_rx::sinr_db(reference, packet));
    accuracy_censored += censored;
    accuracy_axes     += total;
    $display("  %s: SINR %0.2f dB from its LLRs, reference %0.2f dB from its rounded LLRs and %0.2f dB exact, %0d of %0d axis values censored",
             packet.describe(), accuracy_design[$], accuracy_reference[$], accuracy_exact[$],
             censored, total);
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check();
    foreach (expected[i]) begin
      ks_tb_expected entry = expected[i];
      if (entry.outcome == EXPECT_NONE) begin
        if (entry.have_record && entry.epoch == epoch) begin
          fail($sformatf("%s: record for a packet that should have none", entry.packet.describe()));
        end
      end else if (!entry.have_record) begin
        fail($sformatf("%s: no status record (expected %s)", entry.packet.describe(),
                       expect_name(entry.outcome)));
      end else if (!entry.finished) begin
        fail($sformatf("%s: LLR stream never ended (%0d beats)", entry.packet.describe(),
                       entry.beats.size()));
      end
    end
    foreach (orphan[tag]) begin
      fail($sformatf("%0d LLR beats of tag %0d with no status record", orphan[tag].size(), tag));
    end
  endfunction

endclass
