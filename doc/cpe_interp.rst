.. ============================================================================
.. cpe_interp.rst
.. CPE and interpolator: structure, formats and latency
.. ============================================================================

=============================================
Kinsale-OFDM receiver: CPE and interpolator
=============================================

1. Design
=========

``ks_cpe_interp`` takes the header and data symbols from the equalizer's
``avail`` queue in arrival order, measures each symbol's CPE from its
scattered pilots, forms the linear phase trajectory of the build, and
returns the ``Q+1`` spectral components of that trajectory on ``traj`` in
the same order. The formulas are those of ``algorithm.rst`` Section 4.

The unit is a chain of three stages with no stall inside. Each stage takes a
symbol only when its result is sure of a place in the queue behind it. The
source files are listed below.

.. list-table:: Modules
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``ks_cpe_interp``
     - Stage chain and ``busy``
   * - ``ks_cpe_interp_front``
     - Pilot reads, the sum of ``r_k c_k``, normalization, vectoring CORDIC,
       release of the pilot entry
   * - ``ks_cpe_interp_track``
     - Angle queue, phase steps against the previous CPE, trajectory rule of
       the build
   * - ``ks_cpe_interp_comp``
     - Slopes, segment phases, Dirichlet factors, phasor rotation, components
   * - ``ks_cpe_interp_cos``
     - Cosine of a binary angle from a quarter-wave table with linear
       interpolation

2. Ports
========

The ports are those of the unit's instance in ``ks_ofdm_rx`` and are listed
below. The package types are defined in ``ks_pkg``.

.. list-table:: ks_cpe_interp ports
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Function
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous reset, active low
   * - ``static_set``
     - in
     - ``log2n``, ``cp_quarter`` and ``pilot_count`` are read. They must
       not change while ``busy`` is high.
   * - ``ctx_state``
     - in
     - ``coef_ready``, ``aborted``, ``hdr_done``, ``hdr_ok``, ``nsym``,
       ``framing_done``, ``last_framed`` and ``set.q_half`` of each context
   * - ``avail_valid``, ``avail_ready``, ``avail``
     - in, out, in
     - Stored symbols, valid-ready
   * - ``pilot_req_valid``, ``pilot_req``
     - out
     - One group of four pilots per cycle
   * - ``pilot_rsp_valid``, ``pilot_rsp``
     - in
     - Pilots and coefficients, exactly two cycles after the request
   * - ``release_valid``, ``release_entry``
     - out
     - Frees a pilot entry, in ``avail`` order
   * - ``traj_valid``, ``traj_ready``, ``traj``
     - out, in, out
     - Components of one symbol, valid-ready, in ``avail`` order
   * - ``busy``
     - out
     - High while a symbol is anywhere in the unit

The pilot request and response are type parameters, so that the unit and
the equalizer can be built with other structs of the same fields. The
parameters are listed below.

.. list-table:: ks_cpe_interp parameters
   :header-rows: 1
   :widths: 22 26 52

   * - Parameter
     - Default
     - Fields read or written
   * - ``CFG``
     - ``CFG_NOBUF``
     - ``buffered`` selects the trajectory rule
   * - ``PILOT_REQ_T``
     - ``ks_pkg::pilot_req_t``
     - ``ctx``, ``entry``, ``group``
   * - ``PILOT_RSP_T``
     - ``ks_pkg::pilot_rsp_t``
     - ``pilot`` and ``coef``, four ``bin_t`` each

3. Operation
============

3.1 CPE
-------

A symbol is taken from ``avail`` when its context has ``coef_ready`` or
``aborted`` set and the angle queue has room. Its pilots are read in
``ceil(pilot_count / 4)`` consecutive requests, the first in the cycle that
takes the symbol, and lanes at or above ``pilot_count`` count as zero. The four products ``r_k c_k`` of a group are
summed and accumulated in 40 bits, which holds 32 pilots of full-scale
values. The pilot entry is released in the cycle after the last response.

The sum is shifted right until its larger part fits in 16 bits and goes
through an 18-bit vectoring CORDIC of 16 stages. The angle is a 16-bit binary
angle. Symbols of an aborted context go through without waiting for
coefficients, so that they drain. If the coefficients were not ready, the
pilots count as zero and the angle has no meaning.

3.2 Steps and trajectory rule
-----------------------------

The angle of each symbol is kept as a wrapping 16-bit binary angle. The step
``phi_m - phi_(m-1)`` read as a signed 16-bit value is the wrapped step of
``algorithm.rst`` Section 4.1, so no unwrapped angle is stored. The previous
angle of the header is 0, and that of a data symbol is the angle of the
symbol issued before it in the same context.

The second-half slope follows the rules below. The two oldest angles are
held in registers so that a symbol can see the angle of its successor. An
angle that finds the queue empty goes straight to these registers.

.. list-table:: Second-half rule
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Second half
   * - No-buffer build
     - Constant, issued at once
   * - Buffered build, aborted context
     - Constant, issued at once
   * - Buffered build, header
     - Towards data symbol 1, or constant if framing ended at the header
   * - Buffered build, data symbol before ``hdr_done``
     - Waits
   * - Buffered build, data symbol with index ``>= nsym``, a failed header,
       or the last symbol framed once framing has ended
     - Constant
   * - Buffered build, other data symbols
     - Towards the next symbol

When the symbol behind a waiting one is not its successor (another context,
or another index), the waiting symbol was the last one stored of its packet
and takes the constant rule.

3.3 Components
--------------

Each symbol gives a first and a second half term for every ``q`` from
``-Q/2`` to ``Q/2``, at one term per cycle, so ten terms at Q = 4, six at
Q = 2 and two at Q = 0. The components that Q leaves out are not computed.
All phases are 32-bit binary angles, so the wraps and the multiples
``w 2^(l-1)`` of the Dirichlet factors are exact. The formats are given
below.

.. list-table:: Formats
   :header-rows: 1
   :widths: 32 68

   * - Quantity
     - Format
   * - ``1/(N+C)``
     - ``8/9`` or ``4/5`` in Q0.18, then a shift by ``3 + log2 N`` that
       leaves the slope in units of ``2^-31`` turn per sample
   * - ``w/2``
     - 32-bit word, ``2^32`` is ``2 pi``. Factor ``l`` reads the word
       shifted left by ``l``.
   * - Cosine
     - Q1.16, 256-entry quarter-wave table with linear interpolation over
       14 more bits of phase. The error is below ``2^-16``.
   * - ``D(w)``
     - Q1.16, product tree of three registered levels with rounding, unused
       factors set to one
   * - Phasor angle
     - 20-bit binary angle into an 18-bit rotation CORDIC of 18 stages
   * - ``P_q``
     - Sum of the two rotated halves, rounded to Q1.14 and saturated.
       Taps with ``|q| > Q/2`` are sent as zero.

4. Timing
=========

The table below gives the latency from the cycle that takes a symbol from
``avail`` to the cycle that offers its ``traj``, with no wait for
coefficients, header or successor. It does not depend on N.

.. list-table:: Latency
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Cycles
     - Made of
   * - 16 pilots, Q = 4
     - 70
     - 29 to the angle (4 of them requests), 1 in the angle queue, 40 for
       the components
   * - 16 pilots, Q = 2
     - 66
     - As above, 36 for the components
   * - 16 pilots, Q = 0
     - 62
     - As above, 32 for the components
   * - 32 pilots, Q = 4
     - 74
     - 33 to the angle (8 of them requests), then as above

The components of a symbol enter the output queue in the cycle of their
last term. A new symbol is taken every ``ceil(pilot_count / 4)`` cycles, and
the component stage takes one every ``2Q + 5`` cycles (13 at Q = 4), so the
unit keeps pace with the shortest symbol period of 18 cycles at N = 64,
C = 8 and catches up on a backlog. In the buffered build a data symbol's ``traj`` leaves one symbol
later than in the no-buffer build, because it waits for the next CPE.

Synthesis at 96 MHz on the slow corner estimates 0.27 ns of slack after
layout. The unit is about 69,000 cells, of which 5,700 are registers. The
longest path is a pilot product behind ``pilot_rsp``.

5. Verification
===============

The testbench ``dv/cpe_interp/tb_cpe_interp.sv`` stands in for the
equalizer's pilot port and checks every ``traj`` against a real-valued model.
The model takes the CPE as the angle of the pilot sum rounded to 16 bits,
unwraps it, builds ``theta(n)`` from the interpolation weights and takes the
direct DFT of ``exp(j theta(n))``. Every component must be within 5 LSB of
Q1.14, which allows one LSB of angle against the model's rounding. The
largest error seen is 2.0 LSB.

The tests are listed below. Both run every scenario in their build.

.. list-table:: Tests
   :header-rows: 1
   :widths: 30 70

   * - Make target
     - Content
   * - ``test-cpe_interp_nobuf``
     - No-buffer build
   * - ``test-cpe_interp_buf``
     - Buffered build

The scenarios are listed below.

.. list-table:: Scenarios
   :header-rows: 1
   :widths: 22 78

   * - Scenario
     - Check
   * - Unwrap
     - CPEs that cross +-pi between symbols, N = 64 and 512
   * - Flat
     - Equal CPEs give ``P_0 = exp(j phi)`` and zero elsewhere, so the
       weights sum to one and the trajectory meets the CPE at the midpoint
   * - Random
     - Every N, both prefixes, Q = 0, 2 and 4, 4 to 32 pilots
   * - Rules
     - Packets of one and two data symbols followed by another packet, a
       packet whose framing stopped, one that stopped after the header, an
       aborted one, and data symbols held until ``hdr_done``
   * - Throughput
     - 61 symbols back to back at N = 64 with trajectories at least every
       18 cycles (13 measured)
   * - Latency
     - A lone symbol at N = 64 and 512 with Q = 0, 2 and 4, at most 70
       cycles at Q = 4 with 16 pilots, and each step down in Q must save
       exactly four cycles
   * - Backpressure
     - Random ``traj_ready``
