.. ============================================================================
.. design_review.rst
.. Review findings on the plan and what covers them
.. ============================================================================

=======================================
Kinsale-OFDM receiver: design review
=======================================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding they could show with a failing case
is listed below, with its fix and the test that covers it. The test names are
make targets (``make test-NAME``).

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Nulls in the full-pilot symbol break ``conj(X) X = Ex I``. At
       ``N`` = 64 with nulls at DC and 29 to 35, subcarrier 28 is estimated
       30 degrees off with no noise.
     - Serious
     - The full-pilot symbol carries a QPSK value on every subcarrier. The
       occupied table applies to the header and data symbols only.
     - ``joint_est`` (flat channel, guard-banded table, unit centre
       component), ``model`` (invariants at 64 and 512), ``top-random``
       (hard decisions with guard bands at ``N`` = 64)
   * - R2
     - The first data symbols of a packet wait for the channel estimate and
       miss the 640-cycle latency at ``N`` = 512, ``C`` = 64, ``Q`` = 2.
     - Serious
     - Pilot coefficients are written first and the equalizer follows the
       ``1/H`` writer. The two halves of the band are interleaved
       separately. The header of ``N`` = 256 and 512 is equalized over
       the lower half of the band, and the demapper works while the header
       is decoded.
     - ``top-latency-nobuf`` (worst data symbol 525 cycles),
       ``top-latency-buf`` (worst 670 cycles), and the sweeps of R12
   * - R3
     - Counting the estimator's multiply-accumulates at ``N`` = 512 gave a
       run far over budget with 8 multipliers, overflowing the store on
       every packet.
     - Serious
     - QPSK products are free, the full-band term of ``M`` comes from the
       time-domain power profile, residue classes are transformed as the
       capture completes them, and the engine has about 16 multipliers.
     - ``joint_est`` (cycle count against the three budget rows)
   * - R4
     - Starting the FFT window ``b`` samples early delays the channel by
       ``b``, so with an ``L``-tap window the last taps fall outside it.
     - Serious
     - The projection window is ``L + b`` taps, ``b`` travels in the symbol
       descriptor and ``L + b <= C``.
     - ``joint_est`` (``b > 0``, channel of exactly ``L`` taps, no noise),
       ``model``, ``top-backoff`` (one packet of that test is a listed known
       issue of the synchronizer)
   * - R5
     - In the buffered build a one-symbol packet interpolated towards
       whatever followed it, because its trajectory was formed before the
       header was decoded.
     - Serious
     - A data symbol's trajectory is formed only once the count is known.
     - ``cpe_interp_buf`` and ``pn_eq_cpe_buf`` (packets of 1 and 2 data
       symbols), ``top-buffered-short``
   * - R6
     - With a ``1/N`` inverse DFT the subtracted sum of ``M`` was ``N``
       times too small, and a half-symbol segment counted twice in the
       trajectory components.
     - Minor
     - One DFT convention in ``algorithm.rst``, the factor ``N`` on the
       second sum, the one-half factor and the centre-sample phase.
     - ``model`` (equations (9) and (10), Dirichlet form against a direct
       DFT), ``cpe_interp_nobuf`` (components against a direct DFT),
       ``joint_est``
   * - R7
     - One estimator workspace could not finish before the next packet's
       full-pilot capture at the minimum gap.
     - Serious
     - The minimum gap (3,072 samples) is derived from the estimator's
       measured run time, and a confirmation while it is busy is dropped
       with a record.
     - ``top-back-to-back-512``, ``top-back-to-back-64``
   * - R8
     - With 8 store slots, ``N`` = 512, ``C`` = 64, ``Q`` = 4 overflowed on
       a one-symbol packet.
     - Serious
     - The store holds 6,144 bins, 12 slots at ``N`` = 512.
     - ``top-store-depth-nobuf``, ``top-store-depth-buf``, ``pn_eq_wrap``
   * - R9
     - Queued symbols had no read port for their pilots, so the backlog grew
       at ``N`` = 64, ``C`` = 8.
     - Serious
     - A pilot buffer is written beside the store.
     - ``pn_eq_cpe_nobuf`` (60 symbols at one per 18 cycles, store
       occupancy checked)
   * - R10
     - A stronger packet arriving while the previous packet's end was
       unknown found the gain frozen and clipped.
     - Serious
     - A power step while the header is pending ends framing and restarts
       acquisition. A longer header then gives a truncated outcome.
     - ``top-stronger-second``, ``top-false-trigger``, ``front_end``
       (step reference held at the lock power)
   * - R11
     - A false lock on noise produced a dropped record before it was
       rejected.
     - Serious
     - Only a confirmed cross-correlation peak allocates a context and owes
       a record.
     - ``top-noise``, ``sync`` (noise-only runs)

2. Second review
================

A second reading of the plan gave the cases below.

.. list-table:: Second review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A CFO from the 64-sample cross-correlation alone leaves about
       1.5 rad per symbol at ``N`` = 512 with 20 kHz phase noise, so the
       CPE unwraps the wrong way in some packets.
     - Serious
     - The CFO comes from the lag-16 autocorrelation over at least 512
       settled training samples. The cross-correlation only refines it at
       low SNR.
     - ``sync`` (CFO error under 7 kHz from 12 dB up)
   * - S2
     - With ``L = C`` the back-off is zero, and timing on the strongest of
       several paths cut off the earlier paths.
     - Serious
     - Timing moves back from the peak to the earliest of the 16 lags
       before it that is within 12 dB of the peak and clear of the
       reference's sidelobes, or further to the latest start whose window
       of ``L + b`` taps holds 15/16 of the largest window energy.
     - ``sync`` (first path 3 to 7 dB under a later one),
       ``sync_first_path`` (3, 6 and 10 dB under at ``N`` = 512 with ``L``
       near ``C - b``, known issue), ``top-random``
   * - S3
     - A one-symbol acknowledgement in the no-buffer build took about 733
       cycles against 640.
     - Serious
     - The two halves of the band are interleaved separately, so output
       starts after half a symbol, and at ``N`` of 256 and 512 the header is
       decoded from the lower half.
     - ``top-latency-nobuf`` (525 cycles), ``pn_eq_half``
   * - S4
     - With the status port stalled and the FIFO full, a further confirmed
       packet had nowhere to put its record.
     - Serious
     - A status entry is reserved before a detection is confirmed. Without
       one, the detection is counted as missed.
     - ``sequencer`` (missed detections with a stalled status port)

3. Estimator sizing and front-end loops
=======================================

The estimator's sizing rule and the front-end loops were reviewed after the
first implementation, against its measured step counts. The findings are
listed below. Sections 4 and 5 give the findings on the plans that
followed.

.. list-table:: Sizing and loop findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12
     - ``N`` = 512, ``C`` = 64, ``L + b`` = 64, ``Q`` = 4. Scaled from the
       measured steps the estimator took 532 to 581 cycles from the last
       full-pilot bin to the last coefficient against the 361 that the
       first data symbol can afford, so its last LLR landed near 811 to
       860 cycles against 640, and the buffered build missed 784.
     - Serious
     - The latency target sizes the estimator at ``Q`` = 4. It has 16
       transform lanes, the Gram sums run on the combining multipliers, and
       the solve is a two-lane fraction-free elimination.
     - ``top-latency-sweep-nobuf`` (worst 582 cycles),
       ``top-latency-sweep-buf`` (worst 680 cycles)
   * - R13
     - An area cap of 250,000 cells cannot hold an engine of that speed,
       which needs about 45 to 50 complex multipliers.
     - Serious
     - The cap is 400,000 cells synthesized alone, with every product at
       its operands' widths and the workspaces in SRAM macros. The unit
       reaches 731,854 cells, so the cap is missed and listed as a known
       issue.
     - ``make synth-joint_est``, ``make pnr-joint_est`` (not run above
       the layout limit)
   * - R14
     - The 16-sample chirp has ``|sum x^2| / sum |x|^2`` = 0.354, so at
       30 dB SNR the short training read as an image near -15 dB on a
       balanced front end, and the repeated full-pilot symbol added its own
       improper part.
     - Serious
     - The IQ statistics take header, data and idle blocks only, never the
       short training or the full-pilot symbols.
     - ``top-loops-iq-balanced``, ``top-loops-iq-converge``
   * - R15
     - A packet that arrives in an idle settle, clips and needs a coarse
       and a fine step fits the 512 samples left before the coarse CFO
       window only for a settle of at most about 84 samples, and a later
       gain change fell into the CFO window or the full-pilot capture.
     - Serious
     - The AGC freezes after its fine step, and the specification limits
       the settle time to 11 beats (44 samples) with two clip steps. The
       shorter limit is listed as a known issue.
     - ``top-loops-settle`` (longest settle, a packet in a settle, a
       clipped start)
   * - R16
     - With 132 of 512 subcarriers occupied the power falls 5.9 dB from the
       full-pilot symbol to the header, which a downward step rule would
       read as a packet end.
     - None
     - None needed. The step is a rise over the packet's own power at its
       lock.
     - ``front_end`` (a 9 dB dip followed by a stronger signal)

4. Front-end loops
==================

The plan of the DC loop, the blind IQ estimate and the AGC was reviewed
against the requirements before its RTL landed. The findings are listed
below, with ``front_end.rst`` and ``interface.rst`` holding the fixes.

.. list-table:: Front-end loop findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A packet 37 to 48 dB over the clip level needs four clip steps of
       12 dB, which settle from sample 440 at ``SETTLE`` 8, past the 436
       that eight settled coarse-CFO blocks allow. A strong packet over a
       word frozen for a weak one waited for its own power step first.
     - Serious
     - Each further clip step before a measurement doubles, from a
       ``CLIP_STEP`` of 24, so two steps cover the word range. Clipping acts
       at once except in the settle of a clip step, and four clipped beats
       in eight release a frozen word. The budget takes two clip steps over
       a frozen word and limits ``SETTLE`` to 11. With fewer than eight
       settled blocks the coarse CFO uses the blocks it has, as for a late
       trigger.
     - ``front_end_loops`` (worst cases and coarse window at ``SETTLE``
       11), ``front_end_agc`` (doubled clip steps)
   * - L2
     - An echo at 16 samples weakens the training by 6 dB against the
       body. The body's step released the frozen AGC, which stepped the
       gain inside the full-pilot body.
     - Serious
     - A frozen AGC acts on a power step only while ``locked`` is high,
       where the sequencer ends the pending packet for it. Other steps are
       ignored, as the synchronizer ignores the body's step.
     - ``front_end_loops`` (step ignored while frozen and unlocked,
       released while locked)
   * - L3
     - A packet 30 dB stronger rising inside the 256-sample step mask that
       followed a false lock's fine step never gave a step, so the AGC
       stayed frozen and the packet clipped.
     - Serious
     - The mask covers only windows that reach back before the settle. The
       first window after it becomes the step reference for 48 beats, so a
       new signal after the settle gives a step.
     - ``front_end_loops`` (step mask, rise 100 samples after the settle)
   * - L4
     - The fall of a previous packet's framing, up to 890 samples into the
       next training, released the AGC frozen for the next packet.
     - Serious
     - Every release clears the confirmation seen during the freeze, and
       only a ``det_valid`` of the current freeze arms the framing release.
     - ``front_end_loops`` (release sequence with a power step while
       locked, then a late fall of ``framing``)
   * - L5
     - One clipped noise sample sent the AGC to coarse. It raised the noise
       to the target and froze with the wake level high, and no event
       released it.
     - Serious
     - Two consecutive clipped beats are needed to leave listen. A frozen
       AGC is released when no trigger follows within 288 beats of leaving
       listen, and when the window falls 12 dB under the first window of
       its freeze.
     - ``front_end_loops`` (impulse, freeze on a noise burst, signal loss
       above the wake level)
   * - L6
     - The packet freeze stopped every commit, so header and data blocks
       never reached the IQ estimate, and the data region began inside the
       full-pilot symbol's channel tail.
     - Serious
     - Only the DC loop freezes. The IQ estimate commits data blocks and
       applies its update only between packets, and data begin ``C + 16``
       samples after the header start.
     - ``front_end_loops`` (IQ with packets, data blocks committed)
   * - L7
     - ``AGC_FREEZE`` set while the AGC was frozen left no idle beat, so
       the DC loop and the IQ estimate stopped.
     - Minor
     - An AGC held by ``AGC_FREEZE`` counts as quiet.
     - ``front_end_loops`` (DC convergence with the AGC held)
   * - L8
     - The wake-loss release was given as within 80 samples of a packet's
       end, but comes 141 to 164 samples after it.
     - Minor
     - The figure is stated as within 168 samples.
     - ``front_end_loops`` (release time after the packet)
   * - L9
     - The reset value of ``settle_stamp`` was not given, so the power steps
       and blocks after a reset could not be predicted.
     - Minor
     - It resets to ``0xFFFF0000``, so nothing after a reset is masked or
       held off, and ``rf_gain`` starts at 0 without a settle.
     - ``front_end`` (steps in the first windows after a reset)
   * - L10
     - A dropped detection started the DC freeze, which only an unrelated
       event ended.
     - Minor
     - The sequencer's dropped and missed events end the freeze and the
       data region.
     - ``front_end_loops`` (freeze ended by ``det_dropped``)
   * - L11
     - The IQ sums weighted every sample by its power, so packet blocks at
       the AGC target, 33 dB over the idle noise, set the estimate and
       their repeated header and pilots pulled a balanced front end to an
       image near -18 dB.
     - Serious
     - Every committed block is scaled to the same power before it enters
       the window sums, and the bias of packet blocks is bounded in
       ``front_end.rst`` Section 7.
     - ``front_end_loops`` (IQ with loud packets),
       ``top-loops-iq-balanced``
   * - L12
     - ``FE_GAIN`` was to put the mean noise just under the wake level, where
       64-sample noise windows cross it every few windows, so the AGC kept
       waking and the DC and IQ loops never updated.
     - Serious
     - ``FE_GAIN`` must leave 3 dB between the mean noise power and
       ``ENERGY_THRESH``.
     - ``top-loops-idle`` (3.8 dB of margin)
   * - L13
     - A DC offset over the wake level woke the AGC and the synchronizer,
       so the DC loop never saw a quiet block and the offset stayed,
       with false alarms and records from noise.
     - Serious
     - The wake level compares the window power about its mean, and the DC
       loop takes offset-dominated blocks during a search.
     - ``front_end`` (offset wakes nothing), ``front_end_loops`` (DC
       during a search), ``top-loops-idle-wake`` (second half)

5. Estimator redesign
=====================

The redesign of the joint estimator for 16 lanes was reviewed in the same
way. Its findings are listed below.

.. list-table:: Estimator redesign review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The plan's own estimate was 553,500 cells against the cap of
       400,000, and its sizing steps saved 50,000 at most. The solve and
       combining rows were low.
     - Serious
     - Not fixed. The Gram path holds no multiplier or table, the lane
       networks replace the crossbars and the table reads are sliced by
       lane, and the redesign measures 829,933 cells. The 31 general
       multipliers that the throughput needs take about 180,000 cells at
       their smallest, so the cap is not reached by this structure. Listed
       as a known issue.
     - ``make synth-joint_est`` (known issue ``estimator-budget``)
   * - E2
     - ``N`` = 512, ``C`` = 64, ``Q`` = 4, ``L`` = 8, ``b`` = 56, 32
       pilots at ``7 + 16 i``, all in the last class of the channel pass.
       28 coefficients drained after the pass, and with a 61-cycle solve
       the first data symbol came near 650 cycles.
     - Serious
     - The classes that hold pilots run first in the channel pass. The
       solve takes 40 cycles at ``Q = 4`` on two lanes without a
       reciprocal in the reduction. The allowance at 32 pilots is 352
       cycles.
     - ``joint_est`` (rows at 32 pilots, one with every pilot in one class:
       295 and 293 cycles), ``top-latency-sweep-nobuf`` (worst 591 of 640),
       ``top-latency-sweep-buf`` (worst 682 of 784)
   * - E3
     - ``N`` = 64, ``Q`` = 4, ``L'`` = 16, 16 pilots on odd subcarriers, all
       in the last class, went over the 200-cycle budget. The plan also
       named 32 pilots at ``N`` = 64, which is not a legal setting.
     - Minor
     - The same class order, and the text gives 16 pilots as the limit at
       ``N`` = 64.
     - ``joint_est`` (every pilot in one class: 173 cycles)
   * - E4
     - The plan repeated a heading, its pipeline figures did not add up, it
       said that 16 lanes keep up with the capture at ``Q`` = 4, and it set
       one macro against the flops of a bank of two.
     - Minor
     - Text corrected. The engine latency is given once per ``W``.
     - None, text only

6. Idle-listen clock gating
===========================

The plans of the idle-listen clock gates were reviewed against the
requirements before their RTL was written. The findings are listed below.

.. list-table:: Idle-listen clock gating findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - With only the delay-line macros gated, the write address and the fill
       flag advance after reset while no word is written, so the first wake
       reads unknown words under ``delayed_valid_q`` and
       ``a_delayed_known`` fires.
     - Serious
     - The line clock stays open until the write address has wrapped once
       after reset. The address and stamps stay on ``clk``, and
       ``a_delayed_known`` is unchanged.
     - ``derot_framer``, ``derot_framer_random_state`` (idle case after a
       reset), ``sample_side`` (energy gate set, 8,000 samples of noise)
   * - G2
     - The planned check that valid stages are empty when the gate closes
       does not show that a register holds its value.
     - Minor
     - ``a_corr_closed_stable`` checks, on ``clk``, that every register of
       ``ks_sync`` on ``clk_corr`` is stable after a cycle with the enable
       low, which bites in the ``test_mode`` instance, and ``tb_sync``
       checks the same on every register of the four correlator modules.
       The delay-line words are not transparent by design
       (``derot_framer.rst`` Section 3.1) and are covered by the output
       comparison.
     - ``sync``, ``sync_random_state``, ``sync_first_path``
   * - G2
     - A check that only the valid bits are low while a gate is closed
       passes a register that reloads on an ungated condition. The
       sequencer's back-end report fields and packet extent loaded on every
       cycle, so no such check could cover them.
     - Serious
     - The report fields load only with their valid and the extent only
       while a packet is owned. Every module with gated registers asserts
       that none of them changes in a cycle after its enable was low, and
       the sequencer asserts that the context and mean conditions imply
       ``packet_en``.
     - ``sequencer``, ``sequencer_random_init``, ``front_end``,
       ``front_end_random_state``, ``front_end_loops`` (assertions in the
       instance with the gate open)
   * - G3
     - The synchronizer case did not reach the edges of the gate.
     - Minor
     - The gate-edge case adds beats 26 to 36 cycles apart, 40-cycle holes
       in the warm-up, search and peak, search windows ending in the coarse
       angle, energy-gate writes while asleep and in the warm-up, and
       ``rx_enable`` dropped while asleep in a hold-off.
     - ``sync`` (gate edges)
   * - G4
     - The plan named no document or mutant updates.
     - Minor
     - ``sync.rst``, ``derot_framer.rst`` and ``design.rst`` describe the
       gates. Rows M04 to M07 point to their moved lines.
     - The mutant runs of M04 to M07
   * - G4
     - The plan named neither the documents nor the mutant rows that the
       gates move.
     - Minor
     - ``sequencer.rst``, ``front_end.rst`` and the clock table of
       ``design.rst`` describe both gates. The rows of the framer-control
       block (M28, M29) and of the front-end files (M01, M32 to M42) follow
       their lines.
     - The mutant run of each moved row, with its old verdict
   * - G5
     - The plan set six gates in the register block (settings, one per
       table, events), each with an enable decoded from the APB address. No
       gate opens while the receiver listens, so the split saves nothing
       there and costs cells, clock branches and gating checks.
     - Minor
     - Three gates: the settings, the four tables together, and the counters
       with the interrupt state. The settings keep a gate of their own, so
       a write of ``PACKET`` between packets does not clock the 5,088 table
       registers.
     - ``regs`` (edges of each gated clock counted for reads, refused
       writes and writes to each group)
   * - G6
     - The enables were combinational from ``psel``, ``penable``, ``pwrite``
       and ``paddr``, which arrive at 30 % of the period, and only the
       whole-build gating check would have timed them.
     - Minor
     - Each write flag is a flop loaded in the setup phase on the same
       condition as the registered error, so the settings and table gates
       see a flop and the events gate a flop ORed with the registered
       ``events``. The write still lands at the completing edge.
     - ``regs`` (transfers back to back, the gated block against one with
       ``test_mode`` set), ``make gating-nobuf`` (setup slack 9.42 ns or
       more, hold slack 0.09 ns or more, at both corners)
   * - G7
     - The sequencer proofs run on one clock, so they would prove the
       record properties of the ungated unit only.
     - Serious
     - The proof ties the gate cell's output to the clock, as
       ``test_mode`` does, and proves with the record properties that no
       register of the packet domain changes in a cycle after
       ``packet_en`` was low. The unit with the gate closed then equals the
       proved one. The induction depth of the records job rose from 4 to 8
       for it.
     - ``formal-sequencer-records`` (``i_packet_stopped``),
       ``formal-sequencer-latency``
   * - G8
     - The sequencer's enable holds terms (``m_axis_status_tvalid``,
       ``det_valid``) that the planned stimulus did not drive at the gate's
       edges.
     - Minor
     - Records are held in the status FIFO into idle and taken one at a
       time, and the clock must stop while listening. The existing timeout,
       disabled and dropped scenarios run under the comparison.
     - ``sequencer`` (gate edges scenario and the two-instance comparison)
   * - G9
     - The loop enables hold compare terms that only register writes reach.
     - Minor
     - Start values written while each loop is disabled and frozen, the IQ
       freeze and enable dropped at a take and in each update step, the DC
       loop enabled after a block end, AGC measurements killed by clipping,
       and a reset in mid-block before every case.
     - ``front_end_loops`` (gate edges case and the two-instance
       comparison)
   * - G10
     - Nothing compares ``test_mode`` low against high across units.
     - Minor
     - A top-level bench runs two receivers on the same stimulus, one with
       ``test_mode`` low and one with it high, and compares every output in
       every cycle over idle listening with the energy gate set, packets at
       ``N`` = 64 and 512, a false alarm, a power step, back-to-back packets,
       table rewrites, refused writes and a reset under traffic.
     - ``top-gating-transparent`` (seeds 71 to 73),
       ``top-gating-transparent-buf``, ``top-gating-random-state``
   * - G11
     - The idle figures of the plans are per-register extrapolation on a
       netlist without a clock tree.
     - Minor
     - Measured on the merged design. The nine idle-listen gates gave
       28.21 mW against 169.93 mW (16.6 %), and with the row-gated histories
       of G12 idle listening takes 22.16 mW against 163.18 mW (13.6 %). The
       figures leave out the clock tree (``syn/README.rst`` Section 6.4).
     - ``make power``, ``make gating-nobuf``, ``make gating-buf``
   * - G12
     - The energy detector's histories of 16 beat powers and 16 beat sums
       were shift registers (992 flops) loaded every beat, and in row-gated
       files whose gates stay shut in reset, a simulation started from
       two-state random values saw no reset edge at the rows, so the window
       sums kept the start values (``front_end_random_state`` failed).
       Opening the gates from the reset net failed the gating check of the
       synthesized receiver at four rows by over 300 ns, because that net
       is unbuffered there. The existing checks compared the wake and step
       outputs only.
     - Serious
     - The histories are two ``ks_ram_rows`` files, one clock gate per row,
       written at a rotating row and read at the same row. A flop set by
       the reset holds the row gates open until the first edge after it.
       The bench compares ``window_q``, ``mean_i_q`` and ``mean_q_q`` with
       shift registers in every cycle and needs window beats after input
       gaps. ``make synth-front_end`` gives 40,732 cells, 3,744 registers,
       538,595 um2, 0.13 ns slack and 33 gates, against 39,683 cells, 3,739
       registers and 525,897 um2 before.
     - ``front_end``, ``front_end_random_state``, ``front_end_loops``,
       ``front_end_agc``, ``top-smoke``, ``top-loops-idle-wake``,
       ``top-gating-transparent``, ``top-gating-random-state``,
       ``make gating-nobuf`` (row gates: setup slack 8.08 ns or more, hold
       slack 0.18 ns or more, at both corners)

7. Estimate checks
==================

Two findings on the estimator's handling of failed estimates were shown
with failing cases. They and their tests are listed below.

.. list-table:: Estimate check findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - A full-pilot symbol of zeros gives a zero Gram matrix. The fallback
       to the unit centre component then gives a zero channel, ``1/H`` out
       of range and an arbitrary CPE, and the LLRs leave with an ok record.
       At ``Q`` = 0 there is no solve and nothing is checked.
     - Serious
     - A floor of 16 LSB^2 on the mean sample power of the full-pilot
       symbol and a floor of 16 FFT units^2 on the mean channel power over
       the occupied subcarriers set ``inv_wr.est.failed`` at every ``Q``,
       and the packet is aborted before any LLR leaves
       (*Kinsale-OFDM receiver: interface*, Section 8.1).
     - ``joint_est_checks`` (a symbol of zeros at ``Q`` = 0, 2 and 4, a
       symbol of 9 and of 25 LSB^2, and a tone among the null subcarriers
       at ``Q`` = 0 and 2 that passes the symbol floor and fails the
       channel floor), ``joint_est`` (both flags clear in every usual case)
   * - R18
     - At ``Q`` = 4 pivots of ``(E, E, E, E/100)`` give a determinant of
       ``E^4/100``, above that of a healthy packet 6 dB weaker
       (``E^4/256``), so no floor on the determinant accepts the one and
       refuses the other. A full-pilot symbol received one subcarrier off
       makes such a system.
     - Serious
     - Each pivot of the ``LDL^H`` factorization, in the order of the
       unknowns, is compared with 1/16 of the largest diagonal entry of the
       reduced system, and a component at a limit of its Q2.16 format also
       counts. Either sets ``inv_wr.est.fallback`` and the unit centre
       component is used. The limit is scaled through the fraction-free
       reduction with the pivots, so the comparison needs no division. The
       determinant floor is gone.
     - ``joint_est_solve`` (singular, indefinite and 100-to-1 systems with
       the weak pivot in every position at ``Q`` = 2 and 4, a pivot at 0.9
       and 1.1 times the limit in every position, healthy systems 6 and
       12 dB weaker, a component at and under its bound, 4,000 random
       systems against the pivots of the reference), ``joint_est_checks``
       (a packet 12 dB weaker at ``Q`` = 0, 2 and 4 trips neither check),
       ``joint_est_offset`` (a symbol one subcarrier off falls back at
       ``Q`` = 2 and 4, known issue on its value limits)

8. Solve and writer area pass
=============================

The plan of the area pass on the solve, the writer and the power profile
was reviewed before its RTL was written. The findings are listed below.

.. list-table:: Solve and writer area pass findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The pass removes about 50,000 cells and the pass on the engine,
       combining and Gram path about 55,000, so the unit ends near 630,000
       cells against the cap of 400,000. The solve, writer, power profile
       and top hold 238,017 cells, so even their removal would not meet the
       cap.
     - Serious
     - Not fixed. The pass removed 45,880 cells (736,583 to 690,703). The throughput of Section 6 of the estimator's
       description needs the 31 multipliers of the engine and the
       combining, and the cap stays a known issue.
     - ``make synth-joint_est`` (known issue ``estimator-budget``)
   * - A2
     - Clearing the ready bits of the solve in every load cycle hangs it.
       At ``Q`` = 2 the second load cycle would clear entries 0 and 2, and
       the first op, which needs entries 0, 1 and 2, would never issue.
     - Moderate
     - The ready bits are cleared once, at ``start``, and each load and
       each op result only sets its own.
     - ``joint_est_solve`` (4,000 random and 40 directed systems),
       ``joint_est``, assertion ``a_load_once``
   * - A3
     - A coefficient read on writer lane 0 alone breaks the rule that every
       access of the banks enables lanes 0 to 2, from which the banks take
       their route.
     - Moderate
     - The read addresses the aligned group of four bins that holds the
       pilot, as a stream beat does. Enabling only the pilot's lane was
       tried and fails the banks' route assertion, and reading the whole
       group collided with the write-back of the other classes
       (``a_no_collision``), so a read waits for a cycle in which no bin of
       its group is written.
     - ``joint_est`` (every coefficient against the model, the rows with
       every pilot in one class), assertions ``a_read_route``,
       ``a_no_collision``, ``a_writer_reads_alone``
   * - A4
     - The plan both kept and removed the lower lane's limit ops, and gave
       no argument that no pivot check reads its limit registers. A system
       whose only weak pivot is one of the lower lane's would then lose its
       fallback.
     - Moderate
     - The checks read only the upper lane, whose pivots are those of the
       specification. The lower lane skips the limit ops. A system with a
       pivot of 0.05 in the reverse order and every pivot of the
       specification's order over the limit does not fall back, before and
       after the change.
     - ``joint_est_solve`` (weak pivot in the reverse order at ``Q`` = 2
       and 4), assertion ``a_fields_named``
   * - A5
     - The plan turned ``H'`` rather than ``conj(H')`` for the coefficient,
       which flips the sign of every imaginary part.
     - Minor
     - The writer turns ``conj(H')`` as the combining does.
     - ``joint_est`` (coefficients within 0.75 FFT units of the model, the
       same figures as before the change)
   * - A6
     - With the writer reading the channel back, the combining's
       coefficient values and their rotations are left unread.
     - Minor
     - Removed once both area passes were merged. The combining now gives
       the writer only which pilots are written, two cycles after the
       write-back as before, and the lint waiver is gone.
     - ``joint_est`` (the same cycles and errors as before the removal),
       ``make lint``
   * - A7
     - The plan updated only the sizing table, while Sections 5.2, 5.6 and
       5.7 of the estimator's description describe the store, the read
       port and the solve cycles.
     - Minor
     - Sections 5.2, 5.6, 5.7, 5.9 and 7.4 were updated with each step.
     - None, text only

9. Engine and combining area pass
=================================

The area pass on the estimator's engine, combining and Gram path was
reviewed before its RTL was written. Its findings are listed below.

.. list-table:: Engine and combining area pass findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A8
     - Any setting. The engine, combining, Gram path, banks and feed held
       about 494,000 cells, and after the planned steps still about
       440,000, so the unit stays over 400,000 even with the solve, writer,
       power profile and top at no cells.
     - Serious
     - Not fixed. The cap and the throughput of the joint estimator's
       Section 6 conflict at 16 lanes, and its Section 7.5 gives the
       arithmetic. The known issue ``estimator-budget`` keeps it.
     - ``make synth-joint_est`` (known issue ``estimator-budget``)
   * - A9
     - The plan put the 4-step hold of the 128-tap channel pass, its adders
       and control at about 5,000 cells, where the flops alone are 3,328
       and the adders about 3,000 more.
     - Minor
     - The sizing row gives the measured net figure of the step, 53,550
       cells saved.
     - ``make synth-joint_est``
   * - A10
     - After each step the joint estimator's structure, latency and cycle
       tables and the interface's figure for the slowest setting would no
       longer describe the unit.
     - Minor
     - Sections 1, 5.1, 5.2, 5.8 and 6 of the joint estimator follow each
       step with its measured rows, and the interface's Section 4.3 gives
       the new figure of 687 cycles and the gap margin.
     - ``joint_est`` (budget rows), text


10. Sign-off
============

Three findings of the plan review concern sign-off. They are listed below
with the runs that cover them and the part of those runs that has been
done. ``syn/README.rst`` gives the figures.

.. list-table:: Sign-off findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R19
     - A register-to-register path from a unit with a shallow clock tree
       into one with a deep tree, such as the estimator's, meets hold in
       each unit alone and fails when the units are joined. Nets of 20 fF
       between units also leave the clock distribution and the wires
       between units out of the power figures, which lowers the ratio of
       idle to active power.
     - Serious
     - ``ks_unit.sdc`` keeps separate minimum and maximum delays on every
       port and times them against a virtual clock with an insertion delay
       of 0.50 to 1.50 ns, the same for every unit, so that the hold repair
       of each unit covers its side of a boundary. The top is to be laid
       out with the routed units as macros. The 19 unit outputs with logic
       on both sides of a boundary are listed for the RTL owners
       (``syn/README.rst`` Section 3.1).
     - ``make pnr`` with the top assembly timed at both corners, and
       ``make power`` on the assembled routed netlist. Run: twelve unit
       layouts under the budget (``syn/README.rst`` Section 6.2). The
       output hold of ``regs`` misses by 0.94 ns, the trees of ``pn_eq``
       and ``joint_est`` reach 3.1 ns, past the budget, and their output
       hold misses by 0.10 ns. Not run: the top assembly (``pnr-top`` has
       no flow and fails) and the routed power.
   * - R20
     - A unit passed with setup at the slow corner and hold at the fast
       corner only, while the requirement is no negative setup or hold
       slack at both. A hold path that fails only at the slow corner
       passes.
     - Serious
     - The layout writes the worst setup and hold slack of each corner
       after its final report, and the verdict needs all four at zero or
       more, with every net routed and no DRC violation. A missing corner
       or check fails.
     - ``make pnr`` for every unit, the estimator and the top. Run:
       ``pnr-fft``, ``pnr-demapper``, ``pnr-cpe_interp-nobuf``,
       ``pnr-front_end``, ``pnr-derot_framer``, ``pnr-header_dec`` and
       ``pnr-sequencer`` pass;
       ``pnr-joint_est`` and ``pnr-pn_eq-nobuf`` fail on setup at the slow
       corner and hold at the fast corner, ``pnr-cpe_interp-buf`` on setup
       at the slow corner, and both ``regs`` builds on hold at both corners.
       Not run: ``pn_eq-buf`` and ``sync`` under the new rule, and the
       top.
   * - R21
     - The CPE unit and the equalizer differ by build. Laying each unit
       out once and joining both builds from the same routed units passes
       every unit proof and the boxed top proof.
     - Moderate
     - ``regs``, ``cpe_interp`` and ``pn_eq`` are synthesized, laid out and
       proven once per build as ``<unit>-<build>``, with the build's
       ``CFG`` and the module ``ks_<unit>_<build>``, and ``make pnr`` and
       ``make equiv`` take both.
     - ``make pnr``, ``make equiv`` and the gate-level tests of both
       assembled builds. Run: synthesis of all six, the proofs
       ``equiv-regs-<build>-synth`` and ``equiv-cpe_interp-<build>-synth``
       (pass, and the ``buf`` netlist of ``regs`` fails against the
       ``nobuf`` RTL), and the layouts of both builds of ``regs`` and
       ``cpe_interp`` and of ``pn_eq-nobuf``. Not run: the layout of
       ``pn_eq-buf``, the routed proofs per build, the ``pn_eq`` proofs,
       and the gate-level tests of assembled builds, which do not exist
       yet.

11. Window placement by the estimator
=====================================

The plan moves the choice of the projection window from the synchronizer to
the estimator and reports a window loss in the status record. Its review
gave the six findings below. The placement is built (*Kinsale-OFDM
receiver: interface*, Section 8.2). The window loss, its flag and its
counter are not, so the findings that rest on them have no test (known
issue ``window-loss``).

.. list-table:: Window-placement findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R22
     - ``N`` = 512, ``C`` = 64, ``b`` = 8, ``L`` = 56, a path at delay 0
       10 dB under a path at delay 40. The start is taken on the later
       path, the first path lies outside a span of -16 to 80 taps, and the
       loss reads near zero.
     - Serious
     - The loss numerator is the out-of-window energy over all ``N`` taps
       (the Gram entry ``M_00``) less its expected noise, and the guard
       covers the synchronizer's stated start error.
     - The guard is built, the loss is not. ``make
       test-top-window-far-path`` starts every packet 40 samples late on
       the later path and fails (known issue).
   * - R23
     - ``N`` = 64, ``C`` = 16, ``b`` = 4, ``L`` = 12, a path 10 dB under at
       tap -6. The window holds all the energy, but the FFT window holds
       6 samples of the next symbol on that path.
     - Serious
     - The loss adds the energy of window taps before 0 or after ``C``,
       weighted by twice their distance over ``N``.
     - The loss is not built. ``make test-top-window-before-fft`` checks
       the timing loss of such packets and fails on those started on the
       main path (known issue).
   * - R24
     - ``N`` = 512, ``Q`` = 4, a window start of -16. A phase ramp on the
       stored bins turns the Gram matrix's second sum but not its first,
       and ``H_k`` indexed from tap 0 flips sign.
     - Serious
     - Only the combining twiddles shift, and the DFT to ``H_k`` uses the
       true tap index.
     - ``make test-joint_est`` (placement cases at ``Q`` of 0, 2 and 4)
       and ``make test-top-window-offsets``.
   * - R25
     - Combining over the span and choosing the window adds about 28
       cycles that the estimator budget has no line for.
     - Moderate
     - The budget gives the measured estimator figure and the sweep's
       worst as the margins that hold the span.
     - ``make test-joint_est`` budgets (303 of 352 cycles), both latency
       sweeps (596 of 640 and 689 of 784 cycles) and the back-to-back
       tests.
   * - R26
     - At low SNR the corrected loss numerator goes negative and the
       denominator can reach zero.
     - Moderate
     - The numerator is clamped at zero, a failed estimate carries a
       saturated loss with the flag clear, and the loss is defined in
       integer terms.
     - The loss is not built. The placement at low SNR is run by ``make
       test-joint_est_low_snr`` and ``make test-top-window-low-snr``.
   * - R27
     - The counter list left out the new counters.
     - Minor
     - The register map lists estimate failures, fallbacks and window
       losses.
     - Not built, because the counters are not.

12. Window placement without the loss, and the early lean
=========================================================

The window placement of Section 11 was built without the window loss, and
the synchronizer's start was made to lean before the correlation peak by as
much as the prefix allows. The confirmation of spread channels was also to
sum its lags over a span that grows with the prefix. Before the RTL, the
plan was reviewed again by a reviewer who had no part in it. Its five
findings are given below.

.. list-table:: Placement and lean findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R28
     - ``N`` = 512, ``Q`` = 4, ``L'`` = 64, 32 pilots. Taking every
       projection over the span of -16 to ``L' + 15`` taps would add about
       120 cycles to the estimator and move the first data symbol to about
       700 of 640 cycles in the no-buffer build.
     - Serious
     - The span is formed from the workspace products, turned by a multiple
       of pi/4 into an edge store, so the projections keep their length
       (*Kinsale-OFDM receiver: joint estimator*, Section 5.10). Measured:
       303 of 352 cycles, and 596 of 640 and 689 of 784 in the sweeps.
     - ``make test-joint_est`` budgets, ``test-top-latency-sweep-nobuf``,
       ``test-top-latency-sweep-buf``, ``test-top-back-to-back-512``.
   * - R29
     - ``N`` = 512, ``C`` = 64, ``b`` = 16, ``L`` = 48, an echo 6 dB under
       at tap 47 beyond the energy history. A lean by the visible tail
       puts the echo at tap 78, past the prefix, with a timing loss of
       1.1e-2.
     - Serious
     - The lean never passes ``C - b - (L - 1)``, the slack that the
       declared channel length leaves. A lean 4 lags past it was measured
       and broke five top-level tests on echoes 10 dB under at tap ``L - 1``.
     - ``make test-top-backoff``, ``test-top-back-to-back-64``,
       ``test-top-buffered-short``, ``test-top-gating-transparent``,
       ``test-top-random-q``.
   * - R30
     - ``N`` = 512, ``C`` = 128, ``b`` = 64, ``L`` = 32. A lean of 15 lags
       moves ``det_valid`` past the framer's deadline for back-offs over 48.
     - Moderate
     - With ``b`` over 48 the start stays at or after lag ``b - 48`` of the
       peak window (*Kinsale-OFDM receiver: synchronizer*, Section 6).
     - ``make test-sample_side`` (back-offs up to 64), ``make
       test-top-backoff``.
   * - R31
     - Eight equal taps span 8 lags, which the 16-lag sum already holds, so
       a longer span adds only sidelobes, and with a fixed threshold a sum
       over 64 lags confirms noise.
     - Moderate
     - Not built. A wide sum of the excess over ``2 P_q`` over up to 64
       lags at 1.25 times ``XCORR_THRESH`` was measured: it left 4 of 260
       spread packets unconfirmed against 6, but the packets that only it
       confirmed started 23 to 30 samples late, outside the guard, so it
       was not taken (known issue ``sync_spread``).
     - ``make test-sync_spread``, ``test-top-multipath-confirm``.
   * - R32
     - The window start is seen nowhere at the ports, and the timing loss
       takes the best window, so a wrong tie rule (the earliest start
       instead of the latest) would pass every top-level check.
     - Minor
     - The estimator bench compares the channel with the model's window
       start at offsets from -16 to +16, ``L'`` = 128 and near ties at 0.7,
       1.0 and 1.4 times the threshold level, and reports a channel that
       fits another start.
     - ``make test-joint_est_window``, ``test-joint_est_placement``.

13. Timing correlation over 192 samples
=======================================

The symbol timing was moved from the 64-sample detection correlation to a
timing correlation over ``min(N, 192)`` samples of the full-pilot body, which
runs ``(M - 64) / 4`` beats behind detection (none at ``N`` = 64 and 32 beats
from ``N`` = 256 on), and the synchronization reference grew to 192
entries. Before the RTL, the plan was reviewed by a reviewer who had no
part in it. Its six findings are given below.

.. list-table:: Timing correlation findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R33
     - ``N`` = 512, ``C`` = 64, ``b`` = 8. ``rx_enable`` falls 10 beats
       after a crossing, while the crossing waits for the timing stream, and
       rises 1,000 cycles later. A crossing held in the delayed stream is
       never cancelled, keeps the correlator clock running through the
       disable and gives the next packet a start inside its own training.
       The same holds for a crossing in the cycle of a false alarm.
     - Serious
     - The pending crossing is one counter, cleared with the peak unit
       whenever the search is not running, and an assertion holds that no
       crossing is pending outside a search.
     - ``make test-sync_cancel``.
   * - R34
     - Reads of 0x1630 to 0x163C select entries 192 to 255 of a 192-entry
       table and return unknown data with no error.
     - Moderate
     - Only words 0 to 11 of the block are the reference. Words 12 to 15
       complete with an error and read zero, as every unmapped address.
     - ``make test-regs``.
   * - R35
     - A delay line of 96 beats fails the framer's check for a power of two
       and does not elaborate.
     - Minor
     - The check is replaced by the two that the framer needs: the start
       delay at a back-off of 48 fits the line, and the line has room to
       replay a longest window.
     - ``make lint``, ``make elab``, ``make test-derot_framer``.
   * - R36
     - The plan took 32 cycles off the estimator's margin in the minimum
       gap, but detection moves by the same 32 cycles, so the margin stays
       near 475 cycles.
     - Minor
     - *Kinsale-OFDM receiver: interface*, Section 4.3 gives both figures.
     - ``make test-top-back-to-back-512``, ``test-top-back-to-back-64``.
   * - R37
     - ``N`` = 128, ``C`` = 16. A confirmation holds the search for up to
       ``M - 64`` more samples, so a training that starts 40 to 60 samples
       behind a confirmed decoy triggers later and can miss the 768-sample
       plateau rule.
     - Minor
     - The delay follows ``M``, so at ``N`` = 64 there is none. A rise of
       the autocorrelation seen during the peak refinement, after the
       hold-off has ended, gives the next trigger its stamp, so that the
       training's plateau is measured whole (*Kinsale-OFDM receiver:
       synchronizer*, Section 8). The test also found a framer fault: a new
       first window that starts in the last two beats of a window being sent
       was replayed by three or four beats, too few for the read path, and
       the packet left with wrong LLRs or no record. The replay now takes at
       least five beats (*Kinsale-OFDM receiver: derotator and framer*,
       Section 4.1).
     - ``make test-top-false-trigger-behind``, ``test-derot_framer``.
   * - R38
     - A second 64-sample tree for the halves of the fine CFO duplicates the
       first eight group sums of the timing tree.
     - Minor
     - The halves and the 64-sample metric of a timing lag are taken from
       the timing tree.
     - ``make synth-sync``.

14. Tracking angles of a restarted search
=========================================

A packet whose training joins the plateau of a false burst ahead of it is
now derotated with tracking angles of the last eight blocks, and a restarted
search takes its own word for ``det.cfo`` (*Kinsale-OFDM receiver:
synchronizer*, Sections 4, 5 and 8). Before the RTL, the plan was reviewed by
a reviewer who had no part in it. Its seven findings are given below.

.. list-table:: Tracking angle findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R39
     - A burst of 1,497 samples and a gap of 11. About 21 blocks are tracked
       back to back, one every 16 cycles, while the coarse angle took one
       angle at a time in 18 cycles, so each step would apply by cycle and
       the last one about 40 cycles late.
     - Major
     - The scaling stage takes one angle a cycle into the pipelined CORDIC,
       so every tracking angle is ready 18 cycles after its block. At most
       two angles are in flight, which an assertion checks.
     - ``make test-sync_burst_long``, ``test-top-burst-long``.
   * - R40
     - A burst that ends 1,152 samples after its trigger, then a gap of 24
       samples. The gap drops the metric under the threshold without a dip,
       and a fall right after a restart would stop the tracking on burst
       blocks for good, so the packet keeps the burst's step.
     - Major
     - Tracking closes at a fall and opens again after a rise of eight
       beats, the rise that moves the fall.
     - ``make test-sync_burst_long`` (a burst of 1,190 samples and a gap of
       24 at ``N`` = 256, with and without pauses).
   * - R41
     - A burst of 180 samples and a gap of 5. The restart falls 7 samples
       before the window of the late angle ends, so no tracking angle would
       exist for that window and ``det.cfo`` would keep the first sum,
       0.34 MHz off.
     - Major
     - Tracking angles are taken from the trigger on and kept. At a restart
       the kept angle of the block that ends within 64 samples before the
       restart beat becomes the step.
     - ``make test-sync_burst_long`` (a burst of 180 samples and a gap of 5
       at ``N`` = 64, with and without pauses).
   * - R42
     - Blocks whose newest beat lies within 16 samples after a restart or a
       fall are formed before the event with an unbroken input and after it
       with pauses, so tracking would take different blocks.
     - Minor
     - Both limits are stamps. A tracking angle carries the open flag of the
       metric of its own block's beat.
     - ``make test-sync_burst_long`` (six streams compared with and without
       pauses), ``test-sync_pause``, ``test-top-pause-exact``.
   * - R43
     - A burst 10 dB under the packet and two clip steps of the AGC with
       the longest settle time. No eight settled blocks end by the plateau
       end less 76 samples, so the restarted search gets no word.
     - Minor
     - The word falls back to the newest settled angle whose block ends at
       or before the fall, and else keeps the word of the last step. A
       second CORDIC run at the plateau end was not added. The remaining
       case is listed (``sync-restart-unsettled``).
     - Not covered: the tests that restart run with the front-end loops off.
   * - R44
     - The plan moved the phase offset also for the angle of a plateau end,
       which occurs in searches that never restart, so their derotation
       would change.
     - Minor
     - Only tracking steps move the offset, and a trigger clears it. The
       tests outside the burst cases gave the same output lines as before.
     - ``make test`` (every test that passed before).
   * - R45
     - The SNR class of a restarted search was that of the last summed
       block, and a restarted search sums none.
     - Minor
     - The class is the clean flag of the newest block of the word's
       window.
     - ``make test-sync_burst_long`` (CFO bound at 30 dB).
