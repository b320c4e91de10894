// =============================================================================
// tb_loopback.sv
// Transmitter, channel and reference receiver without the design
// =============================================================================
module tb_loopback;

  import ks_pkg::*;
  import ks_tb_model_pkg::*;

  int failures = 0;

  task automatic check(bit condition, string message);
    if (!condition) begin
      failures++;
      $error("%s", message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // One packet through the air and the ADC at the nominal gain
  // ---------------------------------------------------------------------------
  function automatic ks_tb_reception run_packet(ks_tb_static_cfg cfg, ks_tb_pkt_cfg pkt,
                                                ks_rng rng, bit buffered, bit own_cfo,
                                                output ks_tb_packet packet);
    ks_tb_transmitter tx = new(cfg, rng);
    ks_tb_channel channel = new(rng, 1.0);
    ks_tb_rf rf = new();
    ks_tb_ref_rx rx = new(cfg, buffered);
    cplx_t samples[];
    real cfo;

    packet = tx.build(pkt);
    channel.append_silence(200);
    channel.append_packet(packet);
    channel.append_silence(400);
    channel.finish();

    samples = new[channel.air.size()];
    foreach (samples[i]) begin
      int i_code, q_code;
      rf.convert(channel.air[i], GAIN_NOMINAL, i_code, q_code);
      samples[i] = cx(i_code, q_code);
    end
    cfo = own_cfo ? rx.estimate_cfo(samples, packet.air_fp_body) : pkt.cfo_hz / SAMPLE_RATE;
    return rx.receive(samples, packet.air_fp_body, cfo, pkt, pkt.nsym);
  endfunction

  // ---------------------------------------------------------------------------
  // Codec and mapping
  // ---------------------------------------------------------------------------
  task automatic check_codec(ks_rng rng);
    int bits[];
    int coded[];
    int decoded[];
    real metric[];

    // CRC-8 of nine zero bits after the register starts at 0xFF
    ks_tb_code::header_bits(1, 0, bits);
    ks_tb_code::encode(bits, coded);
    check(coded.size() == HDR_CODED, "header code length");
    metric = new[HDR_CODED];
    foreach (coded[c]) metric[c] = coded[c] ? 1.0 : -1.0;
    metric[5] = -metric[5];
    metric[17] = -metric[17];
    ks_tb_code::decode(metric, decoded);
    foreach (bits[i]) check(decoded[i] == bits[i], $sformatf("Viterbi bit %0d", i));

    // Impulse response of the code gives the generators
    begin
      int impulse[] = new[7];
      int expected[] = '{1, 1, 0, 1, 1, 1, 1, 1, 0, 0, 1, 0, 1, 1};
      foreach (impulse[i]) impulse[i] = (i == 0);
      ks_tb_code::encode(impulse, coded);
      foreach (expected[c]) check(coded[c] == expected[c], $sformatf("code impulse bit %0d", c));
    end

    // Gray axis levels of the specification
    begin
      int pattern[] = '{1, 1, 0};
      check(axis_level(pattern, 0, 3) == 1, "64-QAM 110 maps to +1");
      pattern = '{1, 0, 0};
      check(axis_level(pattern, 0, 3) == 7, "64-QAM 100 maps to +7");
      pattern = '{0, 1, 0};
      check(axis_level(pattern, 0, 2) == -1, "16-QAM 01 maps to -1");
      pattern = '{1, 0, 0};
      check(axis_level(pattern, 0, 2) == 3, "16-QAM 10 maps to +3");
    end

    // Max-log metric sign equals the slicer on every level
    for (int count = 1; count <= 4; count++) begin
      for (int index = 0; index < (1 << count); index++) begin
        int gray = index ^ (index >> 1);
        for (int position = 0; position < count; position++) begin
          real metric_value = axis_metric(2 * index - ((1 << count) - 1), count, position);
          int value = (gray >> (count - 1 - position)) & 1;
          check(value ? metric_value > 0.0 : metric_value < 0.0,
                $sformatf("metric sign, %0d levels, index %0d, bit %0d", 1 << count, index,
                          position));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // High SNR, no phase noise: hard decisions and header
  // ---------------------------------------------------------------------------
  task automatic check_exact(int n, int prefix, int backoff, int pilots, int guard, int q,
                             int length, int modulation, bit two_fp, bit buffered, bit flat,
                             bit own_cfo, int seed);
    ks_rng rng = new(seed);
    ks_tb_static_cfg cfg = new(n, prefix, backoff, pilots);
    ks_tb_pkt_cfg pkt = new(prefix, backoff);
    ks_tb_reception result;
    ks_tb_packet packet;
    int wrong = 0;
    int total = 0;

    cfg.build_tables(rng, guard);
    pkt.modulation   = modulation;
    pkt.q            = q;
    pkt.chan_len     = length;
    pkt.two_fp       = two_fp;
    pkt.nsym         = 3;
    pkt.flags        = 2'b10;
    pkt.snr_db       = 55.0;
    pkt.flat         = flat;
    pkt.decay        = length / 3.0 + 0.5;
    pkt.cfo_hz       = 150.0e3;
    pkt.llr_scale    = 64;
    result = run_packet(cfg, pkt, rng, buffered, own_cfo, packet);

    check(result.crc_ok && result.header_valid && result.nsym == pkt.nsym && result.flags == pkt.flags,
          $sformatf("header %s %s: crc %0d nsym %0d flags %0d", cfg.describe(), pkt.describe(),
                    result.crc_ok, result.nsym, result.flags));
    for (int i = 1; i <= pkt.nsym; i++) begin
      for (int c = 0; c < packet.coded[i-1].size(); c++) begin
        int decision = result.llr_exact(i, c) > 0.0;
        total++;
        if (decision != packet.coded[i-1][c]) wrong++;
      end
    end
    check(wrong == 0, $sformatf("hard decisions %s %s: %0d of %0d wrong", cfg.describe(),
                                pkt.describe(), wrong, total));
    $display("exact %s %s %s: %0d bits, SINR %0.1f dB, p0 %0.4f %0.4fj", buffered ? "buf  " : "nobuf",
             cfg.describe(), pkt.describe(), total, ks_tb_ref_rx::sinr_db(result, packet),
             result.comps_est[q/2].re, result.comps_est[q/2].im);
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy settings: the reference SINR against the phase-noise limit
  // ---------------------------------------------------------------------------
  task automatic check_accuracy(bit buffered, int packets, real low, real high);
    ks_rng rng = new(1000 + buffered);
    ks_tb_static_cfg cfg = new(512, 64, 8, 16);
    real total_db = 0.0;

    cfg.build_tables(rng, 16);
    for (int index = 0; index < packets; index++) begin
      ks_tb_pkt_cfg pkt = new(64, 8);
      ks_tb_packet packet;
      ks_tb_reception result;
      real value;
      pkt.modulation   = MOD_QAM64;
      pkt.q            = 2;
      pkt.chan_len     = 48;
      pkt.nsym         = 16;
      pkt.snr_db       = 30.0;
      pkt.pn_bandwidth = 20.0e3;
      pkt.flat         = 1'b0;
      pkt.decay        = 12.0;
      pkt.cfo_hz       = 0.0;
      result = run_packet(cfg, pkt, rng, buffered, 1'b0, packet);
      value = ks_tb_ref_rx::sinr_db(result, packet);
      total_db += value;
      check(result.header_valid && result.nsym == pkt.nsym, "header at the accuracy settings");
    end
    total_db /= packets;
    $display("accuracy %s: mean SINR %0.2f dB over %0d packets", buffered ? "buffered" : "no-buffer",
             total_db, packets);
    check(total_db > low && total_db < high,
          $sformatf("accuracy SINR %0.2f dB outside %0.1f to %0.1f dB", total_db, low, high));
  endtask

  initial begin
    ks_rng rng;

    rng = new(1);
    check_codec(rng);

    check_exact(64, 8, 0, 4, 0, 0, 1, MOD_QPSK, 1'b0, 1'b0, 1'b1, 1'b0, 11);
    check_exact(64, 16, 2, 8, 2, 0, 8, MOD_QAM16, 1'b1, 1'b0, 1'b0, 1'b1, 12);
    check_exact(64, 16, 4, 6, 3, 4, 12, MOD_QAM64, 1'b0, 1'b1, 1'b0, 1'b1, 13);
    check_exact(128, 16, 2, 12, 6, 2, 10, MOD_BPSK, 1'b0, 1'b1, 1'b0, 1'b0, 14);
    check_exact(256, 64, 24, 32, 8, 4, 40, MOD_QAM256, 1'b1, 1'b0, 1'b0, 1'b1, 15);
    check_exact(512, 64, 8, 16, 16, 2, 48, MOD_QAM64, 1'b0, 1'b1, 1'b0, 1'b1, 16);

    check_accuracy(1'b0, 4, 13.5, 17.5);
    check_accuracy(1'b1, 4, 13.5, 17.5);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks", failures);
    $finish;
  end

endmodule
