# =============================================================================
# unit.mk
# Top-level tests and the model loopback
# =============================================================================

TOP_DIR   := dv/top
TOP_BUILD := $(BUILD)/top

# name:list:plusarg:seed, with - for no plusarg
TOP_RUNS := \
  top-loopback:loopback:-:21 \
  top-smoke:top_nobuf:smoke:22 \
  top-smoke-buf:top_buf:smoke:23 \
  top-random:top_nobuf:random:24 \
  top-random-wide:top_nobuf:random_wide:33 \
  top-header-error:top_nobuf:header_error:25 \
  top-overflow:top_nobuf:overflow:26 \
  top-timeout:top_nobuf:timeout:27 \
  top-reset:top_nobuf:reset:28 \
  top-noise:top_nobuf:noise:29 \
  top-false-trigger:top_nobuf:false_trigger:30 \
  top-latency-nobuf:top_nobuf:latency:31 \
  top-latency-buf:top_buf:latency:32 \
  top-back-to-back-512:top_nobuf:back_to_back_512:34 \
  top-back-to-back-64:top_nobuf:back_to_back_64:35 \
  top-store-depth-nobuf:top_nobuf:store_depth:36 \
  top-store-depth-buf:top_buf:store_depth:37 \
  top-stronger-second:top_nobuf:stronger_second:38 \
  top-buffered-short:top_buf:buffered_short:39 \
  top-backoff:top_nobuf:backoff:40 \
  top-accuracy-short:top_nobuf:accuracy_short:41 \
  top-low-order-q2:top_nobuf:low_order_q2:43

# Latency sweep and corner tests
TOP_RUNS += \
  top-latency-sweep-nobuf:top_nobuf:latency_sweep:43 \
  top-latency-sweep-buf:top_buf:latency_sweep:44 \
  top-false-trigger-low-snr:top_nobuf:false_trigger_low_snr:45 \
  top-first-path:top_nobuf:first_path:46 \
  top-evm:top_nobuf:evm:47

# Front-end loops
TOP_RUNS += \
  top-loops-iq-balanced:top_nobuf:loops_iq_balanced:60 \
  top-loops-iq-converge:top_nobuf:loops_iq_converge:61 \
  top-loops-settle:top_nobuf:loops_settle:62 \
  top-loops-gain-range:top_nobuf:loops_gain_range:63 \
  top-loops-level-step:top_nobuf:loops_level_step:64 \
  top-loops-idle:top_nobuf:loops_idle:65 \
  top-loops-idle-wake:top_nobuf:loops_idle_wake:66 \
  top-loops-reset:top_nobuf:loops_reset:67 \
  top-loops-accuracy-short:top_nobuf:loops_accuracy_short:68 \
  top-loops-accuracy-short-buf:top_buf:loops_accuracy_short:69

# Deep fades, strong subcarriers, equal taps, the full CFO range, every Q
# at N = 64 and long packets at N = 512
TOP_RUNS += \
  top-deep-fade:top_nobuf:deep_fade:101 \
  top-strong-subcarrier:top_nobuf:strong_subcarrier:101 \
  top-equal-taps:top_nobuf:equal_taps:101 \
  top-random-cfo:top_nobuf:random_cfo:104 \
  top-random-q:top_nobuf:random_q:101 \
  top-long-wide:top_nobuf:long_wide:101 \
  top-long-wide-buf:top_buf:long_wide:101

# Random packets and aborts in the buffered build
TOP_RUNS += \
  top-random-buf:top_buf:random:104 \
  top-random-wide-buf:top_buf:random_wide:105 \
  top-overflow-buf:top_buf:overflow:26 \
  top-timeout-buf:top_buf:timeout:27

# Random and throughput tests again with seeds that found design faults
TOP_RUNS += \
  top-random-seed101:top_nobuf:random:101 \
  top-random-seed105:top_nobuf:random:105 \
  top-random-seed113:top_nobuf:random:113 \
  top-random-wide-seed106:top_nobuf:random_wide:106 \
  top-random-wide-seed113:top_nobuf:random_wide:113 \
  top-random-wide-seed120:top_nobuf:random_wide:120 \
  top-back-to-back-64-seed116:top_nobuf:back_to_back_64:116

# Idle listening, and the gated design against test_mode high in one bench
TOP_RUNS += \
  top-idle-listen:top_nobuf:idle_listen:70 \
  top-gating-transparent:gating_nobuf:gating_transparent:71 \
  top-gating-transparent-seed72:gating_nobuf:gating_transparent:72 \
  top-gating-transparent-seed73:gating_nobuf:gating_transparent:73 \
  top-gating-transparent-buf:gating_buf:gating_transparent:74

# Estimate fallback and failure
TOP_RUNS += \
  top-est-fallback:top_nobuf:est_fallback:80 \
  top-est-failed:top_nobuf:est_failed:81

# Packets at the edges of the gain and framing rules
TOP_RUNS += \
  top-fault-agc-wake:top_nobuf:fault_agc_wake:76 \
  top-fault-framer-restart:top_nobuf:fault_framer_restart:77

# Header decoding at any LLR scale and table, the first access after a
# reset, the longest channel and packets aborted before their estimate
TOP_RUNS += \
  top-header-scale:top_nobuf:header_scale:130 \
  top-header-scale-csi:top_nobuf:header_scale_csi:131 \
  top-header-half:top_nobuf:header_half:132 \
  top-reset-first-access:top_nobuf:reset_first_access:133 \
  top-chan-len-128:top_nobuf:chan_len_128:134 \
  top-abort-early:top_nobuf:abort_early:135 \
  top-abort-early-buf:top_buf:abort_early:136

# False triggers close before a packet, confirmation on multipath within the
# prefix, the start error of the symbol timing, the reference entries that
# the design ignores and a training right behind a confirmation
TOP_RUNS += \
  top-false-trigger-close:top_nobuf:false_trigger_close:140 \
  top-multipath-confirm:top_nobuf:multipath_confirm:141 \
  top-timing-first-path:top_nobuf:timing_first_path:142 \
  top-timing-dispersive:top_nobuf:timing_dispersive:143 \
  top-timing-short-prefix:top_nobuf:timing_short_prefix:144 \
  top-sync-ref-tail:top_nobuf:sync_ref_tail:145 \
  top-false-trigger-behind:top_nobuf:false_trigger_behind:146

# Window placement of the estimator: a first path beyond the candidate
# starts, a path ahead of the FFT window, offsets up to the guard and low SNR
TOP_RUNS += \
  top-window-far-path:top_nobuf:window_far_path:150 \
  top-window-before-fft:top_nobuf:window_before_fft:151 \
  top-window-offsets:top_nobuf:window_offsets:152 \
  top-window-low-snr:top_nobuf:window_low_snr:153

# A packet right behind a short burst, the same samples with and without
# input pauses, and a disable after a packet's last beat
TOP_RUNS += \
  top-burst-cfo:top_nobuf:burst_cfo:160 \
  top-burst-cfo-buf:top_buf:burst_cfo:165 \
  top-pause-exact:top_nobuf:pause_exact:161 \
  top-pause-exact-buf:top_buf:pause_exact:171 \
  top-disable-after-last:top_nobuf:disable_after_last:163 \
  top-disable-after-last-buf:top_buf:disable_after_last:164
# Confirmation and timing on channels within the prefix, each start also held
# to a timing loss of 0.12 times the noise-to-signal power ratio
TOP_RUNS += \
  top-confirm-equal-taps:top_nobuf:confirm_equal_taps:160 \
  top-confirm-exp-prefix:top_nobuf:confirm_exp_prefix:161 \
  top-confirm-two-zeros:top_nobuf:confirm_two_zeros:44 \
  top-timing-weak-first-512:top_nobuf:timing_weak_first_512:163 \
  top-timing-equal-taps:top_nobuf:timing_equal_taps:6

# The channel cases within the prefix at the synchronizer settings of the
# close false-trigger test and a noise floor of 9.5 LSB rms
TOP_RUNS += \
  top-confirm-equal-taps-thresh:top_nobuf:confirm_equal_taps_thresh:180 \
  top-timing-weak-first-512-thresh:top_nobuf:timing_weak_first_512_thresh:181 \
  top-confirm-exp-128:top_nobuf:confirm_exp_128:182 \
  top-timing-exp-long:top_nobuf:timing_exp_long:183 \
  top-timing-weak-first-64:top_nobuf:timing_weak_first_64:184 \
  top-timing-equal-taps-7:top_nobuf:timing_equal_taps_7:185

# Packets right behind long pattern bursts with a CFO of their own
TOP_RUNS += \
  top-burst-long:top_nobuf:burst_long:180 \
  top-burst-long-buf:top_buf:burst_long:181

top_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(TOP_RUNS))))
top_top   = $(if $(filter loopback,$(call top_field,$(1),2)),tb_loopback,$(if \
              $(filter gating_%,$(call top_field,$(1),2)),tb_gating,tb_top))
top_arg   = $(if $(filter-out -,$(call top_field,$(1),3)),+test=$(call top_field,$(1),3))

TOP_TESTS := $(foreach run,$(TOP_RUNS),$(firstword $(subst :, ,$(run))))
TESTS     += $(TOP_TESTS)

$(addprefix test-,$(TOP_TESTS)): BUILD := $(TOP_BUILD)
$(addprefix test-,$(TOP_TESTS)): test-%:
	@$(call run_sim,$*,$(TOP_DIR)/$(call top_field,$*,2).f,$(call top_top,$*),$(call top_field,$*,4),$(call top_arg,$*))

# -----------------------------------------------------------------------------
# Accuracy over many packets, not part of make test
# -----------------------------------------------------------------------------
# ACCURACY_PACKETS sets the packet count, ACCURACY_BUILD the build, and
# ACCURACY_LOOPS=1 runs with the front-end loops and their impairments
ACCURACY_PACKETS ?= 200
ACCURACY_BUILD   ?= nobuf
ACCURACY_LOOPS   ?= 0
ACCURACY_TEST    := $(if $(filter 1,$(ACCURACY_LOOPS)),loops_accuracy,accuracy)

.PHONY: top-accuracy

top-accuracy: BUILD := $(TOP_BUILD)
top-accuracy:
	@$(call run_sim,top-accuracy,$(TOP_DIR)/top_$(ACCURACY_BUILD).f,tb_top,42,+test=$(ACCURACY_TEST) +packets=$(ACCURACY_PACKETS))

# -----------------------------------------------------------------------------
# Record CFO spread at low SNR, not part of make test
# -----------------------------------------------------------------------------
# CFO_PACKETS sets the packets per setting
CFO_PACKETS ?= 40

.PHONY: top-cfo-spread

top-cfo-spread: BUILD := $(TOP_BUILD)
top-cfo-spread:
	@$(call run_sim,top-cfo-spread,$(TOP_DIR)/top_nobuf.f,tb_top,82,+test=cfo_spread +packets=$(CFO_PACKETS))

# -----------------------------------------------------------------------------
# Clock-gate transparency from a random start state
# -----------------------------------------------------------------------------
# Both instances start with random register values, and the comparison and
# every assertion must hold from the reset on
TESTS += top-gating-random-state

test-top-gating-random-state: BUILD := $(TOP_BUILD)
test-top-gating-random-state:
	@$(call run_sim,top-gating-random-state,$(TOP_DIR)/gating_nobuf.f,tb_gating,75,+test=gating_transparent $(call random_state,75,ks_ofdm_rx_nobuf))

# -----------------------------------------------------------------------------
# Verilator builds of the same testbenches, for coverage
# -----------------------------------------------------------------------------
TOP_VERILATOR_FLAGS ?= --binary --timing -j 4 -Wno-fatal -Wno-lint -Wno-style --assert \
                       --coverage-line --coverage-user

.PHONY: top-verilator top-verilator-loopback top-verilator-top

top-verilator: top-verilator-loopback top-verilator-top

top-verilator-loopback:
	@$(call require,$(VERILATOR))
	@mkdir -p $(TOP_BUILD)/verilator
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) --top-module tb_loopback \
	  -Mdir $(TOP_BUILD)/verilator/loopback -f $(TOP_DIR)/loopback.f \
	  > $(TOP_BUILD)/verilator/loopback.log 2>&1 || { tail -n 20 $(TOP_BUILD)/verilator/loopback.log; exit 1; }
	cd $(TOP_BUILD)/verilator/loopback && ./Vtb_loopback > run.log 2>&1; tail -n 3 run.log; \
	  grep -q "TEST PASSED" run.log

top-verilator-top:
	@$(call require,$(VERILATOR))
	@$(call check_list,rtl/ks_ofdm_rx_nobuf.f)
	@mkdir -p $(TOP_BUILD)/verilator
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) --top-module tb_top \
	  -Mdir $(TOP_BUILD)/verilator/top -f $(TOP_DIR)/top_nobuf.f \
	  > $(TOP_BUILD)/verilator/top.log 2>&1 || { tail -n 20 $(TOP_BUILD)/verilator/top.log; exit 1; }
	@echo "built $(TOP_BUILD)/verilator/top/Vtb_top (run with +test=NAME)"
