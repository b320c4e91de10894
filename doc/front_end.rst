.. ============================================================================
.. front_end.rst
.. Front end: correction, loops and energy detector
.. ============================================================================

===================================
Kinsale-OFDM receiver: front end
===================================

1. Design
=========

``ks_front_end`` takes each accepted ADC beat, removes the DC offset of both
components, corrects the IQ imbalance of the Q component and passes the beat
on with its time stamp after a fixed latency. Three loops adjust the
correction and the receive gain: a DC-offset loop, a blind IQ estimate and a
digital AGC that drives ``rf_gain``. An energy detector on the corrected
samples drives the wake level of the synchronizer and the power-step pulse of
the sequencer. The unit runs on ``clk``, never stalls and holds no RAM. It
serves both builds.

The unit holds the modules below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``ks_front_end``
     - Correction pipeline, time stamps, clip flag, loop wiring
   * - ``ks_front_end_energy``
     - Windowed power, wake level, power steps
   * - ``ks_front_end_control``
     - Sample classes, 256-sample blocks and the packet freeze
   * - ``ks_front_end_dc``
     - DC-offset loop
   * - ``ks_front_end_iq``
     - Blind IQ estimate
   * - ``ks_front_end_agc``
     - Power in dB, gain steps, settle timer, gain word

The datapath is a five-stage pipeline: input register, DC removal, the two
correction products, their sum and the rounding stage. A beat accepted in
cycle ``t`` leaves in cycle ``t + 5``. Every loop resets disabled, and a
disabled loop applies its register value (``FE_DC``, ``FE_IQ``,
``FE_GAIN``) exactly as before the loops were added.

The sample path, the energy detector, the block accumulators of the DC and
IQ loops and the AGC's gain, settle and fresh-window state act on idle noise
in every cycle and stay on ``clk``, except for the energy detector's
histories, which have a clock gate on every row (Section 4). The registers that load at most a few
times per block run on ``clk_loop``, the output of one clock gate enabled by
``loop_en``, the OR of the three terms below. ``test_mode`` holds the gate
open.

.. list-table:: Loop clock domain
   :header-rows: 1
   :widths: 30 34 36

   * - Module
     - Registers
     - Enable term
   * - ``ks_front_end_dc``
     - Held block sums, estimates
     - A held load (block end with ``dc_load``), a commit of an enabled and
       unfrozen loop, or a disabled loop whose estimate differs from
       ``FE_DC``
   * - ``ks_front_end_iq``
     - Held block sums, block weight, scaled sums, window sums, block
       count, update steps, pending and applied values
     - A held load and the two cycles after it, a take or an update step of
       an enabled and unfrozen estimate, a stopped or frozen estimate whose
       window is not empty, or a disabled estimate whose values differ from
       ``FE_IQ``
   * - ``ks_front_end_agc``
     - Level pipeline, last level, hold level
     - A measurement or its two following stages, a frozen word, or a hold
       level still marked valid

Each term is high in every cycle in which one of its registers would load,
so the gated unit gives the same outputs as the ungated one in every cycle.
The two flags that follow a held load of the IQ estimate are set in reset,
so that the weight and the scaled sums load in the two cycles after it as
they would on ``clk``. While listening with the loops enabled and settled,
the gate is open for a few cycles per block of 64 beats. The energy
detector's step reference and block power (76 registers, loaded every 16
beats) and the control's data start (32 registers, loaded per detection)
are left on ``clk``, because their saving is under a tenth of a milliwatt
each. The accumulators of a disabled loop are not gated either, because
the first commit after the loop is enabled reads a block summed before.

Synthesis alone at the slow corner (``make synth-front_end``) gives 40,536
cells, of which 3,744 are registers and 33 are clock gates
(``sg13g2_slgcp_1``, the loop gate and one per history row), in
537,178 um2, and meets 96 MHz with 0.19 ns of slack by the layout estimate.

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
   * - ``test_mode``
     - in
     - Holds the loop clock gate open
   * - ``in_valid``
     - in
     - Accepted ADC beat (``s_axis_tvalid`` and ``s_axis_tready``)
   * - ``in_data``
     - in
     - Four ``adc_sample_t`` lanes, lane 0 earliest, I in the low half
   * - ``fe_set``
     - in
     - Correction values, gain word and the loop settings
   * - ``sync_set``
     - in
     - ``energy_thresh`` and ``step_thresh``
   * - ``static_set``, ``two_fp``
     - in
     - ``N``, ``C`` and the full-pilot count, for the header start
   * - ``locked``
     - in
     - High from a packet's allocation to its header result
   * - ``framing``
     - in
     - High while the framer cuts a packet
   * - ``det_valid``, ``det_start``
     - in
     - Confirmation pulse and the time stamp of the first full-pilot body
       sample
   * - ``searching``, ``false_alarm``
     - in
     - Synchronizer search level and false-alarm pulse
   * - ``det_dropped``
     - in
     - Sequencer pulse for a detection that was dropped or missed
   * - ``out_valid``, ``out_beat``
     - out
     - Corrected beat with its time stamp
   * - ``energy_wake``
     - out
     - Level, windowed power about its mean above the wake threshold
   * - ``power_step``
     - out
     - One-cycle pulse on a rise of the windowed power, never caused by a
       change of ``rf_gain`` (Section 4)
   * - ``rf_gain``
     - out
     - Gain word to the RF front end
   * - ``settle_stamp``
     - out
     - Time stamp of the first sample after the settle of the last change
       of ``rf_gain``
   * - ``fe_status``
     - out
     - Applied DC and IQ values, AGC state and last level, for readback

3. Correction
=============

Each lane is corrected with the applied values below, in ADC LSBs. With a
loop disabled they are the register fields of the same name.

.. list-table:: Correction values
   :header-rows: 1
   :widths: 18 16 66

   * - Value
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
+8191. ``I'`` is never saturated because it lies within +-4095. Each product
is formed at the widths of its operands (16 by 13 bits).

``out_beat.time_stamp`` is the number of samples accepted before lane 0 of
the beat since reset, so it advances by four per beat and wraps at ``2^32``.

4. Energy detector
==================

The detector works on the corrected output samples. After every output beat
``k`` it forms the power ``W(k)``, the sum of ``I^2 + Q^2`` over the 64
samples of the last 16 beats, and the sums ``S_i(k)`` and ``S_q(k)`` of
``I`` and ``Q`` over the same samples. The spread
``V(k) = 64 W(k) - S_i(k)^2 - S_q(k)^2`` is 4096 times the power of the
window about its own mean. Counting beats from reset, the beats 16m to
16m + 15 make block ``m``, and ``B(m)`` is ``W`` at the last beat of the
block. The running reference ``R(k)`` is the power of the block before the
newest block that is complete before beat ``k``, so it is at least 64
samples older than the window of ``W(k)``, and zero until two blocks are
complete.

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
     - ``V(k) > 4096 * energy_thresh``, that is a power about the window
       mean above ``energy_thresh`` in LSB^2
   * - step level
     - ``energy_wake`` and ``256 * W(k) > step_thresh * R(k)``, that is a power
       above ``step_thresh / 256`` times the reference (``step_thresh`` is
       Q8.8, 1024 is 6 dB)
   * - ``power_step``
     - Step level at beat ``k`` and not at the beat before, unless the beat
       is masked

The wake level ignores the window mean, so a DC offset that the DC loop has
not yet removed wakes neither the synchronizer nor the AGC. The mean of the
short training costs 0.28 dB of its power. A step of the offset wakes the
detector only while the window straddles it, for at most 16 beats.

A beat is masked while its window reaches back before the settle of the
last change of ``rf_gain``, that is while its time stamp is less than
``settle_stamp + 60``. A masked beat gives no pulse. The first unmasked beat
``k1`` captures ``W(k1)`` as the reference, as a lock does, and the
following 48 beats use ``R(k) = W(k1)``. The running reference returns at the
next block end after that, when it holds only samples taken at the new gain.
A rise that the gain change caused is therefore inside the reference, while
a new signal after the settle gives a step. A lock's reference takes
precedence.

Both outputs change five cycles after the output beat that completes the
window (``out_valid`` in cycle ``t`` gives ``energy_wake`` in cycle ``t + 5``),
and ``power_step`` is low in every other cycle. The running reference makes
every rise of the step ratio within 192 samples a step, which includes the
start of every packet that arrives over the noise floor with that ratio. The
synchronizer ignores such a step during the first 256 samples of a search,
and the sequencer uses a step during a lock to end a packet whose header is
still pending. A packet's own 64-sample blocks vary by several dB, so a
running reference would end a packet on the recovery after a low block.

The last 16 beat powers and the last 16 pairs of beat sums are held in two
register files (``ks_ram_rows``), one clock gate per row, instead of shift
registers, so that idle listening clocks one row of each file per beat. The
files and their row pointers are given in the following table.

.. list-table:: Window histories
   :header-rows: 1
   :widths: 22 18 16 44

   * - File
     - Word
     - Written at
     - Row pointer
   * - ``u_history``
     - Beat power, 30 bits
     - ``valid_beat_q``
     - ``block_beat_q``, the beat count within the block
   * - ``u_mean_history``
     - Beat sums of ``I`` and ``Q``, 2 x 16 bits
     - ``valid_square_q``
     - ``mean_row_q``

Each pointer advances with its file's write, and the row it points at is both
written and read in that cycle. That row holds the beat written 16 beats
before, which is the beat that leaves the window, or zero while fewer than
16 beats have been written since reset. The window sums are therefore the
same as those of a 16-stage shift register in every cycle, with or without
gaps in ``out_valid``. The beat sums are written two stages ahead of the
beat power, and they keep a pointer of their own because delaying them to
the power's stage would take 64 flops against 4.

5. Loop control
===============

5.1 Sample classes
------------------

Every output beat is classed by the conditions below. The DC loop learns
from quiet and offset beats and the IQ estimate from idle and data beats.

.. list-table:: Sample classes
   :header-rows: 1
   :widths: 16 84

   * - Class
     - Condition
   * - Quiet
     - ``searching``, ``locked`` and ``framing`` are low, the AGC is off,
       listening or held by ``AGC_FREEZE``, and the time stamp is at least
       ``settle_stamp + 256``
   * - Idle
     - Quiet, and the window power under the wake level
       (``W <= 64 * energy_thresh``, the mean included)
   * - Offset
     - ``locked`` and ``framing`` low, the AGC as for quiet, settled as for
       quiet, and the window mean above an eighth of the spread
       (``8 (S_i^2 + S_q^2) > V``), whether or not ``searching`` is high
   * - Data
     - The data region is open and the time stamp is at least the data
       start of the confirmed packet

The short training and the full-pilot symbols are in none of these classes.
The chirp of the training has a mean power of 1/15 of its spread, so it is
never an offset beat by itself. The DC loop does not wait for a low wake
level, because an offset that is not yet removed raises the windowed power
itself and would hold the loop off for good. The trigger keeps the training
out of its blocks instead.

The data start is ``det_start + F (N + C) + 16``, with ``F`` the full-pilot
count (``two_fp`` plus one) sampled at ``det_valid``. It skips the header's
prefix and 16 samples more, because the full-pilot symbol's channel tail
reaches ``L - 1`` samples into that prefix and ``det_start`` can be up to 15
samples early. The data region opens at ``det_valid`` and closes at an
unmasked ``power_step``, at the rise of ``searching``, at ``false_alarm``, at
``det_dropped`` and at the fall of ``framing``.

5.2 Blocks and look-ahead
-------------------------

The loops take their statistics in blocks of 64 output beats (256 samples),
aligned so that a block starts at a time stamp whose low eight bits are zero.
A block is clean for a loop when every beat of it is of a class that the loop
accepts. A clean block is held and committed only at the end of the next
block, and only if that block is clean too. The wake level and a trigger
come within 132 samples of the start of the short training, so this
look-ahead of at least 256 samples keeps the training out of every
committed block. A change of the applied IQ correction discards the held and
the current block of the IQ estimate.

5.3 Packet freeze
-----------------

The DC loop freezes at ``det_valid``. The freeze ends at the fall of
``framing`` (the packet's end or an abort), at a ``false_alarm`` while
``framing`` is low, at an
unmasked ``power_step`` and at ``det_dropped``, and while frozen the loop
commits no block. The IQ estimate goes on summing the packet's header and
data blocks, but it applies a new correction only at an idle beat, so never
inside a packet. The AGC has its own freeze, described in Section 8.

6. DC-offset loop
=================

The loop keeps one estimate per rail, ``d``, in units of ``2^-16`` LSB (29
bits signed). For every committed block it adds the block's sum ``S`` of the
DC-removed samples ``I'`` (or ``Q''``) of that rail::

    d = d + S * 2^(7 - SHIFT)

which is a loop gain ``g = 2^-(SHIFT + 1)`` on the block's mean residual. The
applied offset is ``d`` rounded to the nearest integer (halves up) and
saturated to 12 bits. Because a block is committed one block after it ends,
the residual ``e(j)`` of block ``j`` follows
``e(j + 2) = e(j + 1) - g e(j)``. For ``SHIFT`` of 1 and up the error decays
without overshoot by a factor of ``(1 + sqrt(1 - 4g)) / 2`` per block, 0.933
at the reset value (``SHIFT`` 3, a time constant of about 3,900 samples).
``SHIFT`` 0 still converges, with overshoot. In steady state the applied
offset dithers between the two integers around the true offset.

The loop accepts quiet and offset blocks. An offset whose power is above the
wake level makes the synchronizer trigger on its lag-16 autocorrelation, and
the search would keep every block from being quiet. Offset blocks are
therefore taken during a search while the residual power ``|e|^2`` is above
about an eighth of the noise power ``P``. Because every window of a block
must pass, the offset path stops a little above that, but under ``P / 4``,
and the quiet blocks finish the work. The offset path needs about
``ln(|e0| / sqrt(P / 8)) / 0.069`` blocks at ``SHIFT`` 3 from a residual
``e0``, 34 blocks (8,700 samples) for 40/-40 LSB over noise of 24 dB. The
synchronizer can give false alarms on the offset until then. No programming
order is needed.

With ``DC_TRAIN`` set it accepts every block
outside the packet freeze, so it tracks during the short training. The chirp
of the training has a mean of a quarter of its amplitude, so with
``DC_TRAIN`` set the estimate moves towards that component, by ``0.25 A (1 -
(1 - g)^n)`` over ``n`` blocks of training at amplitude ``A``. The bit is
therefore clear at reset.

``DC_FREEZE`` holds ``d``. With ``DC_EN`` clear, ``d`` follows ``FE_DC``,
so enabling the loop starts it from the register value. ``FE_DC_EST`` reads
the applied offsets.

7. Blind IQ estimate
====================

The estimate works on the corrected output, so it is a feedback loop whose
fixed point is an image-free output. Over a window of ``M = 2^(WINDOW+10)``
samples of committed idle and data blocks it sums::

    p_i = sum out.i^2,   p_q = sum out.q^2,   c = sum out.i * out.q

Every committed block enters these sums scaled by ``2^(20 - b)``, with ``b``
the position of the leading one of the block's own ``p_i + p_q`` (arithmetic
shifts, right for ``b > 20``). Each block thus carries the same weight within
a factor of two, whatever its level. Without the scaling a packet block at
the AGC target, about 33 dB over the idle noise, would outweigh every idle
block of the window, and the header and pilot content that repeats in every
packet would set the estimate.

With ``e`` the position of the leading one of ``p_i`` and
``s = max(e - 14, 0)``, the normalized terms are
``D = sat17((p_i - p_q) >> s)`` and ``X = sat17(c >> s)``, with arithmetic
shifts. The update is::

    iq_gain  = sat(iq_gain  + (iq_gain * D) >> (16 + SHIFT))
    iq_phase = sat(iq_phase - X >> SHIFT)

with ``iq_gain`` limited to 0 to 32767 and ``iq_phase`` to 16 bits signed.
The normalization by ``2^(e+1)`` in place of ``p_i`` puts the effective loop
gain between ``2^-(SHIFT+1)`` and ``2^-SHIFT`` of the exact correction, so
every window removes at least that share of the residual gain and phase
error, to first order, and never overshoots. With ``SHIFT`` 0 the image
falls by at least 6 dB per window until the statistics' own noise, about
``1 / sqrt(M)`` in ``c / p_i``, is reached. At the reset window of 65,536
samples that floor is an image near -50 dB.

Packet blocks whose content has a fixed improper part add a bias. Let
``K_p`` of the ``K = M / 256`` blocks of a window come from packets, with
``rho`` the improper part of those blocks (``|sum x^2| / sum |x|^2``).
Because the scaled power of every block lies between ``2^20`` and ``2^21``,
the fixed point moves, to first order, by at most ``2 rho K_p / K`` of unity
in ``iq_gain`` (unity 16384) and in ``iq_phase`` (unity 32768). A balanced
front end stays within ``4 / sqrt(M)`` of the identity while that bias
stays under ``3 / sqrt(M)``, which holds for the packets of
``make test-top-loops-iq-balanced`` (worst error 180 in gain and 608 in
phase against limits of 512 and 1024).

The update is computed at the end of a window, and the new values are
applied at the first idle beat after it. The next window starts after the
apply, with the held and the current block discarded. An apply can still
fall into the first 80 samples of a training, before the wake level rises,
where it changes the correction by one update before any AGC measurement or
coarse CFO block of that packet. The short training is never summed. Its
chirp has ``|sum x^2| / sum |x|^2 = 0.354``, so at 30 dB SNR it would read
as an image near -15 dB, and the full-pilot symbol repeats in every packet,
so its improper part would add up across packets.

``IQ_FREEZE`` holds the applied values and stops the sums. With ``IQ_EN``
clear the applied values follow ``FE_IQ``, and the loop starts from them.
``FE_IQ_EST`` reads the applied values.

8. Digital AGC
==============

8.1 Measurement
---------------

The AGC measures the energy detector's window ``W`` (64 corrected samples,
after DC removal). A window is fresh when all its 16 beats were accepted
after the settle of the last change of ``rf_gain``. The level of ``W`` in
units of 1/16 dB is::

    L = floor(e * 1541 / 32) + T[f] - 289

with ``e`` the position of the leading one of ``W`` and ``f`` the five bits
below it (zero-filled). The table is
``T[f] = round(160 log10(1 + (f + 0.5) / 32))``, and 289 removes the 64
samples of the window, so ``L`` is the mean sample power in 1/16 dB over
1 LSB^2, within 0.15 dB. ``FE_AGC_EST.LEVEL`` reads ``L / 4`` of the last
measurement, limited to 0 to 511.

8.2 Steps
---------

A measurement gives the error ``E = 4 * TARGET - L`` and the step
``floor((E + 8) / 16)`` dB, limited to plus or minus the step's maximum. The
new word is ``rf_gain`` plus the step, limited to 0 to 63. The AGC moves
through the states below.

.. list-table:: AGC states
   :header-rows: 1
   :widths: 14 86

   * - State
     - Action
   * - Off
     - ``AGC_EN`` clear, ``rf_gain`` is ``FE_GAIN.GAIN``
   * - Listen
     - At a fresh window above the wake level (``V > 4096 * energy_thresh``)
       the state becomes coarse, and the window measured is the next one,
       disjoint from the one that woke it
   * - Coarse
     - The first fresh window gives a step of at most ``COARSE_MAX``. A
       nonzero step is applied and the state becomes fine, a zero step
       freezes
   * - Fine
     - The first fresh window gives a step of at most ``FINE_MAX``, which is
       applied if nonzero. The AGC then freezes
   * - Frozen
     - ``rf_gain`` holds until a release

A beat is clipped when one of its ADC components is at -2048 or +2047. In
listen, coarse or fine, two consecutive clipped beats step the word down at
once and the state becomes coarse. Only the settle of a clip step holds
this off, because its beats can still be taken at the old word. Any other
change cannot have caused the clipping, so a packet that arrives during a
release or a measured step is stepped down without waiting. The ``n``-th
clip step without a completed measurement in between is
``CLIP_STEP * 2^(n-1)`` dB, limited to 63, so with ``CLIP_STEP`` of 21 or
more two clip steps cover the whole word range. A single clipped beat, such
as an impulse on the noise, does not leave listen. After every change of
``rf_gain`` the AGC waits ``SETTLE`` accepted beats before a beat counts as
fresh.

8.3 Release
-----------

A frozen AGC is released by the events below, and every release clears
what the freeze has seen. ``AGC_FREEZE`` holds the word and the state and
ignores the events while set.

.. list-table:: Release events
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Result
   * - Unmasked ``power_step`` while ``locked`` is high (the sequencer ends
       a packet whose header is pending)
     - Listen, word kept
   * - Four of the last eight accepted beats clipped
     - Coarse, word stepped down by ``CLIP_STEP``
   * - Fall of ``framing`` after a ``det_valid`` during this freeze (end or
       abort of the packet)
     - Listen, word set to ``FE_GAIN.GAIN``
   * - ``false_alarm``, except in the cycle of a ``det_valid`` and while
       ``locked`` or ``framing`` is high after a ``det_valid`` during this
       freeze
     - Listen, word set to ``FE_GAIN.GAIN``
   * - Signal loss: 16 consecutive windows with ``V <= 4096 * energy_thresh``
       or with ``16 W`` under ``W_hold``, the first fresh window of this
       freeze (12 dB down). In the cycle of a ``det_valid`` and while
       ``locked`` or ``framing`` is high after a ``det_valid`` during this
       freeze, only the second condition counts. The count restarts at every
       ``det_valid``.
     - Listen, word set to ``FE_GAIN.GAIN``
   * - ``searching`` not seen high since the AGC left listen, 288 beats
       (1,152 samples) after it left listen
     - Listen, word set to ``FE_GAIN.GAIN``

A power step while ``locked`` is low is ignored by a frozen AGC. Such a step
is either the packet's own body after a training that an echo weakened,
which the synchronizer ignores as well, or a rise during the data symbols,
where a new word would spoil the packet. A stronger signal during the search
ends the search with ``false_alarm``, and one that clips releases the AGC
through the clip count. An unmasked step in fine returns the AGC to coarse
with the word kept, and a step in listen or coarse is the rise of the packet
being acquired and is ignored.

The releases to ``FE_GAIN.GAIN`` start the next acquisition from the gain
that software set for listening. Software must choose ``FE_GAIN.GAIN`` as
the highest word at which the mean noise power is at least 3 dB under
``energy_thresh``. The power of a 64-sample window of Gaussian noise then
exceeds the wake level with a probability of ``1.7e-10``, against 0.06 at a
margin of 0.8 dB, where the AGC would wake every few windows and the DC and
IQ loops would never see two clean blocks. For a packet 12 dB or more over
the noise at its frozen word, the signal-loss release comes within 168
samples of the packet's last sample, long before a header that is decoded
late ends the framing. It also ends a freeze whose detection was dropped or
missed, because no framing follows such a detection. The release without a
trigger ends a freeze on noise or on a burst that no training follows.

The synchronizer searches for the next packet during the data symbols of
the current one, so a false alarm can come inside a framed packet. Such a
false alarm belongs to the later search, and it ends neither the AGC's nor
the DC loop's freeze of the framed packet, because a new word or offset
would spoil the packet's remaining symbols.

The wake level is not used inside a confirmed packet, because a packet near
it can fall under it there. A packet that wakes the AGC within a few dB of
the wake level takes the word to 63. When ``FE_GAIN.GAIN`` lies within the
noise margin of 63, the noise stays under the wake level at that word, and
the body's windows lie close to the wake level and can stay under it for 16
windows while they stay far above ``W_hold / 16``. Such a packet keeps its
word until the fall of its framing, which trails its last sample by the
framer's delay, or until its header is decoded when that comes later.
Before the confirmation the rule is unchanged, so a training that falls
under the wake level during the search is still released.

8.4 Timing
----------

With an unbroken input stream, ``rf_gain`` changes 2 cycles after the second
of two clipped beats (or the fourth of four in eight while frozen) is
accepted, and 12 cycles after the newest beat of a measured window is
accepted. ``settle_stamp`` is set in the cycle of every change of
``rf_gain``, AGC or register, to the time stamp of the next accepted beat
plus ``4 * SETTLE``. It resets to ``-2^16`` (``0xFFFF0000``), so the first
samples after a reset are neither masked nor held off as unsettled and give
summable coarse-CFO blocks. ``rf_gain`` resets to 0 with ``FE_GAIN``, which
is no change and starts no settle. While no change has happened for ``2^17``
samples, ``settle_stamp`` follows the time stamp minus ``2^16``, so it never
falls a wrapped distance behind.

The worst cases of the short training are listed below, in beats from the
packet's first beat and with ``S = SETTLE``. A packet that clips needs at
most two clip steps when ``CLIP_STEP`` is 21 or more, and the rows assume
two.

.. list-table:: Gain acquisition, worst cases
   :header-rows: 1
   :widths: 46 27 27

   * - Case
     - Fine step at beat
     - Settled from sample
   * - Weak packet in the cycle of a change (wake window, then measure)
     - ``2 S + 70``
     - ``12 S + 280``
   * - Clipping packet, listening or in any settle but a clip step's
     - ``3 S + 60``
     - ``16 S + 240``
   * - Clipping packet over a frozen word (after a weak packet or a false
       lock)
     - ``3 S + 62``
     - ``16 S + 248``
   * - Weak packet while listening and settled
     - ``S + 70``
     - ``8 S + 280``

The short-training budget of ``interface.rst`` Section 4.3 takes the first
and third rows.

9. Registers
============

The loop settings live in the registers below, whose fields are listed in
``registers.rst``.

.. list-table:: Front-end registers
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Content
   * - ``FE_DC``, ``FE_IQ``, ``FE_GAIN``
     - Values applied by a disabled loop, and the start of an enabled one
   * - ``FE_LOOP``
     - Enable and freeze of each loop, ``DC_TRAIN``
   * - ``FE_DC_LOOP``
     - ``SHIFT``
   * - ``FE_IQ_LOOP``
     - ``WINDOW``, ``SHIFT``
   * - ``FE_AGC_LEVEL``, ``FE_AGC_STEP``, ``FE_AGC_SETTLE``
     - ``TARGET``, ``COARSE_MAX``, ``FINE_MAX``, ``CLIP_STEP``, ``SETTLE``
   * - ``FE_DC_EST``, ``FE_IQ_EST``, ``FE_AGC_EST``
     - Applied values, AGC state and level

10. Verification
================

``make test-front_end`` runs ``tb_front_end``, which compares every output
sample and time stamp with an integer model of Section 3 and every
``energy_wake`` and ``power_step`` value with a model of Section 4, with the
loops disabled. The stimulus covers identity settings, every corner of the
offsets and coefficients (both saturation limits), rounding ties on both
signs, 20,000 random beats with random settings and input gaps, noise bursts
at several step ratios, a signal with a 9 dB dip and a stronger signal after
it, once unlocked and once locked (the recovery must give a step only
unlocked), an offset eight times the wake level over weak noise (no wake
once the window is inside it) and noise of that power beside it, and a reset
in mid-traffic followed by a beat in the first cycle after it. The
correction settings change only while the pipeline is empty.

``make test-front_end_random_state`` runs the same testbench with every register
of ``ks_front_end`` starting from a random value before reset.

Both runs also keep the detector's beat powers and beat sums in shift
registers loaded at the detector's own stages, and compare ``window_q``,
``mean_i_q`` and ``mean_q_q`` with their sums at every falling clock edge
out of reset. The run fails if no window beat follows a gap in the input.

``tb_front_end`` and ``tb_front_end_loops`` run a second instance with
``test_mode`` high beside the unit on the same inputs. Every output of the
two must be equal in every cycle (the output beat while valid), and the loop
clock must have been stopped in some cycles. The assertions of the loop
modules check that no register of the loop clock domain changes in a cycle
after its enable term was low, in both instances. ``tb_front_end_agc`` runs
the AGC behind its own clock gate.

``make test-front_end_agc`` runs ``tb_front_end_agc`` on the AGC alone. It
drives the window power directly and compares the level readback and the
coarse step of 1,761 measurements bit for bit with the integer model of
Section 8, every power under 64 and random powers up to ``2^34`` among them,
and checks that a measurement stopped by a clip step leaves the readback
alone. It also checks the clip rules: no step from one clipped beat, steps
of 12, 24 and the rest of the range under lasting clipping, a settle
between them, and a frozen word released by four clipped beats in eight but
not by three.

``make test-front_end_loops`` runs ``tb_front_end_loops`` with the RF model
of ``interface.rst`` Section 5.1 behind ``rf_gain`` and checks each loop
against the figures above. The assertions of the loop modules (no change of
a frozen word or estimate, no measurement of a window that is not fresh, no
IQ apply outside an idle beat) run throughout.

.. list-table:: Loop tests
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Check
   * - DC convergence
     - Offsets of +300 and -250 LSB in noise of 20 LSB, ``SHIFT`` 1 and 3,
       error within the bound of Section 6 after every block, final error
       within 1 LSB
   * - DC freeze and override
     - No change while ``DC_FREEZE`` is set or after ``det_valid``, resumed
       at the fall of ``framing``, at ``false_alarm`` and at
       ``det_dropped``, no change during a
       training of amplitude 1,000 with ``DC_TRAIN`` clear, the register
       value applied while disabled
   * - IQ convergence
     - 1 dB and 5 degrees of imbalance, 4,096-sample windows, the image down
       by 6 dB or more after one window and under -35 dB from the third,
       frozen and disabled behaviour
   * - IQ with packets
     - A balanced front end, 24 packets of training, full-pilot symbol and
       data at 27 dB over the noise, image under -38 dB, at least one data
       block committed per packet, and no change of the applied values from
       the training to the end of framing
   * - IQ with loud packets
     - 24 packets 39 dB over the idle noise whose data repeat the same
       improper pattern, image under -38 dB (-27 dB without the block
       scaling of Section 7)
   * - DC during a search
     - Offset of 40/-40 LSB over noise of 23 dB with ``searching`` held
       high, no wake beat, residual under a quarter of the noise power, then
       within 1 LSB once the search ends
   * - AGC steps
     - Weak and clipping packets at ``SETTLE`` 0, 1, 8 and 13, frozen by
       beat ``S + 72`` and ``2 S + 58``, at most a coarse and a fine step,
       final level within 0.7 dB of the target
   * - AGC worst cases
     - The three cases of Section 8.4 (a weak packet in a release, a
       packet that needs two clip steps in a release, and one that clips
       over a frozen word) at ``SETTLE`` 8 and 11, settled by the figures
       of Section 8.4 and by sample 436
   * - AGC release
     - Each event of Section 8.3: no release by a fall of ``framing``
       without a confirmation in the freeze, release at the packet's end,
       a step while locked with the word kept and no release by the old
       packet's late fall of ``framing``, an unlocked step ignored, a clip
       release by 24 dB, none while ``AGC_FREEZE`` is set, a false alarm,
       the signal loss within 168 samples, readback and override
   * - AGC near the wake level
     - ``FE_GAIN`` 62, noise 3.3 dB under the wake level, a training 0.3 dB
       over it that takes the word to 63, and a body 1 dB under the wake
       level at 63: no change of the word through 800 beats of ``locked``
       and ``framing`` after ``det_valid``, release to 62 at the fall of
       ``framing``, and release by the wake loss 16 to 40 beats after a
       ``det_valid`` that no framing follows
   * - False alarm inside a packet
     - The same packet with a ``false_alarm`` while ``locked`` and another
       while only ``framing`` is high: word and DC freeze kept, release to
       62 at the fall of ``framing``
   * - AGC without a packet
     - No clip step from one clipped beat, a burst with no trigger
       released 288 to 310 beats after it, a packet over a noise floor
       above the wake level released by the 12 dB fall
   * - DC with the AGC held
     - The DC loop converges while ``AGC_FREEZE`` holds a frozen word
   * - Coarse CFO window
     - The synchronizer behind the front end, the three worst cases at
       ``SETTLE`` 8 and 11: the coarse sum holds eight blocks, each after the
       gain change that the RF model applied last and inside the training
   * - Step mask
     - No ``power_step`` in 600 beats after a change of 20 dB, one step
       from a rise of 11 dB after them, and one from a rise 100 samples
       after a change
   * - Gate edges
     - ``FE_DC`` and ``FE_IQ`` written while each loop is disabled and
       while it is frozen, ``IQ_FREEZE`` and then ``IQ_EN`` dropped for one
       beat at a take and in each update step, ``DC_EN`` raised in the beat
       after a block end, and AGC measurements killed by clipping at eight
       offsets (at least one killed in flight)
