.. ============================================================================
.. interface.rst
.. Ports, packet format, formats and behaviour at the boundary
.. ============================================================================

==================================
Kinsale-OFDM receiver: interface
==================================

1. Design
=========

Kinsale-OFDM (``ks_ofdm_rx``) is a packet OFDM receiver baseband. It takes four
12-bit complex ADC samples per clock, detects and synchronizes packets,
transforms each symbol with a run-time-size FFT, estimates the channel and the
phase noise jointly on the full-pilot symbol, cancels the inter-carrier
interference of every later symbol from its scattered pilots, and delivers
6-bit LLRs, 32 per beat, to an external FEC block. The method is the one of
*A Non-Iterative Technique for Phase Noise ICI Mitigation in Packet-Based OFDM
Systems* (Rabiei, Namgoong, Al-Dhahir), Sections II and III. The algorithm, in
the block's own conventions, is given in ``algorithm.rst``. The register map is
given in ``registers.rst``.

The block has one clock, ``clk``, nominally 96 MHz, so the sample rate is
384 Msps. It has one active-low asynchronous reset, ``rst_n``, whose
deassertion is synchronized inside the block.

Two builds are shipped. They differ only in the trajectory rule of
*Kinsale-OFDM receiver: algorithm*, Section 4.2, and in the latency of
Section 9.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Top module
     - Trajectory
   * - No-buffer
     - ``ks_ofdm_rx_nobuf``
     - previous and current CPE
   * - Buffered
     - ``ks_ofdm_rx_buf``
     - previous, current and next CPE, one symbol later

2. Ports
========

All ports are synchronous to ``clk``. The widths below are those of the
shipped builds.

.. list-table:: Ports
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``test_mode``
     - in
     - 1
     - Forces every clock gate open. Tie low in operation.
   * - ``s_axis_tvalid``
     - in
     - 1
     - ADC beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - Low in reset and until the third rising edge of ``clk`` after ``rst_n`` rises, high otherwise
   * - ``s_axis_tdata``
     - in
     - 96
     - Four complex samples, Section 3.1
   * - ``rf_gain``
     - out
     - 6
     - Receive gain word to the RF front end, 1 dB per LSB
   * - ``m_axis_tvalid``
     - out
     - 1
     - LLR beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - LLR beat ready
   * - ``m_axis_tdata``
     - out
     - 192
     - 32 LLRs, Section 3.2
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a packet
   * - ``m_axis_tuser``
     - out
     - 25
     - Symbol sideband, Section 3.2
   * - ``m_axis_status_tvalid``
     - out
     - 1
     - Status record valid
   * - ``m_axis_status_tready``
     - in
     - 1
     - Status record ready
   * - ``m_axis_status_tdata``
     - out
     - 160
     - Status record, Section 7
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 14
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error, Section 8
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

3. Stream formats
=================

3.1 Sample input
----------------

Each beat carries four consecutive samples. Lane 0 is the earliest. Lane ``l``
occupies ``s_axis_tdata[24l+23:24l]``, with I in the low 12 bits and Q in the
high 12 bits, both two's complement. ``s_axis_tready`` is high whenever the
block is out of reset, because the ADC cannot be held. A low ``s_axis_tvalid``
pauses the sample side. Samples are never dropped once accepted.

A pause changes no result as long as the front-end loops hold their
settings, because the rules of the block count samples, not cycles. The
synchronizer derotates each sample by the phase of its own time stamp, a new
derotation step takes effect from a fixed sample after the event that set it,
and the coarse CFO blocks, the SNR class and the level step of the
cross-correlation are taken by time stamp. Two dependences on cycles remain,
and neither was seen to change a result in the unit tests. They are listed
in the following table.

.. list-table:: Results that a pause can still change
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Effect
   * - Crossing gates of the synchronizer
     - A crossing is gated by the autocorrelation state of the beat that is
       newest when the crossing reaches the peak logic, which lies 0 to 3
       beats after the crossing beat with pauses and 3 beats after it
       without. A fall or rise of the autocorrelation within 12 samples of a
       crossing can therefore count a crossing in one case and not in the
       other, which moves ``det.start``, ``det.metric`` and, through the
       fine CFO, ``det.cfo``.
   * - Gain change of the AGC
     - A block of the coarse CFO sum, and the largest level step, are
       checked against the ``settle_stamp`` of the cycle in which they are
       formed. A gain change taken up to 8 beats ahead of such a block can be
       seen or not, which changes the coarse CFO sum.

3.2 LLR output
--------------

LLR ``i`` of a beat occupies ``m_axis_tdata[6i+5:6i]`` as a two's complement
value from -31 to +31 (-32 is never sent). LLR 0 is the first coded bit of the
beat. A positive LLR means that the coded bit is more likely a one.

Beats never cross a symbol boundary. A symbol's ``Nd * m`` LLRs (``Nd`` data
subcarriers, ``m`` bits per subcarrier) fill consecutive beats of 32, and the
symbol's last beat may be partial, in which case its unused LLRs are zero.
The header symbol is never sent on this port. The sideband is given below.

.. list-table:: ``m_axis_tuser`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``first_of_symbol``
     - First beat of a data symbol
   * - 1
     - ``last_of_symbol``
     - Last beat of a data symbol
   * - 7:2
     - ``count``
     - Valid LLRs in this beat, 1 to 32, 0 on an abort beat
   * - 15:8
     - ``symbol``
     - Data-symbol index, 1 to ``nsym``
   * - 23:16
     - ``tag``
     - Packet tag, Section 7
   * - 24
     - ``abort``
     - Abort beat of an aborted packet

``m_axis_tlast`` is set on the last beat of the packet's last data symbol, or
on the abort beat. An aborted packet whose header passed ends its LLR stream
with one abort beat (``count`` 0, ``abort`` 1, ``tlast`` 1, LLRs zero). A
packet whose header did not pass, or whose estimate failed, sends no beat at
all. The abort beat may follow a partial symbol.

Once the receiver has begun to send a packet's last data symbol, the packet
is no longer aborted. Its stream ends with ``tlast`` on that symbol's last
beat, and its record has outcome ok, even when reception is disabled, a
timeout expires or a symbol framed past ``nsym`` overflows before the record
is written. The record does not wait for the symbols framed past ``nsym``.

4. Packet format
================

4.1 Subcarriers and symbols
---------------------------

Subcarrier ``k`` (0 to ``N-1``) is bin ``k`` of the ``N``-point DFT, so bins
``N/2`` and up are negative frequencies. An OFDM symbol with frequency-domain
values ``X_k`` is transmitted as the cyclic prefix (the last ``C`` samples of
the body) followed by the body
``x_n = (1/sqrt(N)) * sum_k X_k exp(j 2 pi k n / N)``, ``n = 0..N-1``.
Constellations have unit mean energy. The run-time settings and their ranges
are listed below.

.. list-table:: Run-time settings
   :header-rows: 1

   * - Setting
     - Range
     - Changes
   * - ``N``
     - 64, 128, 256, 512
     - while disabled and idle
   * - Prefix ``C``
     - ``N/8`` or ``N/4``
     - while disabled and idle
   * - Timing back-off ``b``
     - 0 to ``min(64, C - L)``
     - while disabled and idle
   * - Scattered pilots ``P``
     - 4 to 32
     - while disabled and idle (tables)
   * - ``Q``
     - 0, 2, 4
     - per packet
   * - Channel length ``L``
     - 1 to ``C - b``
     - per packet
   * - Full-pilot symbols
     - 1 or 2
     - per packet
   * - Modulation
     - BPSK, QPSK, 16-, 64-, 256-QAM
     - per packet
   * - Data symbols ``nsym``
     - 1 to 255 (header field)
     - per packet

The occupied table marks each subcarrier of the header and data symbols as
null, data or pilot, and gives each pilot its index. The pilot table lists
the ``P`` pilot subcarriers in increasing order with their QPSK values. The two
tables must agree. At least 48 subcarriers must be data.

4.2 Sequence
------------

A packet is sent as the parts below, in this order.

.. list-table:: Packet parts
   :header-rows: 1

   * - Part
     - Samples
     - Content
   * - Short training
     - 1024
     - 64 repetitions of a 16-sample chirp (Section 4.3)
   * - Full-pilot symbols
     - ``(C + N)`` each, 1 or 2
     - QPSK full-pilot table value on every subcarrier
   * - Header symbol
     - ``C + N``
     - Pilots, BPSK header code on the data subcarriers
   * - Data symbols
     - ``(C + N)`` each, ``nsym``
     - Pilots, Gray-mapped data on the data subcarriers
   * - Gap
     - at least 3072
     - Nothing transmitted before the next packet's short training

4.3 Short training
------------------

The short-training period is the 16-sample chirp
``t_n = exp(-j pi n^2 / 16)``, ``n = 0..15``, repeated 64 times, with the same
mean power as the symbols. The repetition count covers wake, gain settling,
detection and a coarse CFO estimate over eight settled blocks (512 lag-16
products).

The length follows from the AGC's worst case. Let ``T`` be the first sample
after the settle of the last gain change, counted from the first training
sample. A block's oldest sample lies 76 samples before the time stamp of its
newest beat, and blocks fall on a 64-sample grid, so the eighth block whose
samples all follow ``T`` ends at most ``T + 587`` samples. It lies inside
the training when ``T <= 436``. With ``S`` the settle time in beats, the AGC
settles from ``12 S + 280`` samples for a weak packet that arrives in the
cycle of a gain change, and from ``16 S + 248`` for a packet that clips over
a frozen word and needs two clip steps (``front_end.rst`` Section 8.4). Both
fit for ``S <= 11``. The longest settle time that the training supports is
therefore 44 samples (115 ns), with ``CLIP_STEP`` of 21 dB or more. Detection
is not on this path, because a trigger comes within the first 100 samples
and its two skipped blocks end before ``T``. A packet that needs a third clip
step, or a settle time above 11 beats, leaves fewer than eight settled
blocks in the training. The coarse CFO is then taken from the settled blocks
that end before the plateau's end, as for a late trigger, and comes from
fewer than 512 samples.

An RF front end that needs 84 samples (21 beats, 220 ns) settles from
sample 584 in the second case, which needs 1,172 samples of training, so 74
repetitions. This release keeps 64 repetitions, the 768-sample plateau rule
and the minimum gap below, and limits ``SETTLE`` to 11.

The estimator bounds the minimum gap from below. At the slowest setting
(``N`` = 512, ``C`` = 128, ``Q`` = 4, ``L + b`` = 128) it writes its last
channel entry 691 cycles after the last FFT bin of the full-pilot symbol
(``make test-joint_est``), which is about 979 cycles (3,916 samples) after
the symbol's last sample. The next confirmation comes no sooner than the
header and one data symbol (1,280 samples), the gap, the short training
(1,024), the next prefix (128) and the detection delay (about 318) later, so
the gap must exceed about 1,170 samples. The gap stays at 3,072 samples, the
figure at which back-to-back packets are tested, which leaves about 475
cycles of margin for the estimator. At that gap the previous packet has
also drained its store slots and released its context.

4.4 Full-pilot symbol
---------------------

Every subcarrier ``k``, DC and band edges included, carries the QPSK value of
the full-pilot table. A QPSK code has bit 0 set for a negative real part and
bit 1 set for a negative imaginary part, and the value is
``(+-1 +-j)/sqrt(2)``. The synchronization reference holds 192 codes, code
``n`` being the sign pattern of body sample ``n`` of this symbol in the same
code, and is loaded by software with the tables. Detection uses the first 64
codes and the symbol timing the first ``min(N, 192)``, so at ``N`` = 64 and
128 the codes from ``N`` on are ignored and need not be loaded.

4.5 Header symbol
-----------------

The header carries 24 bits, sent in the order ``h0`` to ``h23``.

.. list-table:: Header bits
   :header-rows: 1

   * - Bits
     - Field
   * - ``h0`` to ``h7``
     - ``nsym``, data-symbol count, least significant bit first
   * - ``h8`` to ``h9``
     - ``flags``, passed to the status record, bit 0 first
   * - ``h10`` to ``h17``
     - CRC-8 over ``h0`` to ``h9``, most significant bit first
   * - ``h18`` to ``h23``
     - zero tail

The CRC has polynomial ``x^8 + x^2 + x + 1`` and initial value ``0xFF``. The
bits ``h0`` to ``h9`` enter the register in order, no final inversion. The 24
bits are coded by the rate-1/2, K=7 convolutional code with generators 133
and 171 (octal), starting from the zero state. The leftmost bit of each
octal generator taps the newest input bit. Input bit ``h_i`` gives the
coded bits ``c_2i`` (generator 133) and ``c_2i+1`` (generator 171). The
``j``-th data subcarrier in increasing subcarrier order carries
``c_(j mod 48)`` in BPSK. The header symbol is not interleaved. A header is
valid when its CRC matches, ``nsym`` is nonzero and ``nsym`` does not exceed
the ``max_nsym`` setting.

4.6 Data symbols and mapping
----------------------------

Pilot subcarriers carry the pilot table's QPSK values in the header and in
every data symbol. Data subcarriers carry ``m`` coded bits each (BPSK 1,
QPSK 2, 16-QAM 4, 64-QAM 6, 256-QAM 8). The first ``m/2`` bits of a group set
the real part and the last ``m/2`` the imaginary part (BPSK: one bit, real
part only). Each axis uses the Gray-coded PAM below, scaled by ``d`` for unit
mean energy. Bits are listed first bit first.

.. list-table:: Axis mapping
   :header-rows: 1

   * - Modulation
     - ``d``
     - Bits to level
   * - BPSK
     - 1
     - 0: -1, 1: +1
   * - QPSK
     - ``1/sqrt(2)``
     - 0: -1, 1: +1
   * - 16-QAM
     - ``1/sqrt(10)``
     - 00: -3, 01: -1, 11: +1, 10: +3
   * - 64-QAM
     - ``1/sqrt(42)``
     - 000: -7, 001: -5, 011: -3, 010: -1, 110: +1, 111: +3, 101: +5, 100: +7
   * - 256-QAM
     - ``1/sqrt(170)``
     - the reflected Gray code of the level index, levels -15 to +15 in
       steps of 2, first bit most significant

4.7 Interleaver
---------------

The interleaver works on one symbol of ``Nd * m`` coded bits and treats the
two halves of the band one after the other, so that a receiver can deliver
the first half of a symbol's bits before the second half is equalized. Let
``h = log2 N - 1`` and let ``k_0, k_1, ...`` be the data subcarriers below
``N/2`` in the order of increasing ``bitrev_h(k)``, followed by the data
subcarriers from ``N/2`` up in the order of increasing
``bitrev_h(k - N/2)``, where ``bitrev_h`` reverses ``h`` bits. Coded-bit
group ``j`` (bits ``j*m`` to ``j*m + m - 1`` of the symbol) is sent on
subcarrier ``k_j`` after a left rotation by ``j mod m`` positions, so the
subcarrier's first bit is the group's bit ``(j mod m)``. The receiver
delivers LLRs in coded-bit order.

The receiver decodes the header from every data subcarrier, except that for
``N`` of 256 and 512 with at least 48 data subcarriers below ``N/2`` it uses
those below ``N/2`` only. The header is still transmitted over the whole
band.

5. Synchronization and framing
==============================

Detection starts on the lag-16 autocorrelation of the short training and is
confirmed by the cross-correlation against the synchronization reference
within the search window. A trigger counts only if its autocorrelation
plateau falls at least 768 samples after the trigger. With ``X`` the
correlation with the reference and ``P`` the window power, a lag confirms
when ``|X|^2 * 2^9 > XCORR_THRESH * P``, or when the sum ``S`` of ``|X|^2``
over the last 16 lags, counting only lags with ``|X|^2 >= 4 P``, satisfies
``S * 2^11 > 7 * XCORR_THRESH * P``. The sum counts only from ``C + 8`` to
``C + 136`` samples after the plateau's fall, so that energy spread over
several paths confirms a packet. Either needs ``P`` of at least twice the
power of a window whose levels are all +-1, and a level step no more than
one under the largest step since the trigger, so that the noise behind a
long false plateau is not taken for a packet. Some packets on channels within
the prefix whose energy no single lag carries are still not confirmed
(``sync.rst`` Section 5). A power step is ignored from the fall to
``C + 128`` samples after it. A training that starts while a search runs is
acquired by a search of its own: from 256 samples after the trigger on (at
once after a restart), four beats of the autocorrelation under half its
threshold followed by eight beats above it end the search as a false alarm,
and the new plateau triggers at once. A plateau with no such dip that is
still above the threshold 1,152 samples after the trigger is longer than any
training, and can join a training to a burst just ahead of it. It restarts
acquisition on that beat without a false alarm, with a new trigger stamp,
coarse CFO and search window, and the restarted search needs no 768 samples
before its fall. Only a confirmed detection
is a packet: it gets a packet tag and exactly one status record. A
confirmation whose full-pilot start lies inside a packet that is being framed
and whose header has passed is a false alarm. Such a packet ends at
``start + (F + nsym)(N + C) + N``, with ``F`` its full-pilot count. A
confirmation inside a packet whose header is still pending ends that packet's
framing (Section 8). The CFO is estimated from the
lag-16 autocorrelation summed over at least 512 settled short-training
samples and refined by the cross-correlation. After a restart the
derotation follows the coarse CFO of the newest 512 settled samples, taken
again every 64 samples, until the autocorrelation falls, with a phase that
stays continuous where the CFO changes. ``det.cfo`` of a restarted search,
and of a search whose plateau falls more than 1,100 samples after its
trigger, takes the coarse CFO of the last 512 settled samples that end at
least 76 samples before the end of the plateau, so a training joined to a
burst gets a CFO from its own samples, and ``det_valid`` waits for it. The
acquisition range is ``|CFO| <= 5 MHz``.

The symbol timing is taken on a longer correlation ``X_T`` of the same
lags, over the first ``M = min(N, 192)`` samples of the full-pilot body, with
``P_T`` the power of its window. The detection correlation confirms, and the
timing correlation of the confirming lags follows ``(M - 64) / 4`` beats
later, at once at ``N`` = 64. With an unbroken input ``det_valid`` therefore
comes no later than the beat with time stamp ``det.start + 187 + (M - 64)``
(187 at ``N`` = 64, 251 at ``N`` = 128 and 315 from ``N`` = 256 on). The
timing is first taken among the last ``min(L, 15)`` lags up to
the peak of ``|X_T|^2``, with ``L`` = 0 counted as 1. The energy of a window
is the sum, over its lags, of ``|X_T|^2`` above ``8 P_T``. The first path is
the earliest of those lags whose correlation energy is within 12 dB of the
peak and stands clear of the reference's sidelobes, so that a strong late
path does not move the window past the first path. A lag needs
``|X_T|^2 >= 8 P_T``, and one 6 to 12 dB under the peak must also lie at
most ``C - 1`` lags before the peak. Either counts only when its window,
from ``b`` samples before it to ``L`` samples after it inclusive and cut 15
samples after the peak, holds at least 15/16 of the largest such energy.
The peak is the first path when no lag counts. The energy start is the
latest of those lags whose window, from ``b`` samples before it to
``L - 1`` samples after it, holds at least 15/16 of the largest such energy.
The timing is the earliest of the first path, the energy start and the peak
less a lean, because the estimator places its projection window (Section
8.2) and a start before the first path costs nothing while every path stays
within the prefix. The lean is at most ``C - b - 4`` less the lags from the
peak to the last lag whose ``|X_T|^2`` passes ``8 P_T``, and at most
``C - b - (L - 1)``, so that a channel of ``L`` taps from a first path at or
before the peak stays within the prefix. It is never negative and never
exceeds 15, ``C - 1`` or ``L - 1`` lags, and for ``b`` over 48 it is cut so
that the start keeps the framer's deadline.

The FFT window of each symbol starts ``b`` samples before the end of its
prefix. The NCO phase is zero at the first sample of the first full-pilot
FFT window and advances by the CFO word every sample, prefixes included.

5.1 Receive gain and RF front end
---------------------------------

``rf_gain`` comes from the AGC when ``FE_LOOP.AGC_EN`` is set and from
``FE_GAIN`` otherwise. The testbench models the RF front end behind it as
follows, and the loops are specified for this model.

.. list-table:: RF front-end model
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Model
   * - Gain
     - Amplitude gain ``10^(g / 20)`` for word ``g``, 1 dB per code from 0
       to 63, applied to the signal and to the channel noise
   * - Settle
     - A new word takes effect in one step, ``D`` samples after the first
       sample accepted in or after the cycle in which ``rf_gain`` changed,
       with ``0 <= D <= 4 * SETTLE``
   * - IQ imbalance
     - ``Q = (1 + eps)(Q0 cos phi + I0 sin phi)``, ``I = I0``, before the DC
       offset
   * - DC offset
     - Added at the ADC input, independent of the gain word
   * - ADC
     - Rounding to the nearest integer and saturation to -2048 and +2047 on
       each component

With the AGC enabled, software sets ``FE_GAIN`` to the highest word at which
the mean noise power is at least 3 dB under ``ENERGY_THRESH``. With less
margin the noise alone crosses the wake level, the AGC leaves listen and the
DC and IQ loops are held off.

The AGC sets the mean sample power after correction to ``TARGET`` within
0.7 dB for a signal of constant envelope, such as the short training, 30 dB
or more over the noise, unless the word reaches 0 or 63. Its gain word is
frozen after its fine step and through the packet, so the status record's
``gain`` is the word under which the packet was received.

5.2 Interplay of the front-end loops and the synchronizer
---------------------------------------------------------

Every change of ``rf_gain`` sets ``settle_stamp``, the time stamp of the
first sample after its settle. The rules below keep the AGC's own steps out
of acquisition.

.. list-table:: Interplay rules
   :header-rows: 1
   :widths: 34 66

   * - Function
     - Rule
   * - ``power_step``
     - Not raised for an output beat whose window reaches back before the
       settle (time stamp below ``settle_stamp + 60``), and measured against
       the first window after the settle for 48 beats after that, so a gain
       change never ends a search, ends framing or releases a loop, while a
       new signal after the settle still gives a step
   * - Coarse CFO sum
     - A block is summed only when its oldest sample is at or after
       ``settle_stamp``. An earlier block clears the sum, and the sum
       starts again with the next block. The two blocks skipped after the
       trigger are skipped as before.
   * - AGC freeze
     - After the fine step, released at the packet's end or abort, a false
       alarm, a power step that ends a pending header, clipping, a loss of
       the signal or the lack of a trigger (``front_end.rst`` Section 8.3).
       Inside a confirmed packet only a fall of 12 dB counts as a loss of
       the signal, so a packet near the wake level keeps its word to its
       end.
       The AGC ignores the step of a packet's own body that the
       synchronizer ignores.
   * - DC loop and IQ estimate
     - The DC loop is frozen from confirmation to the packet's end or abort,
       a false alarm, a power step or a dropped or missed detection.
       Neither learns from the short training or the full-pilot symbols,
       and the applied IQ correction changes only between packets. An
       offset over the wake level is removed in any programming order,
       because the wake level ignores the window mean and the DC loop takes
       offset-dominated blocks during a search. The synchronizer can give
       false alarms on such an offset until it is removed. It does not
       confirm an offset that the loop takes down by 12 dB or more during a
       search, and can confirm a weaker one as a packet, which then ends
       with a header error or a failed estimate. A constant input
       correlates with the reference as the sum ``S`` of its first 64 codes,
       on every lag alike, so with ``XCORR_THRESH`` read as an integer of at
       least 2,048 an offset is never confirmed, in the noise-free limit,
       when ``|S|^2`` is at most 255 or at most ``7 * XCORR_THRESH / 512``.

6. Numerical formats
====================

The formats at the unit boundaries are listed below. Internal formats are the
units' own and are described in their design notes.

.. list-table:: Formats
   :header-rows: 1

   * - Quantity
     - Format
   * - Front-end output sample
     - 14-bit signed, ADC LSB
   * - FFT bin
     - 16-bit signed I and Q, ``Y_k = 2^(e-S) sum_n y_n exp(-j 2 pi k n / N)``,
       ``S`` = 3, 4, 4, 5 for ``N`` = 64, 128, 256, 512
   * - Block exponent ``e``
     - 0 to 3, largest with ``peak * 2^e <= 2047`` over the symbol's input
   * - CFO word
     - 32-bit signed, ``2^32`` is one cycle per sample
   * - Angle
     - 16-bit binary angle, ``2^16`` is ``2 pi``
   * - Pilot coefficient ``conj(H_k x_k)``
     - 16-bit signed I and Q, FFT units of the full-pilot symbol
   * - ``1/H_k``
     - 16-bit signed I and Q mantissa ``M`` and 5-bit shift ``s``,
       ``1/H_k = M * 2^-(14+s)`` per FFT unit
   * - CSI weight
     - 16-bit unsigned Q4.12, ``|H_k|^2`` over the mean channel power
   * - Trajectory component ``P_q``
     - 16-bit signed I and Q, Q1.14
   * - Equalized value ``z_k``
     - 16-bit signed I and Q, Q4.12, unit-energy constellation
   * - LLR
     - 6-bit signed, -31 to +31

6.1 LLRs
--------

For each axis value ``y = z / d`` (constellation levels at the odd integers)
and each bit, the max-log metric is
``D = min over levels with bit 0 of (y - a)^2 - min over levels with bit 1 of (y - a)^2``,
positive towards one. The delivered LLR is
``sat31(round(llr_scale * w_k * D / 64))``, where ``w_k`` is the CSI weight as
a real number and ``llr_scale`` the packet setting. The slicer decision of a
bit is the sign of ``D``. A delivered LLR is never of opposite sign to
``D``. The header is decoded from soft values at a fixed scale of its own
(``demapper.rst`` Section 3.4), so its decision does not depend on
``llr_scale``.

7. Status records
=================

Every confirmed detection gives exactly one status record, in confirmation
order. A detection is confirmed only while a status-FIFO entry can be
reserved for it, that is while fewer than four records are held in the FIFO
or owed for packets in flight. Otherwise it is counted as missed and nothing
else happens.
The record layout is given below.

.. list-table:: Status record
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``tag``
     - Packet tag, counting confirmed detections from 0 after reset
   * - 10:8
     - ``outcome``
     - 0 ok, 1 header error, 2 overflow, 3 timeout, 4 truncated, 5 dropped,
       6 disabled, 7 estimate failed
   * - 12:11
     - ``flags``
     - Header flags (0 when the header did not pass)
   * - 20:13
     - ``nsym``
     - Header ``nsym`` (0 when the header did not pass)
   * - 28:21
     - ``delivered``
     - Data symbols whose LLRs were sent in full
   * - 60:29
     - ``cfo``
     - CFO word applied to the packet
   * - 92:61
     - ``timing``
     - Sample count of the first full-pilot body sample, the first sample
       accepted after reset counting as 0
   * - 98:93
     - ``gain``
     - ``rf_gain`` at confirmation
   * - 114:99
     - ``snr``
     - ``-10 log10(evm)`` before saturation of ``evm``, Q8.8 dB
   * - 130:115
     - ``evm``
     - Power of the error against the sent pilot values over pilot power,
       Q0.16, saturating, the mean of the per-symbol values over the
       packet's header and data symbols up to ``nsym`` that were equalized
       with the packet's own channel, zero when there are none
   * - 131
     - ``est_fallback``
     - The estimate fell back to the unit centre component, whatever the
       outcome (0 when no estimate was made)
   * - 159:132
     - reserved
     - zero

The fields ``tag``, ``outcome``, ``flags``, ``nsym``, ``delivered``,
``gain`` and ``est_fallback`` are exact. The others are measurements with the
tolerances of the test plan.

8. Errors, contention and reset
===============================

Each error case and its action is listed below.

.. list-table:: Error cases
   :header-rows: 1

   * - Case
     - Action
   * - Autocorrelation trigger without a confirming peak in the search
       window, or a power step during the search
     - False alarm. Counter incremented, gain released, search resumes, no
       record.
   * - Header CRC failure, ``nsym`` zero or above ``max_nsym``
     - Packet aborted before any LLR leaves. Record with header error.
   * - Ill-conditioned estimate: a pivot of the solve not positive or
       under a fixed fraction of the largest diagonal entry, or a
       component at its bound
     - The estimate falls back to the unit centre component, so the packet
       takes the channel of a CPE-only receiver (Section 8.1). Record with ``est_fallback``
       set.
   * - Failed estimate: the full-pilot symbol's energy, or the estimated
       channel's energy over the occupied subcarriers, under its floor
     - Packet aborted before any LLR leaves, with no abort beat, even when
       its header has passed. Record with estimate failed, ``flags`` and
       ``nsym`` zero.
   * - No free store slot or pilot entry for the next symbol
     - Packet aborted, queued symbols discarded, abort beat if the header
       passed, record with overflow. With ``m_axis_tready`` low from before
       the first LLR, the block holds the header and the first ``D`` data
       symbols, and data symbol ``D + 1`` overflows. ``D`` is 46 at ``N`` =
       64 and 128, 26 at 256 and 14 at 512, at every prefix, in both
       builds. At ``N`` = 64 a BPSK symbol fits the demapper's output queue,
       so ``D`` is 47 there. The data symbols already demapped when the
       overflow comes (symbol 1, and symbol 2 in the BPSK case) are still
       delivered before the abort beat, and ``delivered`` counts them.
   * - Output stalled, or no progress, for ``timeout`` cycles
     - As for overflow, record with timeout. A packet whose last data
       symbol has begun to leave is not aborted (Section 3.2).
   * - New confirmation or power step while the header is pending
     - Framing ends and acquisition restarts, and the new packet's framing
       opens with its first full-pilot symbol (see the next row for an
       exception). If the header then shows a longer packet, abort with
       truncated.
   * - New confirmation while the header is pending, whose first window
       the framer cannot replay because the replays since framing was last
       idle would pass 160 beats (``derot_framer.rst`` Section 4.1, possible
       from the second such confirmation at ``N`` = 512 and from the third
       at ``N`` = 256)
     - The first full-pilot window is not framed. With one full-pilot
       symbol the packet is aborted before any LLR leaves, with no abort
       beat, record with dropped, ``flags`` and ``nsym`` zero. With two it
       is received from its second full-pilot symbol.
   * - Both contexts busy, or the estimator busy, at a confirmation
     - Record with dropped, packet not processed.
   * - Reception disabled
     - Packets in flight aborted with disabled, datapath flushed. A packet
       whose last data symbol has begun to leave is not aborted
       (Section 3.2).
   * - No status entry free at a detection
     - Not confirmed, missed counter incremented, no record.

Where requests meet on one register, table or resource, the outcome is as
follows.

.. list-table:: Contention
   :header-rows: 1

   * - Case
     - Outcome
   * - Table or static-setting write while enabled or not idle
     - Refused with ``pslverr``, no effect
   * - Packet-setting write in the cycle of a confirmation
     - The confirmed packet takes the old value
   * - W1C of an interrupt bit in the cycle of a new event of that bit
     - The bit stays set
   * - Counter clear in the cycle of an event of that counter
     - The counter reads 1
   * - Status FIFO full
     - No confirmation, missed counter (above)
   * - Write of ``FE_DC``, ``FE_IQ`` or ``FE_GAIN`` while its loop is
       enabled
     - The register takes the value. The applied value follows it only
       while the loop is disabled, and ``rf_gain`` returns to it at the
       AGC's next release.
   * - ``AGC_EN`` cleared in the cycle of an AGC step
     - ``rf_gain`` takes ``FE_GAIN.GAIN`` in the next cycle
   * - Header result before the estimate result of the same packet
     - The header's ``nsym`` ends framing at once, but no data LLR leaves
       until the estimate result is in
   * - Failed estimate after another abort of the same packet (overflow,
       header error, truncation, timeout, disable)
     - The first abort keeps its outcome, and the record carries the header
       fields as for that outcome
   * - Failed estimate in the cycle of another abort of the same packet
     - Overflow wins. The failed estimate wins over a header error, a
       truncation, a timeout and a disable.
   * - Estimate results while both contexts are active
     - Each result applies to the packet of the context that its write
       names, and the other packet is not affected
   * - Reset with an estimate under way
     - No record, as for every packet in flight

A reset returns every register, counter, context and buffer pointer to its
reset value and discards every packet in flight without a record. While
``rst_n`` is low and until the third rising edge of ``clk`` after it rises,
``s_axis_tready`` is low,
``m_axis_tvalid`` and ``m_axis_status_tvalid`` are low and APB accesses are not
accepted (``pready`` low). The first APB access and the first sample beat in
the cycle after that are handled normally.

The block has one reset, and the FEC block, the ADC and the APB master are
not reset with it. A reset while a packet's LLRs are leaving stops that
packet's stream with neither its last beat nor an abort beat, and no record
follows. After the reset tags restart at 0, so the next packet starts with
``symbol`` 1 and ``first_of_symbol`` set and may carry the tag of the packet
that was cut. The integrator must therefore either reset the FEC block with
the receiver, or take a beat with ``symbol`` 1 and ``first_of_symbol`` as the
start of a new packet.

8.1 Estimate checks
-------------------

The joint estimator checks every estimate before it writes the last
reciprocal. ``M_rr`` is the reduced system of *Kinsale-OFDM receiver:
algorithm*, Section 3.5, and its pivots are those of its ``LDL^H``
factorization with the unknowns in ascending order of ``q``. The checks are
given in the following table.

.. list-table:: Estimate checks
   :header-rows: 1
   :widths: 16 54 10 20

   * - Check
     - Rule
     - ``Q``
     - Flag
   * - Pivot
     - A pivot of ``M_rr`` is zero or negative, or under 1/16 of the
       largest diagonal entry of ``M_rr``
     - 2, 4
     - ``fallback``
   * - Component bound
     - The real or imaginary part of an off-centre component, rounded to
       its 19-bit Q2.16 format, is at a limit of that format (-4 or
       4 - 2^-16)
     - 2, 4
     - ``fallback``
   * - Symbol energy
     - The mean of ``I^2 + Q^2`` over the ``N`` window samples of the
       full-pilot symbol after the CFO derotation (the estimator's input,
       in LSBs of the front-end output) is under 16 LSB^2
     - 0, 2, 4
     - ``failed``
   * - Channel energy
     - The mean of ``|H_k|^2`` over the occupied subcarriers (every
       subcarrier that the occupied table does not mark null) is under 16,
       in FFT units of the full-pilot symbol
     - 0, 2, 4
     - ``failed``

After a fallback the estimator uses the unit centre component
(``p_0 = 1``, every other component 0), so the channel is
``h(t) = V_0(t)``, the least-squares channel of the unshifted products. The
coefficients, reciprocals and CSI of the packet come from that channel, and
the channel-energy check applies to it. Only the channel changes. The
header and data symbols still take their CPE from their own pilots and are
de-convolved with the ``Q + 1`` components of their own trajectory
(*Kinsale-OFDM receiver: algorithm*, Sections 4 and 5), because these do
not depend on the estimate.

Both flags are carried in ``inv_wr.est`` with the reciprocal beat that has
``last`` set, and are zero on every other beat. Either flag or both can be
set. A failed estimate still writes every coefficient and reciprocal, and
the packet is then aborted before any LLR leaves (Section 8).

The limits were chosen as follows.

* In a healthy system the diagonal entries of ``M_rr`` are close to
  ``(1 - L'/N)`` times the symbol energy and the others are near
  ``1/sqrt(N)`` of it, because the full-pilot codes decorrelate the shifted
  products, so every pivot stays close to its diagonal entry. A component
  whose products hold the channel, as when the symbol is received one
  subcarrier off, leaves a pivot near ``1/(1 + SNR)`` of
  its diagonal entry. The check is relative, so the level of the packet
  does not move it.
* The off-centre components of phase noise are far below 1 in magnitude,
  so a component at the limit of its format carries no estimate.
* 16 LSB^2 is a sample rms of 4 LSB, 45 dB under the AGC's default
  target.
* 16 FFT units^2 is a channel rms of 4 FFT units, 12 dB above the level of
  about one FFT unit under which the reciprocal's mantissa saturates.

The symbol energy is compared exactly on the derotated samples. These
differ from the front-end output by the derotator's rounding, by up to
about 2 % of the sum at ``N`` = 64, and the other comparisons are made on
the estimator's fixed-point values. A symbol energy within 2 % of its
limit, or a pivot, component or channel energy within 1 % of its limit, can
therefore give either outcome, and a verification case must keep its
model's values outside that band.

8.2 Window placement
--------------------

The synchronizer places the FFT window. The joint estimator places its own
projection window of ``L' = L + b`` taps within that FFT window, on the
taps of the unshifted full-pilot products. With ``Y_k`` the FFT bins of the
last full-pilot symbol and ``x_k`` its table values, the taps and their
power are::

    v(t) = (1/N) sum_k conj(x_k) Y_k exp(+j 2 pi k t / N)
    p(t) = |v(t)|^2

with ``t`` taken modulo ``N``. The guard is ``G = 16`` taps. The window
start ``t0`` is chosen from ``-G`` to ``+G`` by the window energy::

    E(t0) = sum_(t = t0 .. t0 + L' - 1) p(t)
    Z     = sum_(t = N/2 .. N/2 + K - 1) p(t),   K = min(32, N/4)
    t0    = the largest t0 with K E(t0) + 4 Z >= K max E

so that of the windows whose energy is within four taps' worth of noise of
the best, the latest is taken. ``Z`` measures the noise on ``K`` taps that
lie outside the span of every window (``-G`` to ``L' + G - 1``) at every
``N``, because ``L'`` is at most ``C``. Where two candidates lie within the
rounding of the estimator's taps of that threshold, either can be taken.
The projections, the matrix, the components, the channel taps and ``H_k``
of *Kinsale-OFDM receiver: algorithm*, Section 3, are all taken on the taps
``t0`` to ``t0 + L' - 1``, and ``H_k`` is the DFT of the taps at their own
index ``t``. The FFT window does not move, so the header, the data symbols
and every unit after the estimator see nothing new. The record carries no
trace of ``t0``.

A packet is received right when its channel fits one of the candidate
windows and no path brings another symbol into the FFT window. With ``e``
the start error (``det.start`` less the first body sample of the first
path), a path of delay ``d`` lies at tap ``t = d - e + b`` of the FFT
window. The timing loss of a start is::

    w(t)  = 2 (-t) / N for t < 0,  2 (t - C) / N for t > C,  0 otherwise
    loss  = min over t0 of (energy of the paths outside t0 .. t0 + L' - 1)
            / (channel energy) + sum_d p_d w(d - e + b) / (channel energy)

with ``p_d`` the power of the path at delay ``d``. The first term is what
the best window misses, and the second weights each path outside the
prefix by twice its distance over ``N``, which is the part of the symbol
that it replaces with a neighbour. The synchronizer's start
(*Kinsale-OFDM receiver: synchronizer*, Section 6) aims at a loss of zero,
that is ``e`` within ``[Lc - 1 - C + b, b]`` and within
``[Lc - L - G, b + G]`` for a channel of ``Lc`` taps, and the test plan
bounds the loss.

9. Timing targets
=================

The targets are listed below. Measured figures are in the README with the
make target that measured them.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Figure
   * - Clock
     - 96 MHz, IHP SG13G2 slow corner
   * - Latency, no-buffer build, ``N`` = 512, ``C`` = 64, no backpressure
     - last LLR of a symbol within 640 cycles of its last input sample
   * - Latency, buffered build, same settings
     - within 784 cycles
   * - Throughput
     - back-to-back packets at the minimum gap, no sample dropped
   * - Accuracy at 64-QAM, ``N`` = 512, ``C`` = 64, 16 pilots, ``Q`` = 2,
       20 kHz Wiener phase noise, 30 dB SNR, 200 packets
     - post-equalizer SINR within 0.5 dB of the double-precision model
   * - Idle-listen power
     - at most 15 % of active 64-QAM receive power
