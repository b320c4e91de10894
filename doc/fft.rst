.. ============================================================================
.. fft.rst
.. FFT unit: architecture, formats and latency
.. ============================================================================

=============================
Kinsale-OFDM receiver: FFT
=============================

1. Design
=========

``ks_fft`` transforms each framed symbol of N samples, N = 2^``log2n`` from
64 to 512, four samples per clock. It is a four-lane radix-2^2 pipeline with
delay-feedback stages. Lane ``l`` of input beat ``j`` is sample ``4j + l``,
and lane ``l`` of output beat ``j`` is bin ``bitrev(4j + l)`` over ``log2n``
bits. This order is the natural output order of a decimation-in-frequency
pipeline whose last two stages work across the lanes, so the unit has no
reorder memory.

Each output bin is::

    Y_k = sat16(round(2^(e-S) * sum_(n=0..N-1) x_n exp(-j 2 pi k n / N)))

with ``S`` = 3, 4, 4, 5 for N = 64, 128, 256, 512. The block exponent ``e``
is the largest value from 0 to 3 for which ``peak * 2^e <= 2047``, where
``peak`` is the largest ``|I|`` or ``|Q|`` over the symbol's input. It is
carried on every output beat of the symbol.

The source files are listed below.

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``ks_fft``
     - Size selection, exponent, symbol records, stage chain, output rounding
   * - ``ks_fft_stage``
     - Radix-2 delay-feedback stage on four lanes, with the optional ``-j``
       rotation of the second stage of a radix-2^2 pair
   * - ``ks_fft_twiddle``
     - Twiddle rank: position counter, twiddle lookup, four complex
       multipliers, rounding
   * - ``ks_fft_twiddle_rom``
     - Octant of ``W_512`` in Q1.15, written by
       ``python3 rtl/fft/gen_twiddle_rom.py rtl/fft/ks_fft_twiddle_rom.sv``
   * - ``ks_fft_radix4``
     - Radix-2^2 butterflies across the lanes

2. Ports
========

The ports are given below. ``in_beat`` and ``out_beat`` are the package
types ``frame_beat_t`` and ``fft_beat_t``.

.. list-table:: ks_fft ports
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Function
   * - ``clk``
     - in
     - Clock
   * - ``rst_n``
     - in
     - Asynchronous reset, active low
   * - ``static_set``
     - in
     - Static settings. Only ``log2n`` (6 to 9) is read. It must not change
       while ``busy`` is high or a beat is on the input.
   * - ``in_valid``
     - in
     - Input beat valid. There is no backpressure.
   * - ``in_beat``
     - in
     - Four samples, ``sop`` on beat 0, ``eop`` on beat N/4 - 1, and the
       symbol descriptor, which is taken from the ``sop`` beat
   * - ``out_valid``
     - out
     - Output beat valid
   * - ``out_beat``
     - out
     - Four bins, beat index, ``sop``, ``eop``, exponent and the descriptor
   * - ``busy``
     - out
     - High while a symbol is inside, from the cycle after its ``sop`` beat
       is taken through the cycle of its last output beat

Input beats may have gaps anywhere, and symbols may follow each other with
no gap. Output beats can have gaps as well. The first output beat of a
symbol never comes before its last input beat. A reset empties the unit, and
the symbols inside are lost.

3. Architecture
===============

3.1 Stages
----------

Sample index bits 8 to 2 select the beat and are handled in time by
``ks_fft_stage``, one stage per bit, with a delay of ``2^(b-2)`` beats for
bit ``b``. Bits 1 and 0 are handled across the lanes by ``ks_fft_radix4``.
The stages are paired from the bottom, so the pairs are (7, 6), (5, 4),
(3, 2) and (1, 0), and bit 8 is a lone radix-2 stage at N = 512. At N = 128,
bit 6 is the lone stage and its rotation is turned off. Smaller sizes enter
the chain at a later stage, and the stages before it receive no beats.

A stage writes the first half of each block into its delay line. In the
second half it reads the stored sample, sends the sum on, and writes the
difference back. After the last beat of the block, the differences are read
out one per cycle whether or not input arrives, so that a symbol drains
from the pipeline on its own. The drain is always ahead of the next block's
writes, so a stage needs exactly one delay line of ``2^(b-2)`` words.

3.2 Twiddle ranks
-----------------

A twiddle rank follows bit 8 (rank A, N = 512 only), pair (7, 6) or the lone
bit 6 (rank B), pair (5, 4) (rank C) and pair (3, 2) (rank D). The table
below gives the exponent of ``W_512`` applied at sample position ``p``.

.. list-table:: Twiddle exponents
   :header-rows: 1
   :widths: 14 86

   * - Rank
     - Exponent of ``W_512``
   * - A
     - ``p[8] * p[7:0]``
   * - B
     - ``2 * p[5:0] * (p[7] + 2 p[6])``
   * - C
     - ``8 * p[3:0] * (p[5] + 2 p[4])``
   * - D
     - ``32 * p[1:0] * (p[3] + 2 p[2])``

Each rank counts its own beats for ``p``. The lookup folds the exponent to
the first octant, reads ``ks_fft_twiddle_rom`` and restores the quadrant
with sign changes and a swap. Multiples of 128 are unit twiddles, which
bypass the multipliers because +1 has no Q1.15 code. A rank takes four
cycles: lookup, registered 16-bit-twiddle products, the sums, and rounding
to nearest with ties to even.

3.3 Block exponent
------------------

The peak of each symbol is compared with 256, 512 and 1024 beat by beat as
it enters. At ``eop`` the exponent and the descriptor are written into a
four-entry record queue. Rank D reads the exponent from the queue and
applies it as a right shift of ``19 - e`` on its product sums. Every beat
that reaches rank D depends on the symbol's last input beat, so the
exponent is always known by then. The output stage reads the same record
for the beat fields and frees it at the symbol's last output beat.

4. Formats
==========

Every point of the datapath has one width for all sizes. The fraction bits
below count from the input sample's LSB and change with N so that the same
width keeps both the range of a full 14-bit input and the resolution of an
input at ``e = 3``. From rank D on, values carry the bin scale ``2^(e-S)``
and the fraction bits count from the bin's LSB, so the output stage only
rounds off two bits and saturates.

.. list-table:: Formats
   :header-rows: 1
   :widths: 30 12 14 14 14 16

   * - Point
     - Width
     - N = 512
     - N = 256
     - N = 128
     - N = 64
   * - Input
     - 14
     - 0
     - 0
     - 0
     - 0
   * - Rank A output
     - 19
     - 3
     - --
     - --
     - --
   * - Input to the first stage
     - 14 to 20
     - 0 in 14 bits
     - 4 in 19 bits
     - 4 in 20 bits
     - 4 in 20 bits
   * - Rank B output
     - 20
     - 2
     - 3
     - 3
     - --
   * - Rank C output
     - 21
     - 1
     - 2
     - 2
     - 3
   * - Rank D output
     - 19
     - 2
     - 2
     - 2
     - 2
   * - Output bin
     - 16
     - 0
     - 0
     - 0
     - 0

Each delay-feedback stage adds one bit and the lane butterflies add two. No
point overflows for any 14-bit input, so bins of an out-of-range symbol
saturate but are otherwise exact within the tolerance of Section 6.

5. Timing
=========

The unit takes one beat per cycle indefinitely, with or without gaps. The
table below gives the latency from the clock edge that takes a symbol's last
input beat to the edge that takes its last output beat. It does not depend
on the gaps, because the pipeline drains without input.

.. list-table:: Latency
   :header-rows: 1
   :widths: 20 20 60

   * - N
     - Cycles
     - Made of
   * - 64
     - 35
     - 15 beats of delay lines and 20 of pipeline
   * - 128
     - 57
     - 31 and 26
   * - 256
     - 91
     - 63 and 28
   * - 512
     - 161
     - 127 and 34

Synthesis at 96 MHz on the slow corner (1.08 V, 125 C) estimates 0.29 ns of
slack after layout. The unit is about 146,000 cells, of which 14,300 are
registers, and its longest path is a rank B multiplier.

6. Accuracy
===========

Every output part must be within 4 LSB of the exact value of Section 1
before saturation, or of the saturated value where the exact value is out
of range. The table below gives the largest error seen in the unit test.

.. list-table:: Measured error
   :header-rows: 1
   :widths: 50 50

   * - Input
     - Largest error (LSB)
   * - OFDM at an RMS of 350, back to back
     - 1.0
   * - OFDM and noise at every exponent, with gaps
     - 1.7
   * - Tones on every bin at peaks 2047, 511, 255 and 140
     - 1.8
   * - Out-of-range noise, tones and constants
     - 1.6

7. Memories
===========

The delay lines are listed below. The two largest map to two-port SRAM
macros through ``ks_ram_2p``, and the rest stay in flops. Bit 2 uses one
register with the write forwarded to the read, because its single slot is
read in the cycle it is written.

.. list-table:: Delay lines
   :header-rows: 1
   :widths: 16 20 20 44

   * - Bit
     - Words
     - Word width
     - Used at
   * - 8
     - 64
     - 120
     - N = 512
   * - 7
     - 32
     - 160
     - N >= 256
   * - 6
     - 16
     - 168
     - N >= 128
   * - 5
     - 8
     - 168
     - all sizes
   * - 4
     - 4
     - 176
     - all sizes
   * - 3
     - 2
     - 176
     - all sizes
   * - 2
     - 1
     - 184
     - all sizes

8. Verification
===============

``make test-fft`` runs the testbench ``dv/fft/tb_fft.sv`` in the simulator
and then ``dv/fft/check_fft.py``, which computes every bin with NumPy's FFT
and checks the tolerance, the order, the exponent, the beat fields and the
latency bound of N/4 + 60 cycles. The test fails when either part fails or
cannot run. The cases are listed below, and every size runs each of the
first four.

.. list-table:: Test cases
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Stimulus
   * - OFDM back to back
     - QPSK and 64-QAM on a random share of the subcarriers at an RMS of
       350, one beat per cycle
   * - Levels with random gaps
     - 16-QAM OFDM and uniform noise with peaks in each exponent's range,
       gaps inside symbols
   * - Tones and impulses
     - Full-scale tones (DC and N/2 included), low-level tones, impulses,
       gaps between symbols
   * - Out of range
     - Full 14-bit noise, a tone at 8000, the most negative constant, zero
   * - Size switch
     - Bursts at 512, 64, 256, 128 and 512 with idle between them
   * - Tone sweep
     - Every bin at four peaks, back to back, at every size
   * - Reset
     - Reset while symbols are inside and one is half entered, then a
       symbol from the first cycle after reset

The concurrent assertions cover the input beat count against ``sop`` and
``eop``, the record queue, an exponent present for every beat at rank D,
output only while ``busy``, the output beat fields, a constant exponent
and descriptor within a symbol, the drain order in every stage and the
output range of every twiddle rank.
