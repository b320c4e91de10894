// =============================================================================
// ks_tb_tests_header.svh
// Header decoding, first access, long channels and early aborts
// =============================================================================

// LLR scales of the scale test, and the packets sent at each
localparam int HEADER_SCALES[4]      = '{0, 1, 4, 8};
localparam int HEADER_SCALE_PACKETS  = 3;
localparam int HEADER_WEAK_PACKETS   = 4;

// CSI spread of the drawn channels of the CSI test, over the data subcarriers
localparam int  CSI_PACKETS          = 100;
localparam int  CSI_BATCH            = 10;
localparam real CSI_WEAKEST_LOW      = 0.07;
localparam real CSI_WEAKEST_HIGH     = 0.15;
localparam real CSI_STRONGEST_LOW    = 1.7;
localparam real CSI_STRONGEST_HIGH   = 2.1;
localparam int  CSI_DRAWS            = 100000;

// Half the packets of the CSI test draw their LLR scale from 16 to this,
// where the weakest subcarriers have the smallest soft values
localparam int  CSI_LOW_SCALE        = 24;

// Data subcarriers below and above N/2 in the split plans
localparam int HALF_LOWER[2]         = '{24, 40};
localparam int HALF_TOTAL            = 64;
localparam int HALF_SYMMETRIC        = 24;
localparam int HALF_PILOTS           = 4;

// Early aborts: disable window in cycles after the first full-pilot body
// sample, the sweep in samples, and the time spent disabled in samples
localparam int ABORT_FIRST_CYCLE     = 100;
localparam int ABORT_LAST_CYCLE      = 290;
localparam int ABORT_PACKETS         = 10;
localparam int SWEEP_FIRST_SAMPLE    = 300;
localparam int SWEEP_LAST_SAMPLE     = 1000;
localparam int SWEEP_STEP            = 4;
localparam int DISABLED_SAMPLES      = 2400;

// Overflow ahead of the header result. The first packet fits the 32 pilot
// entries at N = 64 while its output is held, and the second runs out.
localparam int STALL_FIRST_NSYM      = 28;
localparam int STALL_SECOND_NSYM     = 12;

class ks_tb_header_tests extends ks_tb_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_header(string name, output bit known);
    known = 1'b1;
    case (name)
      "header_scale":       header_scale();
      "header_scale_csi":   header_scale_csi();
      "header_half":        header_half();
      "reset_first_access": reset_first_access();
      "chan_len_128":       chan_len_128();
      "abort_early":        abort_early();
      default:              known = 1'b0;
    endcase
  endtask

  function ks_tb_expected entry_of(ks_tb_packet packet);
    foreach (env.scoreboard.expected[i]) begin
      if (env.scoreboard.expected[i].packet == packet) return env.scoreboard.expected[i];
    end
    return null;
  endfunction

  // Flat 30 dB packet of three data symbols with a random modulation
  function ks_tb_pkt_cfg flat_packet(int chan_len, int llr_scale, real snr_db = 30.0);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = env.rng.integer_in(MOD_BPSK, MOD_QAM256);
    pkt.chan_len   = chan_len;
    pkt.nsym       = 3;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.llr_scale  = llr_scale;
    pkt.snr_db     = snr_db;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // Header at LLR scales 0 to 8, N = 64 and 128
  // ---------------------------------------------------------------------------
  // The header symbol is never delivered, so its decoding must not depend on
  // the packet's scale. At N = 128 a few BPSK packets at 42 dB and scale 8
  // follow.
  task automatic header_scale();
    int sizes[2] = '{64, 128};
    int total = 0;

    foreach (sizes[c]) begin
      int n = sizes[c];
      int backoff = n == 64 ? 2 : 0;
      int chan_len = n == 64 ? 4 : EARLY_LAGS + 1;
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(n, n / 8, backoff, n / 16, n / 16));
      foreach (HEADER_SCALES[s]) begin
        for (int p = 0; p < HEADER_SCALE_PACKETS; p++) begin
          list.push_back(flat_packet(chan_len, HEADER_SCALES[s]));
          outcomes.push_back(EXPECT_OK);
        end
      end
      if (n == 128) begin
        for (int p = 0; p < HEADER_WEAK_PACKETS; p++) begin
          ks_tb_pkt_cfg pkt = flat_packet(chan_len, 8, 42.0);
          pkt.modulation = MOD_BPSK;
          list.push_back(pkt);
          outcomes.push_back(EXPECT_OK);
        end
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, 0, 0, "CNT_HEADER_ERRORS");
  endtask

  // ---------------------------------------------------------------------------
  // Header over weak subcarriers at scales 16 to 255, N = 64
  // ---------------------------------------------------------------------------
  // Two or three Rayleigh taps, drawn until the CSI weights of the data
  // subcarriers span about 0.1 to 1.9. Each coded bit is sent once at N = 64,
  // so a run of weak subcarriers must still reach the decoder.
  task automatic header_scale_csi();
    int done = 0;

    env.watchdog.limit = env.vif.cycle + 100000 + 2000 * CSI_PACKETS;
    env.configure(env.new_cfg(64, 8, 1, 4, 4));
    while (done < CSI_PACKETS) begin
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      for (int p = 0; p < CSI_BATCH && done + p < CSI_PACKETS; p++) begin
        int scale = env.rng.coin() ? env.rng.integer_in(16, CSI_LOW_SCALE)
                                   : env.rng.integer_in(CSI_LOW_SCALE + 1, 255);
        ks_tb_pkt_cfg pkt = flat_packet(4, scale, env.rng.range(28.0, 34.0));
        pkt.flat       = 1'b0;
        pkt.given_taps = spread_taps(env.rng.integer_in(2, 3));
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      done += list.size();
    end
    env.expect_counter(COUNT_PACKETS, CSI_PACKETS, CSI_PACKETS, "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, 0, 0, "CNT_HEADER_ERRORS");
  endtask

  // Taps with exponential power over count taps, unit total power, whose CSI
  // weights over the data subcarriers of the current table span the set range
  function cplx_array_t spread_taps(int count);
    ks_tb_channel channel = new(env.rng, env.noise_rms);
    for (int draw = 0; draw < CSI_DRAWS; draw++) begin
      cplx_t taps[] = channel.draw_taps(count, env.rng.range(0.8, 2.0), 1'b0);
      real weakest;
      real strongest;
      real energy = 0.0;

      // Unit realized power, so that the packet keeps its SNR
      foreach (taps[t]) energy += cabs2(taps[t]);
      foreach (taps[t]) taps[t] = cscale(taps[t], 1.0 / $sqrt(energy));
      csi_span(taps, weakest, strongest);
      if (weakest >= CSI_WEAKEST_LOW && weakest <= CSI_WEAKEST_HIGH
          && strongest >= CSI_STRONGEST_LOW && strongest <= CSI_STRONGEST_HIGH) begin
        $display("[%0d] %0d taps, CSI weights %0.3f to %0.3f over the data subcarriers",
                 env.vif.cycle, count, weakest, strongest);
        return taps;
      end
    end
    $fatal(1, "no %0d-tap channel spans the CSI range in %0d draws", count, CSI_DRAWS);
  endfunction

  // |H_k|^2 over the total tap power, smallest and largest over the data subcarriers
  function void csi_span(cplx_t taps[], output real weakest, output real strongest);
    real energy = 0.0;
    weakest   = 1.0e30;
    strongest = 0.0;
    foreach (taps[t]) energy += cabs2(taps[t]);
    foreach (env.cfg.data_pos[d]) begin
      int k = env.cfg.data_pos[d];
      cplx_t response = cx(0.0);
      real weight;
      foreach (taps[t]) begin
        response = cadd(response, cmul(taps[t], cexpj(-2.0 * PI * k * t / env.cfg.n)));
      end
      weight = cabs2(response) / energy;
      if (weight < weakest) weakest = weight;
      if (weight > strongest) strongest = weight;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Header with few data subcarriers below N/2, N = 256 and 512
  // ---------------------------------------------------------------------------
  // Legal tables of 64 data subcarriers with 24 or 40 of them below N/2, and
  // a symmetric plan of 48 at N = 256
  task automatic header_half();
    int sizes[2] = '{256, 512};
    ks_tb_static_cfg plans[$];
    int total = 0;

    foreach (sizes[c]) begin
      foreach (HALF_LOWER[l]) begin
        plans.push_back(split_band_cfg(sizes[c], HALF_LOWER[l], HALF_TOTAL - HALF_LOWER[l]));
      end
    end
    plans.push_back(split_band_cfg(256, HALF_SYMMETRIC, HALF_SYMMETRIC));

    foreach (plans[c]) begin
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(plans[c]);
      $display("[%0d] %0d of %0d data subcarriers below N/2", env.vif.cycle,
               plans[c].lower_data_count(), plans[c].data_count());
      for (int p = 0; p < 3; p++) begin
        ks_tb_pkt_cfg pkt = flat_packet(EARLY_LAGS + 1, env.rng.integer_in(32, 128), 40.0);
        pkt.modulation = MOD_QPSK;
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, 0, 0, "CNT_HEADER_ERRORS");
  endtask

  // C = N/8, b = 2. Subcarriers from 1 up hold lower data subcarriers and
  // the subcarriers below N hold upper ones, each band with its own pilots
  // spread evenly over it, every other subcarrier null.
  function ks_tb_static_cfg split_band_cfg(int n, int lower, int upper);
    ks_tb_static_cfg result = new(n, n / 8, 2, 2 * HALF_PILOTS);
    int first[2];
    int width[2];
    int index = 0;

    width[0] = lower + HALF_PILOTS;
    width[1] = upper + HALF_PILOTS;
    first[0] = 1;
    first[1] = n - width[1];
    result.sc_kind    = new[n];
    result.pilot_of   = new[n];
    result.fp_code    = new[n];
    result.pilot_pos  = new[2 * HALF_PILOTS];
    result.pilot_code = new[2 * HALF_PILOTS];
    foreach (result.sc_kind[k]) begin
      result.sc_kind[k]  = SC_NULL;
      result.pilot_of[k] = 0;
      result.fp_code[k]  = env.rng.integer_in(0, 3);
    end
    for (int band = 0; band < 2; band++) begin
      for (int k = first[band]; k < first[band] + width[band]; k++) result.sc_kind[k] = SC_DATA;
      for (int p = 0; p < HALF_PILOTS; p++) begin
        result.sc_kind[first[band] + (2 * p + 1) * width[band] / (2 * HALF_PILOTS)] = SC_PILOT;
      end
    end
    for (int k = 0; k < n; k++) begin
      if (result.sc_kind[k] == SC_PILOT) begin
        result.pilot_of[k]       = index;
        result.pilot_pos[index]  = k;
        result.pilot_code[index] = env.rng.integer_in(0, 3);
        index++;
      end
    end
    result.derive();
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // First APB access after a reset
  // ---------------------------------------------------------------------------
  // A read of STATUS and a write of FRAME as the first access, from an idle
  // block with noise on the input and from a reset under traffic. Each is
  // followed by reception.
  task automatic reset_first_access();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 4, 4);
    ks_tb_static_cfg other = env.new_cfg(128, 32, 3, 8, 8);
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg pkt;

    // From idle, as after power-up
    for (int write = 0; write < 2; write++) first_access(write, other, "from idle");

    // Under traffic
    for (int write = 0; write < 2; write++) begin
      env.configure(cfg);
      pkt = env.new_pkt();
      pkt.modulation = MOD_QAM16;
      pkt.nsym       = 40;
      fork
        env.send('{pkt}, '{EXPECT_NONE}, 512, 256, sent);
        begin
          wait (env.batch.size() == 1);
          env.wait_position(env.batch[0].air_body(pkt.fp_count() + 10));
          first_access(write, other, "under traffic");
        end
      join
    end

    env.configure(cfg);
    pkt = env.new_pkt();
    pkt.nsym  = 4;
    pkt.flags = 2'b10;
    env.send('{pkt}, '{EXPECT_OK}, 512, 4096, sent);
    env.drain();
    env.expect_counter(COUNT_PACKETS, 1, 1, "CNT_PACKETS");
  endtask

  // rst_n rises between two edges. The transfer's setup phase is in the
  // cycle after the second rising edge, so its access phase completes at the
  // fourth, the first edge with pready high.
  task automatic first_access(bit write, ks_tb_static_cfg other, string when);
    bit [31:0] value;
    bit [31:0] frame = ks_tb_programmer::frame_word(other);
    bit error;
    longint unsigned second_edge;
    string what = write ? "FRAME write" : "STATUS read";

    @(negedge env.vif.clk);
    env.vif.rst_n = 1'b0;
    env.scoreboard.reset_epoch();
    env.enabled = 1'b0;
    repeat (20) @(negedge env.vif.clk);
    env.vif.rst_n = 1'b1;
    @(negedge env.vif.clk);
    second_edge = env.vif.cycle + 1;
    env.apb.transfer(write, write ? REG_FRAME : REG_STATUS, frame, value, error);
    if (env.apb.completed != second_edge + 2) begin
      env.scoreboard.fail($sformatf("first %s %s completed %0d edges after the second", what,
                                    when, env.apb.completed - second_edge));
    end
    if (error) env.scoreboard.fail($sformatf("first %s %s completed with pslverr", what, when));
    if (!write && value != 32'h1) begin
      env.scoreboard.fail($sformatf("first STATUS read %s returns 0x%08h, expected 0x00000001",
                                    when, value));
    end
    if (write) begin
      env.apb.read(REG_FRAME, value);
      if (value != frame) begin
        env.scoreboard.fail($sformatf("FRAME reads 0x%08h after a first write of 0x%08h %s",
                                      value, frame, when));
      end
    end
    $display("[%0d] first %s after a reset %s: pslverr %0d, %s 0x%08h", env.vif.cycle, what, when,
             error, write ? "read back" : "data", value);
    env.watchdog.progress("reset released");
  endtask

  // ---------------------------------------------------------------------------
  // Channel length 128 at N = 512, C = 128, b = 0
  // ---------------------------------------------------------------------------
  task automatic chan_len_128();
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];

    env.configure(env.new_cfg(512, 128, 0, 16, 16));
    for (int p = 0; p < 3; p++) begin
      ks_tb_pkt_cfg pkt = flat_packet(128, 64, 37.0);
      pkt.modulation = env.rng.integer_in(MOD_QPSK, MOD_QAM64);
      pkt.q          = 2 * p;
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Packets aborted before their estimate, N = 64
  // ---------------------------------------------------------------------------
  // Disables 100 to 290 cycles after the first full-pilot body sample, an
  // overflow while the header is pending, and disables swept from 300 to
  // 1,000 samples after the full-pilot start. A record without a header
  // result may only carry the quality of symbols equalized with the
  // packet's own channel.
  task automatic abort_early();
    env.watchdog.limit = env.vif.cycle + 600000;
    env.configure(env.new_cfg(64, 8, 1, 4, 4));
    disable_batch(ABORT_PACKETS, 1'b0);
    overflow_pending();
    disable_batch((SWEEP_LAST_SAMPLE - SWEEP_FIRST_SAMPLE) / SWEEP_STEP + 1, 1'b1);
    env.expect_counter(COUNT_MISSES, 0, 0, "CNT_MISSES");
  endtask

  // One disable per packet. Early disables fall in the cycle window and must
  // give a disabled record, swept ones may find the packet done. Q = 4 and
  // L = C - b give the longest estimate of N = 64, so the most disables land
  // while the estimator still writes the aborted context's channel.
  task automatic disable_batch(int count, bit sweep);
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];

    for (int p = 0; p < count; p++) begin
      ks_tb_pkt_cfg pkt = flat_packet(env.cfg.prefix - env.cfg.backoff,
                                      env.rng.integer_in(16, 255));
      pkt.q    = 4;
      pkt.nsym = env.rng.integer_in(1, 6);
      pkt.gap  = MIN_GAP + 2048;
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
    end
    fork
      env.send(list, outcomes, 512, 4096, sent);
      begin
        wait (env.batch.size() == list.size());
        foreach (env.batch[p]) begin
          ks_tb_packet packet = env.batch[p];
          longint unsigned disabled;
          entry_of(packet).also_accepted.push_back(OUT_DISABLED);
          if (sweep) begin
            int offset = SWEEP_FIRST_SAMPLE + p * SWEEP_STEP;
            env.wait_position(packet.air_fp_body + offset);
            disable_for(packet, $sformatf("%0d samples", offset), disabled);
          end else begin
            int delay = ABORT_FIRST_CYCLE + 1
                + p * (ABORT_LAST_CYCLE - ABORT_FIRST_CYCLE - 2) / (count - 1);
            longint unsigned first;
            env.wait_position(packet.air_fp_body + 4 * LANES);
            @(negedge env.vif.clk);
            first = env.source.taken[packet.air_fp_body];
            if (first == 0) env.scoreboard.fail("first full-pilot body sample not taken");

            // The write completes at the target cycle or one later
            while (env.vif.cycle + 3 < first + delay) @(posedge env.vif.clk);
            disable_for(packet, $sformatf("%0d cycles", delay), disabled);
            if (disabled < first + ABORT_FIRST_CYCLE || disabled > first + ABORT_LAST_CYCLE) begin
              env.scoreboard.fail($sformatf("disable of %s completed %0d cycles after its full-pilot start",
                                            packet.describe(), disabled - first));
            end
          end
        end
      end
    join
    env.drain();

    foreach (sent[p]) begin
      ks_tb_expected entry = entry_of(sent[p]);
      if (!entry.have_record) continue;
      if (!sweep && entry.item.record.outcome != OUT_DISABLED) begin
        env.scoreboard.fail($sformatf("%s: record outcome %0d after a disable before its header result",
                                      sent[p].describe(), entry.item.record.outcome));
      end
      if (entry.item.record.outcome != OUT_OK) check_abort_quality(entry);
    end
  endtask

  task automatic disable_for(ks_tb_packet packet, string when, output longint unsigned disabled);
    int position;
    env.programmer.enable(1'b0);
    disabled = env.apb.completed;
    position = env.source.position;
    $display("[%0d] reception disabled %s after the full-pilot start of %s", env.vif.cycle, when,
             packet.describe());
    env.wait_position(position + DISABLED_SAMPLES);
    env.programmer.enable(1'b1);
    env.watchdog.progress("reception enabled again");
  endtask

  // The output is held through a packet that fits the store and the next
  // packet, whose header result then waits behind the first packet's
  // symbols while its own symbols run out of pilot entries
  task automatic overflow_pending();
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    ks_tb_expected entry;
    ks_tb_pkt_cfg pkt;
    int lengths[2] = '{STALL_FIRST_NSYM, STALL_SECOND_NSYM};
    string text;

    if ($value$plusargs("stall_nsym=%s", text)) begin
      if ($sscanf(text, "%d,%d", lengths[0], lengths[1]) != 2) $fatal(1, "stall_nsym=%s", text);
    end
    foreach (lengths[p]) begin
      pkt = flat_packet(4, 64);
      pkt.modulation = MOD_QPSK;
      pkt.nsym       = lengths[p];
      list.push_back(pkt);
    end

    env.llr_sink.control.stall = 1'b1;
    fork
      env.send(list, '{EXPECT_OK, EXPECT_OVERFLOW}, 512, 4096, sent);
      begin
        wait (env.batch.size() == 2);
        env.wait_position(env.batch[1].air_start + env.batch[1].samples.size() + 1024);
        env.llr_sink.control.stall = 1'b0;
      end
    join
    env.drain();

    entry = entry_of(sent[1]);
    if (entry.have_record) begin
      if (entry.item.record.outcome == OUT_OVERFLOW && entry.item.record.nsym != 0) begin
        env.scoreboard.fail($sformatf("%s: overflow after its header result, not before",
                                      sent[1].describe()));
      end
      if (entry.item.record.outcome != OUT_OK) check_abort_quality(entry);
    end
  endtask

  // evm and snr of an aborted record: zero when no symbol was measured,
  // otherwise within the test plan's 3 dB of the reference pilot EVM of the
  // packet's symbols, with the SNR of the record's own EVM
  function void check_abort_quality(ks_tb_expected entry);
    status_t record = entry.item.record;
    string name = entry.packet.describe();
    real evm_dut = record.evm / 65536.0;
    real snr_dut = $signed(record.snr) / 256.0;
    ks_tb_reception reference = env.scoreboard.receive(entry, 1'b1);
    real evm_ref = reference.evm();

    $display("  %s: outcome %0d nsym %0d delivered %0d, record evm %0d (%0.3g) snr %0.2f dB, reference EVM %0.3g",
             name, record.outcome, record.nsym, record.delivered, record.evm, evm_dut, snr_dut,
             evm_ref);
    if (record.evm == 0) begin
      if (record.snr != 0) begin
        env.scoreboard.fail($sformatf("%s: record snr %0.2f dB with evm 0", name, snr_dut));
      end
      return;
    end
    if (evm_ref <= QUALITY_FLOOR || abs_real(db10(evm_dut / evm_ref)) > QUALITY_DB) begin
      env.scoreboard.fail($sformatf("%s: aborted record evm %0d (%0.3g), reference pilot EVM %0.3g",
                                    name, record.evm, evm_dut, evm_ref));
    end
    if (abs_real(snr_dut + db10(evm_dut)) > QUALITY_DB) begin
      env.scoreboard.fail($sformatf("%s: aborted record snr %0.2f dB against its own evm %0.3g",
                                    name, snr_dut, evm_dut));
    end
  endfunction

endclass
