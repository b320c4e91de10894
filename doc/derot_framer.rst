.. ============================================================================
.. derot_framer.rst
.. Derotator and framer: delay line, NCO and symbol windows
.. ============================================================================

===========================================
Kinsale-OFDM receiver: derotator and framer
===========================================

1. Design
=========

``ks_derot_framer`` delays the front-end stream by 332 to 380 samples,
depending on the back-off, so that the detection of a packet arrives before
its first full-pilot symbol leaves the delay line. It then cuts the stream
into FFT windows, removes the prefixes,
realigns the lanes to the window start, derotates every sample by the NCO and
sends each window with its descriptor. It serves both builds.

The unit holds the parts below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 28 14 58

   * - Part
     - Clock
     - Function
   * - ``ks_derot_framer``
     - ``clk``, ``clk_line``
     - Request capture, delay line in ``ks_ram_2p``, replay delay
   * - ``ks_derot_framer_ctrl``
     - ``clk_core``
     - Packet timeline, windows, lane realignment, NCO, descriptors
   * - ``ks_derot_framer_rotate``
     - ``clk_core``
     - Lane phases, four 14-stage CORDIC rotators, output

The capture of ``start``, ``stop`` and ``nsym_valid`` is always clocked.
Each of these pulses flips a request bit on ``clk``, and the core takes the
request when the bit differs from its own copy, so a pulse that arrives
while ``clk_core`` is gated waits for the first core edge. ``clk_core`` must
run while ``framing`` is high, because the windows are cut from the live
stream. The delay line's address, fill and stamp registers run on ``clk``
and its macros on ``clk_line`` (Section 3.1).

2. Ports
========

The ports are those of the instance in ``ks_ofdm_rx``.

.. list-table:: Ports
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Function
   * - ``clk``, ``clk_core``
     - in
     - Free-running clock and the gated back-end clock
   * - ``rst_n``
     - in
     - Synchronized reset
   * - ``test_mode``
     - in
     - Holds the delay-line clock open
   * - ``corr_active``
     - in
     - The synchronizer's correlator clock runs
   * - ``static_set``
     - in
     - ``log2n``, ``cp_quarter`` and ``backoff``
   * - ``in_valid``, ``in_beat``
     - in
     - Front-end beats with their time stamps
   * - ``start``
     - in
     - Pulse, frame a packet from ``start_det`` with ``start_ctx`` and
       ``start_two_fp``
   * - ``stop``
     - in
     - Pulse, end framing now
   * - ``nsym_valid``, ``nsym``
     - in
     - Pulse with the data-symbol count of the header
   * - ``framing``
     - out
     - High while a packet is being framed or its windows are in flight
   * - ``out_valid``, ``out_beat``
     - out
     - Derotated window beats with ``sop``, ``eop`` and the descriptor

3. Start timing
===============

The delay line holds 256 beats, 96 for the start delay and 160 of room for
replays, enough for one replay of the longest window (Section 4.1). Each
beat is read back ``K + R`` beats after its own write, with::

    K = min(95, 83 + ceil(b / 4))

where ``b`` is the static back-off and ``R`` the replay delay, which is zero
unless a start has come during a window. ``K`` is at least one, so the read
never meets the write of its cycle, and the sum is registered because ``b``
changes only while idle. A request is taken one cycle after its pulse. The first
window starts at ``W0 = det.start - b``, and it must not have passed the
realignment stage when the start is taken. ``frame_start`` must therefore
pulse no later than the cycle in which the front end presents the beat with
time stamp ``W0 + 4K``.

The framer is sized for a ``det_valid`` no later than the beat that passes
``det.start + 320``, and the sequencer sends ``frame_start`` two cycles
later. At the worst lane alignment of ``W0`` that takes ``82 + ceil(b / 4)``
beats, so ``K`` keeps one beat in hand up to ``b = 48`` and meets the
deadline up to ``b = 53``. The synchronizer's own bound is
``det.start + 315``, against which ``K`` keeps two beats in hand up to
``b = 50`` and one up to ``b = 54``, and meets the deadline up to
``b = 58``. For back-offs over 48 the synchronizer also keeps the start at
or after lag ``b - 48`` of its 32-lag window (``sync.rst`` Section 6). A
start that comes too late frames nothing, ``framing`` falls again, and an
assertion fires.

3.1 Delay-line clock
--------------------

The four macros behind ``ks_ram_2p`` are clocked by ``clk_line``, from a
``ks_clock_gate`` whose enable is high in the cases below.

.. list-table:: Delay-line clock enable
   :header-rows: 1
   :widths: 34 66

   * - Term
     - Reason
   * - ``corr_active``
     - The synchronizer can still find a packet in the samples being written
   * - ``start``, or a start seen and ``framing`` still low
     - The request is waiting for ``clk_core``
   * - ``framing``
     - Windows are cut from the line
   * - Write address not yet wrapped after reset
     - Every word is written once, so no read returns an unknown word

The write address and the time stamps stay on ``clk``, so a beat that
arrives while the clock is stopped is not written and its slot keeps an
older beat. Such a slot is read up to ``K + R`` beats later under the stamp
of the beat that was skipped. No window reaches it. The first window of a
packet starts at ``W0 = det.start - b``, and a trigger needs 24 beats of the
autocorrelation after the correlators last woke, the plateau must last 768
samples from the trigger, and the crossing must pass the prefix after it.
That puts ``W0`` at least 650 samples after the first sample that the
correlators took, and from that sample until the detection ``corr_active``
stays high in every cycle. The synchronizer's drain then covers the two
cycles to ``start``, and ``framing`` covers the rest of the packet. A replay
reads beats before ``W0`` again but opens the window only at ``W0``, and the
realignment takes the beat of ``W0`` and the one after it. With
``energy_gate`` clear the correlators run whenever samples flow and the
line with them.

The read data and the stamps of skipped slots can differ from those of an
always-clocked line while the framer is idle, but ``framing``, ``out_valid``
and ``out_beat`` cannot. ``test_mode`` holds the clock open.

4. Windows
==========

Window ``k`` of a packet starts at ``W0 + k (N + C)`` and holds ``N``
samples. It leaves as ``N/4`` beats, beat ``j`` carrying window samples
``4j`` to ``4j + 3`` on lanes 0 to 3, with ``sop`` on the first beat and
``eop`` on the last. The samples between windows (the prefix less the
back-off, and the back-off before the next window) are dropped. Because
``N + C`` is a multiple of four, every window of a packet starts on the same
input lane, and the realignment takes the upper lanes of one input beat and
the lower lanes of the next.

The descriptors follow the order below, each with ``start_ctx`` and the
back-off.

.. list-table:: Window order
   :header-rows: 1
   :widths: 22 26 52

   * - Window
     - Descriptor
     - Condition
   * - 0
     - ``SYM_FULL_PILOT``, 0
     - Always
   * - 1
     - ``SYM_FULL_PILOT``, 1
     - ``start_two_fp`` set
   * - next
     - ``SYM_HEADER``, 0
     - Always
   * - then
     - ``SYM_DATA``, 1 upward
     - Until framing ends

Framing ends by the rules below. A window that has started is always sent in
full, so the FFT only receives whole symbols.

.. list-table:: End of framing
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Result
   * - ``nsym_valid``
     - No window after data symbol ``nsym`` is opened. If that symbol or a
       later one is already being sent, framing ends with it, and if it is
       already sent, framing ends at once.
   * - ``stop``
     - No further window is opened.
   * - Data symbol 255
     - No further window is opened.
   * - ``start`` while framing
     - The current packet ends as for ``stop``, and the new packet waits for
       its first window.

``framing`` rises within two cycles of ``start`` and falls one cycle after
the ``eop`` of the last window leaves the unit, so the sequencer can count
windows up to the fall.

4.1 Start during a window
-------------------------

When a new start arrives during a window of the previous packet, that window
is still sent in full with its own descriptor. If the new packet's first
window starts before the old window is finished, the framer lengthens the
delay line by the old window's remaining beats plus two, and by at least
five beats (``R`` of Section 3), in the cycle in which the first window
start reaches the realignment stage. The read address then steps back, the
stream runs again from an earlier beat with its own time stamps, and the
first window of the new packet opens when it passes the second time, after
the old window has ended. The new packet therefore always opens with its
first full-pilot symbol, whatever the SNR, and all its windows leave ``R``
beats later than they would otherwise.

The samples of the old window after the new first window start are not
meaningful. The sequencer only sends a start while framing when the header
of the old packet is still pending, and then discards the old window.

A replay takes ``max(N/4 - j + 2, 5)`` beats, where ``j = floor(W0 / 4) -
floor(Ws / 4)`` is the number of beats of the old window already sent,
``W0`` is the new first window start and ``Ws`` the first sample of the old
window, both in the time stamps of the stream. The floor of five beats
covers the read path. The stepped-back stream reaches the realignment stage
four cycles after the replay is taken, and the first window takes the beat
before its start from the second pass as well. A first window start in the
last two beats of the old window (``j`` of ``N/4 - 2`` or ``N/4 - 1``) would
otherwise be replayed by four or three beats, and the first window would
open with lanes of a later beat or never open. ``R`` adds up over
several such starts and returns to zero only when the framer is idle (no
timeline, no window being sent and no start pending), at which point the
stream skips forward to the normal delay.

``R`` is at most 160 beats, the room that the line has beyond its start
delay. A start whose replay would take ``R`` past 160 is not replayed. Its
first window is not sent, though its descriptor is used up, and the packet
opens with its second full-pilot symbol (``start_two_fp`` set) or its
header, at the times that it would have without the conflict. At ``N`` =
512 a replay takes up to 130 beats, so this can happen to the second such
start before the framer is idle. At ``N`` = 256 it can happen to the third.
The sequencer drops a packet with one full-pilot symbol that has lost its
first window, because its capture is gone (``sequencer.rst`` Section 6). A
packet with two is received from its second full-pilot symbol, which is its
capture.

5. NCO and derotation
=====================

The NCO phase of the sample with time stamp ``n`` of a packet is::

    phase(n) = (n - W0) * det.cfo   mod 2^32

from the first window start on, prefixes included. The phase of lane ``l`` of
an aligned beat is the beat phase plus ``l`` times the CFO word, and the beat
phase advances by four times the word every beat. Each lane is rotated by
minus its phase rounded to a 16-bit binary angle. The CORDIC works on the
14-bit samples with two more fraction bits, and the result is rounded to the
nearest integer and saturated to the 14-bit range. The error against the
exact rotation is at most 2 LSB, and 1.09 LSB was the worst seen in the unit
test (``make test-derot_framer``).

6. Latency
==========

From the front-end beat that holds the last sample of a window to the
``eop`` of that window takes at most ``K + 22`` cycles, mostly the ``K``
beats of the delay line and the 18 cycles of the rotator. That is 105 cycles
at ``b = 0``, 107 at ``b = 8`` and 117 from ``b = 48``. After a replay every
window of the packet takes ``R`` cycles more.

Synthesis alone at the slow corner (``make synth-derot_framer``) gives
37,983 cells, of which 5,502 are registers, and an area of 0.98 mm2 with the
delay line macros. Both ports of the four macros are clocked by the one
clock-gate cell (``sg13g2_slgcp_1``). It meets 96 MHz with 0.17 ns of slack
by the layout estimate.

7. Verification
===============

``make test-derot_framer`` runs ``tb_derot_framer``, which checks every
output sample against the exact derotation of the recorded input at the
window positions, within 2 LSB, and every descriptor, ``sop``, ``eop`` and
window count against a model of Section 4. ``make test-sample_side`` runs the
front end, the synchronizer and the framer together with a sequencer that
starts framing two cycles after ``det_valid``, at back-offs up to 64 samples,
and checks the windows and the residual CFO after derotation.

``make test-derot_framer_random_state`` runs the same testbench with every register
of ``ks_derot_framer`` starting from a random value before reset.

Both ``tb_derot_framer`` and ``tb_sample_side`` hold a second framer with
``test_mode`` set on the same inputs and fail in any cycle in which
``framing``, ``out_valid`` or ``out_beat`` differ between the two. In
``tb_derot_framer`` the correlators are modelled as running only from 16
samples before each first window start until four beats after its start
pulse, plus bursts of 1 to 259 cycles every 701 cycles, which is far later
than the synchronizer's 650 samples. ``tb_sample_side`` runs its five
packets a second time with the energy gate set and 8,000 samples of noise
before each, taking ``corr_active`` from the synchronizer.

.. list-table:: Framer test cases
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Content
   * - Start at the deadline
     - ``N`` 128 at back-offs 0, 1, 8, 13, 45 and 48, the first window on
       lane 3, started in the last cycle that the detection deadline allows
   * - Count in the header
     - ``N`` 64, count 3 given during the header
   * - Late count
     - ``N`` 128, two full-pilot symbols, count 2 given during data 3
   * - Stops
     - ``N`` 256 stopped inside data 3, ``N`` 512 stopped in a prefix
   * - Gated starts
     - Three packets at ``N`` 64 and ``C`` 8, each start pulsed with
       ``clk_core`` gated
   * - Start while framing
     - New first window inside the window being sent at ``N`` 128 and 512
       and twice in a row at ``N`` 64, each opened with its first full
       pilot after a replay (four replays counted), and a new first window
       in a prefix
   * - Start at a window's end
     - ``N`` 64, new first windows 56 and 61 samples into the window being
       sent, on lanes 0 and 1, each replayed by five beats and opened with
       its first full pilot (nine replays counted in all cases)
   * - Second start at ``N`` 512
     - A start 16 samples into a window (a replay of 126 beats), then a
       second start 16 samples into the header window of the new packet,
       once with one and once with two full-pilot symbols. The second
       packet's first window is not sent and it opens with its header or
       its second full pilot (two dropped first windows counted), and the
       replay returns to zero afterwards
   * - No count
     - Framing ends after data symbol 255
   * - Saturation
     - Full-scale corners under a CFO of an eighth of a turn per sample
   * - Gaps and reset
     - Input gaps in a packet, reset inside a window, then a clean packet
   * - Idle listening
     - 5,000 beats with the correlators asleep but for their bursts (the
       line clock must be closed for at least 3,000), then ``N`` 128 with a
       start inside its data window and a replay
