Microarchitecture
=================

This document describes how the units of Hatchel-RSP connect inside
``hr_top``. The ports, registers, formats and arithmetic that you can observe
from outside are specified in the interface specification. Types named here
are the packed structs of ``hr_pkg``.

Conventions between units
-------------------------

Every stream between units is a valid/ready pair with a packed payload. A
transfer happens in a cycle with both valid and ready high. Valid never
depends combinationally on ready, and the payload is stable while valid is
high and ready is low. Pulses (counter increments, tag closes, group done)
are single-cycle and never back-pressured.

Every unit runs on ``clk`` and the synchronized ``rst_n``. Control state is
reset. Datapath registers and RAM contents are not.

Units and their streams
-----------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Takes
     - Gives
   * - ``hr_ingress`` (x4)
     - AXI4-Stream port, the two ingest contexts (``ingest_ctx_t``),
       ``STATUS_MASK``, the cycle stamp
     - ``frag_beat_t`` stream of accepted fragments with the header stamps,
       counter pulses with the context they are charged to, CRC-error log
       and high-water reads
   * - ``hr_aligner``
     - four ``frag_beat_t`` streams, contexts, ``chirp_trigger``, context
       open pulses, ``SKEW_SHIFT``
     - two ``lane_t`` streams, fragment-map writes, chirp and fragment counter
       pulses, arrival offsets of each closed chirp, arrival-time log and
       histogram reads
   * - ``hr_frag_map``
     - fragment-map writes per cube buffer
     - read ports for the Doppler engine and the report writer
   * - ``hr_conditioner``
     - two ``lane_t`` streams, range window and RX calibration tables
       (``table_req_t``)
     - two ``lane_t`` streams carrying conditioned samples, saturation pulses,
       flagged-sample and ADC-level pulses
   * - ``hr_range_fft``
     - two ``lane_t`` streams
     - two ``range_out_t`` streams (bit-reversed order, natural bin attached),
       saturation pulses
   * - ``hr_cube_writer``
     - two ``range_out_t`` streams, contexts
     - ``wr_cmd_t`` and ``wr_beat_t`` streams, tag close pulses, saturation
       pulses, and for the raw capture tapped at the readout lanes a second
       write stream, raw tag close pulses, ``RAW_STATUS`` and the per-buffer
       incomplete bits
   * - ``hr_mem_port``
     - write and read streams of every requester, tag close pulses
     - AXI4 manager, read data per requester, per-tag readable status, error
       pulses
   * - ``hr_doppler``
     - read data, the post descriptor and buffer, fragment-map reads, Doppler
       window table, readable status of the buffer tag
     - read and write streams, ``map_wr_t`` writes, group-done pulses, tag
       close pulses
   * - ``hr_cfar``
     - ``map_wr_t`` writes, group-done pulses, abort level
     - ``detection_t`` stream, overflow count
   * - ``hr_angle``
     - ``detection_t`` stream, read data, readable status of the group tags,
       virtual-array calibration and antenna tables
     - read stream, ``record_t`` stream, saturation events per cycle
   * - ``hr_report``
     - ``record_t`` stream, end of detections, statistics, fragment-map reads
     - write stream, frame-done pulse
   * - ``hr_frame_seq``
     - accepted ``frame_start``, tag status, unit done pulses, abort
     - contexts, buffer owners, post descriptor, interrupts
   * - ``hr_regs``
     - APB4
     - registers, descriptor ring, table requests

Memory requester protocol
-------------------------

A requester sends a write burst as one ``wr_cmd_t`` followed by exactly
``beats_minus_one + 1`` ``wr_beat_t`` beats, the last with ``last`` set. The
memory port buffers the whole burst before it issues the AW, so a requester
may send the command before, with or after its first beat. A read is one
``rd_cmd_t``. Its beats come back in order on the requester's ``rd_beat_t``
stream. A tag close is a pulse with the tag number, sent after the command
of the tag's last write has been accepted. The port's readable vector has one
bit per tag, high when the tag is closed and its count is zero. The bit falls
two cycles after the port takes a command of the tag, and rises in the cycle
after the response that brings the count to zero. Opening a tag for a new
frame is a pulse from the frame sequencer.

Abort
-----

While the sequencer's abort runs, the Doppler engine, the angle engine and
the report writer request nothing and take every read beat and detection
that still arrives. At every clock edge while the abort is high, each unit
loads its frame datapath with its reset values, so the datapath is clear from
the cycle after the abort rises. This clear is synchronous, and the block reset
remains the only asynchronous reset of every flop. The configuration registers
and the table RAMs with their APB port are not cleared, so tables keep their
contents and table accesses go on. No RAM is cleared. A write fence sits
between each writing unit and the memory port. It holds the command of the burst in progress, passes that
burst's beats, and passes a tag close only once the port has taken the
command before it. During an abort it drops a burst of which the port has
seen nothing and finishes any other, with its command if the port has not
taken it yet and zero beats for the rest. A unit's ``busy`` falls once its
fence holds no burst. Read data still due is dropped by the memory port. The range FFT paths take the abort as a flush.
They take and drop every lane beat while it is high and clear their core,
marker queue and output register in the same way. The sequencer
ends the abort once the port, every post unit (CFAR included) and the range
FFT paths have been idle in the same cycle, at the earliest three cycles
after the abort began. That minimum comes from the idle flags, which reach the
sequencer two cycles late and must describe the units after they took the
abort. The units themselves need no minimum length, because they are cleared
at every clock edge of the abort and run normally from the first edge after
it falls.

Every unit that takes the abort (the four ingress ports, the aligner, the
conditioner, the range FFT, the cube writer, the memory port, the Doppler
engine, CFAR, the angle engine and the report writer) registers it at its
input, so the fan-out of the abort inside each unit starts at a flop of that
unit. The sequencer drives these inputs with ``abort_next``, the next state
of its own abort flag, so every unit's flop is high in exactly the cycles of
the sequencer's flag and no cycle of the abort moves. In a unit testbench the
unit therefore takes the abort one cycle after its input rises.

The report writer's wait for the header's write response is the exception.
Once the writer has seen the header counted on its tag, which is in its
response phase with every beat sent and the tag not readable, or in its done
phase, the abort does not clear that wait. The memory port notes for every
write response whether its abort flag was already high in the cycle in which
the response was taken on AXI, and it raises ``report_answered`` with the
report tag's readable bit when the tag's last response came before the
abort. The writer waits through the abort until the readable bit rises and
signals the frame done when ``report_answered`` is high, so the decision
does not depend on the delay from the response to the readable bit. A
response taken in the cycle of the ``CTRL.ABORT`` write is before the abort,
because the flags rise in the cycle after it. The sequencer releases the
frame in post on that signal even while the abort runs. The writer stays
busy until it has signalled, and the idle flags reach the sequencer two
cycles late, so the frame-done pulse always comes before the abort ends. The
abort does not clear the writer's record counts, so a frame done in the abort
reports its dropped records and ``LIST_OVERFLOW`` like any other.

These relations between the units are asserted in the bound checkers:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checker
     - Relation
   * - ``a_units_in_step``
     - ``hr_top_abort_chk``
     - Every unit's abort flop equals the sequencer's abort flag
   * - ``a_request_at_write``
     - ``hr_top_abort_chk``
     - The abort request comes in the cycle in which the ``CTRL`` write
       completes with ``pready``
   * - ``a_response_sorted``
     - ``hr_mem_port_chk``
     - Each write response carries the port's abort flag of the cycle in
       which it was taken on AXI
   * - ``a_header_counted_first``
     - ``hr_report_chk``
     - Once the tag has read not readable after the header's last command,
       the report tag's readable bit rises again only in the writer's done
       phase
   * - ``a_header_count_shown``
     - ``hr_report_chk``
     - The report tag reads not readable two cycles after the port takes the
       header's last command, when no abort ran in those cycles
   * - ``a_abort_frame_done``, ``a_abort_frame_kept``
     - ``hr_report_chk``
     - A frame is done in an abort exactly when ``report_answered`` was high
       in its done phase
   * - ``a_abort_after_release``
     - ``hr_frame_seq_chk``
     - The abort never ends in the cycle of a report done or of the release
       of the frame in post

Memories
--------

Every RAM is an ``hr_ram_sp``, ``hr_ram_1r1w``, ``hr_ram_1r1w_mask`` or
``hr_ram_1r1w_packed`` instance with one cycle of read latency. Arrays above
4,096 bits map to ASAP7 macros in synthesis. A buffer counts by its whole
size, so a buffer above 4,096 bits is not split into smaller flop arrays to
stay under the limit. Where a buffer has two banks that are never read in the
same cycle (the table banks and the fragment maps of the two cube buffers),
both banks share one RAM with the bank as the top address bit.

The register files are 64 bits wide, so entries of 32 bits or fewer are
packed several to a word with ``hr_ram_1r1w_packed``. Each use keeps a read
and a write of one word out of the same cycle, as listed below, and the
wrapper's checker asserts it in every test.

.. list-table:: Packed RAMs
   :header-rows: 1
   :widths: 22 16 62

   * - Buffer
     - Entries per word
     - Why a read never meets a write in one word
   * - Doppler window table
     - 4
     - Writes only reach a bank that no frame in flight uses, and the
       feeder reads the bank of the frame in post
   * - Angle calibration and antenna tables
     - 2 and 4
     - As for the Doppler window table
   * - Fragment map, Doppler copy
     - 16
     - The aligner writes the buffer in ingest and the Doppler engine reads
       the buffer in post
   * - Doppler accumulator
     - 2
     - A word holds pair ``p`` and pair ``p + 4`` of one Doppler bin, which a
       path reaches 4 x D cells apart. The cells at stage 1 and stage 4 are
       at most three cells apart
   * - CFAR verdict slots
     - 2
     - The engine never writes the result slot that the emitter reads

The report copy of the fragment map keeps eight chirps in each 32-bit word
of an ``hr_ram_1r1w_mask`` and writes one chirp under the mask.

The table gives the on-chip RAM of the full build. The data column counts
the bits that each buffer holds, and the budget column counts the same
bits. ``make synth`` prints the macro capacity and the flop arrays of each
unit against the total budget.

.. list-table:: On-chip RAM of the full build
   :header-rows: 1
   :widths: 28 14 36 22

   * - Memory
     - Data
     - Storage in the ASAP7 build
     - Budget
   * - Aligner ring
     - 192 KB
     - 24 ``fakeram7_256x256``
     - 192 KB
   * - CFAR log2 map
     - 128 KB
     - 256 ``fakeram_512x8``
     - 128 KB
   * - Doppler corner turn
     - 512 KB
     - 32 banks of 4,096 x 32 bits, each 2 ``fakeram7_2048x39`` (624 KB)
     - 512 KB
   * - Doppler input buffer
     - 32 KB
     - 32 ``fakeregfile_128x64``
     - 32 KB
   * - Doppler accumulator
     - 16 KB
     - 16 ``fakeregfile_128x64``
     - 16 KB
   * - CFAR verdict slots
     - 25.5 KB
     - 48 ``fakeregfile_128x64`` (48 KB)
     - 25.5 KB
   * - Memory port write buffers
     - 16 KB
     - 16 ``fakeregfile_128x64``
     - 16 KB
   * - Cube writer reorder buffer and raw FIFOs
     - 12 KB
     - 8 ``fakeregfile_128x64`` and 8 ``fakeregfile_64x64``
     - 12 KB
   * - Fragment maps, two copies
     - 2 KB
     - 3 ``fakeregfile_128x64`` (Doppler copy 1, report copy 2)
     - 2 KB
   * - FFT delay lines
     - about 20 KB
     - Register files, and flops for lines below 8 words
     - about 20 KB
   * - Angle engine buffers
     - about 37 KB
     - Grid 32, spectrum 16, gather FIFO 4 and profile 1
       ``fakeregfile_128x64``
     - about 37 KB
   * - Tables
     - about 11 KB
     - Range window in 16 ``fakeram_512x8``, Doppler window and angle
       tables in 4 ``fakeregfile_128x64``, RX calibration in flops
     - about 11 KB
   * - Total
     -
     -
     - about 1,004 KB

The plan's first budget of about 942 KB left out three buffers and
underestimated two. The memory-port write buffers (four writers of 128
beats) are needed because an AW is issued only when its whole burst is
buffered, and 128 beats let the next burst of up to 64 beats fill while one
waits. The CFAR verdict slots hold three range groups of 16 x 256 verdicts
of 17 bits, so that the engine runs on while one group is emitted. The
angle engine keeps two grids of 8 lanes by 256 entries of 32 bits, two
azimuth spectra of 512 beats, a 128-beat gather FIFO and the first-pass
profile, which is 37 KB
where the plan assumed 24 KB. The cube writer's raw FIFOs (4 KB) and the
second copy of the fragment maps, which gives the report writer its own
read port, were also missing. The tables are 11 KB because the range window
is kept once per conditioner lane.

The macro capacity is above the data in two places. The corner turn keeps
32-bit lanes on 39-bit macros, because its 32 single-port banks are written
one lane at a time and have no write mask, and the exact-width shapes
(``fakeram7_256x32``, or ``fakeram_256x64`` with both paths in one word)
would take 512 or 256 macros and a 16-row read multiplexer per bank. The
angle grid keeps 32-bit entries in 64-bit register files, because the
accumulation pass can read one entry while it writes another of the same
column or row, so entries cannot share a word without a bypass.

One buffer above 4,096 bits stays in flops, because it needs more ports than
the macros have.

.. list-table:: Flop buffers above 4,096 bits
   :header-rows: 1
   :widths: 24 14 62

   * - Buffer
     - Size
     - Reason
   * - CFAR bundle lanes (``hr_cfar``, ``u_lane`` of ``g_bundle``)
     - 5 x 4 x 256 bits (5,120 bits)
     - The engine takes the heads of all five lanes in one cycle while the
       reader pushes one lane, which needs five read ports. One word of all
       five lanes under a write mask would need a 1,280-bit word, 28
       ``fakeregfile_32x46`` for four entries, and the four-entry prefetch of
       the RAM FIFO in flops besides

Each cube writer path holds its two channel halves in one
``hr_ram_1r1w_mask`` with one 256-bit beat per word (``KEPT_BINS_MAX / 4``
words, four ``fakeregfile_128x64`` at the full build). The range FFT delivers
a channel in bit-reversed order, so the eight bins of a beat arrive in eight
separate passes over the channel and cannot be gathered into a beat ahead of
the RAM without holding most of the channel. Each bin is therefore written on
its own under the write mask, and the drain reads one whole beat per cycle
from the other half. The raw FIFO of each capture lane is an ``hr_fifo`` with
RAM storage (64 beats, four ``fakeregfile_64x64``).

The cube writer keeps only small arrays in flops. Each path has a
four-beat output FIFO (1,028 bits) and a four-entry row command FIFO, and
each raw lane has its burst and zero-row queues (624 and 640 bits), the
four-beat prefetch of its raw FIFO and the seven samples that it gathers into
a beat. None of them is above 4,096 bits, so the cube writer has no
exception to the macro rule.

The range FFT and the FFT core keep no array above 4,096 bits in flops, so
they have no exception to this rule.

FFT core
--------

Every FFT of the block is an ``hr_fft_sdf`` core, a chain of radix-2
butterfly stages (``hr_fft_stage``) with a twiddle multiplier
(``hr_fft_twiddle``) after each stage pair but the last and after a lone
radix-2 stage. Stage ``s`` of a
core with ``LOG2_MAX`` stages has a feedback line of ``2**(LOG2_MAX - s)``
words. A run-time length below the largest one enters at a later
stage, so the configuration is decoded once per core and each stage only
sees its own active, scale and rotate bits.

A core carries ``LANES`` data lanes in lockstep. The lanes share the
configuration, the tag queue, the output framing, the stage counters, the
control of every feedback line and the twiddle position and tables. Each lane
has its own butterflies, multipliers, rounding and saturation counts, and a
feedback line word holds all lanes (``LANES`` x 48 bits). The Doppler engine
runs its two paths in one core (``LANES = 2``), and the azimuth bank runs its
eight paths in one core (``LANES = 8``). The range FFT has one core per lane,
because its two lanes are not in lockstep.

The feedback line (``hr_fft_delay``) is a FIFO rather than a fixed delay, so
a stage can drain when its input pauses. Lines of 8 words and more are kept
in an ``hr_ram_1r1w`` built from register files even below 4,096 bits. A word
reaches the head of such a line four cycles after its push at the earliest.
The line issues a read whenever the fill of its prefetch queue after the pop
of the current cycle leaves room, so two prefetch entries sustain one pop per
cycle. Shorter lines are flop FIFOs.

.. list-table:: Feedback lines of one range FFT path (``LOG2_MAX = 10``)
   :header-rows: 1

   * - Stages
     - Line depth (words)
     - Storage in the ASAP7 build
   * - 1, 2, 3
     - 512, 256, 128
     - 4, 2 and 1 ``fakeregfile_128x64``
   * - 4 to 7
     - 64, 32, 16, 8
     - One ``fakeregfile_64x64`` each
   * - 8, 9, 10
     - 4, 2, 1
     - Flops, 7 words in all

The complex multiplier (``hr_cmul3``) registers its operands, reduces the
partial products of each output to a carry-save pair in the second stage and
adds the pair in the third. Its structure is described in the common library
document, section Complex multiplier.

The twiddle stage forms each product with three ``hr_mul_tree``
multipliers. For a sample ``a`` and a twiddle ``b`` it computes
``k1 = b_re (a_re + a_im)``, ``k2 = a_re (b_im - b_re)`` and
``k3 = a_im (b_re + b_im)``, and then ``re = k1 - k3`` and ``im = k1 + k2``.
The products are exact, so the result equals that of the four-product form
bit for bit. Next to the octant table of cosine and sine
(``hr_twiddle_rom``), a second table (``hr_twiddle_terms_rom``) holds their
sum and difference, so no adder sits between the tables and the multipliers.
Both tables are generated by ``scripts/gen_twiddle_rom.py``, which checks
every folded value against the direct formula. A table stores only the low
bits that vary over its entries and puts the shared top bits back at the
output register (16 bits of sine, 15 bits of sum). The table address is folded
into the first octant, where cosine and sine are swapped past 45 degrees.
With ``u`` and ``v`` the table cosine and sine after that swap, the sum
``u + v`` is the stored sum and the difference ``u - v`` is the stored
difference, negated when they are swapped. The quadrant then picks the three
operands as follows.

.. list-table:: Twiddle operands per quadrant
   :header-rows: 1

   * - Quadrant
     - ``b_re``
     - ``b_im - b_re``
     - ``b_re + b_im``
   * - 0
     - ``u``
     - ``-(u + v)``
     - ``u - v``
   * - 1
     - ``-v``
     - ``-(u - v)``
     - ``-(u + v)``
   * - 2
     - ``-u``
     - ``u + v``
     - ``-(u - v)``
   * - 3
     - ``v``
     - ``u - v``
     - ``u + v``

The twiddle stage takes six cycles. The first registers the folded address,
the second the table outputs and ``a_re + a_im``, the third the operands, the
fourth the three products, the fifth the two sums, and the sixth the rounded
and saturated result.

Every saturation event of a core is charged to the context of the transform
that raised it. A core with several contexts (the range FFT) keeps the
context of each transform in flight next to its tag. Every butterfly stage
counts its outputs to know which transform it is emitting, and each twiddle
stage carries that context through its pipeline beside the samples, so an
event raised in the first transform of a new frame is never charged to the
last transform of the previous one. The counts step by the position step of
the active length, which only changes while the pipeline is empty. A core
with one context (Doppler and angle engines) keeps neither the context queue
nor the stage counts. ``sat_event_count`` has one 4-bit count per lane and
context.

Doppler accumulator
-------------------

``hr_doppler_accumulate`` converts the output of both Doppler FFT paths,
forms the power of each bin and adds it into that path's accumulator
cells. Each path keeps its cells in an ``hr_ram_1r1w_packed`` of two
32-bit cells per word, and each cell is the floating word of the
specification (``acc_cell_t``: a 4-bit exponent above a 28-bit mantissa).

.. list-table:: Accumulator pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - 1
     - Output conversion and the read of the item's cell
   * - 2
     - Square of each part
   * - 3
     - Sum of the squares, and the cell's read data registered
   * - 4
     - Power aligned to the cell's exponent, added to the mantissa and
       renormalized. The cell is written back, or sent to the map
   * - 5 to 7
     - ``hr_log2`` of the mantissa, with the exponent minus ``MAP_SHIFT``
       carried beside it
   * - 8
     - Octave offset added, clamp to 0 to 65,535, map write and clamp event

The aligned add of stage 4 is one 32-bit adder between a right shift of
the power by the cell's exponent and a right shift of the sum by 0 to 4
bits, chosen by the four bits above the mantissa. The first channel of a
group adds into an empty cell. The mantissa is below ``2**28``, where
``lg`` never clamps, so the extended logarithm of a cell is ``lg`` of its
mantissa plus 2,048 per unit of exponent. The map therefore reuses
``hr_log2`` and adds the offset ``2048 (e - MAP_SHIFT)`` in its last stage.

A path reaches each of its cells once per channel, ``8 D`` items apart, so
the cell read in stage 1 is never one that stages 2 to 4 still have to
write, and the read-modify-write loop needs no bypass. Two cells that share
a RAM word belong to pairs ``p`` and ``p + 4``, which are ``4 D`` items
apart. The Doppler checker asserts that no cycle reads and writes the same
cell (``a_acc_collision``) and that no exponent carries out of its four
bits (``a_acc_exponent``), which the largest channel count of 192 rules
out.

The clamp event of a cell leaves the engine as ``map_clamp_event`` beside
its map write. The event collector counts it for the frame in post in
statistics word 60 and adds it to the post saturation count of header word
9, and the report writer copies word 60 into header word 11.

Angle engine
------------

The angle engine passes each detection through its gather, phase correction
and calibration (``hr_angle_correct``), grid (``hr_angle_grid``), azimuth
bank (``hr_angle_azimuth``), power profile, peak search, elevation FFT and
record stages, with one detection in each stage at a time.

The grid keeps two buffers of eight lanes by 2A words. Lane ``l`` holds row
``l`` in the first half of a buffer and row ``l + 8`` in the second, so the
eight azimuth paths transform one half in A cycles. The grid marks each half
that an enabled channel reaches, and the azimuth feed reads only the marked
halves. A grid that no enabled channel reaches still runs its first half,
which gives the all-zero profile of the specification. A half that is left
out holds zeros, because the grid clears every word after the feed reads it
and no channel has written it since.

.. list-table:: Azimuth passes per detection
   :header-rows: 1

   * - Rows that hold a channel
     - Passes
     - Profile
   * - Rows in both halves
     - 2, first half then second
     - First pass kept per bin in the partial-sum RAM, the sum sent to the
       search in the second pass
   * - Rows 0 to 7 only, or none
     - 1, first half
     - Sent to the search from the single pass
   * - Rows 8 to 15 only
     - 1, second half
     - Sent to the search from the single pass

The search takes no profile for up to 10 cycles after the last value of
one, and it has no back-pressure. The feed therefore starts a one-pass
detection at least 16 cycles after its previous read. Two-pass detections
already leave A cycles (16 or more) between their profiles. A one-pass
detection also waits for the spectrum buffer of the detection two before
it, which the elevation stage frees once the search has found that
detection's peaks, so a four-row table takes about 155 cycles per detection
at A = 128 rather than 128 (Test plan, Unit tests). The elevation stage
still reads both halves of each peak column and takes a half that was left
out as zeros, because those spectrum words hold an earlier detection.

Skipping halves was chosen over fewer azimuth paths. Four paths would halve
the bank, but a table with rows in both halves would then take 4A cycles
per detection, 512 at A = 128. The frame-latency requirement fixes the cube
and the detection count but not A, and ``make latency`` runs A = 32 only. A
``latency-rows`` run on a copy of the design whose azimuth feed was paced to
every other cycle, the rate of four paths, measured 597,218 cycles against
568,002 with eight paths. Each added feed cycle of its 512 detections thus
added about 0.9 cycles of frame latency. Scaled to A = 128 with a 16-row
table, this gives about 656,000 cycles with eight paths and about 773,000
with four, above the 750,000-cycle limit. This is an estimate, because no
case runs the frame latency at A = 128. With eight paths a 16-row table
keeps 2A cycles per detection for every A, and a table in one half, such as
the four-row table of the ``latency`` case, needs one pass.

Lane markers
------------

Each lane carries every chirp in sequence order: the chirp's good channels,
or one empty marker when the lane has no good channel of that chirp. The
end-of-frame marker follows the frame's last chirp on both lanes. A marker
carries the chirp's context, index, slot position, Doppler index and capture
flag. The range FFT keeps markers in order with the transforms around them,
and the cube writer closes the buffer tag once both lanes have passed the
end-of-frame marker of that context and every row command before it has
been accepted. A context must not be reloaded before that tag close.

Interference detector
---------------------

The detector sits between the calibration and the window multiply of each
conditioner lane. It forms the envelope in two stages and closes the
estimate loop in the third, which holds one cycle per sample of the same RX.
The burst test is a single signed sum of the partial products of
``est * ratio`` and ``-16 env``, and the update is rewritten as
``est - (est >> tc) + (env >> tc) - borrow``, with the borrow taken from a
compare of the bits below ``tc``. The loop therefore holds one 16 x 8
multiply-compare or one four-input add, in parallel, followed by two
multiplexers. An eight-entry queue holds each sample until the flags of the
next seven samples of its channel are known, or until the channel's last
sample is queued. The head leaves with its distance to the nearest flag, the
taper multiply and its rounding take one stage each, and the window multiply
follows. A full queue always releases its head, so the lane keeps one sample
per cycle.

Raw capture
-----------

The raw writer of the cube writer taps both readout lanes ahead of the
conditioner. Each lane gathers eight samples into a beat, reserves a whole
eight-beat burst in its FIFO at the burst's first sample, and queues the
zero rows of a chirp once the lane has left that chirp. Each lane keeps its
bursts and its zero rows in two queues, and a frame end enters both. The
issue stage sends queued samples ahead of zero rows and alternates the lanes
burst by burst, but a queue whose head is a frame end offers nothing until
both lanes have issued every burst and zero row of that frame. The next
frame's bursts wait behind the frame end, so they can never overtake the
previous frame's zero rows, which matters when both frames capture to the
same addresses. Each burst carries the raw tag of its frame's cube buffer,
which the frame sequencer opens with the buffer tag. At each frame end the
issue stage closes that tag and goes straight on with the next frame's
bursts, so it never waits for a write response. The header of a frame waits
until the raw tag of its buffer is readable.

Abort flush
-----------

While the abort runs, the conditioner and the cube writer take and drop
every lane item. The conditioner empties its pipeline at once. The cube
writer frees every half it has not filled, drops the rows and raw writes it
still holds and closes no tag, and its ``lanes_idle`` output rises once
nothing is left.

Table port
----------

Each table owner takes one ``table_req_t`` at a time on a valid/ready port
and answers every accepted request with exactly one ``table_rsp_valid``
pulse, which carries the entry for a read and zero for a write. A write goes
to every copy of the table. APB accesses may wait behind datapath reads.

Trigger routing
---------------

The frame sequencer samples ``frame_start`` and ``chirp_trigger`` and passes
the trigger on, delayed, to the aligner, so that both units count the same
pulses for the same context.

Arrival stamps
--------------

Every ingress beat carries the cycle stamp of its port acceptance through the
skid FIFO, and the checker passes a header's stamp to the aligner in the
``stamp`` field of ``frag_beat_t``. The aligner keeps the stamp of every
header that joins a chirp and computes the arrival offsets when the chirp
closes, because only then is the earliest header of the chirp known on every
port, whatever the skid FIFOs held. The arrival-time logs and skew histograms
therefore sit in the aligner (``hr_aligner_skew``), next to the close
pipeline that feeds them.

Chirp deadline
--------------

The chirp timer runs on stamps, not on a counter in the aligner. Every beat
keeps its stamp up to the aligner, and each ingress port also passes a lower
bound on the stamps of the beats it still holds (``oldest_stamp_q``): the
stamp of the first valid stage counted back from its output, the previous
bound while a RAM FIFO has not yet shown its head, or the current cycle
stamp when the port is empty. The aligner port lowers that bound further to
the stamp of a trailer whose end report has not yet reached the builder, or
of a header that waits for its decision. Beats leave each port in stamp
order, so the bound is a choice between three registers, not a compare.

The builder keeps one deadline per slot. While a header waits for its
decision, every open slot at or before its chirp lowers its deadline to the
header stamp plus that slot's chirp timeout, and a slot that opens takes the
lowest such value of the waiting headers. The header stamp plus the timeout
of each context is added when the request arrives. Each cycle the waiting
deadlines are compared with the slot's deadline and with each other at
once, and the earliest is selected in one step rather than through a chain
of compares over the ports. The oldest open chirp closes on its deadline
once every port's bound has reached it. Each end report carries the trailer
stamp, and the close keeps a fragment as good only if that stamp is before
the deadline. A chirp that closes because every fragment has ended is judged
the same way. The compare uses the low ``DEADLINE_WIDTH`` bits of each stamp,
all 32 in the shipped build. The formal harness narrows it to 8 bits to keep
its proofs small.

Each slot also keeps a cut register, the earliest stamp of a waiting header
of a chirp three or more places later, which is lowered the same way as the
deadline. The cutoff of the oldest chirp is the earlier of the two, and the
chirp closes once every port's bound has reached it. A fragment is kept only
when its header and trailer stamps are both before the cutoff, and a joined
header stamped at or after it is counted late at the close. Both late
decisions look at the header alone and never at the trailer's good bit, so a
late fragment that also fails its CRC or length check is counted late here
and as that error by its ingress port. A close because
every fragment has ended waits until the bounds pass the latest trailer
stamp, because a beat stamped before it may be a header that lowers the cut.
That all-ended test is registered to keep the stamp compares off the close
path.

A close by the frame-end timer is not decided by stamps. It waits while a
port holds a trailer of the chirp whose end report has not yet reached the
builder (``port_builder_ending``), which takes at most seven cycles, and
judges lateness against the cutoff held at the close.

The ports' ``frag_ready`` does not depend on the close broadcast, so the
builder's close decision stays off the ingress handshake. A payload beat or
trailer taken in the cycle that closes its chirp is dropped with the rest of
the fragment. The builder also compares the oldest chirp with a registered
copy of each context's trigger count. A count is final from the next frame's
start, two cycles before that frame is known to the builder, so the copy
gives the same untriggered closes as the live count.
