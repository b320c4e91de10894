.. ============================================================================
.. design.rst
.. Units and the interfaces between them
.. ============================================================================

=================================
Kinsale-OFDM receiver: design
=================================

1. Structure
============

The top level ``ks_ofdm_rx`` holds eleven units and the shared modules. Every
type named below is defined in ``ks_pkg``. The units are listed below with
their clock.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Module
     - Clock
   * - Registers and power control
     - ``ks_regs``
     - ``clk`` for the APB response, gated clocks of its own otherwise
   * - Front end
     - ``ks_front_end``
     - ``clk``, ``clk_loop`` for the loop updates
   * - Synchronizer
     - ``ks_sync``
     - ``clk`` for the search control, ``clk_corr`` otherwise
   * - Derotator and framer
     - ``ks_derot_framer``
     - ``clk`` for the start capture and the line addresses, ``clk_line``
       for the delay-line macros, ``clk_back`` otherwise
   * - FFT
     - ``ks_fft``
     - ``clk_back``
   * - Joint estimator
     - ``ks_joint_est``
     - ``clk_est``
   * - CPE and interpolator
     - ``ks_cpe_interp``
     - ``clk_back``
   * - Phase-noise equalizer
     - ``ks_pn_eq``
     - ``clk_back``
   * - Demapper
     - ``ks_demapper``
     - ``clk_back``
   * - Header decoder
     - ``ks_header_dec``
     - ``clk_back``
   * - Sequencer
     - ``ks_sequencer``
     - ``clk`` for framer control, events and power outputs,
       ``clk_packet`` otherwise

``clk_back`` and ``clk_est`` come from clock-gate wrappers enabled by
``en_back`` and ``en_est``. The enables are combinational from the
sequencer's registered ``back_needed`` and ``est_needed`` (or the software
overrides), so a gated unit sees the edge after the one that raised its
enable. The sequencer raises ``back_needed`` no later than the cycle in which
it first drives a pulse to a gated unit, and holds it while any context is
active, the framer is framing or a gated unit reports busy. It raises
``est_needed`` at a context's allocation and holds it until the estimator has
written that context's last channel entry and is no longer busy. Signals from
the sequencer to gated units are otherwise levels (``ctx_state``).

The synchronizer gates its own correlators on ``clk_corr``, enabled by its
``corr_active`` output: in each cycle that takes a sample, for 31 cycles
after the last one, and while a search, the coarse angle or the peak window
runs (``sync.rst`` Section 1.1). The framer gates its delay-line macros on
``clk_line``, enabled by ``corr_active``, a pending start, ``framing`` and
the first wrap of the write address after reset (``derot_framer.rst``
Section 3.1). Both gates are transparent to the units' outputs, and
``test_mode`` holds them open.

The register block gates the clocks of its settings, tables and event state
itself, because these change only on an accepted APB write or on an event.
Each gate's enable holds in every cycle in which one of its registers loads,
so no register takes another value than it would on ``clk``. The gates are
listed below. Every gate takes ``test_mode`` as its test enable.

.. list-table:: Clock gates of the register block
   :header-rows: 1

   * - Gate
     - Registers
     - Enable
   * - ``u_gate_settings``
     - ``CTRL`` and the static, per-packet, synchronizer and front-end
       settings (258)
     - Write flag of the register page (``paddr`` below ``0x080``)
   * - ``u_gate_tables``
     - Occupied, full-pilot, pilot and sync-reference tables (5,088)
     - Write flag of the four tables
   * - ``u_gate_events``
     - Event counters, ``IRQ_STATUS``, ``IRQ_ENABLE`` and ``irq`` (199)
     - Any bit of ``events``, or the write flag of the counters,
       ``IRQ_STATUS`` and ``IRQ_ENABLE``

A write flag is loaded in the setup phase of a transfer, on the same
condition as the registered error, and cleared when the transfer completes.
It is high in the access phase of an accepted write to its address group, so
a refused write opens no gate and each enable comes from a flop (or from the
sequencer's registered ``events``). The settings gate also opens for writes
to ``STATUS``, ``BUILD`` and the interrupt registers, which load nothing in
its domain. ``irq`` holds the OR of the enabled status bits, which keeps its
value while neither ``IRQ_STATUS`` nor ``IRQ_ENABLE`` changes. The flags rely
on a setup phase before every access phase, as APB requires. The response
registers (``pready``, the read data, the error and the write flags) load in
every cycle of a transfer and stay on ``clk``.

Synthesized alone (``make synth-regs-nobuf``), the block has 5,838
registers, of which 5,801 sit behind the three gates. In the synthesized no-buffer build
with an ideal clock (``make gating-nobuf``), the enables of the three gates
meet their setup check with at least 9.42 ns and their hold check with at
least 0.09 ns over the slow and fast corners.

``clk_loop`` and ``clk_packet`` come from clock gates inside the front end
and the sequencer, held open by ``test_mode``. The front end opens
``clk_loop`` for a held block sum, a loop update or an AGC measurement
(``front_end.rst`` Section 1). The sequencer opens ``clk_packet`` for a
detection, a back-end report, an active context, an owned packet, a queued
token or record, or a queued status record (``sequencer.rst`` Section 1).
Both enables cover every load of their domain, so neither gate changes an
output. While the receiver listens with nothing in flight, ``clk_packet``
stops and ``clk_loop`` runs for a few cycles per block of 64 beats.
The front end's energy detector keeps its 16-beat histories in register
files with a clock gate on every row, so that one row of each file is
clocked per beat (``front_end.rst`` Section 4).

2. Stream conventions
=====================

The sample side (front end to store write) is valid-only and never stalls.
From the store onward, streams are valid-ready: a beat moves when both are
high, and a valid beat holds its data until it moves. Pulses are one cycle.

3. Interfaces
=============

3.1 Front end to synchronizer and framer
----------------------------------------

``fe_valid`` and ``fe_beat`` follow each accepted ``s_axis`` beat after a
fixed latency. ``fe_beat.time_stamp`` is the sample count of lane 0 since
reset, so it advances by four per beat. ``energy_wake`` is a level,
``power_step`` a pulse.

3.2 Synchronizer to sequencer
-----------------------------

``det_valid`` pulses once per confirmed cross-correlation peak with ``det``:
``start`` is the time stamp of the first body sample of the first full-pilot
symbol, ``cfo`` the CFO word, ``metric`` the peak metric. The pulse comes no
later than the cycle in which the front end's time stamp passes
``det.start + 320``, which leaves the framer its delay-line margin.
``false_alarm`` pulses once per rejected trigger. After a detection the
synchronizer resumes searching at once; it does not re-detect the same
packet.

3.3 Sequencer to framer
-----------------------

``frame_start`` pulses with ``frame_ctx``, ``frame_det`` and
``frame_two_fp``. The framer opens the first full-pilot FFT window at
``frame_det.start - b`` and then one window every ``N + C`` samples: one or
two full-pilot symbols (``SYM_FULL_PILOT``, index 0 and 1), the header
(``SYM_HEADER``, index 0) and data symbols (``SYM_DATA``, index 1 upward).
``frame_nsym_valid`` pulses with the header's ``nsym``: framing ends after data
symbol ``nsym``, or at once if that symbol is already framed. ``frame_stop``
pulses to end framing now. A symbol whose window has started is always
completed, so the FFT always receives whole symbols. ``framing`` is high while
a packet is being framed. A ``frame_start`` while framing ends the current
packet first.

3.4 Framer to FFT, estimator and sequencer
------------------------------------------

``frame_valid`` and ``frame_beat`` carry N/4 beats per symbol, sample
``4j + l`` of the window on lane ``l`` of beat ``j``, derotated, with ``sop``,
``eop`` and the descriptor on every beat. The sequencer counts header and
data symbols at ``eop``.

3.5 FFT to equalizer and estimator
----------------------------------

``fft_valid`` and ``fft_beat``: beat ``j`` carries bins ``bitrev(4j + l)`` on
lane ``l``, with ``sop``, ``eop``, the block exponent and the descriptor. The
equalizer stores header and data symbols and ignores full-pilot symbols. The
estimator captures the last full-pilot symbol of a context (index
``two_fp``) and ignores the rest.

3.6 Estimator to equalizer and sequencer
----------------------------------------

For one context, the estimator first writes ``P`` pilot coefficients
(``coef_valid``, ``coef_wr``, one per cycle at most, pilot index order not
required, ``last`` on the final one), then ``N/4`` beats of ``1/H`` and CSI in
natural order (``inv_valid``, ``inv_wr``, beat ``j`` holding subcarriers
``4j + l``, ``last`` on beat ``N/4 - 1``). Entries of null subcarriers are
written with zero. The writes are valid-only and are always accepted. The
sequencer sets ``coef_ready`` and ``chan_ready`` of the context on the
``last`` writes. ``busy`` is high from the capture's first beat to the last
write.

3.7 Equalizer and CPE
---------------------

When a header or data symbol is completely in its store slot and its pilots
are in its pilot-buffer entry, the equalizer offers ``avail`` (valid-ready,
in arrival order). The CPE reads pilots with ``pilot_req`` (valid-only, one
group of four pilots per cycle, response ``pilot_rsp`` exactly two cycles
later with the pilots and the context's pilot coefficients), frees the entry
with ``release_valid`` and returns one ``traj`` per symbol (valid-ready, in
the same order). The CPE waits for ``coef_ready`` of the symbol's context.
In the buffered build the header interpolates towards data symbol 1, whose
CPE always follows unless framing ended after the header. The trajectory of a
data symbol waits until the context's header is decoded or the context is
aborted. A symbol that is the last one framed once framing has ended, and
every symbol of an aborted context, takes the no-buffer rule.

3.8 Equalizer to demapper and sequencer
---------------------------------------

The equalizer pass of a symbol starts when its ``traj`` has arrived and the
context's ``1/H`` has been written up to the beat it reads. It reads the slot
in natural order, four bins per cycle, and sends ``eq_beat`` (valid-ready)
for every beat holding at least one occupied subcarrier, with ``sop`` on the
first and ``eop`` on the last sent beat. The slot is freed when the pass has
read it. From ``N`` = 256, when at least 48 data subcarriers lie below
``N/2``, the pass of a header sends only the beats below ``N/2`` (beat
``N/8 - 1`` at most), with ``eop`` on the last of them. A symbol that
finds no free slot or no free pilot entry at its first
FFT beat is not stored, and ``overflow_valid`` pulses once with its context.
``quality_valid`` pulses once per symbol with its descriptor and the pilot
error measures.

3.9 Demapper, header decoder and sequencer
------------------------------------------

The demapper sends header-symbol LLRs of data subcarriers, in natural order,
to the header decoder (``hdr_llr``, valid-only, mask per lane, ``sop`` and
``eop``), which returns one ``hdr_result`` per header. Data symbols are held
until the context's header is decoded. A symbol of a context that is aborted,
whose header failed, or whose index exceeds ``nsym`` is consumed without
output. Each header or data symbol consumed gives one ``sym_done_valid``
pulse with its descriptor and ``sym_done_sent`` set when its LLRs were sent
in full. When a context is aborted after its header passed, the demapper
sends the abort beat at the next symbol boundary of its output.

3.10 Sequencer
--------------

The sequencer allocates a context at a detection when a status entry can be
reserved, a context is free and the estimator is idle. A context's packet is
complete when framing has ended, every framed header and data symbol has been
consumed (``sym_done``) or lost (``overflow``), and its channel writes are
done, or once its last data symbol has been sent in full. The record is then
written. The context is freed when the data symbols framed past ``nsym`` have
drained as well. ``ctx_state`` carries
each context's settings and progress to the units.
