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
     - ``top-latency-nobuf`` (worst data symbol 639 cycles),
       ``top-latency-buf`` (worst 725 cycles)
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
     - ``top-latency-nobuf`` (639 cycles), ``pn_eq_half``
   * - S4
     - With the status port stalled and the FIFO full, a further confirmed
       packet had nowhere to put its record.
     - Serious
     - A status entry is reserved before a detection is confirmed. Without
       one, the detection is counted as missed.
     - ``sequencer`` (missed detections with a stalled status port)
