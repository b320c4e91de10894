.. ============================================================================
.. mutants.rst
.. Mutant campaign of the unit tests
.. ============================================================================

========================================
Kinsale-OFDM receiver: mutant campaign
========================================

1. Design
=========

The mutants are deliberate test bugs. Each one is a one-line fault in the
RTL of a unit, applied to a copy of the repository and run against the unit
test that is expected to catch it. No mutant is ever written into the
repository, and no RTL parameter or define selects one. The campaign needs
only the unit tests, so it does not wait for the top level.

The table ``dv/mutants/mutants.csv`` holds one row per mutant with its unit,
file, line, operator, old text, new text, test and result. A row is
committed before its mutant is first run. It leaves the table only if its
mutant does not build or its line is gone, and a later draw only adds rows.
The rows of a unit take part in ``make mutants`` once the unit is listed in
``dv/mutants/enabled.txt``, which happens in the change in which its own
tests first pass.

The files are listed below.

.. list-table:: Files
   :header-rows: 1
   :widths: 32 68

   * - File
     - Contents
   * - ``dv/mutants/draw.py``
     - Draw of the lines and their faults, and relocation of moved lines
   * - ``dv/mutants/mutants.csv``
     - Mutant table
   * - ``dv/mutants/enabled.txt``
     - Units whose rows run in ``make mutants``
   * - ``dv/mutants/run.py``
     - Runner of the table against the unit tests, and of the proofs
   * - ``dv/mutants/eqy/``
     - eqy files of the equivalent mutants, with their harnesses
   * - ``dv/mutants/unit.mk``
     - ``mutants`` and ``mutant-proofs`` targets

2. Draw
=======

``draw.py`` takes the logic lines of the units in ``rtl/<unit>/*.sv``. Lines
in comments, declarations, assertions and ```ifndef SYNTHESIS`` blocks are
left out, and so are reset tests, loop headers, parameter connections and
lines with strings. The candidate lines are shuffled once by ``shuf`` with a
random source made from the seed ``kinsale``, so the same RTL always gives
the same draw. They are taken in that order with at most three rows a unit,
until half of the table is control logic and half is data path. A line is
control logic when it holds a condition or a name of a handshake, count,
state, address, request or mode.

Each line gets the first operator of the list below that applies outside
its assignment target and its index expressions, at the first place where
it applies.

.. list-table:: Operators, in the order tried
   :header-rows: 1
   :widths: 30 35 35

   * - Operator
     - Old
     - New
   * - ``eq-to-ne``, ``ne-to-eq``
     - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``le-to-lt``, ``ge-to-gt``
     - ``<=``, ``>=``
     - ``<``, ``>``
   * - ``lt-to-le``, ``gt-to-ge``
     - ``<``, ``>``
     - ``<=``, ``>=``
   * - ``and-to-or``, ``or-to-and``
     - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``bitand-to-bitor``, ``bitor-to-bitand``
     - ``&``, ``|``
     - ``|``, ``&``
   * - ``plus-to-minus``, ``minus-to-plus``
     - ``+``, ``-``
     - ``-``, ``+``
   * - ``one-to-zero``, ``zero-to-one``
     - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - ``not-dropped``, ``invert-dropped``
     - ``!``, ``~``
     - removed

A unit whose RTL grows after the first draw gets rows of its own with
``draw.py --unit <unit> --count <n>``, which draws only from that unit,
lifts the cap and splits the new rows evenly between control and data.

When RTL above a row changes, ``draw.py --relocate`` moves the row to the
one line of its file that still holds the old text, and drops the row if no
line or more than one line does.

3. Runs
=======

``make mutants`` runs ``dv/mutants/run.py`` on the rows of the enabled
units, four at a time. Each test that the rows name first runs once on an
unchanged copy, and a failure there fails the target, because no mutant of
that test could then be judged. For each row the runner copies the
``Makefile``, ``rtl``, ``dv``, ``tools``, ``lint``, ``sw`` and
``doc/regmap.yaml`` to ``build/mutants/<id>``, puts the new text on the
row's line, checks with slang that both receiver builds still elaborate, and
runs ``make test-<test>`` in the copy. It prints one line per mutant and the
number killed and survived. The outcomes are given below.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 18 82

   * - Outcome
     - Meaning
   * - killed
     - The test failed on a check, an assertion or its cycle watchdog
   * - survived
     - The test passed
   * - timeout
     - The wall-clock limit of 120 s stopped the test. This is no kill and
       counts as a survivor.
   * - no-build
     - The copy does not elaborate. This is no kill, and the row leaves the
       table.
   * - line gone
     - The row's line no longer holds the old text. This is no kill, and the
       row is relocated or leaves the table.

The target fails unless every mutant is killed, or survives and is marked
``equivalent`` or ``waived`` in the table. At most two rows may be waived,
each with its reason in the table. The 42 rows run in about three minutes with two jobs.

4. Equivalence proofs
=====================

A survivor that no test can kill is proved equivalent with eqy.
``make mutant-proofs`` runs the rows marked ``equivalent`` and proves each
survivor again with ``dv/mutants/eqy/<id>.eqy``. The RTL (gold) and the
mutant (gate) are copied side by side to ``build/mutants/<id>-eqy``, and
``gold.f`` and ``gate.f`` list their files. Assertions are left out of both.
The proofs are not part of CI because they take from one to about twelve
minutes each, most of it in the partitions of the multipliers.

A mutant that changes a reset value is equivalent only from reset. Its
proof reads a harness that holds the unit in reset for its first cycle
(``derot_framer_from_reset.sv``), and
the registers that differ, with the signals decoded from them, are left
unmatched. They are then compared over time by ABC's PDR engine through sby
instead of cycle by cycle. The harness ties ``clk_core`` of the framer to
``clk``, so these proofs cover the ungated core clock.

A proof was checked against a planted difference before it was relied on:
the framer proof fails when the start request also resets to one, and the
interpolator proof fails when the shift comparison is inverted.

5. Results
==========

Of the 50 rows, 42 are killed, 7 are proved equivalent and 1 is waived.
The first draw gave three rows to each unit except the register block, which
drew none. M32 to M39 come from a draw of eight rows from the front end
after its loops were added, and M40 to M43 from a draw of four after the
loops were changed for the review. M44 replaces M14, whose line the
estimator redesign removed. M45 to M52 are eight rows drawn with the rules
of ``draw.py`` (the same random source, operators and kinds, four control
and four data rows) from the lines that the estimate checks added to the
estimator's top, solve and writer. The rows are listed below, with the file
under ``rtl/<unit>/`` and the test as the name after ``make test-``.

.. list-table:: Mutants
   :header-rows: 1
   :widths: 6 11 19 25 25 10 8

   * - Id
     - Unit
     - File and line
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``front_end``
     - ``ks_front_end.sv:71``
     - ``rounded = rounded_t'((value + HALF - sum_t'(value[SUM_W-1])) >>> FRAC_W);``
     - ``rounded = rounded_t'((value - HALF - sum_t'(value[SUM_W-1])) >>> FRAC_W);``
     - ``front_end``
     - killed
   * - M02
     - ``front_end``
     - ``ks_front_end_energy.sv:121``
     - ``+ half_t'(square_i_q[2*h+1]) + half_t'(square_q_q[2*h+1]);``
     - ``- half_t'(square_i_q[2*h+1]) + half_t'(square_q_q[2*h+1]);``
     - ``front_end``
     - killed
   * - M03
     - ``front_end``
     - ``ks_front_end_energy.sv:173``
     - ``block_beat_q <= block_beat_q + 1'b1;``
     - ``block_beat_q <= block_beat_q - 1'b1;``
     - ``front_end``
     - killed
   * - M04
     - ``sync``
     - ``ks_sync.sv:150``
     - ``valid_q    <= 1'b0;``
     - ``valid_q    <= 1'b1;``
     - ``sync_random_state``
     - killed
   * - M05
     - ``sync``
     - ``ks_sync.sv:682``
     - ``if (xcorr_valid && xcorr_warm_q != XWARM_W'(XCORR_WARM)) begin``
     - ``if (xcorr_valid && xcorr_warm_q == XWARM_W'(XCORR_WARM)) begin``
     - ``sync_random_state``
     - killed
   * - M06
     - ``sync``
     - ``ks_sync.sv:638``
     - ``holdoff_end_q <= peak_det.start + TIME_W'(symbol_len);``
     - ``holdoff_end_q <= peak_det.start - TIME_W'(symbol_len);``
     - ``sync_random_state``
     - killed
   * - M07
     - ``derot_framer``
     - ``ks_derot_framer.sv:67``
     - ``stop_request_q  <= 1'b0;``
     - ``stop_request_q  <= 1'b1;``
     - ``derot_framer``
     - equivalent
   * - M09
     - ``derot_framer``
     - ``ks_derot_framer_ctrl.sv:201``
     - ``nsym_known_q  <= 1'b0;``
     - ``nsym_known_q  <= 1'b1;``
     - ``derot_framer``
     - equivalent
   * - M10
     - ``fft``
     - ``ks_fft_stage.sv:106``
     - ``butterfly_q <= 1'b0;``
     - ``butterfly_q <= 1'b1;``
     - ``fft``
     - killed
   * - M11
     - ``fft``
     - ``ks_fft_stage.sv:187``
     - ``difference[l][1] = stored[l][1] - hold_q[l][1];``
     - ``difference[l][1] = stored[l][1] + hold_q[l][1];``
     - ``fft``
     - killed
   * - M12
     - ``fft``
     - ``ks_fft_twiddle.sv:251``
     - ``bias  = (sum_t'(1) <<< (shift - 1)) - sum_t'(1) + sum_t'(value[shift]);``
     - ``bias  = (sum_t'(1) <<< (shift - 1)) - sum_t'(1) - sum_t'(value[shift]);``
     - ``fft``
     - killed
   * - M13
     - ``joint_est``
     - ``ks_joint_est_feed.sv:80``
     - ``slot <= slot + 1'b1;``
     - ``slot <= slot - 1'b1;``
     - ``joint_est``
     - killed
   * - M15
     - ``joint_est``
     - ``ks_joint_est_power.sv:41``
     - ``assign idle = ~|valid_q & ~in_valid;``
     - ``assign idle = ~|valid_q | ~in_valid;``
     - ``joint_est``
     - equivalent
   * - M16
     - ``cpe_interp``
     - ``ks_cpe_interp_front.sv:81``
     - ``assign held        = {1'b0, in_flight} + {1'b0, queued};``
     - ``assign held        = {1'b0, in_flight} - {1'b0, queued};``
     - ``cpe_interp_nobuf``
     - killed
   * - M17
     - ``cpe_interp``
     - ``ks_cpe_interp_front.sv:286``
     - ``shift_q  <= leading > POS_W'(VEC_TOP) ? leading - POS_W'(VEC_TOP) : '0;``
     - ``shift_q  <= leading >= POS_W'(VEC_TOP) ? leading - POS_W'(VEC_TOP) : '0;``
     - ``cpe_interp_nobuf``
     - equivalent
   * - M18
     - ``cpe_interp``
     - ``ks_cpe_interp_track.sv:151``
     - ``assign issue         = job_valid && job_ready;``
     - ``assign issue         = job_valid || job_ready;``
     - ``cpe_interp_nobuf``
     - killed
   * - M19
     - ``pn_eq``
     - ``ks_pn_eq_datapath.sv:140``
     - ``prod_q_q[l][t] <= comp2_q[t].i * window_q[l+t].q - comp2_q[t].q * window_q[l+t].i;``
     - ``prod_q_q[l][t] <= comp2_q[t].i * window_q[l+t].q + comp2_q[t].q * window_q[l+t].i;``
     - ``pn_eq_deconv``
     - killed
   * - M20
     - ``pn_eq``
     - ``ks_pn_eq_pass.sv:196``
     - ``4'd6:    slot_last = SLOT_W'(STORE_BINS / 64 - 1);``
     - ``4'd6:    slot_last = SLOT_W'(STORE_BINS / 64 + 1);``
     - ``pn_eq_wrap``
     - killed
   * - M21
     - ``pn_eq``
     - ``ks_pn_eq_pass.sv:272``
     - ``assign pend_reads = pend_valid && (!act_valid || finishing);``
     - ``assign pend_reads = pend_valid || (!act_valid || finishing);``
     - ``pn_eq_deconv``
     - killed
   * - M22
     - ``demapper``
     - ``ks_demapper_lane.sv:121``
     - ``level_one                       = own_bit != 0 ? own_level : other_level;``
     - ``level_one                       = own_bit == 0 ? own_level : other_level;``
     - ``demapper_llr``
     - killed
   * - M23
     - ``demapper``
     - ``ks_demapper_pack.sv:86``
     - ``emit                       = 1'b0;``
     - ``emit                       = 1'b1;``
     - ``demapper_llr``
     - killed
   * - M24
     - ``demapper``
     - ``ks_demapper_reader.sv:133``
     - ``abort_taken      = 1'b0;``
     - ``abort_taken      = 1'b1;``
     - ``demapper_admission``
     - killed
   * - M25
     - ``header_dec``
     - ``ks_header_dec.sv:102``
     - ``crc_calc = {crc_calc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);``
     - ``crc_calc = {crc_calc[CRC_W-2:0], 1'b1} ^ (feedback ? CRC_POLY : '0);``
     - ``header_dec``
     - killed
   * - M26
     - ``header_dec``
     - ``ks_header_dec_viterbi.sv:166``
     - ``branch[3] <= branch_t'(soft_a) + branch_t'(soft_b);``
     - ``branch[3] <= branch_t'(soft_a) - branch_t'(soft_b);``
     - ``header_dec``
     - killed
   * - M27
     - ``header_dec``
     - ``ks_header_dec_viterbi.sv:212``
     - ``if (load && decoder_state == DECODER_IDLE) begin``
     - ``if (load && decoder_state != DECODER_IDLE) begin``
     - ``header_dec``
     - killed
   * - M28
     - ``sequencer``
     - ``ks_sequencer.sv:410``
     - ``start_pending    <= 1'b0;``
     - ``start_pending    <= 1'b1;``
     - ``sequencer``
     - killed
   * - M29
     - ``sequencer``
     - ``ks_sequencer.sv:439``
     - ``if (frame_stop && stop_for_owner) owner_stop_seen <= 1'b1;``
     - ``if (frame_stop || stop_for_owner) owner_stop_seen <= 1'b1;``
     - ``sequencer``
     - waived
   * - M30
     - ``sequencer``
     - ``ks_sequencer_context.sv:389``
     - ``held_valid <= quality_hit && header_hit;``
     - ``held_valid <= quality_hit || header_hit;``
     - ``sequencer``
     - killed
   * - M31
     - ``derot_framer``
     - ``ks_derot_framer_ctrl.sv:90``
     - ``nsym_taken_q  <= 1'b0;``
     - ``nsym_taken_q  <= 1'b1;``
     - ``derot_framer``
     - equivalent
   * - M32
     - ``front_end``
     - ``ks_front_end.sv:109``
     - ``valid_in_q <= 1'b0;``
     - ``valid_in_q <= 1'b1;``
     - ``front_end``
     - killed
   * - M33
     - ``front_end``
     - ``ks_front_end.sv:194``
     - ``+ residual_t'(q_dc_q[2]) + residual_t'(q_dc_q[3]);``
     - ``- residual_t'(q_dc_q[2]) + residual_t'(q_dc_q[3]);``
     - ``front_end_loops``
     - killed
   * - M34
     - ``front_end``
     - ``ks_front_end_agc.sv:118``
     - ``return mantissa_t'({value, {MANTISSA_BITS{1'b0}}} >> position);``
     - ``return mantissa_t'({value, {MANTISSA_BITS{1'b1}}} >> position);``
     - ``front_end_agc``
     - killed
   * - M35
     - ``front_end``
     - ``ks_front_end_agc.sv:196``
     - ``if (level_valid_q && !kill) last_level_q <= level_q;``
     - ``if (level_valid_q || !kill) last_level_q <= level_q;``
     - ``front_end_agc``
     - killed
   * - M36
     - ``front_end``
     - ``ks_front_end_agc.sv:265``
     - ``assign framing_end = framing_q && !framing && owned_q;``
     - ``assign framing_end = framing_q || !framing && owned_q;``
     - ``front_end_loops``
     - killed
   * - M37
     - ``front_end``
     - ``ks_front_end_agc.sv:351``
     - ``settle_stamp_q <= -TIME_W'(REFRESH_BACK);``
     - ``settle_stamp_q <= +TIME_W'(REFRESH_BACK);``
     - ``front_end``
     - killed
   * - M38
     - ``front_end``
     - ``ks_front_end_agc.sv:381``
     - ``if (state_q != AGC_FROZEN || state_next != AGC_FROZEN) loss_count_q <= '0;``
     - ``if (state_q == AGC_FROZEN || state_next != AGC_FROZEN) loss_count_q <= '0;``
     - ``front_end_loops``
     - killed
   * - M39
     - ``front_end``
     - ``ks_front_end_dc.sv:49``
     - ``if (next < ESTIMATE_MIN) return ESTIMATE_MIN;``
     - ``if (next <= ESTIMATE_MIN) return ESTIMATE_MIN;``
     - ``front_end_loops``
     - equivalent
   * - M40
     - ``front_end``
     - ``ks_front_end_agc.sv:304``
     - ``gain_next  = clamp_gain(gain_sum_t'(gain_q) - gain_sum_t'(clip_amount));``
     - ``gain_next  = clamp_gain(gain_sum_t'(gain_q) + gain_sum_t'(clip_amount));``
     - ``front_end_loops``
     - killed
   * - M41
     - ``front_end``
     - ``ks_front_end_agc.sv:436``
     - ``hold_valid_q <= 1'b1;``
     - ``hold_valid_q <= 1'b0;``
     - ``front_end_loops``
     - killed
   * - M42
     - ``front_end``
     - ``ks_front_end_dc.sv:72``
     - ``assign sum_q = current_q_q + (in_valid ? block_t'(residual_q) : '0);``
     - ``assign sum_q = current_q_q - (in_valid ? block_t'(residual_q) : '0);``
     - ``front_end_loops``
     - killed
   * - M43
     - ``front_end``
     - ``ks_front_end_energy.sv:126``
     - ``+ SPLIT_W'(square_q_q[3]);``
     - ``- SPLIT_W'(square_q_q[3]);``
     - ``front_end_loops``
     - killed
   * - M44
     - ``joint_est``
     - ``ks_joint_est_solve.sv:642``
     - ``else if (issue) pc <= pc + 1'b1;``
     - ``else if (issue) pc <= pc - 1'b1;``
     - ``joint_est``
     - killed
   * - M45
     - ``joint_est``
     - ``ks_joint_est.sv:239``
     - ``symbol_weak <= lag[0].re < (G_W'(SYMBOL_FLOOR) <<< (G_FRAC + 32'(log2n_q)));``
     - ``symbol_weak <= lag[0].re <= (G_W'(SYMBOL_FLOOR) <<< (G_FRAC + 32'(log2n_q)));``
     - ``joint_est_checks``
     - killed
   * - M46
     - ``joint_est``
     - ``ks_joint_est_solve.sv:393``
     - ``return pivot <= 0 || pivot < limit;``
     - ``return pivot < 0 || pivot < limit;``
     - ``joint_est_checks``
     - killed
   * - M47
     - ``joint_est``
     - ``ks_joint_est_solve.sv:845``
     - ``if (qhalf == 2'd1) begin``
     - ``if (qhalf != 2'd1) begin``
     - ``joint_est_solve``
     - killed
   * - M48
     - ``joint_est``
     - ``ks_joint_est_solve.sv:892``
     - ``if (rounded > REG_W'(PBAR_MAX)) return PBAR_MAX;``
     - ``if (rounded >= REG_W'(PBAR_MAX)) return PBAR_MAX;``
     - ``joint_est_solve``
     - equivalent
   * - M49
     - ``joint_est``
     - ``ks_joint_est_solve.sv:899``
     - ``|| value.im == PBAR_MIN;``
     - ``|| value.im != PBAR_MIN;``
     - ``joint_est_solve``
     - killed
   * - M50
     - ``joint_est``
     - ``ks_joint_est_solve.sv:928``
     - ``bounded = 1'b0;``
     - ``bounded = 1'b1;``
     - ``joint_est_solve``
     - killed
   * - M51
     - ``joint_est``
     - ``ks_joint_est_solve.sv:934``
     - ``assign fallback = ill_posed[0] || bounded;``
     - ``assign fallback = ill_posed[0] && bounded;``
     - ``joint_est_solve``
     - killed
   * - M52
     - ``joint_est``
     - ``ks_joint_est_writer.sv:540``
     - ``inv_wr.est.failed   <= symbol_weak || channel_weak;``
     - ``inv_wr.est.failed   <= symbol_weak && channel_weak;``
     - ``joint_est_checks``
     - killed


6. Survivors
============

The first run of the 30 drawn rows killed 20. Nine mutants survived and one
(M08) ran into the wall-clock limit. Each was handled as given below.

.. list-table:: Survivors of the first run
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Handling
   * - M04
     - New case in ``tb_sync``. The same long training is played from the
       first cycle after a reset and right after ``rx_enable`` rises, and
       the first false alarm must come equally late. A valid flag that
       resets high adds a beat of zeros to the warm-up after reset.
   * - M06
     - New case in ``tb_sync``. A training burst 10 dB over the packet,
       inside its full-pilot symbol and after the detection, must raise
       nothing, because triggers are held off until ``det.start + N + C``.
   * - M07
     - Proved equivalent. A stop pending from reset reaches a framer that
       is idle and stays idle, and a start pending in the same cycle wins.
   * - M08
     - A cycle watchdog was added to ``tb_derot_framer``, which then killed
       the mutant. The framer's delay line was rewritten afterwards, so the
       row's line is gone and it left the table. M31 was drawn in its place.
   * - M09
     - Proved equivalent. The count flag is read only while the timeline
       runs, and every start clears it.
   * - M12
     - New check in ``tb_fft``. Every sum of the four twiddle ranks is
       rounded to nearest, ties to even, and compared bit for bit, because
       the NumPy comparison allows a few LSBs.
   * - M14
     - Proved equivalent on the first Gram unit. The tap energy later moved
       to the shared multipliers and the completion flag is now formed from
       the last tap write, so the row's line is gone and it left the table.
       M44 was drawn in its place and is killed.
   * - M15
     - Proved equivalent on the lag outputs. The idle flag of
       ``ks_joint_est_power`` reaches only the assertion
       ``a_capture_after_power`` of ``ks_joint_est``, so no test can see
       the change.
   * - M17
     - Proved equivalent. When the leading one sits at ``VEC_TOP`` both
       forms give a shift of zero.
   * - M29
     - Waived. The stop of a replaced packet is then also taken as a stop
       of the packet that replaces it. This matters only if ``framing``
       falls before the new packet is seen, which happens only when the
       framer drops the replacing start as late. The framer's assertion
       ``a_first_window_in_time`` forbids that, so no legal run shows the
       mutant.

M31 was drawn after the first run and survived. It is proved equivalent,
because a count pending from reset is taken while the framer is idle, and
every start clears it.

Of the front-end rows M32 to M39, M34, M35 and M39 survived their first run.
M34 fills the mantissa of a window power under 32 with ones and M35 keeps the
level of a measurement that a clip step stopped. Both were killed by
``tb_front_end_agc``, which compares the level and the step of 1,761
measurements bit for bit with the integer model, every power under 64
among them, and stops measurements in flight. M39 is proved equivalent,
because the clamp returns ``ESTIMATE_MIN`` either way when the sum equals
it. Its proof fails when the clamp returns one more.

Of the rows M45 to M52 of the estimate checks, M48 survived its first run.
It is proved equivalent, because a rounded component equal to the largest
value of the format returns that value either way. The changed line feeds
only the outputs ``pbar`` and ``fallback`` of the solve, so its proof turns
every register of the solve into a free input and compares those two
outputs, in about 30 s. It fails when the comparison is moved one value
lower.
