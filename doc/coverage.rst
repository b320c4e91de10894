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
valid and only a check disagreed. A failed run is reported as a known failure
only when its row in ``dv/known_issues.txt`` matches every error line of its
log, as in ``make test`` (``doc/test_plan.rst`` Section 5.1). Verilator draws
its own random stimulus, so a run is keyed by the row ``coverage-NAME`` where
one exists and by the test's row otherwise. A run that timed out or crashed,
or whose build failed, is never excused. The target prints the whole report
and then fails when one of the following holds:

- a build failed, or a run failed that its row does not excuse,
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

A full build and run took 45 minutes of processor time, nearly all of it in
the C++ compiler, and 32 minutes 22 seconds of wall time with
``COVERAGE_JOBS=3`` on an eight-core machine shared with other work (load
about 18). ``make coverage`` runs in CI after the other checks with
``COVERAGE_JOBS`` at the core count. On two cores it can be expected to take
about the processor time, 45 minutes, because each build already compiles
with two jobs. Later runs rebuild only what changed, and a second run with
no change took 30 seconds.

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
   * - Nonblocking writes
     - Verilator 5.052 can apply two nonblocking writes of one signal from
       one testbench process in one time step in the wrong order. A valid
       dropped at the end of a beat loop and raised again by the next beat
       then stays low, and the beat is lost. The testbenches write each
       valid once per time step.
   * - Queue sort
     - ``sort()`` orders an ``int`` queue as unsigned in Verilator. The
       header decoder testbench sorts its correlations by hand.
   * - Localization
     - Built with ``-fno-localize``. With it on, Verilator turned the
       sequencer testbench's estimator packet handle, which one process
       keeps between clock edges, into a temporary, and the run stopped on a
       null handle.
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

The figures per unit are given below. They were measured by ``make
coverage`` on the committed design with 136 simulations, of which 114
passed. Each of the others fails only on the messages keyed in its row of
the known-issues list (Section 7), as a listed failure of the simulator or
as a failure of Verilator's own draw.

.. list-table:: Line and branch coverage
   :header-rows: 1
   :widths: 20 16 12 16 12

   * - Unit
     - Lines hit
     - %
   * - ``common``
     - 159 of 162
     - 98.1
     - 81 of 84
     - 96.4
   * - ``cpe_interp``
     - 272 of 275
     - 98.9
     - 129 of 132
     - 97.7
   * - ``demapper``
     - 495 of 496
     - 99.8
     - 199 of 201
     - 99.0
   * - ``derot_framer``
     - 218 of 224
     - 97.3
     - 90 of 93
     - 96.8
   * - ``fft``
     - 345 of 356
     - 96.9
     - 209 of 216
     - 96.8
   * - ``front_end``
     - 520 of 572
     - 90.9
     - 229 of 283
     - 80.9
   * - ``header_dec``
     - 148 of 151
     - 98.0
     - 69 of 74
     - 93.2
   * - ``joint_est``
     - 1915 of 2030
     - 94.3
     - 766 of 880
     - 87.0
   * - ``pn_eq``
     - 580 of 595
     - 97.5
     - 232 of 245
     - 94.7
   * - ``regs``
     - 204 of 204
     - 100.0
     - 89 of 89
     - 100.0
   * - ``sequencer``
     - 418 of 419
     - 99.8
     - 204 of 206
     - 99.0
   * - ``sync``
     - 984 of 995
     - 98.9
     - 353 of 365
     - 96.7
   * - ``top``
     - 3 of 3
     - 100.0
     - 2 of 2
     - 100.0
   * - Total
     - 6261 of 6482
     - 96.6
     - 2652 of 2870
     - 92.4

Both totals meet the 90 % requirement. Of the 218 arms not hit, 164 are
function arms that hold only a ``return`` (Section 3).

6. Holes
========

The summary below was taken before the front-end loops and the estimator
redesign landed. The full list of the current run is written to
``build/coverage/report/holes.txt``.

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
   * - ``header_dec``
     - Saturation of a combined value in the combiner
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
     - A record held in the push state by a full FIFO, which the reserved
       status entry rules out
   * - ``sync``
     - ``default`` arms of the synchronizer and peak state machines, a zero
       block count in the coarse CFO sum and the peak metric's saturation

The ``default`` arms of the demapper reader, the solver and the two
synchronizer state machines, and that of the twiddle ROM, are reached only
from an encoding that no state or address uses. They cannot be hit from
reset and stay in the figures as holes.

7. Failed runs
==============

Every run that failed in Verilator and passed in the simulator had a cause
in its testbench or in Verilator, and each was fixed as listed below.

.. list-table:: Causes of Verilator failures
   :header-rows: 1
   :widths: 30 70

   * - Runs
     - Cause and fix
   * - ``header_dec``
     - The first beat of a header that followed the previous one at once was
       lost with its ``sop`` (Section 3, nonblocking writes), so the decoder
       added the rest of the header to the old sums. The reference's certainty check used ``sort()`` (Section 3,
       queue sort). The valid is now dropped only by an idle cycle, and the
       sort is written out.
   * - ``pn_eq_deconv``, ``pn_eq_fade``, ``pn_eq_overflow``, ``pn_eq_skip``,
       ``pn_eq_half``
     - Every 1/H beat of a channel write was lost, so no trajectory was ever
       taken. The CPE model's ``avail_ready`` was written twice in one time
       step as well.
   * - ``sva_pn_eq``
     - FFT and 1/H beats were lost, so ``a_natural_order`` failed and the
       traffic fell short.
   * - ``sequencer``, ``sequencer_random_init``
     - Null packet handle in the estimator model (Section 3, localization)

Two more causes were found with the idle-listen clock gates. The slot
checks of the sequencer and the row checks of the gated register file used
``$past`` and ``$stable`` of signals in a generate loop, which Verilator took
from the loop's first instance, so every top-level run failed on them. Both
now compare each instance with an explicit copy from the edge before. The
settle test's front-end draw had inline equalities that Verilator's solver
refused, and its settle time and delay are now set after the draw.

The equalizer's pilot EVM case read a mean EVM of 0 dB in Verilator. The
testbench scaled each channel value by a power of two whose exponent added
the 1/H shift, a struct field, and Verilator 5.052 evaluates such a power as
infinite. Every symbol value of a clean symbol was then zero, and the design
and the testbench's model agreed on that output. The shift is now copied to
an integer first, and ``pn_eq_evm`` passes in Verilator when run alone.

The runs that still fail are listed below. Each is a listed known issue.

.. list-table:: Failed runs
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Failure
   * - ``sync_first_path``, ``top-random-wide``,
       ``top-false-trigger-low-snr``, ``top-first-path``, ``top-evm``
     - As in the simulator
   * - ``top-loops-iq-balanced``
     - Verilator's own random draw takes the balanced IQ estimate past the
       test's limit (``coverage-top-loops-iq-balanced``)
   * - ``top-gating-random-state``
     - The reset synchronizer can start at zero in Verilator's random state,
       so the registers behind a gate that stays shut through reset keep
       their start values (``coverage-top-gating-random-state``)

8. Cover points
===============

The cover points of the test plan are recorded by the top-level scoreboard's
covergroup and read from the merged database. Every bin was hit. The abort
beat after a partial symbol and the BPSK and QPSK bins at Q = 2 come from
``test-top-low-order-q2``. The bins are listed below.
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
     - 1 of 1
     -
   * - ``cp_scenario``
     - 8 of 8
     -
   * - ``modulation_q``
     - 15 of 15
     -
