// =============================================================================
// ks_tb_agents.svh
// Sample source, output sinks and watchdog
// =============================================================================

// =============================================================================
// Sample source with the RF model
// =============================================================================
// Every cycle with tvalid high takes the next beat of the air stream, whether
// the design accepts it or not, because the ADC cannot be held.
class ks_tb_source;

  virtual ks_tb_if vif;
  ks_tb_channel    channel;
  int              offset;
  real             noise_rms;
  ks_tb_rf         rf;
  ks_rng           rng;

  real             gap_probability;
  int              position;
  int              reset_base;
  bit              base_pending;
  int              lost;

  // Per air sample, once sent
  cplx_t           adc[$];
  longint unsigned taken[$];
  real             gain_used[$];

  // Cycles of every rf_gain change
  longint unsigned gain_cycle[$];
  int              gain_value[$];

  // ADC codes of an earlier run, sent in place of the RF model's
  int              replay_i[$];
  int              replay_q[$];

  function new(virtual ks_tb_if vif, ks_rng rng, real noise_rms);
    this.vif             = vif;
    this.channel         = null;
    this.offset          = 0;
    this.noise_rms       = noise_rms;
    this.rng             = rng;
    this.rf              = new();
    this.rf.rng          = rng;
    this.gap_probability = 0.0;
    this.position        = 0;
    this.reset_base      = 0;
    this.base_pending    = 1'b1;
    this.lost            = 0;
  endfunction

  // Air sample i, noise outside the loaded stream
  function cplx_t air_sample(int i);
    int j = i - offset;
    if (channel != null && j >= 0 && j < channel.air.size()) return channel.air[j];
    return rng.cgauss(noise_rms * noise_rms);
  endfunction

  // Starts a finished air stream at the next beat and returns its offset
  function int load(ks_tb_channel channel);
    this.channel = channel;
    this.offset  = position;
    return position;
  endfunction

  function bit stream_done();
    return channel == null || position >= offset + channel.air.size();
  endfunction

  // Accepted-sample count since reset of an air index
  function int count_of(int air_index);
    return air_index - reset_base;
  endfunction

  // Gain word values seen from the given cycle to the other
  function void gains_between(longint unsigned first, longint unsigned last, ref int values[$]);
    values.delete();
    foreach (gain_cycle[i]) begin
      bit open = gain_cycle[i] <= last && (i + 1 == gain_cycle.size() || gain_cycle[i+1] > first);
      if (open) values.push_back(gain_value[i]);
    end
  endfunction

  task automatic run();
    bit offered = 1'b0;
    int offered_at;
    vif.s_axis_tvalid = 1'b0;
    vif.s_axis_tdata  = '0;
    fork
      forever begin
        @(negedge vif.clk);
        if (gain_value.size() == 0 || gain_value[$] != vif.rf_gain) begin
          gain_cycle.push_back(vif.cycle);
          gain_value.push_back(vif.rf_gain);
        end
        if (offered) begin
          if (vif.s_axis_tready === 1'b1) begin
            if (base_pending) begin
              reset_base   = offered_at;
              base_pending = 1'b0;
            end
            for (int l = 0; l < LANES; l++) taken[offered_at + l] = vif.cycle + 1;
          end else begin
            lost += LANES;
          end
        end
      end
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) base_pending = 1'b1;
        offered = 1'b0;
        if (rng.uniform() >= gap_probability) begin
          cplx_t air[LANES];
          for (int l = 0; l < LANES; l++) air[l] = air_sample(position + l);
          offered    = 1'b1;
          offered_at = position;
          position  += LANES;

          // The beat of this cycle already sees a word that changed at this
          // edge, so it is converted just after the edge. A separate process
          // does it, so that this one keeps its place among the processes
          // that draw at the edge, and a seed keeps its stimulus.
          fork
            begin
              automatic int first = offered_at;
              automatic cplx_t lanes[LANES] = air;
              #1;
              drive(lanes, first);
            end
          join_none
        end else begin
          vif.s_axis_tvalid <= 1'b0;
        end
      end
    join_none
  endtask

  function void drive(cplx_t lanes[LANES], int first);
    logic [LANES*2*ADC_W-1:0] data;
    if (!$isunknown(vif.rf_gain) && (rf.changes.size() == 0 || int'(vif.rf_gain) != rf.word)) begin
      rf.set_word(int'(vif.rf_gain), first);
    end
    for (int l = 0; l < LANES; l++) begin
      int i_code, q_code;
      real gain = rf.gain_db_at(first + l);
      rf.convert(lanes[l], gain, i_code, q_code);
      if (first + l < replay_i.size()) begin
        i_code = replay_i[first+l];
        q_code = replay_q[first+l];
      end
      data[2*ADC_W*l +: ADC_W]         = i_code;
      data[2*ADC_W*l + ADC_W +: ADC_W] = q_code;
      adc.push_back(cx(i_code, q_code));
      taken.push_back(0);
      gain_used.push_back(gain);
    end
    vif.s_axis_tvalid <= 1'b1;
    vif.s_axis_tdata  <= data;
  endfunction

  // ---------------------------------------------------------------------------
  // ADC record and replay
  // ---------------------------------------------------------------------------
  // One line per air sample with its I and Q codes, so that a run in another
  // simulator can send the same codes whatever its own draws give
  function void save_adc(string path);
    int file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write %s", path);
    foreach (adc[i]) $fdisplay(file, "%0d %0d", $rtoi(adc[i].re), $rtoi(adc[i].im));
    $fclose(file);
    $display("[%0d] %0d ADC samples written to %s", vif.cycle, adc.size(), path);
  endfunction

  function void load_replay(string path);
    int file = $fopen(path, "r");
    int i_code;
    int q_code;
    if (file == 0) $fatal(1, "cannot read %s", path);
    while ($fscanf(file, "%d %d", i_code, q_code) == 2) begin
      replay_i.push_back(i_code);
      replay_q.push_back(q_code);
    end
    $fclose(file);
    $display("%0d ADC samples to replay from %s", replay_i.size(), path);
  endfunction

  // Front-end output of the samples sent from first on, for the reference
  // receiver. A negative count takes every sample to the end.
  function cplx_array_t samples(int first = 0, int count = -1);
    int last = count < 0 || first + count > adc.size() ? adc.size() : first + count;
    cplx_t result[] = new[last > first ? last - first : 0];
    foreach (result[i]) begin
      rf.use_words_at(first + i);
      result[i] = rf.corrected(adc[first + i]);
    end
    return result;
  endfunction

endclass

// =============================================================================
// Output sinks
// =============================================================================
typedef struct {
  logic [LLRS_PER_BEAT*LLR_W-1:0] data;
  llr_user_t                      user;
  bit                             last;
  longint unsigned                cycle;
  int                             epoch;
} llr_beat_t;

typedef struct {
  status_t         record;
  longint unsigned cycle;
  int              epoch;
} status_item_t;

// Ready is drawn every cycle with the given probability, and a stall holds it low
class ks_tb_sink_control;

  real ready_probability;
  bit  stall;

  function new(real ready_probability = 1.0);
    this.ready_probability = ready_probability;
    this.stall             = 1'b0;
  endfunction

endclass

class ks_tb_llr_sink;

  virtual ks_tb_if   vif;
  ks_rng             rng;
  ks_tb_sink_control control;
  mailbox #(llr_beat_t) beats;
  int                epoch;
  longint unsigned   last_beat_cycle;

  function new(virtual ks_tb_if vif, ks_rng rng);
    this.vif     = vif;
    this.rng     = rng;
    this.control = new();
    this.beats   = new();
    this.epoch   = 0;
  endfunction

  task automatic run();
    vif.m_axis_tready = 1'b0;
    fork
      forever begin
        @(posedge vif.clk);
        vif.m_axis_tready <= !control.stall && rng.uniform() < control.ready_probability;
      end
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.m_axis_tvalid === 1'b1 && vif.m_axis_tready === 1'b1) begin
          llr_beat_t beat;
          beat.data  = vif.m_axis_tdata;
          beat.user  = vif.m_axis_tuser;
          beat.last  = vif.m_axis_tlast;
          beat.cycle = vif.cycle + 1;
          beat.epoch = epoch;
          last_beat_cycle = beat.cycle;
          beats.put(beat);
        end
      end
    join_none
  endtask

endclass

class ks_tb_status_sink;

  virtual ks_tb_if   vif;
  ks_rng             rng;
  ks_tb_sink_control control;
  mailbox #(status_item_t) records;
  int                epoch;

  function new(virtual ks_tb_if vif, ks_rng rng);
    this.vif     = vif;
    this.rng     = rng;
    this.control = new();
    this.records = new();
    this.epoch   = 0;
  endfunction

  task automatic run();
    vif.m_axis_status_tready = 1'b0;
    fork
      forever begin
        @(posedge vif.clk);
        vif.m_axis_status_tready <= !control.stall && rng.uniform() < control.ready_probability;
      end
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.m_axis_status_tvalid === 1'b1
            && vif.m_axis_status_tready === 1'b1) begin
          status_item_t item;
          item.record = vif.m_axis_status_tdata;
          item.cycle  = vif.cycle + 1;
          item.epoch  = epoch;
          records.put(item);
        end
      end
    join_none
  endtask

endclass

// =============================================================================
// Watchdog
// =============================================================================
// A hang ends the test on a cycle count, never on wall-clock time
class ks_tb_watchdog;

  virtual ks_tb_if vif;
  longint unsigned limit;
  longint unsigned quiet_limit;
  longint unsigned last_progress;
  string           phase;

  function new(virtual ks_tb_if vif, longint unsigned limit);
    this.vif           = vif;
    this.limit         = limit;
    this.quiet_limit   = 200000;
    this.last_progress = 0;
    this.phase         = "start";
  endfunction

  function void progress(string phase);
    this.phase         = phase;
    this.last_progress = vif.cycle;
  endfunction

  task automatic run();
    fork
      forever begin
        @(posedge vif.clk);
        if (vif.cycle >= limit) begin
          $fatal(1, "watchdog: test still running after %0d cycles (phase: %s)", limit, phase);
        end
        if (vif.cycle - last_progress > quiet_limit) begin
          $fatal(1, "watchdog: no progress for %0d cycles (phase: %s)", quiet_limit, phase);
        end
      end
    join_none
  endtask

endclass
