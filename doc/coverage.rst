.. ============================================================================
.. coverage.rst
.. Line, branch and cover-point coverage
.. ============================================================================

==================================
Kinsale-OFDM receiver: coverage
==================================

1. Measurement
==============

The simulator counts no line or branch coverage, so ``make coverage`` builds
every simulation of ``make test`` a second time in Verilator and measures it
there. The simulations are found by a dry run of the test targets in which
each one prints its source list, top, seed, parameters and plusargs instead
of running. A test added to a ``unit.mk`` is therefore measured with no change
to the coverage files. Tests that run no simulation (the model checks and the
register map check) have no part in the figures.

Each distinct source list, top and parameter set is built once with
``--binary --timing --assert --coverage-line --coverage-user``, and each run
of it writes its own database. The databases are merged by
``verilator_coverage`` and read by ``dv/coverage/coverage.py``.

Verilator places two kinds of point. A block point counts a group of
statements that run together. An arm point counts one way out of a decision:
the ``if`` and the ``else`` of an ``if``, each ``else if``, each case item and
each side of a ``?:`` operator. The figures are defined below.

.. list-table:: Figures
   :header-rows: 1
   :widths: 16 84

   * - Figure
     - Definition
   * - Lines
     - Source lines that belong to a block or arm point. A line is hit when
       one of its points was counted at least once.
   * - Branches
     - Arm points. An arm is hit when it was counted at least once.

Points are merged by source position over all instances, parameter sets and
builds, so a module counts once however often it is instantiated. Only files
under ``rtl/`` enter the figures, which leaves out every testbench file.
Concurrent assertions place no point.

2. Running
==========

``make coverage`` plans the runs, builds and runs them in parallel, merges
the databases and prints the report. The settings are listed below.

.. list-table:: Settings
   :header-rows: 1
   :widths: 26 14 60

   * - Variable
     - Default
     - Function
   * - ``COVERAGE_JOBS``
     - cores
     - Builds and runs at once. Each build compiles with two jobs.
   * - ``COVERAGE_MINIMUM``
     - 90
     - Least line and branch total, in percent
   * - ``COVERAGE_TIME_LIMIT``
     - 300
     - Wall time of one run in seconds
   * - ``COVERAGE_RANDOM_STATE``
     - six tests
     - Tests that start from a random state

A run passes when it exits with 0 and prints ``TEST PASSED``. The coverage of
a run that failed but reached its end still counts, because its stimulus was
valid and only a check disagreed. The target prints the whole report and then
fails when one of the following holds:

- a build or a run failed, even one listed in ``dv/known_issues.txt`` (it is
  marked as such),
- the line or branch total is below ``COVERAGE_MINIMUM``,
- an exclusion matches no point,
- a bin of the test plan's cover points was never hit, or a cover point of
  the test plan is missing from the database.

The outputs below are written to ``build/coverage``.

.. list-table:: Outputs
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``report/summary.txt``
     - The printed report
   * - ``report/holes.txt``
     - Lines and arms not hit, per file, with the source line
   * - ``annotated/``
     - Sources annotated with counts by ``verilator_coverage --annotate``
   * - ``run/NAME/run.log``
     - Log of one run
   * - ``obj/NAME.log``
     - Log of one build

A full build takes about 40 minutes of processor time, nearly all of it in
the C++ compiler. Later runs rebuild only what changed.

3. Differences from the simulator
=================================

Verilator runs the same sources, but a few behaviours must be matched and a
few cannot be. They are listed below.

.. list-table:: Differences
   :header-rows: 1
   :widths: 24 76

   * - Item
     - In the coverage runs
   * - Seed
     - The seed number is passed as ``+verilator+seed+N``. The testbenches
       draw their stimulus from ``$urandom``, whose sequence differs between
       the two simulators, so a Verilator run sees other random packets and
       settings than the simulator run of the same seed.
   * - Random start state
     - Runs with ``+verilator+rand+reset+2``, which randomizes every
       variable of the testbench as well as of the unit. These builds are
       made without ``--x-initial-edge``, because the random clock and
       reset values race the time-zero edges.
   * - Reset from time zero
     - Built with ``--x-initial-edge``. Without it a reset that is low from
       time zero gives no falling edge, and registers behind a clock gate that
       is off through reset keep their initial values (the demapper reader's
       ``a_phase_range`` then fails in ``top-smoke``).
   * - Errors
     - ``+verilator+error+limit+1000`` lets a run continue past ``$error`` as
       the simulator does, so that it reaches its end and writes its database.
   * - Compilation
     - C++ at ``-O1``, with the coverage tables split by
       ``--output-split-cfuncs 1000``. Unsplit, the top-level table took more than
       fifteen minutes to compile.
   * - Arms of functions
     - Verilator 5.052 declares a point for a function arm that holds only a
       ``return`` but never counts it. Other arms of a function that becomes
       one expression can stay at zero as well. These points stay in the
       figures as not hit. ``holes.txt`` marks the arms that hold only a
       ``return``.
   * - Checks outside the simulation
     - Not repeated. The FFT's NumPy comparison runs only in ``make test``.

4. Exclusions
=============

The code below is left out of the figures. Each entry of
``dv/coverage/exclusions.txt`` carries its reason, and an entry that no longer
matches a point fails the report.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 46 54

   * - Code
     - Reason
   * - ``rtl/common/ks_sram_models/``
     - Behavioural models of the SRAM macros, which the hard macros replace on
       the chip
   * - ``inverse_gain`` in ``ks_cordic.sv``
     - Constant function, evaluated at elaboration for ``K_Q``
   * - ``build_metrics`` in ``ks_demapper_lane.sv``
     - Constant function, evaluated at elaboration for ``METRICS``
   * - ``branch_bits`` in ``ks_header_dec_viterbi.sv``
     - Constant function, evaluated at elaboration for the branch labels of
       each state

5. Results
==========

The figures per unit are given below. They were measured on the committed
design with 55 simulations in 30 builds, of which 41 passed (Section 7).

.. list-table:: Line and branch coverage
   :header-rows: 1
   :widths: 20 16 12 16 12

   * - Unit
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``common``
     - 151 of 154
     - 98.1
     - 76 of 79
     - 96.2
   * - ``cpe_interp``
     - 272 of 275
     - 98.9
     - 129 of 132
     - 97.7
   * - ``demapper``
     - 479 of 480
     - 99.8
     - 186 of 187
     - 99.5
   * - ``derot_framer``
     - 200 of 205
     - 97.6
     - 81 of 84
     - 96.4
   * - ``fft``
     - 345 of 356
     - 96.9
     - 209 of 216
     - 96.8
   * - ``front_end``
     - 119 of 121
     - 98.3
     - 52 of 54
     - 96.3
   * - ``header_dec``
     - 126 of 128
     - 98.4
     - 62 of 64
     - 96.9
   * - ``joint_est``
     - 1348 of 1422
     - 94.8
     - 526 of 600
     - 87.7
   * - ``pn_eq``
     - 525 of 541
     - 97.0
     - 208 of 222
     - 93.7
   * - ``regs``
     - 153 of 153
     - 100.0
     - 70 of 70
     - 100.0
   * - ``sequencer``
     - 370 of 388
     - 95.4
     - 175 of 187
     - 93.6
   * - ``sync``
     - 621 of 633
     - 98.1
     - 195 of 207
     - 94.2
   * - ``top``
     - 3 of 3
     - 100.0
     - 2 of 2
     - 100.0
   * - Total
     - 4712 of 4859
     - 97.0
     - 1971 of 2104
     - 93.7

Both totals meet the 90 % requirement. Of the 133 arms not hit, 93 are
function arms that hold only a ``return`` (Section 3).

6. Holes
========

The arms not hit, other than the ``return`` arms, are summarized below per
unit. Each needs a test or a reason.

.. list-table:: Holes
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Not hit
   * - ``common``
     - Upper clamp of the reciprocal mantissa (``ks_recip.sv`` line 158)
   * - ``cpe_interp``
     - More than 32 pilots in the front end's group count
   * - ``demapper``
     - ``default`` arm of the reader state machine
   * - ``derot_framer``
     - Aligned window start after the first in the control block
   * - ``fft``
     - The fourth-quadrant arm of the twiddle selection and the ``default``
       arm of the twiddle ROM
   * - ``joint_est``
     - Window cap, ``q_half`` above 2 and a zero or oversized window at the
       start of a packet, a bank conflict, the combiner's saturation and
       channel-drop clamp, the CSI shift above 16 and a zero shift in the
       writer, the solver's ``default`` state and its unshifted norm, and the
       arms of ``entry_of``, ``slot_of``, ``pair_of`` and ``lag_of``, which
       become expressions
   * - ``pn_eq``
     - The pass's ``act_pre`` arms, SNR saturation in the quality unit, and
       the arms of the store's ``top_bits``, which becomes an expression
   * - ``sequencer``
     - A context replaced while framing, the timer's count-down arm, an
       immediate record at the head of the queue, a record held by a full
       FIFO, the truncated and disabled outcomes of an abort, the SNR
       saturation and the zero count of the mean
   * - ``sync``
     - ``default`` arms of the synchronizer and peak state machines, a zero
       block count in the coarse CFO sum and the peak metric's saturation

The ``default`` arms of the demapper reader, the solver and the two
synchronizer state machines, and that of the twiddle ROM, are reached only
from an encoding that no state or address uses. They cannot be hit from
reset and stay in the figures as holes.

7. Failed runs
==============

The runs below failed in Verilator. The simulator passes all of them except
those listed in ``dv/known_issues.txt``.

.. list-table:: Failed runs
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Failure
   * - ``header_dec``
     - The testbench's own reference decoder misses headers that it rates
       certain, so Verilator evaluates the testbench's model differently.
   * - ``pn_eq_deconv``, ``pn_eq_fade``, ``pn_eq_overflow``, ``pn_eq_skip``,
       ``pn_eq_half``
     - The first trajectory is never taken and the run stops at the time
       limit. ``pn_eq_wrap`` and the two ``pn_eq_cpe`` runs pass.
   * - ``sequencer``, ``sequencer_random_init``
     - Null packet handle in the estimator model (``tb_sequencer.sv``
       line 565)
   * - ``sync_random_state``
     - An echo packet 6 dB under at 96 samples, N = 512, is not detected.
   * - ``top-random``
     - A 256-QAM packet on an 11-tap channel is not detected.
   * - ``top-latency-nobuf``
     - Two symbols over 640 cycles
   * - ``top-random-wide``, ``top-latency-buf``, ``top-backoff``
     - As listed in ``dv/known_issues.txt``

8. Cover points
===============

The cover points of the test plan are recorded by the top-level scoreboard's
covergroup and read from the merged database. Their bins are listed below.
In the cross, ``value[i]`` of the modulation is BPSK, QPSK, 16-QAM, 64-QAM and
256-QAM for i = 0 to 4, and ``value[i]`` of Q is 0, 2 and 4.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 22 14 64

   * - Point
     - Bins hit
     - Not hit
   * - ``cp_n``
     - 4 of 4
     -
   * - ``cp_prefix``
     - 2 of 2
     -
   * - ``cp_modulation``
     - 5 of 5
     -
   * - ``cp_q``
     - 3 of 3
     -
   * - ``cp_fp``
     - 2 of 2
     -
   * - ``cp_outcome``
     - 4 of 4
     -
   * - ``cp_nsym``
     - 3 of 3
     -
   * - ``cp_window_edge``
     - 1 of 1
     -
   * - ``cp_cpe_wrap``
     - 1 of 1
     -
   * - ``cp_stalled``
     - 1 of 1
     -
   * - ``cp_partial_abort``
     - 0 of 1
     - An abort beat after a partial symbol
   * - ``cp_scenario``
     - 8 of 8
     -
   * - ``modulation_q``
     - 13 of 15
     - BPSK and QPSK with Q = 2
