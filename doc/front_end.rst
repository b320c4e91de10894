.. ============================================================================
.. front_end.rst
.. Front end: correction, time stamps and energy detector
.. ============================================================================

===================================
Kinsale-OFDM receiver: front end
===================================

1. Design
=========

``ks_front_end`` takes each accepted ADC beat, removes the DC offset of both
components, corrects the IQ imbalance of the Q component and passes the beat
on with its time stamp after a fixed latency. An energy detector on the
corrected samples drives the wake level of the synchronizer and the
power-step pulse of the sequencer. The unit runs on ``clk``, never stalls and
holds no RAM. It serves both builds.

The datapath is a five-stage pipeline: input register, DC removal, the two
correction products, their sum and the rounding stage. A beat accepted in
cycle ``t`` leaves in cycle ``t + 5``. The adaptive DC, IQ and gain loops are
not built yet. They will adjust the settings inside this pipeline and freeze
on ``locked``, which today only holds the step reference of the energy
detector.

2. Ports
========

The ports are those of the instance in ``ks_ofdm_rx``.

.. list-table:: Ports
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Function
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronized reset
   * - ``in_valid``
     - in
     - Accepted ADC beat (``s_axis_tvalid`` and ``s_axis_tready``)
   * - ``in_data``
     - in
     - Four ``adc_sample_t`` lanes, lane 0 earliest, I in the low half
   * - ``fe_set``
     - in
     - DC offsets and IQ correction (the gain word goes to ``rf_gain``)
   * - ``sync_set``
     - in
     - ``energy_thresh`` and ``step_thresh``
   * - ``locked``
     - in
     - High from a packet's allocation to its header result (Section 4)
   * - ``out_valid``, ``out_beat``
     - out
     - Corrected beat with its time stamp
   * - ``energy_wake``
     - out
     - Level, windowed power above the wake threshold
   * - ``power_step``
     - out
     - One-cycle pulse on a rise of the windowed power

3. Correction
=============

Each lane is corrected with the register fields below, in ADC LSBs.

.. list-table:: Correction settings
   :header-rows: 1
   :widths: 18 16 66

   * - Field
     - Format
     - Meaning
   * - ``dc_i``, ``dc_q``
     - 12-bit signed
     - Offsets subtracted from I and Q
   * - ``iq_gain``
     - Q2.14 signed
     - Gain of the Q branch, 16384 is unity
   * - ``iq_phase``
     - Q1.15 signed
     - Share of I added into Q, 32768 would be one

With ``I' = I - dc_i`` and ``Q'' = Q - dc_q`` the outputs are::

    out.i = I'
    out.q = sat14(round((iq_gain * Q'' + iq_phase * I' / 2) / 2^14))

The division is exact until the rounding, which is to the nearest integer
with halves away from zero, and ``sat14`` limits the result to -8192 and
+8191. ``I'`` is never saturated because it lies within +-4095.

``out_beat.time_stamp`` is the number of samples accepted before lane 0 of
the beat since reset, so it advances by four per beat and wraps at ``2^32``.

4. Energy detector
==================

The detector works on the corrected output samples. After every output beat
``k`` it forms the power ``W(k)``, the sum of ``I^2 + Q^2`` over the 64 samples
of the last 16 beats. Counting beats from reset, the beats 16m to 16m + 15
make block ``m``, and ``B(m)`` is ``W`` at the last beat of the block. The
running reference ``R(k)`` is the power of the block before the newest block
that is complete before beat ``k``, so it is at least 64 samples older than
the window of ``W(k)``, and zero until two blocks are complete.

While a packet is locked the reference is held instead. ``locked`` is read in
the cycle before the outputs of a beat change. The first beat ``k0`` that sees
it high captures ``W(k0)``, and every later beat uses ``R(k) = W(k0)`` until
``locked`` is seen low in any cycle. The running reference returns at the
next block end after that. A step during a lock is therefore a rise by the
step ratio over the packet's own power at its lock, which the packet's
block-to-block variation does not reach, while a new and stronger signal
does.

The outputs follow the rules below, with every product exact.

.. list-table:: Detector rules
   :header-rows: 1
   :widths: 20 80

   * - Output
     - Rule
   * - ``energy_wake``
     - ``W(k) > 64 * energy_thresh``, that is a mean power above
       ``energy_thresh`` in LSB^2
   * - step level
     - ``energy_wake`` and ``256 * W(k) > step_thresh * R(k)``, that is a power
       above ``step_thresh / 256`` times the reference (``step_thresh`` is
       Q8.8, 1024 is 6 dB)
   * - ``power_step``
     - Step level at beat ``k`` and not at the beat before

Both outputs change five cycles after the output beat that completes the
window (``out_valid`` in cycle ``t`` gives ``energy_wake`` in cycle ``t + 5``),
and ``power_step`` is low in every other cycle. The running reference makes
every rise of the step ratio within 192 samples a step, which includes the
start of every packet that arrives over the noise floor with that ratio. The
synchronizer ignores such a step during the first 256 samples of a search,
and the sequencer uses a step during a lock to end a packet whose header is
still pending. A packet's own 64-sample blocks vary by several dB, so a
running reference would end a packet on the recovery after a low block.

5. Verification
===============

``make test-front_end`` runs ``tb_front_end``, which compares every output
sample and time stamp with an integer model of Section 3 and every
``energy_wake`` and ``power_step`` value with a model of Section 4. The
stimulus covers identity settings, every corner of the offsets and
coefficients (both saturation limits), rounding ties on both signs, 20,000
random beats with random settings and input gaps, noise bursts at several
step ratios, a signal with a 9 dB dip and a stronger signal after it, once
unlocked and once locked (the recovery must give a step only unlocked), and a
reset in mid-traffic followed by a beat in the first cycle after it. The correction settings change only while the pipeline is empty.

``make test-front_end_random_state`` runs the same testbench with every register
of ``ks_front_end`` starting from a random value before reset.
