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
       write stream, raw tag open and close pulses, ``RAW_STATUS`` and the
       per-buffer incomplete and complete bits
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
bit per tag, high when the tag is closed and its count is zero. Opening a
tag for a new frame is a pulse from the frame sequencer.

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

Memories
--------

Every RAM is an ``hr_ram_sp`` or ``hr_ram_1r1w`` instance with one cycle of
read latency. Arrays above 4,096 bits map to ASAP7 macros in synthesis.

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
zero rows of a chirp once the lane has left that chirp. The issue stage
sends queued samples ahead of zero rows and alternates the lanes burst by
burst. At each frame end it closes the raw tag and waits for it to become
readable, which marks the frame's raw writes complete for the report writer.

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
