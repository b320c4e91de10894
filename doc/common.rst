.. ============================================================================
.. common.rst
.. Shared modules: ports, latency and formats
.. ============================================================================

=======================================
Kinsale-OFDM receiver: shared modules
=======================================

1. Design
=========

The units share the modules listed below. They live in ``rtl/common`` and
are listed, with the SRAM simulation models, in ``rtl/common/common.f``. Every
module ends with its concurrent assertions, and control state has an
active-low asynchronous reset.

.. list-table:: Shared modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``ks_reset_sync``
     - Reset synchronizer, asynchronous assertion and two-flop release
   * - ``ks_clock_gate``
     - Clock gate, the PDK's integrated gate under synthesis
   * - ``ks_fifo``
     - Valid-ready FIFO in flops
   * - ``ks_ram_1p``
     - One-port RAM, flops or SRAM macros
   * - ``ks_ram_2p``
     - One write and one read port RAM, flops or SRAM macros
   * - ``ks_ram_rows``
     - Register file with a clock gate on every row
   * - ``ks_cordic``
     - Pipelined CORDIC in rotation or vectoring mode
   * - ``ks_recip``
     - Pipelined unsigned reciprocal

2. Reset synchronizer
=====================

``ks_reset_sync`` has the ports below.

.. list-table:: ks_reset_sync ports
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk``
     - in
     - Clock of the reset domain
   * - ``rst_ni``
     - in
     - Asynchronous reset, active low
   * - ``rst_no``
     - out
     - Reset of the domain, active low

``rst_no`` falls with ``rst_ni`` without a clock, and rises after the second
rising edge of ``clk`` at which ``rst_ni`` is high.

3. Clock gate
=============

``ks_clock_gate`` has the ports below. Under synthesis (``SYNTHESIS``
defined) it places the PDK's integrated clock gate ``sg13g2_slgcp_1``, with
``en_i`` on ``GATE`` and ``test_i`` on the test enable ``SCE``. In
simulation it is a latch model of the same cell. The elaboration check
treats the wrapper as a black box.

.. list-table:: ks_clock_gate ports
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``
     - in
     - Free-running clock
   * - ``en_i``
     - in
     - Enable
   * - ``test_i``
     - in
     - Forces the gate open
   * - ``clk_o``
     - out
     - Gated clock

The enable (``en_i`` or ``test_i``) is latched while ``clk_i`` is low, so a
rising edge of ``clk_i`` passes when the enable was high just before it.
The enable must be known at every rising edge, so it must come from state
that is reset before the clock starts.

In the netlist the enable arrives at ``GATE`` through a setup and a hold
check against the rising clock edge of the cell, so the gating check is
timed as an ordinary path end at the slow and at the fast corner
(``make gating-nobuf``, ``make gating-buf``). ``test_i`` comes from the
``test_mode`` port, which the constraints declare a false path.

4. FIFO
=======

``ks_fifo`` has the parameters and ports below.

.. list-table:: ks_fifo parameters and ports
   :header-rows: 1

   * - Name
     - Dir
     - Function
   * - ``T``
     - type
     - Entry type, default ``logic [31:0]``
   * - ``DEPTH``
     - int
     - Entries, default 4
   * - ``in_valid``, ``in_ready``, ``in_data``
     - in, out, in
     - Write side
   * - ``out_valid``, ``out_ready``, ``out_data``
     - out, in, out
     - Read side
   * - ``count``
     - out
     - Entries held, ``$clog2(DEPTH+1)`` bits

A beat moves when valid and ready are both high. An entry written at a rising
edge is offered on ``out_data`` from that edge on, so the FIFO adds one cycle.
``in_ready`` is a register, high whenever the FIFO is not full, so it has no
path from ``out_ready`` and a full FIFO does not accept a beat in the cycle it
is read. It is set by the reset, because a FIFO on a gated clock can see its
first edge after a reset long after the reset ends, and an empty FIFO accepts
at that edge. ``out_valid`` is low in reset.
With a depth of two or more the FIFO moves one beat per cycle. The
assertions check that no beat is accepted when full, that ``count`` stays
within ``DEPTH`` and follows the handshakes, and that a valid beat that is not
taken holds its data on either side.

5. RAM wrappers
===============

5.1 Ports and timing
--------------------

The two wrappers take the parameters below and have an address of
``$clog2(DEPTH)`` bits.

.. list-table:: RAM wrapper parameters
   :header-rows: 1

   * - Parameter
     - Kind
     - Function
   * - ``WIDTH``
     - int
     - Word width of the default word type, default ``$bits(ks_ram_pkg::word_t)`` (32)
   * - ``T``
     - type
     - Word type of ``wdata`` and ``rdata``, default ``logic [WIDTH-1:0]``
   * - ``DEPTH``
     - int
     - Words, default 256

The array and the macro choice follow ``$bits(T)``. An instance that gives
``WIDTH`` alone gets a plain vector of that width, and one that gives ``T``
need not give ``WIDTH``. A packed struct can be stored as it is.

The wrappers have the ports below.

.. list-table:: RAM wrapper ports
   :header-rows: 1

   * - Wrapper
     - Port
     - Function
   * - ``ks_ram_1p``
     - ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
     - Access enable, write (else read), address, write data, read data
   * - ``ks_ram_2p``
     - ``we``, ``waddr``, ``wdata``
     - Write port
   * - ``ks_ram_2p``
     - ``re``, ``raddr``, ``rdata``
     - Read port

A read returns its word on ``rdata`` in the cycle after the read, and
``rdata`` holds that word until the next read. A write does not change
``rdata``. In ``ks_ram_2p`` a read and a write of the same address in one
cycle are not allowed, and an assertion catches them. A read of another
address in the cycle of a write returns the stored word. Addresses at or
above ``DEPTH`` are not allowed either, and an assertion catches them in
simulation. The array has no reset.

A flop array whose depth is not a power of two (80 words in the joint
estimator) is read through a table of ``2**$clog2(DEPTH)`` entries whose
entries past the end are zero. Every address therefore reads a defined word
in the netlist, and the table adds no flops. A read past the end of the
array itself would give x in simulation and an arbitrary word after
synthesis.

5.2 Mapping
-----------

Arrays of up to 4,096 bits (``WIDTH * DEPTH``) are flops. Larger arrays are
built from the SRAM macros of the SG13G2 PDK, one-port macros for
``ks_ram_1p`` and two-port macros for ``ks_ram_2p``. The wrapper picks the
macro that needs the fewest instances when tiled in width and depth, and of
those the one with the fewest bits. Where the depth exceeds the macro,
the upper address bits select a row of macros, and a registered row number
steers the read data. Only the addressed row is enabled, and no macro is
enabled in a cycle without an access. Bit masks are tied to all ones and
the BIST ports are parked.

The macros that can be chosen are listed below, as words by bits.

.. list-table:: SRAM macros
   :header-rows: 1

   * - Port type
     - Sizes
   * - One-port
     - 64x64, 256x8, 256x16, 256x32, 256x48, 256x64, 512x8, 512x16,
       512x32, 512x64, 1024x8, 1024x16, 1024x32, 1024x64, 2048x64, 4096x8,
       4096x16, 8192x32
   * - Two-port
     - 64x22, 64x32, 256x8, 256x16, 256x32, 512x8, 512x16, 512x32,
       1024x16, 1024x32

Read data comes straight from the macro outputs, whose clock-to-output delay
is up to 6.6 ns at the slow corner. Logic after ``rdata`` should therefore be
registered before anything deep.

5.3 Simulation models
---------------------

``rtl/common/ks_sram_models`` holds a behavioural model of every macro, under
the macro's own name and with its pins. A read has one cycle of latency and
the output holds until the next read. A write with the read enable also set
shows the written word. The two ports of a two-port macro have no collision
logic, so a read of the word that the other port writes on the same edge
returns x, as do two writes of one word. An unknown enable or address spoils
the output and the words it could reach. Under ``SYNTHESIS`` the models are
empty, so the macros remain instances for synthesis and lint.

5.4 Row-gated register file
---------------------------

``ks_ram_rows`` holds ``DEPTH`` words of type ``T`` in flops, each row on a
clock gate (``ks_clock_gate``) of its own, so a write clocks exactly one row
and a cycle without a write clocks none. It suits a small history that is
written once per beat and would otherwise be a shift register. It has the
parameters and ports below, with an address of ``ADDR_W`` bits.

.. list-table:: ks_ram_rows parameters and ports
   :header-rows: 1

   * - Name
     - Dir
     - Function
   * - ``T``
     - type
     - Word type, default ``logic [31:0]``
   * - ``DEPTH``
     - int
     - Rows, default 16
   * - ``ADDR_W``
     - int
     - Address width, default ``$clog2(DEPTH)`` (1 for one row)
   * - ``clk``, ``rst_n``
     - in
     - Free-running clock and asynchronous reset, active low
   * - ``test_mode``
     - in
     - Test enable of every row gate
   * - ``write_en``, ``write_addr``, ``write_data``
     - in
     - Write port
   * - ``read_addr``
     - in
     - Read address
   * - ``read_data``
     - out
     - Word of row ``read_addr``, combinational

A row's gate is enabled by its write select, and the row loads
``write_data`` at the rising edge that ends the cycle of the write. The read
is a multiplexer of the rows, so a row that is read and written in the same
cycle gives its old word. Every row is cleared by the reset without a clock.
A flop set by the reset and cleared at the first edge after it also holds
every gate open, so the rows are cleared at the clock edges in reset as
well. A simulation started from two-state values sees no falling edge of
the reset, and a row that no edge reached would keep its start value. The
flag is a flop rather than the reset net, whose fanout is too slow for the
gates' enable check. Each row loads only on its select, so ``test_mode``
high gives the same words.

The assertions check that ``write_en`` is known, that both addresses are
below ``DEPTH``, and, on ``clk``, that a row whose select was low keeps its
word in the next cycle, which also holds with ``test_mode`` high.

6. CORDIC
=========

6.1 Ports and latency
---------------------

``ks_cordic`` has the parameters and ports below.

.. list-table:: ks_cordic parameters and ports
   :header-rows: 1

   * - Name
     - Dir
     - Function
   * - ``XY_W``
     - int
     - Coordinate width, default 16
   * - ``Z_W``
     - int
     - Angle width, default 16
   * - ``STAGES``
     - int
     - Micro-rotations, default 14
   * - ``VECTORING``
     - bit
     - 0 for rotation, 1 for vectoring
   * - ``in_valid``, ``in_x``, ``in_y``, ``in_z``
     - in
     - Input, signed ``x`` and ``y``, binary angle ``z``
   * - ``out_valid``, ``out_x``, ``out_y``, ``out_z``
     - out
     - Result

The unit accepts one input per cycle and returns it ``STAGES + 2`` cycles
later. Angles are binary angles, ``2^Z_W`` is one turn and they wrap in two's
complement. In rotation mode the output is the input vector turned by
``+in_z`` at unit gain, and ``out_z`` is the residual angle. In vectoring mode
``out_x`` is the magnitude at unit gain, ``out_y`` is the residual near zero,
and ``out_z`` is ``in_z + atan2(in_y, in_x)`` over the full circle.

6.2 Arithmetic
--------------

The first stage multiplies both coordinates by the inverse CORDIC gain, a
constant for the given ``STAGES``. The second turns the vector by a quarter
turn where needed (rotation angles beyond a quarter turn, vectoring inputs
with negative ``x``), and the micro-rotations follow. Coordinates carry two
integer guard bits and ``$clog2(STAGES) + 2`` fraction bits, and angles carry
the same number of fraction bits, so a full-scale corner such as
``(-2^(XY_W-1), -2^(XY_W-1))`` does not overflow. The outputs are rounded, and
``out_x`` and ``out_y`` saturate at the coordinate range.

6.3 Accuracy
------------

The error bounds below are in output LSBs. ``|v|`` is the input magnitude,
and ``r = 2^-(STAGES-1)`` bounds the residual angle in radians after the last
micro-rotation.

.. list-table:: CORDIC error bounds
   :header-rows: 1

   * - Output
     - Bound
     - Measured, default parameters
   * - Rotation, ``out_x`` and ``out_y``
     - ``1.5 + |v| r``
     - 5.0 (0.6 above ``|v| r``)
   * - Rotation, ``out_z``
     - ``1.5 + 2^Z_W r / (2 pi)``
     - within bound
   * - Vectoring, ``out_x``
     - 2.5
     - 0.64
   * - Vectoring, ``out_y``
     - ``1.5 + |v| r``
     - within bound
   * - Vectoring, ``out_z``, ``|v|`` of 64 or more
     - ``1.5 + 2^Z_W (r + 2/|v|) / (2 pi)``
     - 1.8 for ``|v|`` above a quarter of full scale

The references are the exact rotation, magnitude and ``atan2`` of the input
in double precision, with the reference coordinates saturated as the outputs
are.

7. Reciprocal
=============

``ks_recip`` has the parameters and ports below.

.. list-table:: ks_recip parameters and ports
   :header-rows: 1

   * - Name
     - Dir
     - Function
   * - ``IN_W``
     - int
     - Input width, up to 64, default 32
   * - ``OUT_W``
     - int
     - Mantissa width, 9 to 16, default 16
   * - ``in_valid``, ``in_value``
     - in
     - Unsigned input
   * - ``out_valid``, ``out_mant``, ``out_exp``
     - out
     - Mantissa and 6-bit exponent

The result stands for ``1/in_value = out_mant * 2^-(OUT_W-1) * 2^-out_exp``,
with ``out_mant`` in ``(2^(OUT_W-2), 2^(OUT_W-1)]``, a mantissa in
``(0.5, 1]``. The unit accepts one input per cycle and returns it six cycles
later. It finds the leading one, normalizes the input to ``f`` in ``[1, 2)``,
takes a 10-bit seed from a 128-entry table indexed by the seven bits of ``f``
after the leading one, and makes one Newton-Raphson step. Each seed is the
reciprocal of its interval's midpoint.

The relative error is below ``2^-(OUT_W-2)``. It comes closest to that bound
just below a power of two, where the exact mantissa lies just above
``2^(OUT_W-2)`` and the result is the next value, ``2^(OUT_W-2) + 1``.
Elsewhere, at the default widths, it stays below ``2^-14.7``.

An input of zero is a defined case, not an error. It returns ``out_mant``
all ones and ``out_exp`` zero, the largest value the format holds, and users
that can meet a zero must test for it.

8. Verification
===============

Each module other than ``ks_ram_rows`` has a self-checking testbench in
``dv/common``, run by the targets below. Every test prints ``TEST PASSED``
only when it found no error, and the assertions of the modules are active
throughout.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Checks
   * - ``test-fifo``
     - Depths 4 and 3 with word and struct entries against a queue, under
       random valid and ready, one beat per cycle at full rate, ready high in
       reset, a reset in mid-traffic, and a FIFO on a gated clock that is
       reset while the clock is stopped and takes a beat at its first edge
   * - ``test-cordic``
     - Both modes at the default parameters against double-precision math,
       with corners, axes and 20,000 random inputs at random scales, back to
       back and with gaps, and the latency of every result
   * - ``test-cordic_wide``
     - The same at 18-bit coordinates, 20-bit angles and 18 stages
   * - ``test-recip``
     - Zero, every power of two with its neighbours, every value below 2^17
       and 30,000 random values against exact reciprocals, and the latency
   * - ``test-recip_narrow``
     - The same at a 20-bit input and a 12-bit mantissa
   * - ``test-ram``
     - Random reads and writes with read-latency and hold checks on flop
       sizes (one with 80 words) and on macro sizes tiled in depth, in width
       and with a depth that is not a power of two, the macro counts chosen,
       directed checks of the models' write-through, bit masks and port
       collision, and reads of both wrappers at 80 words with a struct word
       type, every address in range returning its word and every address past
       the end returning zero with the range assertions turned off

``ks_ram_rows`` has no testbench in ``dv/common``. Its only user, the
front end's energy detector, is checked by ``test-front_end`` and
``test-front_end_random_state`` against shift registers in every cycle,
with the row gates closed in one instance and held open in the other.
