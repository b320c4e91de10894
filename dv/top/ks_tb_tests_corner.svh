// =============================================================================
// ks_tb_tests_corner.svh
// Latency sweep and top-level corner tests
// =============================================================================

// One setting of the latency sweep
typedef struct {
  int pilots;
  int backoff;
  int q;
  int length;
  int modulation;
  bit two_fp;
  int nsym;
} sweep_row_t;

localparam int SWEEP_N      = 512;
localparam int SWEEP_PREFIX = 64;
localparam int SWEEP_GUARD  = 16;
localparam int SWEEP_LONG   = 20;
localparam int SWEEP_REPEAT = 2;

class ks_tb_corner_tests extends ks_tb_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_corner(string name, output bit known);
    known = 1'b1;
    case (name)
      "latency_sweep": latency_sweep();
      default:         known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Latency sweep at N = 512, C = 64
  // ---------------------------------------------------------------------------
  // Each setting sends two packets at the minimum gap with no backpressure.
  // Settings are grouped by their static part (P, b). Every value of every
  // axis appears, and the slowest corner (Q = 4, L + b = C, two full-pilot
  // symbols, one data symbol, 32 pilots, 256-QAM) appears with b of 0 and 8.
  static function void sweep_rows(ref sweep_row_t rows[$]);
    //         P   b   Q   L   modulation  fp2  nsym
    rows = '{
      '{ 4,  8, 0,  1, MOD_BPSK,   1'b0, SWEEP_LONG},
      '{ 4,  8, 2, 28, MOD_QAM256, 1'b1, 1},
      '{ 4,  8, 4, 56, MOD_BPSK,   1'b1, 1},
      '{ 4,  8, 4, 56, MOD_QAM256, 1'b0, SWEEP_LONG},
      '{ 4,  8, 0, 56, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  8, 0, 16, MOD_QAM256, 1'b0, 1},
      '{32,  8, 2, 56, MOD_BPSK,   1'b0, SWEEP_LONG},
      '{32,  8, 2, 40, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  8, 4, 56, MOD_QAM256, 1'b1, 1},
      '{32,  8, 4, 56, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  8, 4,  1, MOD_BPSK,   1'b1, 1},
      '{32,  8, 2, 48, MOD_QAM256, 1'b0, 1},
      '{32,  8, 4, 16, MOD_QAM256, 1'b0, 1},
      '{32,  0, 4, 64, MOD_QAM256, 1'b1, 1},
      '{32,  0, 4, 64, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  0, 0, 64, MOD_BPSK,   1'b0, 1},
      '{32,  0, 2, 64, MOD_QAM256, 1'b0, 1},
      '{32,  0, 0, 64, MOD_QAM256, 1'b1, 1},
      '{ 4, 32, 4, 32, MOD_QAM256, 1'b1, 1},
      '{ 4, 32, 2,  8, MOD_BPSK,   1'b0, SWEEP_LONG},
      '{ 4,  8, 2, 56, MOD_QAM256, 1'b1, SWEEP_LONG}
    };
  endfunction

  static function string row_text(sweep_row_t row);
    return $sformatf("P=%0d b=%0d Q=%0d L=%0d %s fp=%0d nsym=%0d", row.pilots, row.backoff,
                     row.q, row.length, modulation_name(row.modulation), row.two_fp ? 2 : 1,
                     row.nsym);
  endfunction

  task automatic latency_sweep();
    sweep_row_t rows[$];
    int target = BUILD_LATENCY[env.buffered];
    int lost = env.source.lost;
    int total = 0;
    int worst_all = 0;
    int settings_over = 0;
    int pilots = -1;
    int backoff = -1;

    sweep_rows(rows);
    env.watchdog.limit = env.vif.cycle + 40000 * rows.size();

    foreach (rows[r]) begin
      sweep_row_t row = rows[r];
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];
      int first = env.scoreboard.latency.size();
      int worst = 0;
      int worst_index = -1;
      int over = 0;
      int measured;

      if (row.pilots != pilots || row.backoff != backoff) begin
        env.configure(env.new_cfg(SWEEP_N, SWEEP_PREFIX, row.backoff, row.pilots, SWEEP_GUARD));
        pilots  = row.pilots;
        backoff = row.backoff;
      end
      for (int p = 0; p < SWEEP_REPEAT; p++) begin
        ks_tb_pkt_cfg pkt = echo_packet(row.modulation, row.q, row.length, row.nsym,
                                        SCENARIO_NONE);
        pkt.two_fp = row.two_fp;
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();

      // Worst symbol of the setting
      measured = env.scoreboard.latency.size() - first;
      for (int i = first; i < env.scoreboard.latency.size(); i++) begin
        int value = env.scoreboard.latency[i];
        if (value > worst) begin
          worst       = value;
          worst_index = i;
        end
        if (value > target) over++;
      end
      $display("latency setting %0d (%s): worst %0d cycles%s, last symbol %0d, target %0d, %0d of %0d symbols over",
               r + 1, row_text(row), worst,
               worst_index >= 0 ? {" at ", env.scoreboard.latency_text[worst_index]} : "",
               measured > 0 ? env.scoreboard.latency[$] : 0, target, over, measured);
      if (measured != SWEEP_REPEAT * row.nsym) begin
        env.scoreboard.fail($sformatf("latency setting %0d (%s): %0d of %0d symbols measured", r + 1,
                                      row_text(row), measured, SWEEP_REPEAT * row.nsym));
      end
      if (over > 0) begin
        settings_over++;
        env.scoreboard.fail($sformatf("latency setting %0d (%s): worst %0d cycles, target %0d", r + 1,
                                      row_text(row), worst, target));
      end
      if (worst > worst_all) worst_all = worst;
    end

    $display("latency sweep, %s build: worst %0d cycles, %0d of %0d settings over %0d",
             env.buffered ? "buffered" : "no-buffer", worst_all, settings_over, rows.size(),
             target);
    expect_no_loss(lost, total);
  endtask

endclass
