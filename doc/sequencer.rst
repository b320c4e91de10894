.. ============================================================================
.. sequencer.rst
.. Sequencer: contexts, framing control, aborts and status records
.. ============================================================================

==================================
Kinsale-OFDM receiver: sequencer
==================================

1. Design
=========

``ks_sequencer`` follows every confirmed detection to its status record. It
confirms detections against the free entries of the status FIFO, gives each
one a tag, allocates one of the two packet contexts, starts and stops the
framer, tracks every framed header and data symbol until it is consumed or
lost, takes the header result, aborts packets on the errors of
``interface.rst`` Section 8, and writes exactly one record per confirmation
in confirmation order. It drives the clock enables of the gated units.
Both builds use the same unit.

Most of the unit runs on ``clk_packet``, the output of its own clock gate,
which stops while the receiver listens with nothing in flight. The gate's
enable ``packet_en`` is the OR of the terms below, each of which covers the
loads of the registers listed with it. ``test_mode`` holds the gate open.

.. list-table:: Packet clock domain
   :header-rows: 1
   :widths: 38 62

   * - Enable term
     - Registers it covers
   * - ``det_valid``
     - Token slots, ``token_write``, ``next_tag``, start capture
       (``frame_ctx``, ``frame_det``, ``frame_two_fp``), allocation of a
       context
   * - ``hdr_valid``, ``overflow_valid``, ``quality_valid``,
       ``sym_done_valid``
     - The registered fields of each back-end report, loaded with their
       valid only
   * - Any context active
     - Both contexts (every symbol, header, channel, abort, completion and
       release event acts only on an active context)
   * - Owned packet
     - ``frame_nsym`` and the packet extent of Section 3, loaded only while
       a packet is owned
   * - Token queued, or record not idle
     - Record state and record, the mean (Section 7.2), ``token_read`` and
       the token count
   * - Status record queued
     - The status FIFO

The enable is high in every cycle in which a register of the domain would
load, so the gated unit gives the same outputs as the ungated one in every
cycle. The report fields and the extent hold stale values while the gate is
closed, and are read only after a cycle in which it was open. The framer
control, the timeout timer, ``oldest``, the event pulses, ``locked`` and the
power outputs stay on ``clk``, because they load on every cycle or change
while listening (a false alarm, a missed detection).

The source files are listed below.

.. list-table:: Modules
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``ks_sequencer``
     - Detection, tags, the record order, framer control, timeout, records,
       events and power outputs
   * - ``ks_sequencer_context``
     - One packet context, its symbol count, aborts, completion and quality
       sums
   * - ``ks_sequencer_mean``
     - Bit-serial rounded means of the quality sums

2. Ports
========

The ports are given below. The types are those of ``ks_pkg``.

.. list-table:: ks_sequencer ports
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Function
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous reset, active low
   * - ``test_mode``
     - in
     - Holds the packet clock gate open
   * - ``rx_enable``, ``rx_idle``
     - in, out
     - Reception enable, and idle (no context, no framing, units idle)
   * - ``static_set``
     - in
     - ``max_nsym`` and ``timeout`` are read
   * - ``pkt_set``, ``gain``
     - in
     - Captured at confirmation
   * - ``det_valid``, ``det``, ``false_alarm``, ``power_step``
     - in
     - Synchronizer and front end
   * - ``locked``
     - out
     - High from allocation until the header is decoded, the packet is
       aborted or its framing is stopped
   * - ``frame_*``, ``framing``
     - out, in
     - Framer control of ``design.rst`` Section 3.3
   * - ``frame_valid``, ``frame_beat``
     - in
     - Framed beats, counted at ``eop``
   * - ``est_busy``, ``coef_*``, ``inv_*``
     - in
     - Estimator activity, its last writes and the estimate flags
       (``inv_wr.est``) of its last ``1/H`` beat
   * - ``hdr_valid``, ``hdr_result``
     - in
     - Header results
   * - ``overflow_*``, ``quality_*``, ``sym_done_*``
     - in
     - Lost symbols, pilot quality and consumed symbols
   * - ``out_stalled``, ``units_busy``
     - in
     - LLR port stalled, and any gated unit busy
   * - ``ctx_state``
     - out
     - Context state of Section 4.1 as the units see it
   * - ``back_needed``, ``est_needed``
     - out
     - Clock requests of Section 8
   * - ``events``
     - out
     - One-cycle event pulses of Section 7
   * - ``m_axis_status_*``
     - out, in
     - Status records, valid-ready

3. Detections
=============

A detection is handled in the cycle of ``det_valid`` as listed below. An
entry can be reserved when the records in the FIFO and the records still
owed are fewer than ``CFG.status_depth`` (4).

.. list-table:: Detection
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Action
   * - The detection starts inside the packet being framed (below)
     - ``false_alarm`` event, no tag and no record
   * - No entry can be reserved
     - ``missed`` event, nothing else
   * - Reception disabled
     - Record with outcome disabled
   * - A context is free, the estimator is idle, no packet whose header has
       passed is being framed, and no replaced packet is still framing
     - Context allocated (the lower free index), framing started
   * - Otherwise
     - Record with outcome dropped

Once the header of the packet being framed has passed, the packet's end is
known. It is the sample after the body of its last data symbol,
``start + (F + nsym) (N + C) + N``, with ``start`` the packet's ``det.start``
and ``F`` its full-pilot count. A detection whose ``det.start`` lies before
that end is a trigger on the packet's own data symbols and is not confirmed.
The end is formed by shifts and adds in three registered steps after the
header result, and a detection in those three cycles is dropped. The
comparison uses the low 20 bits of the difference, which covers the longest
packet (about 165,000 samples).

The estimator is idle when ``est_busy`` is low and no context waits for its
channel. Every confirmation takes the next tag, counting from 0 after reset
and wrapping at 256, and owes one record. A dropped or disabled record is
written as soon as the records owed before it have been written.

4. Contexts
===========

4.1 State
---------

Each context drives one ``ctx_state_t``, whose fields are listed below. All
fields are cleared at allocation and at release.

.. list-table:: ctx_state fields
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``active``
     - Allocated, until its record is written and its symbols have drained
       (Section 4.5)
   * - ``tag``, ``set``
     - Tag and packet settings taken at confirmation
   * - ``framing_done``
     - The framer has finished the packet
   * - ``last_framed``
     - Index of the last data symbol framed, 0 for none
   * - ``hdr_done``, ``hdr_ok``, ``nsym``
     - Header result taken, header valid, its ``nsym``
   * - ``coef_ready``, ``chan_ready``
     - The estimator's ``last`` pilot coefficient and ``last`` 1/H beat
   * - ``aborted``
     - The packet is aborted

The units see each context through ``ctx_state``, which shows the header
result later than the sequencer takes it. There ``hdr_done``, ``hdr_ok`` and
``nsym`` stay low until ``chan_ready`` is set (or until the result, when the
capture was never framed), and ``hdr_ok`` and ``nsym`` stay zero in a packet
aborted for a failed estimate. The demapper releases data symbols only on
``hdr_done``, so no LLR of a packet leaves before its estimate result is
known. The sequencer's own decisions (lock, ``frame_nsym``, the packet
extent, truncation) use the result from the cycle in which it is taken.

4.2 Symbols
-----------

The ``eop`` of a framed header or data symbol adds one to the context's
count of symbols in flight, and each ``sym_done`` or ``overflow`` of the
context takes one away. ``delivered`` counts the ``sym_done`` pulses of data
symbols with ``sym_done_sent`` set. The ``eop`` of the full-pilot symbol with
index ``two_fp`` marks the context's capture, after which its estimate
always runs to its last write.

The reports of the back end (``hdr_*``, ``overflow_*``, ``quality_*`` and
``sym_done_*``) are registered once on entry, all alike, so that their order
is kept.

4.3 Header result
-----------------

A result is taken for an active context whose header has been framed and
which has no result yet. A header is valid when ``crc_ok`` is set and
``nsym`` is between 1 and ``max_nsym``. A valid header sets ``hdr_ok`` and
``nsym`` and, if the framer is still framing the packet, is passed on with
``frame_nsym_valid``. An invalid header aborts the packet with a header
error. An aborted packet still takes its result, for its record only.

A result that arrives for a freed context is ignored, and one that meets a
newly allocated context finds its header not yet framed. This holds because
the decoder answers 28 cycles after the header's last LLR, and a new
packet frames its header at least two symbol periods after allocation.

4.4 Estimate result
-------------------

The last ``1/H`` write of a context (``inv_wr.last``, with ``inv_wr.ctx``)
carries ``est_flags_t``. It sets ``chan_ready`` and stores ``fallback`` for
the record. A set ``failed`` aborts the packet with outcome estimate failed
(Section 6), which stops the framer if the packet is being framed and leaves
the header fields of the record zero. A packet that is already aborted
keeps its outcome, and its header fields are those of that outcome. The
flags of other writes are ignored.

When the header result is taken first, which can happen from ``N`` = 256
because the header pass reads only the lower half of ``1/H``, the data
symbols wait in the demapper for the estimate result. Their trajectories
wait as well, because the interpolator reads ``hdr_done``.

4.5 Completion
--------------

A context completes when all of the following hold:

* its framing has ended,
* every framed header and data symbol has been consumed or lost, or the
  packet has ended (below),
* its channel writes are done, or its capture was never framed and
  ``est_busy`` is low,
* its header result has been taken, or it is aborted and its header was not
  sent to the decoder (``sym_done_sent`` of the header symbol).

Its record is then written when its turn in the record order comes. The
context is freed in the same cycle if no framed symbol is still in flight,
and otherwise once the last of them has been consumed or lost. Until then it
stays active, because the units still read its state for those symbols, and
it takes no abort and no further part in the record.

A packet has ended when its data symbol ``nsym`` is consumed with
``sym_done_sent`` while its valid header result is taken. The demapper
commits to a packet's last data symbol when it starts to read it, and
neither drops it nor sends an abort beat after that point, so the stream has
then ended with ``tlast``. At ``N`` = 64 several data symbols past ``nsym``
are framed before the header result and still drain for some hundreds of
cycles, which no longer holds back the record.

5. Framer control
=================

5.1 Start and stop
------------------

``frame_start`` follows its detection by two cycles, with ``frame_ctx``,
``frame_det`` and ``frame_two_fp`` held from then on. A detection that
replaces a packet still being framed with its header pending sends
``frame_stop`` one cycle before the start. A stop asked for while a start is
on its way waits one cycle, so the two never share a cycle. ``frame_stop``
is sent once per packet for a power step while the header is pending, for
an abort, and when reception is disabled.

5.2 End of framing
------------------

The framer reports no context with ``framing``, so the sequencer tracks the
packet it framed last and, after a replacement, the packet it replaced. The
replaced packet has ended once ``framing`` is low or a beat of another
context appears. The last packet has ended once ``framing`` is low after the
framer has taken its start, provided its framing was seen or a stop of it
has reached the framer. Framing that ends before the header is framed, or
short of the header's ``nsym``, aborts the packet as truncated.

6. Aborts
=========

The causes are listed below in the order that decides the outcome when two
meet in one cycle. The first abort of a packet sets its outcome, and an
abort of the packet being framed also stops the framer. A packet that has
ended (Section 4.5) is not aborted, and its outcome is ok even when an
abort came after the demapper had started its last data symbol. Such an
abort (an overflow of a symbol past ``nsym``, a timeout or a disable) still
shows as ``aborted`` to the units, which then drop the remaining symbols
sooner.

.. list-table:: Aborts
   :header-rows: 1
   :widths: 24 76

   * - Outcome
     - Cause
   * - Overflow
     - The first ``overflow_valid`` of the context
   * - Estimate failed
     - ``failed`` on the context's last ``1/H`` write
   * - Header error
     - An invalid header result
   * - Dropped
     - The ``eop`` of the header before that of the capture. The framer
       leaves out the first window of a start that it cannot replay
       (``derot_framer.rst`` Section 4.1), and with one full-pilot symbol
       that window is the capture, so the packet cannot be estimated.
   * - Truncated
     - Framing ended before the header, or a valid header with ``nsym``
       above ``last_framed`` after framing ended. A result that shows the
       truncation aborts in the cycle it is taken, so ``hdr_ok`` is never
       seen alone.
   * - Timeout
     - The timer of Section 6.1
   * - Disabled
     - ``rx_enable`` low

6.1 Timeout
-----------

One timer serves both contexts. It counts while some context is active, not
aborted, not ended and not complete, and either ``out_stalled`` is high or nothing
progressed in the cycle. Progress is any of ``frame_valid``,
``sym_done_valid``, ``hdr_valid``, ``quality_valid``, ``coef_valid``,
``inv_valid`` and ``overflow_valid``. Other cycles reload it. After
``timeout`` counted cycles in a row, the oldest such context is aborted with
a timeout and the timer starts again, so a lasting stall times out both
contexts, the older one first. A ``timeout`` of 0 never fires.

7. Records and events
=====================

7.1 Record fields
-----------------

The fields of a record are taken as listed below. The reserved bits are
zero.

.. list-table:: Record fields
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Source
   * - ``tag``
     - The confirmation's tag
   * - ``outcome``
     - The first abort, ok otherwise or when the packet has ended
   * - ``flags``, ``nsym``
     - The header result when it was valid and the outcome is not estimate
       failed, zero otherwise
   * - ``delivered``
     - Data symbols consumed with ``sym_done_sent``
   * - ``cfo``, ``timing``
     - ``det.cfo`` and ``det.start`` at confirmation
   * - ``gain``
     - ``gain`` in the cycle of ``det_valid``
   * - ``evm``
     - Rounded mean over the packet's measured symbols (7.2), zero when none
       was measured
   * - ``snr``
     - ``-10 log10`` of the mean EVM (7.2), ``0x7fff`` when the EVM sum is
       zero, zero when no symbol was measured
   * - ``est_fallback``
     - ``fallback`` of the context's last ``1/H`` write, zero in a dropped
       or disabled record and when no estimate ran

7.2 Quality means
-----------------

The means cover the header symbol and the data symbols up to ``nsym``. A
symbol is measured when ``quality_valid`` reports it. The equalizer reports
only symbols equalized with their packet's own channel (``pn_eq.rst``
Section 3.3), so a symbol that the CPE took after an abort and before the
packet's coefficients is not measured. A data symbol measured before the
header result is counted at once. The context keeps a snapshot of its sums
before each of data symbols 1 to 4, so when the result arrives, the symbols
past ``nsym`` (all data symbols for an invalid header) are taken back by
restoring the snapshot before symbol ``nsym + 1``. Without that snapshot
(``nsym`` of 4 or more, or symbol ``nsym + 1`` lost), the early symbols stay
counted. A packet that completes without a header result keeps only its
header symbol, because its count of data symbols is not known. Symbols
measured after the result count only up to ``nsym``. At most 256 symbols are
counted.

The mean EVM is formed by ``ks_sequencer_mean``, a restoring division of
``sum + count/2`` by the count, one quotient bit per cycle. It takes 18
cycles per record. The record's SNR is ``10 log10(count 2^16 / sum)`` of the
same EVM sum, so that it is always the SNR of the record's own EVM. A mean of
the symbols' SNRs in dB would sit above it whenever the symbols differ, by
several dB for a short packet with one poor symbol. The SNR is formed beside
the division from the leading-one positions of the sum and the count, a
64-entry table of ``log2`` over the six bits below each, and a registered
multiply by ``10 log10(2)``, within about 0.07 dB of the exact value. The
symbols' own SNRs are not used.

7.3 Order and events
--------------------

Every confirmation places a token in a queue of ``CFG.status_depth``
entries. A dropped or disabled token carries its record, and the others
name their context. The head token's record is written into ``ks_fifo`` as
soon as it is ready. Because a confirmation needs a free entry, a record
never waits for FIFO space.

The events are registered one-cycle pulses. ``record`` and the outcome bit
of every outcome but ok pulse together, one cycle after the record enters
the FIFO (``est_failed`` for estimate failed). ``est_fallback`` pulses with
``record`` when the record's ``est_fallback`` is set, whatever its outcome.
``missed`` pulses one cycle after its detection, and ``false_alarm`` pulses
one cycle after its input or after a detection inside the packet being
framed.

8. Power outputs
================

The power outputs are registered, so each reflects the previous cycle. They
are listed below.

.. list-table:: Power outputs
   :header-rows: 1
   :widths: 20 80

   * - Output
     - High while
   * - ``back_needed``
     - A context is active or being allocated, the framer is framing, or a
       gated unit is busy
   * - ``est_needed``
     - A context is being allocated, a context waits for its channel, or
       ``est_busy`` is high
   * - ``rx_idle``
     - No context is active or being allocated, the framer is idle, and no
       unit is busy

The reset values are those of the idle state: ``rx_idle`` is high, and
``back_needed`` and ``est_needed`` are low. The register block samples them
while a transfer is open, and the first transfer after a reset opens before
the first edge out of reset.

9. Timing
=========

The latencies are listed below in ``clk`` cycles.

.. list-table:: Latency
   :header-rows: 1
   :widths: 62 38

   * - Path
     - Cycles
   * - ``det_valid`` to ``frame_start``
     - 2
   * - ``power_step`` or abort to ``frame_stop``
     - 1, or 2 when a start is on its way
   * - ``hdr_valid`` to ``frame_nsym_valid``
     - 2
   * - Back-end report to ``ctx_state``
     - 2
   * - Context complete to its record at the FIFO output
     - 20
   * - Detection to a dropped or disabled record at the FIFO output
     - 3

Synthesis alone at the slow corner (``make synth-sequencer``) gives 10,664
cells, of which 2,066 are registers and one is the clock gate
(``sg13g2_slgcp_1``), in 175,743 um2, and meets 96 MHz with 0.05 ns of
slack by the layout estimate. The critical paths run from the input ports
under the unit constraints' 30 % input budget.

10. Verification
================

``tb_sequencer`` plays the units around the sequencer with models written
from ``design.rst`` Section 3: a framer that obeys start, stop and
``nsym``, an estimator, an equalizer that waits for the channel, a demapper
that holds data symbols until the header and drops those of an aborted
packet (except a last data symbol that it has started), a header decoder
with a per-packet latency, and an LLR sink and a status sink with random or
stalled ready. Every record is compared with the
testbench's own expectation, field by field. The tests are listed below.

.. list-table:: Tests
   :header-rows: 1
   :widths: 34 66

   * - Target
     - Content
   * - ``make test-sequencer``
     - Seed 1 from reset
   * - ``make test-sequencer_random_init``
     - Seed 7 with the sequencer's registers started at random values

Both run the same scenarios, listed below.

.. list-table:: Scenarios
   :header-rows: 1
   :widths: 26 74

   * - Scenario
     - Content
   * - Ok and lock
     - Packets of 1 to 20 data symbols, ``locked`` until the header result
   * - Record SNR
     - Symbol SNRs at random, independent of the EVMs. Packets with no
       pilot error, with EVMs near 48 dB, near 0 dB and spread from 0 to
       43 dB. Every record's SNR must lie within 0.1 dB of ``-10 log10`` of
       its mean EVM
   * - Back to back
     - A second packet allocated while the first drains
   * - Header errors
     - Bad CRC, ``nsym`` 0 and ``nsym`` above ``max_nsym``
   * - Overflow
     - A lost data symbol, a lost header, and a loss after the header was
       sent, whose record waits for the result
   * - Timeout
     - A stalled output port, no progress after a stop, and two contexts
       behind one stall, oldest first
   * - Truncated
     - Power step and replacing detection with the header pending, framing
       ended before the header with and without the capture, and a header
       within the framed symbols
   * - Dropped
     - Estimator busy or awaited, a header passed while framing, both
       contexts busy with the records in confirmation order
   * - Inside a packet
     - Two detections that start inside a packet whose header passed, one of
       them on its last body sample, each a false alarm with no tag, then a
       dropped detection that starts on the sample after the packet
   * - Disabled
     - Disable in mid-packet, a detection while disabled, and disable after
       and before the start reaches the framer
   * - After the last symbol
     - A header decoded 60 cycles after its symbol, so that data symbols past
       ``nsym`` are framed, and those symbols held in the equalizer after
       symbol ``nsym`` has been sent. A disable, or a 40-cycle timeout, after
       the last data symbol is sent must leave the record ok, the record
       must leave within 300 cycles while the symbols are held, and the
       context must stay active until they drain, through a further disable
   * - Last symbol started
     - The output port stalled for 200 cycles on the last data symbol, with
       a 40-cycle timeout or a disable during the stall. The packet is
       aborted while the symbol is held, and its record must be ok once the
       symbol has been sent in full
   * - Lost first window
     - The framer leaves out the first window, with one full-pilot symbol
       (dropped) and with two (ok, all data symbols delivered)
   * - Estimate
     - Fallback and failure alone in context 0 and in context 1 behind a
       stalled packet of context 0. A header pass ahead of the last ``1/H``
       beat, with a valid or invalid header taken five cycles before a
       failed estimate or in its cycle, and a valid header before a fallback. A
       lost header before a failure, a lost data symbol in the cycle of a
       failure, a fallback packet that overflows later, a timeout while a
       failing estimate is late after the header has passed, and a disable
       before a failure and in its cycle
   * - Missed
     - Status port stalled until the FIFO and the owed records fill
   * - Tags
     - 300 confirmations, wrapping the tag
   * - Random
     - 60 packets with random length, header errors, losses and output
       stalls
   * - Reset
     - Reset with packets and records in flight, then a detection in the
       first cycle after it and a fresh run

   * - Gate edges
     - Three records held in the status FIFO with ready low while the unit
       is otherwise idle, then taken one at a time with idle cycles between

The testbench also checks the event counts against the records, the power
outputs against the context state, that no record leaves before its header
result or channel estimate, that ``ctx_state`` never shows a header result
before ``chan_ready``, and that no LLR beat is offered for a packet whose
estimate failed. A second instance with ``test_mode`` high runs beside the
unit on the same inputs, and every output of the two must be equal in every
cycle of every scenario (the status data while valid). The packet clock must be stopped while the unit listens after reset
and after the scenarios. The unit's assertions check that no register of the
packet domain changes in a cycle after ``packet_en`` was low, in both
instances, and the proof of ``formal.rst`` checks the same in the ungated
model.
