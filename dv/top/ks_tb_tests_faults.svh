// =============================================================================
// ks_tb_tests_faults.svh
// Packets at the edges of the gain and framing rules
// =============================================================================

// Packet SNRs of the wake-loss test, and its noise margin at word 63
localparam real WAKE_LOSS_SNR_DB[4]  = '{12.0, 13.0, 14.0, 15.0};
localparam real WAKE_LOSS_MARGIN_DB  = 2.95;
localparam int  WAKE_LOSS_OCCUPIED   = 56;
localparam int  WAKE_LOSS_NSYM       = 12;

// Silences after the two decoys of the restart test. The first round frames
// each packet alone and gives the latency without a replay. In the others
// each decoy and the packet are confirmed once the estimator is idle and
// while the header before is pending, with the first window inside a window
// of the packet before, so two replays add up. +silence=FIRST,SECOND runs
// one pair alone.
localparam int RESTART_ROUNDS = 5;
localparam int RESTART_SILENCE[RESTART_ROUNDS][2] = '{
  '{4000, 4000}, '{1050, 1050}, '{1050, 950}, '{950, 1026}, '{1000, 1000}
};

class ks_tb_fault_tests extends ks_tb_loop_tests;

  bit agc_watched;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_faults(string name, output bit known);
    known = 1'b1;
    case (name)
      "fault_agc_wake":       agc_wake();
      "fault_framer_restart": framer_restart();
      default:                known = 1'b0;
    endcase
    monitor.stop();
  endtask

  // ---------------------------------------------------------------------------
  // Weak packets whose gain word reaches 63
  // ---------------------------------------------------------------------------
  // FE_GAIN is 62, the listening word of the rule, with the noise 2.95 dB
  // under the wake level at word 63. The AGC cannot reach TARGET, so a packet
  // stays at word 63. Only the lowest WAKE_LOSS_OCCUPIED subcarriers of
  // N = 512 are occupied, so the header and data symbols carry 9.6 dB less
  // power than the training and the full-pilot symbol, and their windows lie
  // near the wake level. Every packet must be received at one word from its
  // first full-pilot prefix to its end.
  task automatic agc_wake();
    real wake_db = db10(real'(env.programmer.sync_energy[15:0]));
    ks_tb_pkt_cfg list[$];

    set_noise(wake_db - WAKE_LOSS_MARGIN_DB - 1.0, GAIN_MAX - 1);
    if (listening_word(noise_db, fe_gain) != fe_gain) begin
      $fatal(1, "FE_GAIN %0d is not the listening word", fe_gain);
    end
    setup(lower_band_cfg(512, 64, 8, 4, WAKE_LOSS_OCCUPIED), new_draw(8, 0, 0));
    foreach (WAKE_LOSS_SNR_DB[l]) begin
      for (int p = 0; p < 2; p++) begin
        ks_tb_pkt_cfg pkt = loop_packet(p == 0 ? MOD_BPSK : MOD_QPSK,
                                        noise_db + WAKE_LOSS_SNR_DB[l], WAKE_LOSS_NSYM);
        pkt.gap = MIN_GAP + 4 * env.rng.integer_in(0, 512);
        list.push_back(pkt);
      end
    end
    // The watch ends before the counter is read, so that no read of it is
    // under way then. The outer fork keeps the wait to these two processes.
    agc_watched = 1'b1;
    fork
      begin
        fork
          send_checked(list, 16384);
          watch_agc();
        join_any
        agc_watched = 1'b0;
        wait fork;
      end
    join
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
    show_gain_changes();
  endtask

  // Every change of the AGC state and word as FE_AGC_EST reads them, with
  // the air position of the read
  task automatic watch_agc();
    bit [31:0] last = '1;
    while (agc_watched) begin
      bit [31:0] value;
      env.apb.read(REG_FE_AGC_EST, value);
      if (value[10:8] != last[10:8] || value[5:0] != last[5:0]) begin
        $display("[%0d] air %0d: AGC state %0d, word %0d", env.vif.cycle, env.source.position,
                 value[10:8], value[5:0]);
      end
      last = value;
      repeat (POLL_CYCLES) @(posedge env.vif.clk);
    end
  endtask

  // First change of rf_gain from a packet's first full-pilot prefix to its
  // end, and the count of changes
  function void show_gain_changes();
    foreach (env.scoreboard.expected[i]) begin
      ks_tb_packet packet = env.scoreboard.expected[i].packet;
      longint unsigned first = env.source.taken[packet.air_fp_body - packet.cfg.prefix];
      longint unsigned last = env.source.taken[packet.air_start + packet.samples.size() - 1];
      int count = 0;
      for (int g = 1; g < env.source.gain_cycle.size(); g++) begin
        if (env.source.gain_cycle[g] <= first || env.source.gain_cycle[g] > last) continue;
        if (count == 0) begin
          $display("  %s: rf_gain %0d to %0d in cycle %0d, %0d samples after the packet's first",
                   packet.describe(), env.source.gain_value[g-1], env.source.gain_value[g],
                   env.source.gain_cycle[g],
                   (env.source.gain_cycle[g] - env.source.taken[packet.air_start]) * LANES);
        end
        count++;
      end
      if (count > 0) $display("  %s: %0d changes of rf_gain in the packet", packet.describe(), count);
    end
  endfunction

  // Subcarriers 1 to occupied in use, pilots spread evenly among them
  function ks_tb_static_cfg lower_band_cfg(int n, int prefix, int backoff, int pilots,
                                           int occupied);
    ks_tb_static_cfg result = new(n, prefix, backoff, pilots);
    result.sc_kind    = new[n];
    result.pilot_of   = new[n];
    result.fp_code    = new[n];
    result.pilot_pos  = new[pilots];
    result.pilot_code = new[pilots];
    foreach (result.sc_kind[k]) begin
      result.sc_kind[k]  = k >= 1 && k <= occupied ? SC_DATA : SC_NULL;
      result.pilot_of[k] = 0;
      result.fp_code[k]  = env.rng.integer_in(0, 3);
    end
    for (int p = 0; p < pilots; p++) begin
      int k = 1 + (2 * p + 1) * occupied / (2 * pilots);
      result.sc_kind[k]    = SC_PILOT;
      result.pilot_of[k]   = p;
      result.pilot_pos[p]  = k;
      result.pilot_code[p] = env.rng.integer_in(0, 3);
    end
    result.derive();
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // A second start inside a window before the framer is idle, N = 512
  // ---------------------------------------------------------------------------
  // Two decoys (a training and the full-pilot symbols, nothing after them)
  // and then a packet. Rounds alternate one and two full-pilot symbols.
  task automatic framer_restart();
    int silences[$][2];
    string text;
    int reference = -1;
    int total = 0;
    int dropped = 0;

    foreach (RESTART_SILENCE[r]) silences.push_back(RESTART_SILENCE[r]);
    if ($value$plusargs("silence=%s", text)) begin
      int pair[2];
      if ($sscanf(text, "%d,%d", pair[0], pair[1]) != 2) $fatal(1, "silence=%s", text);
      silences = '{pair};
    end
    env.configure(env.new_cfg(512, 64, 8, 16, 16));

    foreach (silences[r]) begin
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_pkt_cfg pkt = env.new_pkt();
      ks_tb_packet decoys[2];
      ks_tb_packet packet;
      int kept;
      int offset;
      int first;
      int worst = 0;

      pkt.modulation = MOD_QPSK;
      pkt.two_fp     = r % 2 == 1;
      pkt.nsym       = 4;
      pkt.flags      = r % 4;
      pkt.snr_db     = 25.0;
      pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
      kept = SHORT_LENGTH + pkt.fp_count() * env.cfg.period();

      channel.append_silence(1024);
      foreach (decoys[d]) begin
        decoys[d] = env.tx.build(pkt);
        decoys[d].samples = new[kept](decoys[d].samples);
        channel.append_packet(decoys[d]);
        channel.append_silence(silences[r][d]);
      end
      packet = env.tx.build(pkt);
      channel.append_packet(packet);
      channel.append_silence(MIN_GAP + 4096);
      channel.finish();
      env.packets = env.tx.count;

      env.programmer.write_packet(pkt);
      offset = env.source.load(channel);
      foreach (decoys[d]) begin
        decoys[d].air_start   += offset;
        decoys[d].air_fp_body += offset;
        env.scoreboard.add(decoys[d], EXPECT_HEADER_ERROR);
      end
      packet.air_start   += offset;
      packet.air_fp_body += offset;
      env.scoreboard.add(packet, EXPECT_OK);

      // A first window that the framer cannot replay drops a packet with one
      // full-pilot symbol
      if (!pkt.two_fp) env.scoreboard.expected[$].also_accepted.push_back(OUT_DROPPED);
      $display("[%0d] sending two decoys from air %0d and %s at air %0d, silences of %0d and %0d samples",
               env.vif.cycle, decoys[0].air_start, packet.describe(), packet.air_start,
               silences[r][0], silences[r][1]);
      first = env.scoreboard.latency.size();
      while (!env.source.stream_done()) @(posedge env.vif.clk);
      env.drain();
      total += 3;

      // Every window of the packet leaves one cycle later per beat of replay
      for (int i = first; i < env.scoreboard.latency.size(); i++) begin
        if (env.scoreboard.latency[i] > worst) worst = env.scoreboard.latency[i];
      end
      if (reference < 0) reference = worst;
      $display("restart round %0d, silences %0d and %0d: latency %0d cycles, %0d more than alone",
               r, silences[r][0], silences[r][1], worst, worst - reference);
    end
    foreach (env.scoreboard.expected[i]) begin
      ks_tb_expected entry = env.scoreboard.expected[i];
      if (entry.have_record && entry.item.record.outcome == OUT_DROPPED) dropped++;
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_DROPS, dropped, dropped, "CNT_DROPS");
  endtask

endclass
