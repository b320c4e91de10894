// =============================================================================
// ks_tb_tests_sync.svh
// Detection, confirmation and symbol timing tests
// =============================================================================

// Synchronizer fields of the close false-trigger test. ENERGY_THRESH is four
// times the noise power and is set by the test.
localparam bit [15:0] CLOSE_STEP_THRESH  = 16'h0A00;
localparam bit [15:0] CLOSE_AUTO_THRESH  = 16'h8000;
localparam bit [15:0] CLOSE_XCORR_THRESH = 16'h4000;
localparam bit [31:0] CLOSE_SEARCH       = 32'h800;

// Burst lengths and noise between the burst and the packet
localparam int CLOSE_BURST_LOW     = 860;
localparam int CLOSE_BURST_HIGH    = 940;
localparam int CLOSE_SHORT_LOW     = 280;
localparam int CLOSE_SHORT_HIGH    = 320;
localparam int CLOSE_DISTANCE_STEP = 20;
localparam int CLOSE_DISTANCE_MAX  = 300;
localparam int CLOSE_FAR[4]        = '{600, 1200, 1900, 2600};
localparam int PATTERN_LENGTH      = 16;

// Distances from the decoy's first full-pilot body sample to the packet's
// first training sample
localparam int BEHIND_OFFSETS[6] = '{40, 44, 48, 52, 56, 60};

// Packets of the short-prefix test, which +packets overrides. The
// simulator's memory grows by about 1 MB a packet, and runs out near 3 GB.
localparam int SHORT_PREFIX_PACKETS = 1500;
localparam int SHORT_PREFIX_CYCLES  = 30000000;

class ks_tb_sync_tests extends ks_tb_tests;

  // Every status record, including those that match no packet
  status_t seen[$];

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_sync(string name, output bit known);
    known = 1'b1;
    watch_records();
    case (name)
      "false_trigger_close": false_trigger_close();
      "multipath_confirm":   multipath_confirm();
      "timing_first_path":   timing_first_path();
      "timing_dispersive":   timing_dispersive();
      "timing_short_prefix": timing_short_prefix();
      "sync_ref_tail":       sync_ref_tail();
      "false_trigger_behind": false_trigger_behind();
      default:               known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Start error of every packet
  // ---------------------------------------------------------------------------
  task automatic watch_records();
    fork
      forever begin
        @(negedge env.vif.clk);
        if (env.vif.rst_n === 1'b1 && env.vif.m_axis_status_tvalid === 1'b1
            && env.vif.m_axis_status_tready === 1'b1) begin
          seen.push_back(env.vif.m_axis_status_tdata);
        end
      end
    join_none
  endtask

  // Record whose timing lies nearest to a packet's first full-pilot body
  function bit nearest_record(ks_tb_packet packet, output status_t record, output int error);
    bit found = 1'b0;
    foreach (seen[i]) begin
      int distance = int'(seen[i].timing) + env.source.reset_base - packet.air_fp_body;
      if (!found || (distance < 0 ? -distance : distance) < (error < 0 ? -error : error)) begin
        found  = 1'b1;
        record = seen[i];
        error  = distance;
      end
    end
    return found;
  endfunction

  function ks_tb_expected entry_of(ks_tb_packet packet);
    foreach (env.scoreboard.expected[i]) begin
      if (env.scoreboard.expected[i].packet == packet) return env.scoreboard.expected[i];
    end
    return null;
  endfunction

  // The start error e is the record's first full-pilot body sample less that
  // of the first path, judged by its timing loss over the true taps
  function void check_loss(ks_tb_packet packet, status_t record, int error);
    real loss = packet.timing_loss(error);
    real bound = ks_tb_scoreboard::timing_bound(packet);
    if (loss > bound) begin
      env.scoreboard.fail($sformatf(
          "%s: start error %0d has a timing loss of %0.3g, over %0.2g (Lc %0d, L %0d, b %0d), record tag %0d outcome %0d timing %0d",
          packet.describe(), error, loss, bound, packet.taps.size(), packet.pkt.chan_len,
          packet.cfg.backoff, record.tag, record.outcome, record.timing));
    end
  endfunction

  function void check_starts(ks_tb_packet sent[$], string label, string notes[$]);
    foreach (sent[p]) begin
      ks_tb_packet packet = sent[p];
      ks_tb_expected entry = entry_of(packet);
      string note = p < notes.size() ? {", ", notes[p]} : "";
      int error;
      status_t record;

      // A record too far off matches no packet, and the nearest one is shown
      if (entry == null || !entry.have_record) begin
        if (nearest_record(packet, record, error) && error >= -SHORT_LENGTH
            && error <= packet.cfg.period()) begin
          $display("  %s packet %0d: no matched record, nearest record tag %0d outcome %0d at start error %0d, timing loss %0.3g (bound %0.2g)%s",
                   label, packet.id, record.tag, record.outcome, error, packet.timing_loss(error),
                   ks_tb_scoreboard::timing_bound(packet), note);
          check_loss(packet, record, error);
        end else begin
          $display("  %s packet %0d: no record%s", label, packet.id, note);
        end
        continue;
      end
      record = entry.item.record;
      error  = int'(record.timing) + env.source.reset_base - packet.air_fp_body;
      $display("  %s packet %0d: start error %0d, timing loss %0.3g (bound %0.2g), outcome %0d, SNR %0.2f dB, EVM %0.3g%s, taps %s dB",
               label, packet.id, error, packet.timing_loss(error),
               ks_tb_scoreboard::timing_bound(packet), record.outcome,
               $signed(record.snr) / 256.0, record.evm / 65536.0, note, packet.tap_profile());
      check_loss(packet, record, error);
    end
  endfunction

  // Drops checked packets from the scoreboard, whose searches run over every
  // entry in every cycle of a drain. A packet without its record stays for
  // the final check but no longer holds up the drains that follow.
  function void retire_finished();
    for (int i = env.scoreboard.expected.size() - 1; i >= 0; i--) begin
      ks_tb_expected entry = env.scoreboard.expected[i];
      if (!entry.have_record) entry.finished = 1'b1;
      else if (entry.finished) env.scoreboard.expected.delete(i);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  function cplx_array_t normalized(cplx_t taps[]);
    real total = 0.0;
    foreach (taps[t]) total += cabs2(taps[t]);
    foreach (taps[t]) taps[t] = cscale(taps[t], 1.0 / $sqrt(total));
    return taps;
  endfunction

  // A first path under a later one, and seven Rayleigh taps behind the
  // later path that fall by 3 dB each
  function cplx_array_t first_path_taps(real under_db, int delay);
    cplx_t taps[] = new[delay + 8];
    foreach (taps[t]) taps[t] = cx(0.0);
    taps[0]     = cscale(cexpj(env.rng.range(-PI, PI)), from_db20(-under_db));
    taps[delay] = cexpj(env.rng.range(-PI, PI));
    for (int i = 1; i <= 7; i++) taps[delay + i] = env.rng.cgauss(10.0 ** (-0.3 * i));
    return normalized(taps);
  endfunction

  // Exponential Rayleigh profile whose first tap holds a tenth of the energy
  function cplx_array_t dispersive_taps(int count, real decay);
    cplx_t taps[] = new[count];
    real rest = 0.0;
    real first;
    for (int t = 0; t < count; t++) taps[t] = env.rng.cgauss($exp(-t / decay));
    for (int t = 1; t < count; t++) rest += cabs2(taps[t]);
    first = $sqrt(cabs2(taps[0]));
    taps[0] = first > 0.0 ? cscale(taps[0], $sqrt(rest / 9.0) / first)
                          : cx($sqrt(rest / 9.0));
    return normalized(taps);
  endfunction

  // Three taps with zeros just inside the unit circle on two subcarriers,
  // which notch them by 20 dB or more
  function cplx_array_t notch_taps(int first, int second, int n);
    real radius = 0.9;
    cplx_t zero_a = cscale(cexpj(2.0 * PI * first / n), radius);
    cplx_t zero_b = cscale(cexpj(2.0 * PI * second / n), radius);
    cplx_t rotation = cexpj(env.rng.range(-PI, PI));
    cplx_t taps[] = new[3];
    taps[0] = rotation;
    taps[1] = cmul(rotation, cscale(cadd(zero_a, zero_b), -1.0));
    taps[2] = cmul(rotation, cmul(zero_a, zero_b));
    return normalized(taps);
  endfunction

  // ---------------------------------------------------------------------------
  // False trigger close before a packet
  // ---------------------------------------------------------------------------
  // A burst that repeats one random 16-sample pattern at the packet's power,
  // then noise, then the packet. A burst of 860 to 940 samples triggers with a
  // plateau of more than 768 samples and must end as a false alarm, and the
  // packet must be received. Short bursts and far packets are the controls.
  // The packet has no CFO, because a burst that runs into the training
  // shares its plateau and its coarse CFO blocks.
  task automatic false_trigger_close();
    int sizes[3] = '{64, 128, 256};
    real noise_power = env.noise_rms * env.noise_rms;
    int total = 0;
    int bursts = 0;

    env.programmer.sync_energy = {CLOSE_STEP_THRESH, 16'(round_int(4.0 * noise_power))};
    env.programmer.sync_detect = {CLOSE_XCORR_THRESH, CLOSE_AUTO_THRESH};
    env.programmer.sync_search = CLOSE_SEARCH;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int prefix = env.rng.coin() ? n / 4 : n / 8;
      int backoff = env.rng.integer_in(0, prefix / 4);
      int guard = n == 64 ? env.rng.integer_in(0, 2) : env.rng.integer_in(1, n / 16);
      int pilots = n == 64 ? env.rng.integer_in(4, 15 - 2 * guard) : env.rng.integer_in(4, 32);
      int lengths[$];
      int distances[$];
      string notes[$];
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_packet sent[$];
      expect_e outcomes[$];

      env.configure(env.new_cfg(n, prefix, backoff, pilots, guard));

      // Close distances, then the far and short controls
      for (int d = 0; d <= CLOSE_DISTANCE_MAX; d += CLOSE_DISTANCE_STEP) begin
        lengths.push_back(env.rng.integer_in(CLOSE_BURST_LOW, CLOSE_BURST_HIGH));
        distances.push_back(d);
      end
      foreach (CLOSE_FAR[f]) begin
        lengths.push_back(env.rng.integer_in(CLOSE_BURST_LOW, CLOSE_BURST_HIGH));
        distances.push_back(CLOSE_FAR[f]);
      end
      for (int c = 0; c < 3; c++) begin
        lengths.push_back(env.rng.integer_in(CLOSE_SHORT_LOW, CLOSE_SHORT_HIGH));
        distances.push_back(env.rng.integer_in(55, 200));
      end

      channel.append_silence(1024);
      foreach (lengths[c]) begin
        cplx_t pattern[] = new[PATTERN_LENGTH];
        ks_tb_pkt_cfg pkt = env.new_pkt();
        ks_tb_packet packet;

        foreach (pattern[i]) pattern[i] = env.rng.cgauss(1.0);
        pkt.modulation = env.rng.integer_in(MOD_BPSK, MOD_QAM64);
        pkt.q          = 0;
        pkt.chan_len   = prefix - backoff;
        pkt.nsym       = env.rng.integer_in(1, 4);
        pkt.flags      = env.rng.integer_in(0, 3);
        pkt.snr_db     = 35.0;
        pkt.cfo_hz     = 0.0;
        pkt.scenario   = SCENARIO_BURST_BEFORE;
        packet = env.tx.build(pkt);

        channel.append_pattern_burst(lengths[c], pkt.snr_db, pattern);
        channel.append_silence(distances[c]);
        channel.append_packet(packet);
        channel.append_silence(MIN_GAP);
        sent.push_back(packet);
        outcomes.push_back(EXPECT_OK);
        notes.push_back($sformatf("burst %0d, distance %0d", lengths[c], distances[c]));
      end
      channel.append_silence(4096);
      channel.finish();
      env.packets = env.tx.count;
      env.play(channel, sent, outcomes);
      env.drain();
      check_starts(sent, $sformatf("N=%0d C=%0d", n, prefix), notes);
      total  += sent.size();
      bursts += sent.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_FALSE_ALARMS, 0, bursts, "CNT_FALSE_ALARMS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
  endtask

  // ---------------------------------------------------------------------------
  // Training right behind a confirmation
  // ---------------------------------------------------------------------------
  // A training burst alone is never confirmed, so the decoy is a training and
  // the first 40 to 60 samples of its full-pilot body. The packet's training
  // follows at once, at N = 64 and 128 with C = 16, Q = 0 and 30 dB on flat
  // channels. The decoy must end as a header error, and the packet must be
  // confirmed with a start within the loss bound and be ok with its LLRs as
  // the reference. A dropped packet is accepted too, because it follows the
  // decoy by far less than the minimum gap and can find the estimator busy.
  task automatic false_trigger_behind();
    int sizes[2] = '{64, 128};
    int total = 0;
    int dropped = 0;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int offset;
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_packet sent[$];
      ks_tb_packet packets[$];
      expect_e outcomes[$];
      string notes[$];

      env.configure(env.new_cfg(n, 16, 2, n == 64 ? 6 : 8, n / 32));
      channel.append_silence(1024);
      foreach (BEHIND_OFFSETS[o]) begin
        ks_tb_pkt_cfg pkt = env.new_pkt();
        ks_tb_packet decoy;
        ks_tb_packet packet;

        pkt.modulation = any_modulation();
        pkt.q          = 0;
        pkt.chan_len   = 14;
        pkt.nsym       = env.rng.integer_in(1, 4);
        pkt.flags      = env.rng.integer_in(0, 3);
        pkt.snr_db     = 30.0;
        pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
        pkt.scenario   = SCENARIO_BURST_BEFORE;
        decoy  = env.tx.build(pkt);
        packet = env.tx.build(pkt);
        decoy.samples = new[decoy.fp_body + BEHIND_OFFSETS[o]](decoy.samples);

        channel.append_packet(decoy);
        channel.append_packet(packet);
        channel.append_silence(MIN_GAP);
        sent.push_back(decoy);
        outcomes.push_back(EXPECT_HEADER_ERROR);
        sent.push_back(packet);
        outcomes.push_back(EXPECT_OK);
        packets.push_back(packet);
        notes.push_back($sformatf("%0d samples behind the decoy's start", BEHIND_OFFSETS[o]));
      end
      channel.append_silence(4096);
      channel.finish();
      env.packets = env.tx.count;

      // As env.play, with dropped accepted before any record can arrive
      env.programmer.write_packet(sent[0].pkt);
      offset = env.source.load(channel);
      foreach (sent[p]) begin
        sent[p].air_start   += offset;
        sent[p].air_fp_body += offset;
        env.scoreboard.add(sent[p], outcomes[p]);
        if (outcomes[p] == EXPECT_OK) begin
          env.scoreboard.expected[$].also_accepted.push_back(OUT_DROPPED);
        end
      end
      for (int p = 1; p < sent.size(); p++) begin
        env.wait_position(sent[p-1].air_start + sent[p-1].samples.size());
        env.programmer.write_packet(sent[p].pkt);
      end
      while (!env.source.stream_done()) @(posedge env.vif.clk);
      env.drain();
      check_starts(packets, $sformatf("N=%0d C=16", n), notes);
      foreach (packets[p]) begin
        ks_tb_expected entry = entry_of(packets[p]);
        if (entry != null && entry.have_record && entry.item.record.outcome == OUT_DROPPED) begin
          dropped++;
        end
      end
      total += sent.size();
    end
    $display("training behind a confirmation: %0d of %0d packets dropped", dropped,
             total / 2);
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_DROPS, dropped, dropped, "CNT_DROPS");
  endtask

  // ---------------------------------------------------------------------------
  // Confirmation on multipath channels within the prefix
  // ---------------------------------------------------------------------------
  // N = 64, C = 16, L = C - b, BPSK, Q = 0, two data symbols: equal taps in
  // phase on one data subcarrier at 30 dB, exponential Rayleigh profiles at
  // 32 to 40 dB and two deep notches at 30 dB. Every packet is confirmed.
  task automatic multipath_confirm();
    int backoff = 2;
    int length = 16 - backoff;
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    string notes[$];

    env.configure(env.new_cfg(64, 16, backoff, 6, 2));

    // Equal taps
    for (int round = 0; round < 3; round++) begin
      for (int count = 4; count <= 8; count++) begin
        ks_tb_pkt_cfg pkt = confirm_packet(length, 30.0);
        pkt.flat = 1'b0;
        pkt.span = count;
        pkt.peak = env.cfg.data_pos[env.rng.integer_in(0, env.cfg.data_count() - 1)];
        list.push_back(pkt);
      end
    end

    // Exponential Rayleigh profiles
    for (int p = 0; p < 12; p++) begin
      ks_tb_pkt_cfg pkt = confirm_packet(length, env.rng.range(32.0, 40.0));
      pkt.flat  = 1'b0;
      pkt.span  = env.rng.integer_in(4, length);
      pkt.decay = env.rng.range(0.3, 1.0) * pkt.span;
      list.push_back(pkt);
    end

    // Two deep notches on data subcarriers at least four apart
    for (int p = 0; p < 8; p++) begin
      ks_tb_pkt_cfg pkt = confirm_packet(length, 30.0);
      int first = env.cfg.data_pos[env.rng.integer_in(0, env.cfg.data_count() - 1)];
      int second = first;
      while ((second - first + 64) % 64 < 4 || (first - second + 64) % 64 < 4) begin
        second = env.cfg.data_pos[env.rng.integer_in(0, env.cfg.data_count() - 1)];
      end
      pkt.flat       = 1'b0;
      pkt.given_taps = notch_taps(first, second, 64);
      list.push_back(pkt);
    end

    foreach (list[p]) begin
      outcomes.push_back(EXPECT_OK);
      notes.push_back(list[p].channel_name());
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    check_starts(sent, "N=64 C=16", notes);
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
    env.expect_counter(COUNT_FALSE_ALARMS, 0, 0, "CNT_FALSE_ALARMS");
  endtask

  function ks_tb_pkt_cfg confirm_packet(int length, real snr_db);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = MOD_BPSK;
    pkt.q          = 0;
    pkt.chan_len   = length;
    pkt.nsym       = 2;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = snr_db;
    pkt.cfo_hz     = 0.0;
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // Timing on a first path under a later one
  // ---------------------------------------------------------------------------
  // N = 512, C = 64, b = 0, L = 64, 64-QAM, Q = 2, 16 pilots, 36 dB, CFO up to
  // 0.005 cycles per sample. The first path is 3, 6 or 10 dB under a path 3
  // to 12 samples later, eight packets each.
  task automatic timing_first_path();
    real under[3] = '{3.0, 6.0, 10.0};
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    string notes[$];

    env.configure(env.new_cfg(512, 64, 0, 16, 16));
    foreach (under[u]) begin
      for (int p = 0; p < 8; p++) begin
        ks_tb_pkt_cfg pkt = env.new_pkt();
        int delay = env.rng.integer_in(3, 12);
        pkt.modulation = MOD_QAM64;
        pkt.q          = 2;
        pkt.chan_len   = 64;
        pkt.nsym       = 3;
        pkt.flags      = env.rng.integer_in(0, 3);
        pkt.llr_scale  = 64;
        pkt.snr_db     = 36.0;
        pkt.cfo_hz     = env.rng.range(-0.005, 0.005) * SAMPLE_RATE;
        pkt.flat       = 1'b0;
        pkt.given_taps = first_path_taps(under[u], delay);
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
        notes.push_back($sformatf("first path %0.0f dB under a path %0d later", under[u], delay));
      end
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    check_starts(sent, "N=512 C=64", notes);
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Timing on dispersive channels
  // ---------------------------------------------------------------------------
  // Exponential Rayleigh profiles with the first tap a tenth of the energy,
  // b = 0, L = C, 16-QAM, Q = 4: six 19-tap channels at N = 512, C = 64 and
  // 35 dB, then 25 channels of C/4 to 3C/4 taps at N = 128 to 512 and 32 to
  // 40 dB.
  task automatic timing_dispersive();
    int sizes[4] = '{512, 128, 256, 512};
    int counts[4] = '{6, 8, 8, 9};
    int total = 0;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int prefix = s == 0 ? 64 : (env.rng.coin() ? n / 4 : n / 8);
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];
      string notes[$];

      env.configure(env.new_cfg(n, prefix, 0, 16, n / 32));
      for (int p = 0; p < counts[s]; p++) begin
        ks_tb_pkt_cfg pkt = env.new_pkt();
        int taps = s == 0 ? 19 : env.rng.integer_in(prefix / 4, 3 * prefix / 4);
        real decay = env.rng.range(0.2, 0.5) * taps;
        pkt.modulation = MOD_QAM16;
        pkt.q          = 4;
        pkt.chan_len   = prefix;
        pkt.nsym       = 3;
        pkt.flags      = env.rng.integer_in(0, 3);
        pkt.snr_db     = s == 0 ? 35.0 : env.rng.range(32.0, 40.0);
        pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
        pkt.flat       = 1'b0;
        pkt.given_taps = dispersive_taps(taps, decay);
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
        notes.push_back($sformatf("%0d taps, decay %0.1f", taps, decay));
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      check_starts(sent, $sformatf("N=%0d C=%0d", n, prefix), notes);
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Timing at N = 64, C = 8
  // ---------------------------------------------------------------------------
  // Flat channel at 35 dB with freshly drawn tables for every packet. No
  // packet may start with a timing loss over the bound or end as a header
  // error.
  task automatic timing_short_prefix();
    int packets = SHORT_PREFIX_PACKETS;
    int records;
    void'($value$plusargs("packets=%d", packets));
    env.watchdog.limit = SHORT_PREFIX_CYCLES;

    for (int p = 0; p < packets; p++) begin
      int backoff = env.rng.integer_in(0, 3);
      int guard = env.rng.integer_in(0, 3);
      int pilots = env.rng.integer_in(4, 15 - 2 * guard);
      ks_tb_pkt_cfg pkt;
      ks_tb_packet sent[$];
      string notes[$];

      env.configure(env.new_cfg(64, 8, backoff, pilots, guard));
      pkt = env.new_pkt();
      pkt.modulation = env.rng.integer_in(MOD_BPSK, MOD_QAM256);
      pkt.q          = 0;
      pkt.chan_len   = 8 - backoff;
      pkt.nsym       = env.rng.integer_in(1, 3);
      pkt.flags      = env.rng.integer_in(0, 3);
      pkt.snr_db     = 35.0;
      pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
      notes.push_back(modulation_name(pkt.modulation));
      records = env.scoreboard.records;
      env.send('{pkt}, '{EXPECT_OK}, 512, 1024, sent);
      env.drain();
      check_starts(sent, $sformatf("N=64 C=8 b=%0d", backoff), notes);
      if (env.scoreboard.records != records + 1) begin
        env.scoreboard.fail($sformatf("%s: %0d records, first full-pilot body sample at %0d",
                                      sent[0].describe(), env.scoreboard.records - records,
                                      sent[0].air_fp_body - env.source.reset_base));
      end
      retire_finished();
    end
    env.expect_counter(COUNT_PACKETS, packets, packets, "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, 0, 0, "CNT_HEADER_ERRORS");
  endtask

  // ---------------------------------------------------------------------------
  // Reference entries from N on
  // ---------------------------------------------------------------------------
  // With the tables of one draw kept, three packets at each of N = 64 and 128
  // with the SYNC_REF entries from N on all 0, then three with them all 3, and
  // one packet at N = 256. Random modulation and Q, an echo 10 dB under, 45 dB.
  task automatic sync_ref_tail();
    int sizes[3] = '{64, 128, 256};
    int prefixes[3] = '{16, 32, 32};
    int backoffs[3] = '{2, 4, 4};
    int pilots[3] = '{4, 8, 16};
    int total = 0;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int window = prefixes[s] - backoffs[s];
      ks_tb_static_cfg cfg = env.new_cfg(n, prefixes[s], backoffs[s], pilots[s], n / 32);

      for (int round = 0; round < (n < 256 ? 2 : 1); round++) begin
        int code = 3 * round;
        int count = n < 256 ? 3 : 1;
        ks_tb_pkt_cfg list[$];
        expect_e outcomes[$];
        ks_tb_packet sent[$];
        string notes[$];

        cfg.fill_sync_ref_tail(code);
        env.configure(cfg);
        check_sync_ref(cfg);

        for (int p = 0; p < count; p++) begin
          int length = n > 64 ? env.rng.integer_in(EARLY_LAGS + 1, window) :
              env.rng.integer_in(1, window);
          list.push_back(echo_packet(any_modulation(), 2 * env.rng.integer_in(0, 2), length,
                                     env.rng.integer_in(2, 4), SCENARIO_NONE));
          outcomes.push_back(EXPECT_OK);
          notes.push_back(n < 256 ? $sformatf("entries from %0d set to %0d", n, code) :
                                    "no entries from N");
        end
        env.send(list, outcomes, 512, 4096, sent);
        env.drain();
        check_starts(sent, $sformatf("N=%0d C=%0d", n, prefixes[s]), notes);
        total += count;
      end
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_FALSE_ALARMS, 0, 0, "CNT_FALSE_ALARMS");
  endtask

  // Every SYNC_REF word reads back as programmed
  task automatic check_sync_ref(ks_tb_static_cfg cfg);
    bit [31:0] value;
    bit [31:0] word;
    for (int base = 0; base < SYNC_REF_LEN; base += 16) begin
      word = '0;
      for (int e = 0; e < 16; e++) word[2*e +: 2] = cfg.sync_ref[base + e];
      env.apb.read(TABLE_SYNC_REF + base / 4, value);
      if (value != word) begin
        env.scoreboard.fail($sformatf("SYNC_REF word %0d reads 0x%08h, programmed 0x%08h",
                                      base / 16, value, word));
      end
    end
  endtask

endclass
