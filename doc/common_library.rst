Common library
==============

The common library in ``rtl/common`` holds the building blocks that every unit
of Hatchel-RSP shares: FIFOs and a skid buffer, the RAM wrappers, the reset
synchronizer, convergent rounding with saturation, CRC-32, log2, a
pipelined divider and the complex multiplier. The FFT core lives in the same
folder and is not covered here. The arithmetic that these blocks
compute is defined in the interface specification, section Fixed-point
arithmetic, and is not repeated here.

Conventions
-----------

Every clocked block runs on ``clk`` and resets on the active-low asynchronous
``rst_n``. Control state is reset and datapath registers are not. A
valid/ready transfer happens in a cycle in which both are high. The ready and
valid outputs of ``hr_fifo`` and ``hr_skid`` come from flops, so no ready
depends combinationally on the opposite side. They reset low, so no transfer
is accepted while the block is in reset. The ready output rises at the first
rising edge of ``clk`` after ``rst_n`` is released, so a transfer offered in
the first cycle after reset waits one cycle.

The pipelined blocks (``hr_crc32_128``, ``hr_log2`` and ``hr_div_pipe``)
have a global ``enable``. While it is low every register holds, including the
output registers. Latencies below count rising edges with ``enable`` high.

.. list-table:: Blocks, parameters and latency
   :header-rows: 1
   :widths: 18 34 48

   * - Module
     - Parameters
     - Latency and throughput
   * - ``hr_fifo``
     - ``WIDTH``, ``DEPTH`` (power of two), ``RAM_STORAGE``
     - One push and one pop per cycle. A pushed word is offered 1 cycle later
       with flop storage and 3 cycles later with RAM storage
   * - ``hr_skid``
     - ``WIDTH``
     - One transfer per cycle, 1 cycle from input to output
   * - ``hr_ram_sp``
     - ``WIDTH``, ``DEPTH``
     - One access per cycle, read data in the next cycle
   * - ``hr_ram_1r1w``
     - ``WIDTH``, ``DEPTH``, ``FLOP_BITS_MAX``
     - One read and one write per cycle, read data in the next cycle
   * - ``hr_ram_1r1w_packed``
     - ``WIDTH``, ``DEPTH``, ``PACK`` (power of two), ``HIGH_POSITION``
     - One read and one write per cycle, read data in the next cycle
   * - ``hr_reset_sync``
     - none
     - Release 2 edges after ``rst_n_async`` rises
   * - ``hr_round_sat``
     - ``IN_WIDTH``, ``OUT_WIDTH``, ``SHIFT_WIDTH``
     - Combinational
   * - ``hr_crc32_128``
     - none
     - One 128-bit beat per cycle, ``crc`` includes a beat 2 cycles after it
   * - ``hr_log2``
     - none
     - One value per cycle, 3 cycles
   * - ``hr_div_pipe``
     - ``DIVIDEND_WIDTH``, ``DIVISOR_WIDTH``, ``QUOTIENT_WIDTH`` (2 or more),
       ``TAG_WIDTH``
     - One division per cycle, ``QUOTIENT_WIDTH + 1`` cycles
   * - ``hr_cmul3``
     - ``A_WIDTH``, ``B_WIDTH``
     - One complex product per cycle, 3 cycles
   * - ``hr_mul_tree``
     - ``A_WIDTH``, ``B_WIDTH``
     - Combinational
   * - ``hr_square_csa``
     - ``WIDTH``, ``TERMS``, ``SUM_WIDTH``
     - Combinational, sum and carry rows

FIFO
----

``hr_fifo`` holds up to ``DEPTH`` words. ``push_ready`` is high when fewer
than ``DEPTH`` words are held, and ``fill_count`` gives the number held,
including words still on their way to the output. ``pop_data`` is valid while
``pop_valid`` is high and stays stable until the word is popped.

.. list-table:: ``hr_fifo`` ports
   :header-rows: 1
   :widths: 20 12 68

   * - Port
     - Direction
     - Description
   * - ``push_valid``, ``push_ready``, ``push_data[WIDTH-1:0]``
     - in, out, in
     - Write side
   * - ``pop_valid``, ``pop_ready``, ``pop_data[WIDTH-1:0]``
     - out, in, out
     - Read side
   * - ``fill_count[$clog2(DEPTH+1)-1:0]``
     - out
     - Words held, from a flop

``RAM_STORAGE`` chooses the storage. By default a FIFO above 4,096 bits uses
RAM storage and a smaller one uses flops. Flop storage offers the head word
straight from its register. RAM storage keeps the words in an
``hr_ram_1r1w`` and prefetches the head words into a four-entry flop FIFO, so
the RAM output is registered before use and the output side still runs at one
word per cycle. The prefetch is issued from registered counts only, so
``pop_ready`` never reaches the RAM ports. The FIFO never reads the word it
writes in the same cycle.

Skid buffer
-----------

``hr_skid`` is a two-entry buffer that breaks the valid and the ready path.
``out_valid``, ``out_data`` and ``in_ready`` all come from flops. When the
output stalls, one more beat is taken into the skid register and ``in_ready``
falls in the next cycle.

.. list-table:: ``hr_skid`` ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Description
   * - ``in_valid``, ``in_ready``, ``in_data[WIDTH-1:0]``
     - in, out, in
     - Input side
   * - ``out_valid``, ``out_ready``, ``out_data[WIDTH-1:0]``
     - out, in, out
     - Output side

RAM wrappers
------------

Every RAM of the design is an ``hr_ram_sp``, an ``hr_ram_1r1w`` or an
``hr_ram_1r1w_mask``. All three have one cycle of read latency. Only
``hr_ram_1r1w_mask`` has a write mask. Read data holds its value until the
next read, in the behavioural model and in the macro build alike. Read data
is undefined before the first read.

.. list-table:: ``hr_ram_sp`` ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Clock
   * - ``enable``
     - in
     - Access in this cycle
   * - ``write_enable``
     - in
     - With ``enable``, write ``write_data``; otherwise read
   * - ``address[$clog2(DEPTH)-1:0]``
     - in
     - Word address, below ``DEPTH``
   * - ``write_data[WIDTH-1:0]``
     - in
     - Word to write
   * - ``read_data[WIDTH-1:0]``
     - out
     - Word read, valid in the cycle after the read

.. list-table:: ``hr_ram_1r1w`` ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Clock
   * - ``write_enable``, ``write_address``, ``write_data``
     - in
     - Write port
   * - ``read_enable``, ``read_address``
     - in
     - Read port
   * - ``read_data[WIDTH-1:0]``
     - out
     - Word read, valid in the cycle after the read

``hr_ram_1r1w_mask`` has the ports of ``hr_ram_1r1w`` and one more,
``write_mask[WIDTH-1:0]``. A write changes only the bits whose mask bit is
set and leaves the others of the word as they were. Use it where the parts of
a word arrive at different times, so that a word can be read whole without
being assembled in flops first.

``hr_ram_1r1w_packed`` has the ports of ``hr_ram_1r1w`` and keeps ``PACK``
entries in each word of an ``hr_ram_1r1w_mask``, so that narrow entries fill
the 64-bit register files. A write changes one entry under the mask, and the
position of the last read is registered to pick the entry from the word. The
low address bits give the position by default. With ``HIGH_POSITION`` set,
the top bits give it, so entries that share a word lie ``DEPTH / PACK`` apart.
Its user must keep a read and a write of the same word out of one cycle, in
the same way as for one address below. Its bound checker
(``hr_ram_packed_chk``) asserts this in every simulation.

Note that a read of the word that is written in the same cycle returns
undefined data in the macro build. The behavioural model returns the old word
there, so a design that relies on it passes simulation and fails in silicon.
You must keep the two addresses apart in such a cycle.

Macro mapping
~~~~~~~~~~~~~

Simulation uses the behavioural model. When the macro ``HR_ASAP7_MACROS`` is
defined, as in synthesis, an array above 4,096 bits is built from ASAP7
platform macros, tiled in depth and width. Arrays of 4,096 bits or fewer stay
as flops in both builds. ``hr_ram_1r1w`` moves that limit with its parameter
``FLOP_BITS_MAX`` (default 4,096), which the FFT delay lines set to 0 so that
even their smallest RAM lines use a register file. ``hr_ram_sp`` uses the
single-port macros (``fakeram7_*`` and ``fakeram_*``), and ``hr_ram_1r1w`` and
``hr_ram_1r1w_mask`` the register files (``fakeregfile_*``).

The wrapper picks the macro at elaboration. For every macro it counts the
tiles (rows times columns) needed to cover ``DEPTH`` by ``WIDTH`` and takes the
macro with the smallest total footprint, counting the 2 um placement halo
around each tile. A tie goes to the fewer tiles. The upper address bits select
the tile row. The row of the last read is registered to select the read data,
and a hold register shows the last read word in cycles without a read, because
the macros do not specify their output then. ``hr_ram_1r1w`` ties the
register files' bit mask high, and ``hr_ram_1r1w_mask`` drives it from
``write_mask``. Their enables are taken as active high, as for the single-port
macros, because the platform's Liberty views do not state the polarity.

.. list-table:: Macro chosen for typical shapes
   :header-rows: 1
   :widths: 20 40 40

   * - Depth x width
     - ``hr_ram_sp``
     - ``hr_ram_1r1w``
   * - 64 x 128
     - 6 x ``fakeram_64x22`` (1 row)
     - 2 x ``fakeregfile_64x64``
   * - 256 x 48
     - 1 x ``fakeram_256x64``
     - 2 x ``fakeregfile_128x64``
   * - 1,024 x 32
     - 4 x ``fakeram7_256x32``
     - 8 x ``fakeregfile_128x64``
   * - 1,024 x 48
     - 4 x ``fakeram_256x64``
     - 8 x ``fakeregfile_128x64``
   * - 1,024 x 256
     - 4 x ``fakeram7_256x256``
     - 32 x ``fakeregfile_128x64``
   * - 2,048 x 39
     - 1 x ``fakeram7_2048x39``
     - 16 x ``fakeregfile_128x64``
   * - 3,072 x 128
     - 12 x ``fakeram_256x128``
     - 48 x ``fakeregfile_128x64`` (24 rows of 2)
   * - 4,096 x 32
     - 2 x ``fakeram7_2048x39``
     - 32 x ``fakeregfile_128x64``
   * - 65,536 x 16
     - 256 x ``fakeram_512x8`` (128 rows of 2)
     - 512 x ``fakeregfile_128x64``

The rule never picks ``fakeram7_64x256``, whose footprint per bit is twice
that of the others. Every other listed macro is picked for some shape. A
shape that needs many tiles (the last row above) gives a wide read
multiplexer, so such an array should be banked by its owner.

Reset synchronizer
------------------

``hr_reset_sync`` asserts ``rst_n_sync`` as soon as ``rst_n_async`` falls and
releases it at the second rising edge of ``clk`` after ``rst_n_async`` rises.

Rounding and saturation
-----------------------

``hr_round_sat`` computes ``sat(rnd(value_in, shift), OUT_WIDTH)`` with the
saturation flag, combinationally. ``value_in`` and ``value_out`` are signed.
``shift`` is unsigned and may exceed ``IN_WIDTH``, in which case the result
is zero. The user registers ``value_out`` and ``saturated``.

CRC-32
------

``hr_crc32_128`` folds one 128-bit beat per cycle into the CRC-32 of the
interface specification. The next state is an XOR network over the 32 state
bits and the 128 data bits. Its matrices are derived at elaboration from a
bit-serial CRC function in the same file. The data term is registered one
cycle ahead of the state, so the feedback loop holds only the 32-bit state
matrix.

.. list-table:: ``hr_crc32_128`` ports
   :header-rows: 1
   :widths: 20 12 68

   * - Port
     - Direction
     - Description
   * - ``enable``
     - in
     - Advance the pipeline
   * - ``start``
     - in
     - Begin a new CRC. With ``advance`` the beat is the first of the new
       message. Without it the CRC restarts on an empty message
   * - ``advance``
     - in
     - Fold ``data`` into the CRC
   * - ``data[127:0]``
     - in
     - Beat, byte 0 in ``data[7:0]``
   * - ``crc[31:0]``
     - out
     - CRC of the beats so far, final XOR applied

``crc`` includes a beat from the second enabled edge after it is presented,
so the CRC of a message is on ``crc`` two enabled cycles after its last beat.
A ``start`` in the cycle after the last beat keeps that value on ``crc`` for
exactly one enabled cycle.

Log2
----

``hr_log2`` computes ``lg(in_value)`` in three stages: leading-one detection,
normalization, and the sum with the segment correction and the clamp.
``out_valid`` follows ``in_valid`` through the same stages.

Divider
-------

``hr_div_pipe`` computes ``floor(dividend / divisor)`` clamped to
``QUOTIENT_WIDTH`` bits, with one restoring step per stage. The first stage
registers the operands and decides the clamp: the quotient fits exactly when
``dividend >> QUOTIENT_WIDTH`` is below ``divisor``, which also covers a zero
divisor. Each of the following ``QUOTIENT_WIDTH`` stages subtracts the
divisor once from a remainder of ``DIVISOR_WIDTH + 1`` bits. ``in_tag`` and
``in_valid`` travel with the operands to ``out_tag`` and ``out_valid``.

Complex multiplier
------------------

``hr_cmul3`` multiplies the complex operands ``a`` and ``b`` at full
precision. Nothing is rounded or saturated, so every output bit is exactly
the integer result. The products appear on the outputs at the third enabled
edge after the operands are presented. The registers are not reset, so the
outputs are undefined until three enabled edges have passed.

.. list-table:: ``hr_cmul3`` ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Description
   * - ``enable``
     - in
     - Advance the pipeline
   * - ``a_re``, ``a_im[A_WIDTH-1:0]``
     - in
     - Signed operand ``a``
   * - ``b_re``, ``b_im[B_WIDTH-1:0]``
     - in
     - Signed operand ``b``
   * - ``product_re[A_WIDTH+B_WIDTH:0]``
     - out
     - ``a_re * b_re - a_im * b_im``, signed
   * - ``product_im[A_WIDTH+B_WIDTH:0]``
     - out
     - ``a_re * b_im + a_im * b_re``, signed

The two products of each output are summed before any carry is propagated.
The second stage reduces all their partial products to one carry-save pair
(a sum row and a carry row) per output, and the third stage adds the pair.

.. list-table:: ``hr_cmul3`` stages
   :header-rows: 1
   :widths: 10 40 50

   * - Stage
     - Logic
     - Registers
   * - 1
     - None
     - The four operands
   * - 2
     - ``hr_mul_csa`` per output: Booth rows of both products and a 3:2
       compressor tree
     - Sum and carry rows of ``A_WIDTH + B_WIDTH + 1`` bits per output
   * - 3
     - ``hr_prefix_adder`` per output
     - ``product_re`` and ``product_im``

``hr_mul_csa`` recodes the narrower operand into radix-4 Booth digits from
-2 to 2, so a product of an M-bit and an N-bit operand (M at least N) has
``ceil(N / 2)`` rows of M + 1 bits instead of N rows. A row holds 0, ``a``
or ``2a``. For a negative digit the row is inverted and a one is added at its
least significant bit. The rows are not sign-extended. The top bit of each
row is inverted instead, and one constant, the sum of the offsets that this
introduces, is added to the matrix. The real output subtracts
``a_im * b_im`` by negating the Booth digits of that product, which costs no
logic because it only flips the sign of each digit.

The rows are reduced to two by levels of 3:2 compressors, as in a Wallace
tree. Each level adds groups of three rows with one full adder per column
and passes the rows left over. The negation bit of a row is placed in the
free low bits of the next row of the same product, so each product adds only
one row of its own (the constant row takes the last negation bit of the first
product). The sums wrap at the output width, which is exact because the true
result fits in it.

The tree is a module of its own, ``hr_csa_tree``, which takes ``ROWS`` rows
of ``WIDTH`` bits and gives the sum and carry rows. ``hr_square_csa`` uses
the same module. It carries the attribute ``keep_hierarchy = 0``, so
hierarchical synthesis merges it into its parent, where the constant bits of
the rows are removed before mapping. A kept tree would map a full adder for
every column of every group.

``hr_prefix_adder`` is a Brent-Kung adder, with about two prefix cells per
bit. The flow maps the ``+`` operator to a Kogge-Stone adder, which is
faster but larger. The third stage has ample slack, so the smaller adder is
used.

``hr_mul_tree`` computes ``a * b`` combinationally with one product in an
``hr_mul_csa`` and an ``hr_prefix_adder``. The library itself does not use
it.

``hr_square_csa`` gives the sum of the squares of ``TERMS`` signed values as
sum and carry rows of ``SUM_WIDTH`` bits, whose sum modulo 2^``SUM_WIDTH``
is exact when the true sum fits. A square needs only the bit products above
its diagonal, each counted twice by a shift, so a W-bit value adds about half
the bits of a W x W multiplier and needs no Booth recoding. The sign bit s of
a value v = u - s 2^(W-1) enters as one row ``s * ~u`` and two single bits,
and one constant row takes the offset of every term. The rows go through the
same ``hr_csa_tree`` as in ``hr_mul_csa``, with the rows of equal weight
from every term side by side. The angle engine sums the 16 squares of a power
profile pass in one instance and the two squares of an elevation row in another.

.. list-table:: Size and timing of ``hr_cmul3`` at 24 x 18 bits,
   ``make synth SYN_TOP=hr_cmul3`` (ASAP7, slow corner, 2,778 ps period)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Cells
     - 13,689
   * - Flops
     - 342
   * - Area
     - 1,579 um^2
   * - Worst setup slack, as synthesized
     - 1,699 ps

Most of the cells are in the two ``hr_mul_csa`` instances, each with its
tree merged in (5,719 and 5,920 cells in that run). Each ``hr_prefix_adder``
has 303 cells, and the flops with their enable multiplexers take the
remaining 1,444. The size depends mostly on the ABC script. With the speed script,
``make synth SYN_TOP=hr_cmul3 SYN_SETTINGS=SYNTH_HIERARCHICAL=1`` gives 10,317
cells, 1,282 um^2 and 1,694 ps of slack.

Checkers
--------

The concurrent assertions of the FIFO and the skid buffer are in
``rtl/sva/hr_fifo_chk.sv``, ``rtl/sva/hr_fifo_ram_chk.sv`` and
``rtl/sva/hr_skid_chk.sv``, bound in ``rtl/sva/hr_common_bind.sv``. They check
that the FIFO refuses pushes when full and offers nothing when empty, that
``fill_count`` follows every transfer, that the prefetch buffer always has
room for a RAM read, and that both blocks refuse input in reset.

The output of both blocks is checked by the shared stream checker
``rtl/sva/hr_stream_chk.sv``, which the other units also bind to their
valid-ready interfaces. For each stream of a bundle it checks that an offer
is held with a stable payload until it is taken, and, where its parameters
ask for it, that ``valid`` or ``ready`` is low in reset.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``WIDTH``
     - Payload bits of one stream
   * - ``STREAMS``
     - Streams checked side by side, each with its own ``valid``, ``ready``
       and payload
   * - ``RESET_VALID``
     - ``valid`` must be low in reset
   * - ``RESET_READY``
     - ``ready`` must be low in reset
   * - ``RESET_AT_EDGE``
     - The reset checks start from the second cycle of a reset, for a reset
       input that includes a synchronous clear

The ``withdraw`` input excuses a dropped or changed offer in the cycle
after it is high. A unit whose abort empties a stream ties it to the abort,
and every other binding ties it low.

Bind the stream checker only to a stream that can be refused. With
``ready`` tied high, or with another assertion that requires ``ready``
whenever ``valid`` is high, its hold checks can never fail. Such a stream
gets a reset property of its own in the unit's checker instead. The angle
checker does this for the read beats, the table responses and the end of
detections, and the FFT core's checker tests its own ``in_ready`` in reset,
because the stream checker sees that ready only together with ``enable``.

Verification
------------

``make test`` builds and runs every unit test. The library's tests compare
against references written in the testbench from the interface
specification, with fixed seeds and with state randomized at start.

.. list-table:: Unit tests of the library
   :header-rows: 1
   :widths: 16 84

   * - Test
     - What it drives and checks
   * - ``fifo``
     - Flop storage at depths 2, 4 and 16 and RAM storage at depths 4, 16
       and 64, against a queue model: fill to full and drain to empty, full
       rate on both sides, random traffic, resets in mid-traffic and a push
       in the first cycle after each reset
   * - ``skid``
     - Queue model, full rate, random traffic, resets in mid-traffic, and a
       check that no output follows an input in the same cycle
   * - ``ram``
     - 16 shapes of both wrappers, behavioural and tiled onto macro stand-ins
       whose output is scrambled whenever the macro gives no defined data
   * - ``reset_sync``
     - 1,000 reset pulses of random length and phase
   * - ``round_sat``
     - Every value and shift at 8 to 5 and 6 to 8 bits, and corner and
       random values at 48 to 25 and 25 to 16 bits
   * - ``crc32``
     - 3,200 messages of up to 40 beats with bubbles and stalls, against a
       bit-serial CRC checked on ``123456789``
   * - ``log2``
     - All values below 2**16, every power of two with its neighbours and
       200,000 random values, with bubbles and stalls
   * - ``div``
     - Zero divisors, quotients on both sides of the clamp, the largest
       operands and random operands, with stalls, at three width sets
   * - ``cmul``
     - Every combination of the corner operands (most negative, most
       negative plus one, -1, 0, 1, most positive minus one, most positive)
       and 300,000 random operand sets, with ``enable`` low in about a third
       of cycles, against C++ integer arithmetic. ``hr_mul_tree`` takes a new
       operand pair in every cycle, and ``hr_prefix_adder`` a random pair and,
       before that, a carry from every bit through every longer chain of
       propagating bits. The widths are 24 x 18, 16 x 18 and
       17 x 16 bits, which the block uses, and 13 x 20 bits, which gives the
       Booth recoding an odd width
   * - ``square``
     - Nine corner values (the most negative and its neighbour, -2 to 2 and
       the two most positive) on every term, every pair of values at 5 bits
       and 200,000 random value sets, against C++ integer arithmetic. The
       sizes are 16 bits with 16 terms and with 2 terms, which the angle
       engine uses, and 5 bits with 2 terms

The macro stand-ins in ``dv/unit/ram`` are written for simulation because the
platform's Verilog views are black boxes or do not match their LEF. They
model only the behaviour that the wrappers rely on, not timing.
