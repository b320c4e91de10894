.. ============================================================================
.. joint_est.rst
.. Joint estimator: structure, formats and latency
.. ============================================================================

=======================================
Kinsale-OFDM receiver: joint estimator
=======================================

1. Design
=========

``ks_joint_est`` estimates the channel and the phase-noise components of a
packet from its last full-pilot symbol, by the method of *Kinsale-OFDM
receiver: algorithm*, Section 3, which follows *A Non-Iterative Technique
for Phase Noise ICI Mitigation in Packet-Based OFDM Systems*, Section II,
equations (5) to (10). It writes the pilot coefficients and
then the reciprocal channel and CSI of every subcarrier into the context's
bank of the channel store. The unit runs on ``clk_est`` and does one
estimate at a time.

An estimate passes through the steps below. The first three overlap the
arrival of the symbol.

.. list-table:: Steps of an estimate
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Work
   * - Power profile
     - While the framer delivers the window samples ``y_n``, four per cycle,
       the lags ``G(d) = sum_n |y_n|^2 exp(-j 2 pi d n / N)``, ``d = 0..4``,
       are accumulated. They give the first sum of the matrix.
   * - Capture
     - The FFT bins of the symbol are written to the bin workspace in the
       order they arrive.
   * - Projections
     - The bins are split into ``D = N / W`` classes of ``W`` bins by
       ``k mod D``. The FFT's bit-reversed order completes the classes one
       after another, and each complete class runs ``Q + 1`` jobs, one per
       component. A job rotates the bins by the pilot code, takes a
       ``W``-point inverse transform and adds the result, times
       ``exp(+j 2 pi (c - q) t / N)``, into the projection workspace.
   * - Gram sums
     - ``sum_(t<L') conj(V_a(t)) V_b(t)`` for the 10 entries of the
       off-centre block and the 4 of the centre column (5 entries at
       ``Q = 2``).
   * - Solve
     - The matrix is formed from the lags and the Gram sums, normalized,
       and the reduced system ``M_rr pbar_r = -m_r0`` is solved by an
       ``LDL^H`` factorization with the shared reciprocal unit. ``Q = 0``
       skips this step and the previous one.
   * - Taps
     - ``h(t) = sum_q pbar_q V_q(t)`` for ``t < L'`` and their energy.
   * - Channel pass
     - For each class ``d`` the taps, turned by ``exp(+j 2 pi d t / N)``,
       run through the same transform engine, which returns ``H_k`` for
       ``k = d + D m``. The values are written to the bin workspace, and
       every scattered pilot among them gives its coefficient.
   * - Coefficients
     - The ``P`` coefficients are written as they become ready, lowest
       pilot index first, one per cycle.
   * - Reciprocals
     - ``N/4`` beats of ``1/H_k`` and CSI in natural order.

The transform size ``W`` is the window ``L' = L + b`` rounded up to a power
of two, at least 32 and at most 128 and ``N/2``.

2. Ports
========

The ports are those of the unit's instance in ``ks_ofdm_rx``, listed below.
Types are from ``ks_pkg``.

.. list-table:: Ports
   :header-rows: 1
   :widths: 18 8 16 58

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk``
     - in
     - 1
     - ``clk_est``
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``static_set``
     - in
     - ``static_set_t``
     - ``log2n``, ``backoff`` and ``pilot_count`` are used
   * - ``ctx_state``
     - in
     - ``ctx_array_t``
     - ``chan_len``, ``q_half`` and ``two_fp`` of the symbol's context
   * - ``fp_table``, ``occ_table``, ``pilot_table``
     - in
     - tables
     - Full-pilot codes, subcarrier kinds and pilot indices, pilot values
   * - ``frame_valid``, ``frame_beat``
     - in
     - ``frame_beat_t``
     - Framer output, tapped for the power profile
   * - ``fft_valid``, ``fft_beat``
     - in
     - ``fft_beat_t``
     - FFT output, bit-reversed order
   * - ``coef_valid``, ``coef_wr``
     - out
     - ``coef_wr_t``
     - Pilot coefficient writes
   * - ``inv_valid``, ``inv_wr``
     - out
     - ``inv_wr_t``
     - Reciprocal and CSI writes
   * - ``busy``
     - out
     - 1
     - An estimate is in progress

3. Operation
============

3.1 Selection
-------------

An estimate starts, while the unit is idle, at the first framer beat
(``sop``) of a full-pilot symbol whose index equals ``two_fp`` of its
context. The unit then samples ``N``, ``b`` and ``P`` from the static
settings and ``L``, ``Q`` from the context. Only beats that carry the same
descriptor are used. Every other framer and FFT beat is ignored, which
includes the first full-pilot symbol of a two-symbol packet and the
full-pilot symbol of another context that arrives while the unit is busy.
The FFT beats must come in beat order, with gaps allowed.

``busy`` rises with the first framer beat of the estimate and falls after
the last reciprocal beat.

3.2 Writes
----------

The writes follow the rules below.

* Every pilot index from 0 to ``P - 1`` is written exactly once, in any
  order, at most one per cycle, with ``last`` on the final one. A pilot that
  the occupied table does not name is written as zero once the channel pass
  has ended.
* The reciprocal stream starts after the last coefficient. It has ``N/4``
  beats in beat order, with ``last`` on beat ``N/4 - 1``. Null subcarriers
  are written as zero.
* ``ctx`` of every write is the context of the captured symbol.

3.3 Reset
---------

``rst_n`` returns every control register to its reset value. An estimate in
flight is abandoned and nothing more is written. The workspaces are not
cleared, because every estimate writes what it later reads.

4. Formats
==========

The algorithm's scale factors are carried as shifts. The relations below
connect the internal values to the quantities of *Kinsale-OFDM receiver:
algorithm*, Sections 1.1 and 3, with ``n = log2 N``, the block exponent
``e``, the FFT shift ``S`` and the projection scale ``sc``.

* The rotated products are ``s'_q(k) = exp(j pi/4) s_q(k)``. The factor
  ``exp(j pi/4) conj(x_k)`` is 1, ``-j``, ``+j`` or ``-1``, so the rotation
  is exact, and the common ``exp(j pi/4)`` cancels in the matrix.
* The stored projections are ``V''_q(t) = 2^-sc N exp(j pi/4) V_q(t)``.
* The matrix is solved as ``M'' = 2^-2sc N M``, so the lags enter as
  ``2^(2(n + e - S - sc)) G(d)``.
* The stored channel is ``H'_k = exp(j pi/4) H_k`` in FFT units.

The projection scale ``sc`` bounds the projections. Because
``|V''| <= 2^(n + e - S - sc) sqrt(G(0))``, the unit takes
``sc = max(0, n + e - S + ceil((g + 1) / 2) - 16)`` with ``g`` the position
of the leading one of ``G(0)``, which keeps every projection below 2^16.

The internal formats are given in the following table.

.. list-table:: Internal formats
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Format
   * - Power-profile lags
     - 42-bit signed I and Q, 4 fraction bits of a squared sample LSB.
       The twiddles of this sum are 14-bit (Q2.12), because their errors
       average over ``N`` samples.
   * - Engine input
     - 18-bit signed I and Q
   * - Engine output
     - 26-bit signed I and Q, no scaling inside the engine
   * - Class twiddle input
     - 21-bit signed I and Q, the engine output times ``2^(2 - sc)``. The
       class sums are bounded, so this keeps the multiplier narrow and two
       bits below the stored LSB.
   * - Projections ``V''``
     - 18-bit signed I and Q, rounded after the class twiddle
   * - Gram sums
     - 40-bit signed I and Q
   * - Matrix entries
     - 48-bit signed. For the solve they are shifted so that the largest
       off-centre diagonal entry lies in ``[2^20, 2^21)`` and held in 24
       bits.
   * - Factor ``L`` and results
     - Q.18 and Q.20 in 24 bits. Pivots below 256 are raised to 256.
   * - Components ``pbar``
     - 19-bit signed Q2.16, centre fixed at 1
   * - Taps ``h''``
     - 18-bit signed I and Q, taps past ``L'`` are zero
   * - Tap energy ``E''``
     - 43-bit unsigned, ``E_h = 2^(2(sc - n)) E''``
   * - Channel ``H'``
     - 21-bit signed I and Q, FFT units with 4 fraction bits
   * - Twiddles
     - 18-bit signed Q2.16, from a quarter-wave table of 129 entries

The outputs take the formats of *Kinsale-OFDM receiver: interface*,
Section 6.
The reciprocal is formed as
``1/H_k = conj(H'_k) (1 + j) / (sqrt(2) |H'_k|^2)``. With ``|H'|^2`` in
``[2^f, 2^(f+1))`` in units of 2^-8, the shift is ``s = ceil(f/2) - 4``,
which puts ``|M|`` in ``[2^13, 2^15)``. Below about one FFT unit the shift
stays at 0 and ``M`` saturates. The CSI is ``|H_k|^2 / E_h`` rounded to
Q4.12 and saturates at 65535.

5. Structure
============

The unit has the submodules listed below.

.. list-table:: Submodules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``ks_joint_est_power``
     - Power profile, 4 lanes, 32 real multiplies of the power by a twiddle
       and 8 squares per cycle
   * - ``ks_joint_est_feed``
     - Projection jobs, bin reads and pilot rotation
   * - ``ks_joint_est_engine``
     - Eight-lane ``W``-point inverse transform: an eight-point transform
       across the lanes, 7 twiddle multipliers, then radix-2
       delay-feedback stages of span 1 to 8 in each lane (constant
       multipliers only)
   * - ``ks_joint_est_sdf``
     - One delay-feedback stage
   * - ``ks_joint_est_combine``
     - 8 class-twiddle multipliers, projection sums, channel write-back and
       pilot coefficients
   * - ``ks_joint_est_gram``
     - 8 shared complex multipliers for the Gram sums, the taps and the
       channel pass input, and the tap energy
   * - ``ks_joint_est_solve``
     - Matrix formation and an in-order ``LDL^H`` micro-sequence on one
       complex multiply-add and one ``ks_recip``
   * - ``ks_joint_est_writer``
     - Coefficient store and drain, 4-lane reciprocal and CSI stream with
       4 ``ks_recip``
   * - ``ks_joint_est_banks``
     - Eight banks of ``ks_ram_2p`` with lane crossbars
   * - ``ks_joint_est_cmul``
     - Complex multiplier of three real products, each taken in two halves
       of its second operand, latency 4

Both workspaces have 8 banks, and the bank of an index is the XOR of its
3-bit digits. Any 8 indices that differ only in 3 consecutive bits then fall
in 8 different banks. This covers the capture (4 consecutive indices), the
projection reads (8 consecutive), the channel write-back (8 indices ``D``
apart) and the reciprocal reads (4 consecutive) in the bin workspace, and
the projection sums (8 consecutive) and the channel pass reads (8 taps
``W/8`` apart) in the projection workspace. The two workspaces are listed
below.

.. list-table:: Workspaces
   :header-rows: 1

   * - Workspace
     - Size
     - Content
   * - Bins
     - 8 banks of 64 words of 42 bits
     - Captured bins, then ``H'``
   * - Projections
     - 8 banks of 80 words of 36 bits
     - ``V''`` of up to 5 components for ``t < 128``. The taps overwrite
       the centre component.

A projection sum reads and writes the same word ``(Q + 1) W / 8`` cycles
apart. The read-to-write distance of the sum is 2 cycles, so ``W`` is at
least 32.

6. Latency
==========

The cycle counts below were measured by the unit testbench, from the last
FFT bin of the symbol to the last pilot coefficient and to the last
reciprocal beat. The budgets are those of the architecture for the last
coefficient.

.. list-table:: Measured cycles
   :header-rows: 1

   * - ``N``
     - ``L'``
     - ``Q``
     - Last coefficient
     - Budget
     - Last reciprocal
   * - 512
     - 64
     - 2
     - 360
     - 320
     - 503
   * - 512
     - 128
     - 4
     - 828
     - 750
     - 971
   * - 64
     - 16
     - 4
     - 273
     - 200
     - 304

All three rows miss their budget, by 13 %, 10 % and 37 %. The time of each
step after the last bin is given below for the same rows.

.. list-table:: Steps after the last bin, cycles
   :header-rows: 1

   * - ``N``, ``Q``
     - Projections
     - Gram sums
     - Solve
     - Taps
     - Channel pass
   * - 512, 2
     - 119
     - 54
     - 45
     - 38
     - 104
   * - 512, 4
     - 276
     - 240
     - 99
     - 94
     - 117
   * - 64, 4
     - 63
     - 44
     - 99
     - 24
     - 40

At ``N = 512`` the projections are limited by the engine, which needs
``(Q + 1) N / 8`` cycles, and the Gram sums by the 8 shared multipliers. At
``N = 64`` the solve dominates. Its steps depend on each other through four
reciprocals of 6 cycles, each followed by a scaling and an update of 6
cycles.

7. Resources
============

The multipliers are listed below. The general complex multipliers take
three real products, each in two halves, so that none is wider than about
22 by 11 bits.

.. list-table:: Multipliers
   :header-rows: 1

   * - Place
     - General complex
     - Other
   * - Engine
     - 7
     - Constant factors ``1/sqrt(2)``, ``cos(pi/8)``, ``sin(pi/8)`` in the
       lane transform and the stages of span 4 and 8
   * - Class combining
     - 8
     -
   * - Gram sums, taps, channel pass input
     - 8
     - 16 squares for the tap energy
   * - Solve
     - 1
     - 1 reciprocal
   * - Power profile
     -
     - 32 real products by a twiddle, 8 squares
   * - Reciprocal stream
     -
     - 4 reciprocals and 1 for the energy, 8 squares, 16 real products, 4
       of them by a constant

The workspaces hold about 44 kbit in flops, because every bank is below the
size at which ``ks_ram_2p`` maps to SRAM macros. Synthesized alone at the
slow corner, the unit has about 830,000 cells, of which 99,000 are
registers, and 11.7 mm2 of cell area. The 96 MHz clock is missed by 0.03 ns,
which is inside the accuracy of the pre-layout estimate. The latest path is
a half product of a class-combining multiplier.

8. Verification
===============

The testbench (``dv/joint_est``, ``make test-joint_est``) builds each
full-pilot symbol from a channel of ``L`` taps with an exponential profile
delayed by ``b``, Wiener phase noise and white noise, quantizes the window
samples, and forms the FFT bins as the rounded ``2^(e-S)`` DFT. A model in
real arithmetic, written from *Kinsale-OFDM receiver: algorithm*, computes the
projections, the matrix with its first sum over the bins, the reduced
solve, the taps and ``H_k``. The checks and their limits are given in the
following table.

.. list-table:: Checks
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Limit
   * - Components ``pbar``
     - Within 2e-3 of the model
   * - Channel from the reciprocals, over all occupied subcarriers
     - Error energy 50 dB below the model's
   * - Channel from the reciprocals, each subcarrier
     - Within 1e-3 of the rms of ``|H|``
   * - Coefficients
     - Within 0.75 FFT units plus 2e-3 of the rms of ``|H|``
   * - CSI
     - Within 2 LSB plus 0.2 %
   * - Reciprocal mantissa
     - ``|M|`` in ``[2^13, 2^15)`` unless the shift is at an end
   * - Null subcarriers
     - Zero
   * - Flat channel, no phase noise, no noise (``N`` = 64 and 512)
     - Off-centre components below 1e-3, channel 50 dB below the true one
   * - Channel of exactly ``L`` taps, ``b > 0``, no noise
     - Channel 50 dB below the true one
   * - Cycles to the last coefficient
     - Reported against the budget, fails above twice the budget

The integer window samples and the 16-bit bins leave off-centre components
near 2e-4 in the flat invariant case, in the model as in the unit. The unit
lands 70 to 79 dB from the model and 62 to 68 dB from the true channel in
the noiseless cases.

The cases cover ``N`` of 64, 128, 256 and 512, ``Q`` of 0, 2 and 4,
``L'`` up to 128, guard-banded and full occupied tables, gaps on both input
streams, two full-pilot symbols, context 1, another context's symbol while
busy, and a reset during the projections and during the reciprocal stream.
The same testbench also passes from a random start state of every register
of the unit. That run has no make target.
