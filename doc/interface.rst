Hatchel-RSP interface specification
===================================

Hatchel-RSP turns the sample streams of four MMICs into a radar cube in DRAM
and a detection list for every radar frame. The ingest stage checks the
incoming chirp fragments, aligns them into chirps, conditions the samples,
runs the range FFT and writes range rows into one of two cube buffers. The
post stage reads a complete cube buffer, runs the Doppler FFTs with
non-coherent power integration, detects targets with a two-dimensional CFAR,
estimates azimuth and elevation, and writes the detection list. Both stages
run at once on different frames.

This document is normative. It gives every port, register, descriptor field,
memory layout and arithmetic step that you can observe from outside the block,
so that you can write a bit-exact model of the block from it.

Conventions
-----------

* All registers, descriptor words and DRAM structures are little-endian.
* Sizes: ``N`` samples per chirp, ``K`` kept range bins, ``T`` TX slots per
  Doppler period, ``D`` Doppler bins, ``V = 16 T`` virtual channels, ``A``
  azimuth bins, ``C`` list capacity in records. A chirp index ``c`` runs from
  0 to ``T D - 1`` within a frame. Its slot position is ``p = c mod T`` and its
  Doppler index is ``d = c div T``.
* A range group ``g`` holds the 16 range bins ``16 g`` to ``16 g + 15``, so a
  frame has ``K / 16`` groups.
* A virtual channel is ``v = 16 p + rx`` with ``rx`` from 0 to 15.
* "Cycle" means a cycle of ``clk``.

Top level
=========

Parameters
----------

``hr_top`` takes the maximum sizes as parameters. The full build uses the
values of the product. The reduced build is used for layout and fast tests.
Run-time sizes in a descriptor must not exceed the build's maxima, or the
descriptor is refused.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Full build
     - Reduced build
   * - ``RANGE_LEN_MAX``
     - Largest ``N``
     - 1024
     - 256
   * - ``KEPT_BINS_MAX``
     - Largest ``K``
     - 512
     - 128
   * - ``DOPPLER_LEN_MAX``
     - Largest ``D``
     - 256
     - 64
   * - ``TX_MAX``
     - Largest ``T``
     - 12
     - 4
   * - ``AZIMUTH_LEN_MAX``
     - Largest ``A``
     - 128
     - 64
   * - ``MAP_CELLS_MAX``
     - Largest ``K D``
     - 65536
     - 8192
   * - ``LIST_RECORDS_MAX``
     - Largest ``C``
     - 4096
     - 1024

The MMIC count (4), RX per MMIC (4), elevation length (16) and bus widths are
fixed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 360 MHz
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously and released through an
       internal synchronizer. It is also ARESETn of every AXI4 and AXI4-Stream
       interface of the block.
   * - ``s<m>_axis_tdata``
     - in
     - 128
     - Ingress port ``m`` (0 to 3) data, one sample time of four RX
   * - ``s<m>_axis_tvalid``, ``s<m>_axis_tready``, ``s<m>_axis_tlast``
     - in, out, in
     - 1 each
     - Ingress handshake, ``tlast`` on the trailer beat
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``frame_start``, ``chirp_trigger``
     - in
     - 1 each
     - One-cycle pulses from the radar timing block
   * - ``m_axi_aw*``
     - out / in
     - see below
     - AXI4 write address: ``awid`` (4), ``awaddr`` (40), ``awlen`` (8),
       ``awsize`` (3, always 5), ``awburst`` (2, always INCR), ``awcache``
       (4, 0b0011), ``awprot`` (3, 0), ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out / in
     - see below
     - AXI4 write data: ``wdata`` (256), ``wstrb`` (32, all ones), ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in / out
     - see below
     - AXI4 write response: ``bid`` (4), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out / in
     - see below
     - AXI4 read address: ``arid``, ``araddr``, ``arlen``, ``arsize``,
       ``arburst``, ``arcache``, ``arprot`` as for writes, ``arvalid``,
       ``arready``
   * - ``m_axi_r*``
     - in / out
     - see below
     - AXI4 read data: ``rid`` (4), ``rdata`` (256), ``rresp`` (2), ``rlast``,
       ``rvalid``, ``rready``
   * - ``irq_frame_done``, ``irq_error``
     - out
     - 1 each
     - Level interrupts

The block uses no lock, QoS, region or user signals. Every burst is INCR with
full 32-byte beats, starts on a 32-byte boundary and never crosses a 4 KB
boundary. Up to 64 reads and 32 writes can be outstanding.

Reset
-----

While ``rst_n`` is low, ``tready``, ``pready``, ``awvalid``, ``wvalid``,
``arvalid``, ``rready`` and ``bready`` are low, every interrupt is low, and no
transfer is accepted on any port. ``rst_n`` is the ARESETn of the memory and
stream interfaces. When the interconnect and the link deframers reset with the
block, no beat or response from before a reset arrives after it. Where the
memory network does not reset with ``rst_n`` (for example, one network shared
by several instances), its port to the block must complete and discard every
transaction that the block has outstanding, including the remaining W beats of
a burst whose AW was sent, and drop the W beats of a burst whose AW was not
sent, before the block leaves reset. Otherwise you must clear ``CTRL.ENABLE``,
abort and wait for ``ABORT_DONE`` before you assert ``rst_n``.

After ``rst_n`` rises, the internal synchronized reset is released two cycles
later. From the third rising edge of ``clk`` with ``rst_n`` high, the block
accepts an APB access and asserts ``tready`` on every ingress port. You can
issue an APB access in the first cycle after reset ends. It completes with
``pready`` once the synchronized reset has been released. A ``frame_start``
or ``chirp_trigger`` pulse that arrives before the synchronized reset is
released is ignored.

Reset returns every register to its reset value, empties the descriptor ring,
frees both cube buffers and clears every counter, log and histogram. Table
RAM contents are undefined after reset, so you must write every table entry
that a descriptor uses.

Abort
-----

Writing 1 to ``CTRL.ABORT`` stops both stages at transaction boundaries.
While the abort runs:

* every ingress port keeps ``tready`` high and discards its beats;
* no new AXI transaction is issued, and every outstanding one is allowed to
  complete with its response discarded;
* ``frame_start`` and ``chirp_trigger`` are ignored.
* CFAR forwards no detection and is idle at most 8 cycles after the abort starts.

A write burst is issued once its AW or its first W beat has been sent. The
port can send the W beats of a granted burst ahead of its AW (see
Arbitration), so the AW of a burst whose W beats went out before the abort is
still sent during the abort. The abort takes effect at the port two cycles
after the ``CTRL.ABORT`` write completes, so an AW or AR can be raised up to
then. An address that waits for ``awready`` or ``arready`` when the abort
starts stays valid until it is accepted, and its transaction completes. It
is the only one on its channel, because the block issues no address while
another waits on the same channel.

When the last outstanding transaction has completed, both cube buffers and
the spare region are free, both ingest contexts are closed, the descriptor
ring is empty (the consumer index is set equal to the producer index), and
every frame in flight is dropped without a frame-done interrupt.
``STATUS.ABORT_DONE`` and ``IRQ_STATUS.ABORT_DONE`` are then set and
``CTRL.ABORT`` reads 0. The next ``frame_start`` starts a clean frame whose
number is ``EXPECTED_FRAME``. Counters, logs and histograms keep their
values across an abort.

A frame whose header write response returns no later than the cycle in which
the ``CTRL.ABORT`` write completes is done and not in flight, so it sets
``IRQ_STATUS.FRAME_DONE`` and is counted by the frames-done counter before
``ABORT_DONE`` is set.

The abort completes at most 2,048 cycles after the later of two events: the
cycle in which the ``CTRL.ABORT`` write completes with ``pready``, and the
last response to a transaction that the block issued. Writing 1 to
``CTRL.ABORT`` while an abort runs has no effect, so the running abort
completes once and sets ``ABORT_DONE`` once. A ``frame_start`` ignored during
an abort takes no frame number and is not counted as skipped, and an ignored
``chirp_trigger`` counts for no ingest context. A response with SLVERR or
DECERR that arrives during an abort is counted by the memory-error counter
but sets no status bit or interrupt, because its frame is dropped.

Ingress fragments
=================

Each MMIC sends one fragment per chirp on its own port: a header beat, ``N``
payload beats and a trailer beat with ``tlast``. A payload beat carries one
sample time of the MMIC's four RX channels. RX ``4 m + j`` of MMIC ``m`` sits
in ``tdata[32 j + 31 : 32 j]`` with I in the low 16 bits and Q in the high 16
bits, both signed.

Header beat
-----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Check
   * - 31:0
     - Sync word, 0x4852_5346
     - Must match
   * - 47:32
     - Frame number
     - Must equal the frame number of an open ingest context
   * - 57:48
     - Chirp index ``c``
     - Must be below ``T D`` of that context and below the number of
       ``chirp_trigger`` pulses that context has received
   * - 63:58
     - Reserved
     - Ignored
   * - 67:64
     - TX index
     - Must equal entry ``c mod T`` of the context's TX slot sequence
   * - 69:68
     - MMIC ID
     - Must equal the port number
   * - 71:70
     - Reserved
     - Ignored
   * - 82:72
     - Sample count
     - Must equal ``N`` of the context
   * - 95:83
     - Reserved
     - Ignored
   * - 103:96
     - Status
     - ``status & STATUS_MASK`` must be zero
   * - 127:104
     - Reserved
     - Ignored

The checks are made when the checker reads the header from the skid FIFO,
not at its handshake, so a header that waits in the FIFO is judged against
the open contexts, trigger counts and ``STATUS_MASK`` of that later cycle.

The trigger-count check bounds the damage of an undetected bit error in the
header, which the CRC does not cover. A chirp index that has not yet been
triggered cannot be genuine, so such a header is refused instead of opening a
chirp far ahead and forcing earlier chirps closed.

Trailer beat
------------

The trailer carries the CRC-32 of the payload in ``tdata[31:0]``. The other
bits are ignored. The CRC is defined under Fixed-point arithmetic.

Checks and outcomes
-------------------

The ingress checker of each port applies the checks in this order. The first
failing check decides the port's outcome, except that a sequence gap does not
end the checks. Every outcome is counted in the port's counters.

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Any header check fails
     - Bad header. The fragment is dropped up to and including its ``tlast``
       beat. It is not recorded in any fragment map.
   * - Chirp index below the next expected index of this port and context,
       or equal to one already received
     - Late or duplicate. Counted and dropped.
   * - Chirp index above the next expected index
     - Sequence gap. Counted once per event. The fragment is accepted and
       still goes through the length and CRC checks, which count as well.
   * - ``tlast`` on a beat other than beat ``N + 1``, or no ``tlast`` by beat
       ``N + 1``
     - Length error. The fragment is marked bad at its trailer (or at beat
       ``N + 1`` when ``tlast`` is missing, after which beats are discarded
       up to the next ``tlast``).
   * - CRC mismatch
     - CRC error. The fragment is marked bad and logged with its frame and
       chirp numbers.

The outcome is counted when the beat that decides it has passed the checker.
That beat is the header, the beat with an early ``tlast``, beat ``N + 1``
without ``tlast``, or the trailer. If it is accepted in cycle ``n`` while the
skid FIFO is empty, ``IRQ_STATUS.INGRESS_ERROR`` is set from cycle ``n + 9``
and the port's counter holds the new count from cycle ``n + 10``. The length
error of a one-beat fragment (a header with ``tlast``) comes one cycle later.
A backlog in the skid FIFO, and cycles in which the port waits for the
aligner, add to these delays. A sequence gap sets no interrupt bit.

Lateness is not one of these checks. The aligner decides it at the header, from
the header's stamp and the cutoff of its chirp, or because the frame-end timer
has already closed the chirp (see Event building), whatever the port finds
later in the fragment. A late fragment is counted as late at the aligner and
dropped there. That count also sets ``IRQ_STATUS.INGRESS_ERROR``, and its
delay from the header's handshake is free. If its length or CRC check also
fails, the port still counts it as that error, and a CRC error is logged as
for any other fragment, so the fragment is counted once at its port and once
at the aligner.

The next expected index of a port starts at 0 for each context and becomes
``c + 1`` when a header with index ``c`` is accepted, whatever happens later
to the rest of that fragment. A fragment that arrives after its frame's
context has closed fails the frame-number check and counts as a bad header. A fragment marked bad
and not late at the aligner is treated as missing: its channels are not read
out and its fragment-map bit stays 0.

Skid FIFO
---------

Each port has a 64-beat skid FIFO that accepts one beat per cycle.
``tready`` is low only while the FIFO is full, while ``rst_n`` is low, or
while the synchronized reset has not been released. The FIFO drains at one
beat per cycle except while the head fragment waits for a ring slot that is
still being read out.

Event building
==============

The aligner assembles the fragments of each chirp in a ring of three chirp
slots. Every chirp of every frame receives a running chirp sequence number
that continues across frames, and its slot is that number modulo 3, so the
last chirp of one frame and the first chirp of the next never share a slot.

Ingest contexts
---------------

At each accepted ``frame_start`` the frame sequencer opens an ingest context
(0 or 1) that holds the frame number, the descriptor, the cube buffer, the
table banks and the fragment map of the new frame. A chirp carries its
context from the moment it opens until its last row has been written, and
every unit switches parameters when the first chirp of a new context reaches
it. The last chirps of one frame can therefore still be in flight while the
next frame starts. A context closes when the end-of-frame marker of its frame
has passed the cube writer. If both contexts are still open at a
``frame_start``, the new frame is skipped.

Opening and closing chirps
--------------------------

A chirp opens when the first accepted header of any of its fragments reaches
the aligner, or when a later chirp opens while it has not. Chirps open and
close in sequence order. A chirp is ready to close when:

* all four fragments have ended (good or bad), and every beat stamped up to
  the latest of their trailers has reached the event builder;
* its cutoff has passed and the aligner holds the end of every fragment whose
  trailer was stamped before the cutoff (see Chirp deadline and Close by a
  later chirp);
* the frame-end timer of its frame has expired.

A ready chirp closes once every earlier chirp has closed. A fragment that
needs a slot still being read out waits in its skid FIFO until the slot is
free. A fragment whose header is stamped at or after the cutoff of its chirp
is late, and so is a second fragment of one (chirp, MMIC) and a fragment that
reaches the aligner after the frame-end timer has closed its chirp. Late
fragments are dropped and counted as late at the aligner, and the first
fragment of the (chirp, MMIC) stays. A fragment cut by the close of its chirp
is taken to its end and dropped. Once a later frame has opened, a chirp of an
older frame at or beyond that frame's trigger count can never be sent, so it
closes at once as empty.

Chirp deadline
--------------

The chirp timeout is measured on the cycle stamps of the ingress beats (see
Logs and histograms under Registers). Each beat carries the stamp of the
cycle in which it was accepted on its port, so the deadline outcome of a
fragment depends only on when its beats crossed the AXI4-Stream handshake,
and not on skid FIFO occupancy, on the delay of the ingress pipeline or on
the order in which the aligner sees the ports.

The first stamp ``F(c)`` of chirp ``c`` is the earliest stamp among the
header beats of chirp ``c`` and of every later chirp in the sequence, over
all ports, counting only headers that pass every ingress check (neither a
bad header nor late or duplicate at the port). Later chirps take part because
a header of a later chirp opens every earlier chirp that has not yet opened.
The deadline of chirp ``c`` is

``D(c) = F(c) + TIMEOUT``

where ``TIMEOUT`` is the chirp timeout of the descriptor of the frame that
contains ``c``. A fragment of chirp ``c`` meets the deadline when the stamp
of its trailer beat (the beat with ``tlast``) is ``D(c) - 1`` or earlier. In
other words, the trailer's handshake takes place at most ``TIMEOUT - 1``
cycles after the earliest header handshake. Stamps are compared modulo
2**32, as for arrival offsets.

For example, with a chirp timeout of 1000 cycles and the first header of
chirp 5 accepted at stamp 4000 on port 2, a trailer of chirp 5 accepted at
stamp 4999 on any port meets the deadline, and one accepted at stamp 5000
does not.

The deadline has passed once the cycle counter has reached ``D(c)``. The
aligner then waits until every beat stamped before ``D(c)`` has left the skid
FIFOs and the ingress checkers, and until the end of each fragment among them
has reached the event builder, before it closes the chirp as timed out. The
close therefore follows the deadline by the ingress and aligner pipeline
delay, and comes later while a skid FIFO still holds beats stamped before the
deadline.

Close by a later chirp
----------------------

The ring holds three chirps, so a header of chirp ``c + 3`` or later needs
the slot of chirp ``c``. Let ``H(c)`` be the earliest stamp among the header
beats of chirps ``c + 3`` and later in the sequence, over all ports, counting
only headers that pass every ingress check. ``H(c)`` is therefore
``F(c + 3)``. The cutoff of chirp ``c`` is the earlier of its deadline and
that stamp:

``X(c) = min(D(c), H(c))``

``X(c)`` is ``D(c)`` while no such header has been accepted on any port. Every
first fragment of a (chirp, MMIC) whose header passes the ingress checks (it
is neither a bad header nor late or duplicate at the port) has exactly one of
the outcomes below. Bits and counters follow from the stamps alone and not
from the order in which the aligner sees the ports.

.. list-table::
   :header-rows: 1

   * - Stamps of the fragment of chirp ``c``
     - Outcome
   * - Header at or after ``X(c)``
     - Late at the aligner. Dropped and counted as late, and its header does
       not join the chirp. This holds also when the fragment has a length or
       CRC error, which its port counts as well.
   * - Header and trailer before ``X(c)``, fragment complete with a good CRC
     - Good. Its fragment-map bit is set.
   * - Header before ``X(c)``, trailer at or after ``X(c)`` or fragment
       marked bad
     - Missing. The fragment is cut by the close, or recorded missing if its
       end reaches the aligner first. Its header joins the chirp.

When a header of chirp ``c + 3`` or later reaches the aligner, the header
waits in its skid FIFO and the aligner lowers the cutoff of the oldest open
chirp to the header's stamp, and again whenever a further such header with an
earlier stamp arrives. As for the deadline, the aligner closes the chirp once
every beat stamped before the cutoff has reached the event builder. A close
when all four fragments have ended also waits until every beat stamped up to
and including the latest trailer has reached the event builder, because such
a beat may be a header that lowers the cutoff. The waiting header never holds
up the close, because every beat behind it in its skid FIFO is stamped later
than the header and so at or after the cutoff, and the close needs none of
them.

For example, take a chirp timeout of 1000 cycles, the first header of chirp 5
accepted at stamp 4000 on port 2, so that ``D(5) = 5000``, and the header of
chirp 8 accepted at stamp 4600 on port 3 as the earliest header of chirp 8 or
later. The cutoff of chirp 5 is 4600. A trailer of chirp 5 accepted at stamp
4599 on any port can still be good, and one accepted at stamp 4600 is
missing. A header of chirp 5 accepted at stamp 4650 on port 1 is late at the
aligner, also when port 3's skid FIFO holds the header of chirp 8 until after
port 1's header has reached the aligner. If that fragment's payload then fails
the CRC, it is counted as a CRC error of port 1 and logged in port 1's
CRC-error log, and it is counted as late at the aligner as well.

Frame end
---------

Every context has a frame-end timer that runs for the descriptor's frame-end
timeout in cycles. It starts at the context's own ``frame_start`` and
restarts at each ``chirp_trigger`` that the context receives (the newest open
context receives every trigger). When it expires, every chirp of the frame
that has not yet closed is closed: open chirps as timed out, chirps that never
opened as empty. A frame whose triggers stop early therefore ends and is
processed with its missing chirps reported. Expiry is final: later triggers
do not restart the timer of that context. You must program the frame-end
timeout longer than the largest gap between two triggers plus the time that
a fragment takes to arrive after its trigger. A ``frame_start`` never closes
a chirp.

Fragment map
------------

Each context keeps one bit per (chirp, MMIC). When the chirp closes because
all fragments have ended, by its deadline or by a later chirp, a bit is set
exactly when the first fragment of that (chirp, MMIC) passed the header
checks, arrived complete with ``N`` payload beats and a good CRC, and had its
header and trailer stamped before the chirp's cutoff. When the chirp is
closed by the frame-end timer, the bit is set only for such a fragment whose
end reached the aligner before the close, and a header counts as late only
against the cutoff that the aligner holds at the close. That close is meant
for frames whose triggers stop early, and it is decided by arrival, not by
the stamps alone.
When a chirp closes, every fragment that is not set is counted once as
missing. The map is written with the detection list of the frame.

Readout
-------

Closed chirps are read out in sequence order into two lanes. Lane 0 reads RX
0 to 7 and lane 1 reads RX 8 to 15, one channel after the other in RX order,
each channel as ``N`` samples in sample order, one sample per cycle per lane.
Channels of a fragment that is missing or bad are skipped. A chirp without any
good fragment produces an empty marker, and an end-of-frame marker follows
the last chirp of each frame, so that order is kept without data. No cube row
is written for a skipped channel. The post stage substitutes zeros for those
rows from the fragment map. This is exact because every step of the chain
maps a zero input to a zero output.

While a fragment is written into the ring, the aligner adds up the I and Q
values of each RX for the DC removal.

Sample chain
============

The conditioner, range FFT and cube writer process the two lanes side by side
with the parameters and table banks of the chirp's context. For a sample
``x`` (16-bit complex) at index ``n`` of RX ``rx`` of chirp ``c``:

DC removal
  ``m = rnd(sum_rx, log2 N)`` per part, where ``sum_rx`` is the exact sum of
  the ``N`` samples of that RX and chirp. ``x1 = x - m`` (17 bits, exact).

Calibration
  ``x2 = sat(rnd(cmul(x1, cal[rx]), 14), 16)`` per part, with ``cal[rx]``
  the RX calibration entry (Q2.14). Saturation events are counted.

ADC saturation and interference
  When the detector is enabled, a sample is flagged when either part of the
  raw input ``x`` has magnitude at or above ``ADC_LEVEL`` (``x >= level`` or
  ``x <= -level``), or when ``16 env > est ratio`` where
  ``env = max(|x2.re|, |x2.im|) + (min(|x2.re|, |x2.im|) >> 1)``, ``ratio``
  is the descriptor's Q4.4 ratio and ``est`` the running estimate of the RX.
  The estimate starts at ``EST_INIT`` for sample 0 of every RX of every chirp
  and is updated after each sample that is not flagged:
  ``est = est + ((env - est) >> tc)`` (arithmetic shift). A flagged sample
  becomes zero. A sample at distance ``d`` from the nearest flagged sample of
  the same RX and chirp, before or after it, with ``1 <= d <= 7``, is
  tapered:
  ``x3 = rnd(x2 * 4096 d, 15)`` per part. Other samples pass unchanged
  (``x3 = x2``). With the detector disabled, ``x3 = x2`` and nothing is
  flagged. Note that ``EST_INIT`` must lie above the envelope of the noise,
  because the estimate does not move while samples are flagged, and that a
  level of 32,768 still flags a raw value of -32,768.

Window
  ``x4 = sat(rnd(x3 * w[n], 15), 16)`` per part, with ``w[n]`` entry ``n``
  of the range window (signed Q1.15). No saturation event is counted here.

Range FFT
  ``X = fft(x4, log2 N, RANGE_SCALE)``. Saturation events are counted.

Cube conversion
  For each bin ``k < K``: ``y = sat(rnd(X[k], RANGE_SHIFT), 16)`` per part.
  Saturation events are counted. ``y`` is written to the cube row of chirp
  ``c`` and virtual channel ``v = 16 p + rx``.

Fixed-point arithmetic
======================

Every step of the chain is defined here exactly, so that a model written from
this section alone matches the hardware bit for bit. Integers are two's
complement unless called unsigned. A complex value is a pair (re, im) of equal
width. ``>>`` on a signed value is an arithmetic shift (floor division by a
power of two).

Common operations
-----------------

Convergent rounding
  ``rnd(v, s)`` divides an integer ``v`` by ``2**s`` and rounds to nearest,
  ties to even. With ``s = 0`` it returns ``v``. Otherwise let
  ``q = v >> s`` and ``r = v - (q << s)``. The result is ``q + 1`` when
  ``r > 2**(s-1)``, ``q`` when ``r < 2**(s-1)``, and ``q + (q & 1)`` when
  ``r == 2**(s-1)``.

Saturation
  ``sat(v, w)`` clamps ``v`` to the signed ``w``-bit range
  ``[-2**(w-1), 2**(w-1) - 1]``. ``usat(v, w)`` clamps to ``[0, 2**w - 1]``.
  A step that saturates raises a saturation event when the clamped value
  differs from ``v``. For a complex value one event is raised when either part
  differs.

Complex multiply
  ``cmul(a, b)`` returns ``(a.re*b.re - a.im*b.im, a.re*b.im + a.im*b.re)``
  computed without loss. Every rounding and saturation is applied afterwards
  by the step that uses it.

Twiddle factors
  ``W(M, k)`` for a power of two ``M`` is the 18-bit complex constant
  ``(rha(cos(2*pi*k/M) * 65536), rha(-sin(2*pi*k/M) * 65536))`` where ``rha``
  rounds half away from zero and the cosine and sine are evaluated in IEEE
  double precision. The value 1.0 is therefore 65,536 and fits the 18-bit
  signed field. ``W(M, k)`` equals ``W(Mmax, k * Mmax / M)`` for any larger
  power of two ``Mmax``, so one table of the largest length serves every
  shorter one.

Checksums, logarithm and division
---------------------------------

CRC-32
  The trailer CRC is the CRC-32 of IEEE 802.3 (the one of zlib): polynomial
  0x04C11DB7 processed reflected (0xEDB88320 in LSB-first form), initial
  value 0xFFFFFFFF, final XOR 0xFFFFFFFF. It covers the payload beats only,
  header and trailer excluded. Each 128-bit beat enters as 16 bytes, byte 0
  being ``tdata[7:0]`` and byte 15 ``tdata[127:120]``, and beats enter in
  arrival order. The CRC of the ASCII string ``123456789`` is 0xCBF43926.

Log2
  ``lg(x)`` maps an unsigned 32-bit power to an unsigned 16-bit value in
  Q5.11 (log2 units, 2,048 per octave). ``lg(0) = 0``. Otherwise let ``e`` be
  the position of the leading one (0 to 31) and ``f`` the 11 bits that follow
  it, zero-filled on the right when fewer exist, so
  ``f = ((x << (31 - e)) >> 20) & 0x7FF``. Then
  ``lg(x) = usat((e << 11) + f + C[f >> 7], 16)`` with the 16-entry
  correction table
  ``C = 27, 73, 109, 137, 156, 169, 175, 176, 171, 161, 147, 128, 106, 80, 50, 17``,
  where ``C[i] = rha(2048 * (log2(1 + (i + 0.5)/16) - (i + 0.5)/16))``. The
  error against the exact log2 stays below 0.014 octave (0.04 dB). The clamp
  takes effect for ``x`` of 0xFEF0_0000 and above.

Divider
  The pipelined divider returns ``floor(a / b)`` for unsigned ``a`` and ``b``,
  clamped to the largest value of its quotient width. Division by zero
  returns that largest value. Where a step uses the divider, this section
  states the operands and widths.

FFT
---

Every transform of the block (range, Doppler, azimuth and elevation) is the
same radix-2^2 decimation-in-frequency algorithm with 24-bit complex data.
An ``N``-point transform, ``N = 2**n`` with ``n`` from 4 to 10, takes 24-bit
inputs ``x[0..N-1]`` (a 16-bit input is sign-extended), a scaling schedule
``S`` of ``n`` bits, and produces ``x[0..N-1]`` in bit-reversed order: output
position ``i`` holds bin ``bitrev_n(i)``.

The algorithm runs in place. Stage ``s`` counts from 1 at the input. The
helpers are:

* ``bf(v, s)``: ``sat(rnd(v, 1), 24)`` when bit ``s-1`` of ``S`` is set,
  otherwise ``sat(v, 24)``. The sum or difference ``v`` is formed exactly
  (25 bits).
* ``negj(a)``: multiplication by ``-j``, ``(a.im, sat(-a.re, 24))``.
* ``tw(a, w)``: ``(sat(rnd(p.re, 16), 24), sat(rnd(p.im, 16), 24))`` with
  ``p = cmul(a, w)``.

Each call of ``bf``, ``negj`` or ``tw`` raises at most one saturation event,
when either part of its result was clamped. Bit ``s - 1`` of ``S`` belongs to
stage ``s`` of the transform itself, counted from its own input, whatever the
length.

.. code-block:: text

   s = 1
   if n is odd:                                  # lone radix-2 stage
       L = N/2
       for j in 0 .. L-1:
           u = x[j];  v = x[j+L]
           x[j]   = bf(u + v, 1)
           x[j+L] = tw(bf(u - v, 1), W(N, j))
       s = 2
   while s <= n:                                 # stage pair s, s+1
       L1 = N >> s;  L2 = L1/2
       for b in 0 .. N-1 step 2*L1:
           for j in 0 .. L1-1:                   # first stage of the pair
               u = x[b+j];  v = x[b+j+L1]
               x[b+j]    = bf(u + v, s)
               x[b+j+L1] = bf(u - v, s)
           for j in 0 .. L2-1:                   # trivial rotation
               x[b+L1+L2+j] = negj(x[b+L1+L2+j])
           for h in 0, 1:                        # second stage of the pair
               for j in 0 .. L2-1:
                   u = x[b+h*L1+j];  v = x[b+h*L1+j+L2]
                   x[b+h*L1+j]    = bf(u + v, s+1)
                   x[b+h*L1+j+L2] = bf(u - v, s+1)
           if s + 1 < n:                         # twiddles between pairs
               for h in 0, 1:
                   for m in 0, 1:
                       for j in 0 .. L2-1:
                           i = b + h*L1 + m*L2 + j
                           x[i] = tw(x[i], W(2*L1, (h + 2*m) * j))
       s = s + 2

The saturation count of a transform is the number of events raised in it.
Note that ``tw`` is applied even where the twiddle is 1.0 or ``-j``, which
changes nothing because such a product is exact.

The pipeline that carries out this algorithm is a single-delay-feedback
(SDF) chain of ``n`` butterfly stages. A run-time length below the largest
one uses the last stages of the chain.

Post stage
==========

The post stage processes one frame at a time with the descriptor that
travelled with its cube buffer.

Doppler engine
--------------

The Doppler engine takes range groups in order and, within a group, virtual
channels in order. For group ``g`` and channel ``v`` it reads the ``D`` rows
of the channel from slot ``g`` (``16 D 4`` bytes, contiguous) in bursts of
up to 64 beats. A row whose fragment-map bit is 0 (chirp ``c = d T + p`` and
MMIC ``rx div 4``) is replaced by zeros. Such a row may still be read, and its
data is then discarded. The engine reads a buffer in ascending address order.

For range bin ``b`` of the group (0 to 15) and Doppler index ``d``, with input
``x`` (16-bit complex from the cube):

Doppler window
  ``x1 = sat(rnd(x * wd[d], 15), 16)`` per part, with ``wd[d]`` entry ``d``
  of the Doppler window (Q1.15). No saturation event is counted here.

Doppler FFT
  ``X = fft(x1, log2 D, DOPPLER_SCALE)``. Saturation events are counted.

Output conversion
  ``z[k] = sat(rnd(X[k], DOPPLER_SHIFT), 16)`` per part, for Doppler bin
  ``k``. Saturation events are counted. ``z`` is written to the Doppler
  output.

Power
  ``q = z.re * z.re + z.im * z.im`` (unsigned, at most ``2**31``).

Accumulator
  Each cell holds a floating value ``m * 2**e`` in one 32-bit word, with the
  mantissa ``m`` (28 bits, unsigned) in bits 27:0 and the exponent ``e``
  (4 bits) in bits 31:28. Channel ``v = 0`` stores ``norm(q, 0)`` and every
  later channel stores ``norm(m + (q >> e), e)``, where ``norm(x, e)`` with
  ``s = max(0, bitlen(x) - 28)`` is ``(x >> s, e + s)``. The shifts truncate.
  ``x`` is below ``2**32``, so ``s`` is at most 4, and the cell holds
  ``V 2**31`` without overflow at ``e`` of 11 or less. Below ``2**28`` the
  cell is exact.

Map
  After channel ``V - 1`` the cell goes through the extended logarithm and
  the map shift. ``lgx(m, e)`` is 0 when ``m`` is 0. Otherwise let ``p`` be
  the position of the leading one of ``m`` (0 to 27) and ``f`` the 11 bits
  that follow it, zero-filled on the right when fewer exist, and
  ``lgx(m, e) = ((p + e) << 11) + f + C[f >> 7]`` with the correction table
  of ``lg``, unclamped (17 bits). Then
  ``map[r D + k] = min(max(lgx(m, e) - 2048 MAP_SHIFT, 0), 65535)`` with
  ``r = 16 g + b``. A cell whose value before the clamp exceeds 65,535 raises
  one map clamp event. A cell clamped at 0 raises none. For ``e`` of 0 and
  ``MAP_SHIFT`` of 0, ``lgx`` equals ``lg`` of the cell's value.

The engine writes the output of group ``g`` only after every read of slot
``g - 1`` has returned its data, because that slot receives the output. The
map entry of a cell is written exactly once per frame.

CFAR
----

CFAR reads the log2 map ``M[r][k]`` (``r`` below ``K``, ``k`` below ``D``).
It starts range group ``g`` when the Doppler engine has finished group
``g + 2`` or the last group. It tests cells in map order (range bin ``r``
ascending and, within it, Doppler bin ``k`` ascending), so detections leave
CFAR in that order.

OS estimate along range
  The training set is the ``TR`` cells on each side of the cell beyond ``GR``
  guard cells: ``M[r - GR - TR .. r - GR - 1][k]`` and
  ``M[r + GR + 1 .. r + GR + TR][k]``. A training position outside
  ``0 .. K - 1`` takes the value 65,535. The ``2 TR`` values are sorted in
  ascending order and ``os`` is the one at rank ``RANK`` (1 is the smallest).

CA estimate along Doppler
  The training set is ``TD = 2**TD_LOG2`` cells on each side beyond ``GD``
  guard cells, with wraparound: ``M[r][(k - GD - TD .. k - GD - 1) mod D]``
  and ``M[r][(k + GD + 1 .. k + GD + TD) mod D]``.
  ``ca = (sum of the 2 TD values) >> (TD_LOG2 + 1)``.

Decision
  A cell is detected when all of these hold:

  * ``M[r][k] >= os + OFFSET_RANGE``;
  * ``M[r][k] >= ca + OFFSET_DOPPLER``;
  * ``M[r][k] >= M[r'][k']`` for each of its eight neighbours, with
    ``k' = (k + dk) mod D`` and neighbours whose ``r'`` falls outside
    ``0 .. K - 1`` ignored. Ties pass.

  The sums on the right are formed without overflow (17 bits).

SNR
  ``snr = usat(rnd((M[r][k] - max(os, ca)) * 24660, 16), 16)`` in Q8.8 dB.
  The constant is ``10 log10(2) * 256 / 2048`` in Q0.16.

CFAR forwards at most ``C`` detections per frame. The detections beyond that
are counted as CFAR overflow and not forwarded.

Target SNR
  Accuracy and detection are stated against the SNR of a target, in two
  measures. Both start from ``P_s``, the target's power in its own
  range-Doppler cell after the range and Doppler transforms, and ``P_n``,
  the mean noise power of a cell, each per virtual channel and averaged over
  the ``V`` channels. Both are taken from the chain without rounding or
  saturation (DC removal, RX calibration, range window and FFT, Doppler
  window and FFT) with the frame's tables, and the noise includes the
  rounding of the input samples. The cell of a target is the one nearest to
  its range and Doppler frequency, so a target between cells has a lower SNR
  than one of the same amplitude on a cell.

  * The per-channel SNR is ``P_s / P_n``. The accuracy figures use it.
  * The integrated SNR is taken at the detector, after the map has summed the
    powers of the ``V`` channels. It is ``sqrt(V) P_s / P_n``, or
    ``10 log10(P_s / P_n) + 5 log10(V)`` in dB, which is 9.03 dB above the
    per-channel SNR at ``V = 64``. The detection figures use it.

  For complex Gaussian noise the sum of a noise cell over ``V`` independent
  channels has mean ``V P_n`` and standard deviation ``sqrt(V) P_n``, and a
  target adds ``V P_s``, so the integrated SNR counts no gain beyond
  ``sqrt(V)``.

Angle engine
------------

The angle engine takes the detections in CFAR order. For detection
``(r, k)`` in group ``g = r div 16`` it reads the ``V`` channel values of the
cell (``V / 8`` beats, as one burst or as two where the cell straddles a 4 KB
boundary) from the Doppler output, once every
Doppler output write of group ``g`` has its response.

Every detection is scaled on its own before the phase correction, so the
angle arithmetic works near full scale whatever the signal level, and the
exponent is undone in the record's power field. Each step below that
saturates raises saturation events as defined in Common operations, and the
angle engine counts them for the frame.

Block scaling
  For a part ``u`` (re or im) let ``mag(u) = u`` when ``u >= 0`` and
  ``mag(u) = -1 - u`` otherwise. ``m`` is the largest ``mag(u)`` over both
  parts of all ``V`` gathered values, channels that the antenna table
  disables included (0 to 32,767). The block exponent is ``s = 0`` when
  ``m = 0``, otherwise ``s = 13 - floor(log2 m)`` (−1 to 13). Each part
  becomes ``xs = u * 2**s`` when ``s >= 0`` and ``xs = rnd(u, 1)`` when
  ``s = -1``. Scaled parts lie in −16,384 to 16,384, so this step never
  saturates. The largest part is left one bit below full scale because the
  rotation that follows can raise a part by up to a factor of sqrt(2).

Doppler phase correction
  ``ks = k - D`` when ``k >= D / 2``, otherwise ``ks = k``.
  ``step = (ks * RECIPROCAL) mod 2**32``, where the descriptor's
  ``RECIPROCAL`` is ``round(2**32 / (T D))``. The phase of slot position
  ``p`` is ``phase[p] = (p * step) mod 2**32``, built by accumulation.
  ``y = sat(rnd(cmul(xs, W(1024, phase[p] >> 22)), 16), 16)`` per part.
  Saturation events are counted.

Virtual-array calibration
  ``y2 = sat(rnd(cmul(y, vacal[v]), 14), 16)`` per part, with ``vacal[v]``
  the virtual-array calibration entry (Q2.14). Saturation events are counted.
  Both this step and the phase correction apply to all ``V`` channels, so a
  channel that the antenna table disables still raises its events here.

Grid mapping
  The antenna-table entry of ``v`` gives an enable bit, an azimuth column
  ``a`` below ``A`` and an elevation row ``e`` below 16. The grid
  ``G[e][a]`` starts at zero. A column at or above ``A`` is taken modulo
  ``A``. For each enabled channel in ascending ``v``:
  ``G[e][a] = sat(G[e][a] + y2, 16)`` per part, so two channels on one grid
  point are summed. An addition that clamps either part raises one
  saturation event. A row is occupied when at least one enabled channel maps
  to it, whatever the data.

Azimuth FFT
  For each occupied row ``e``: ``Y[e] = fft(G[e], log2 A, AZ_SCALE)`` and
  ``Z[e][a] = sat(rnd(Y[e][a], AZ_SHIFT), 16)`` per part, with ``a`` the
  natural bin index. Saturation events of the transforms and of ``Z`` are
  counted.

Power profile
  ``P[a] = usat(sum over occupied e of (Z[e][a].re**2 + Z[e][a].im**2), 32)``,
  with the sum formed exactly before the clamp. A clamped ``P[a]`` raises one
  saturation event.

Peaks
  The first peak ``a1`` is the index of the largest ``P``, the lowest index on
  a tie. A second-peak candidate is an index ``a`` with
  ``P[a] > P[(a - 1) mod A]`` and ``P[a] >= P[(a + 1) mod A]`` that is not
  ``a1`` or adjacent to it (modulo ``A``). The second peak ``a2`` is the
  candidate with the largest ``P``, lowest index on a tie. It is kept when
  ``SECOND_THRESHOLD`` is not zero and
  ``256 P[a2] >= SECOND_THRESHOLD * P[a1]``.

Interpolation
  For a peak at ``a`` with ``Pm = P[(a - 1) mod A]``, ``P0 = P[a]`` and
  ``Pp = P[(a + 1) mod A]``: ``num = Pp - Pm`` and
  ``den = 2 (2 P0 - Pm - Pp)``. The fraction is 0 when ``den`` is 0.
  Otherwise the divider computes ``q = floor(256 |num| / den)`` (43-bit
  dividend, 36-bit divisor, 8-bit quotient) and the fraction is
  ``min(q, 127)`` with the sign of ``num``. The limits of ``q`` and of the
  fraction raise no saturation event.

Elevation FFT
  For each kept peak ``a``, the column ``u[e] = Z[e][a]`` (zero for rows that
  are not occupied) gives ``F = fft(u, 4, EL_SCALE)``,
  ``H[e] = sat(rnd(F[e], EL_SHIFT), 16)`` per part and
  ``Pe[e] = H[e].re**2 + H[e].im**2``. Saturation events of the transform and
  of ``H`` are counted, for kept peaks only. The elevation peak is the
  largest ``Pe``, lowest index on a tie, interpolated as above with
  neighbours modulo 16.

Magnitude
  The power field of a peak's record undoes the block exponent:
  ``rnd(P[a], 2 s)`` when ``s >= 0`` and ``usat(4 P[a], 32)`` when
  ``s = -1``. A clamp raises one saturation event. The second-peak test and
  the interpolation use the scaled ``P``.

Record
  A bin index ``i`` of an ``L``-point transform is reported signed:
  ``i - L`` when ``i >= L / 2``, otherwise ``i``. The azimuth field is
  ``256 as + fraction`` and the elevation field ``256 es + fraction``, both
  16-bit two's complement (Q8.8 bins). The first peak's record comes before
  the second peak's.

The saturation events of every forwarded detection are counted in statistics
word 59 and in header word 9, also when its records are later dropped at the
list capacity. A detection's events are counted before its last record
leaves the angle engine.

Report writer
-------------

The report writer counts records. Record ``i`` (from 0) is written when
``i < C``; later records are dropped and counted as list overflow, so drops
follow CFAR order and a detection's first peak is kept before its second.
Records are packed two per beat into full-beat bursts. When the record count
is odd, the upper half of the last beat is zero. After the last record it
writes the statistics block and the fragment map. It writes the frame header
last, once every write of the frame (Doppler output and raw capture
included) has its response, and the frame is done when the header's write response returns.

DRAM layouts
============

The cube, spare and raw base addresses must be multiples of 4,096, and the
block ignores their low 12 bits. ``LIST_ADDRESS`` must be a multiple of 32,
and the report writer splits its bursts at 4 KB boundaries.

Cube buffer
-----------

A cube buffer holds ``K / 16`` group slots of ``V D 64`` bytes each, so the
buffer is exactly ``K V D 4`` bytes (32 MB at most). Slot ``g`` holds, for
each virtual channel ``v`` in order, the ``D`` rows of that channel in
Doppler order. A row holds the 16 range bins of the group as 16 samples of
4 bytes (I in bytes 0 and 1, Q in bytes 2 and 3).

.. code-block:: text

   row address  = base + ((g V + v) D + d) * 64
   sample (bin b of the group) at row address + 4 b

Each row is written as one two-beat burst: beat 0 holds bins 0 to 7, beat 1
bins 8 to 15. A group of 32 rows of one channel forms a 2 KB range tile, and
with ``D = 16`` a channel fills half a tile.

Doppler output
--------------

The output of group ``g`` is written in place into slot ``g - 1`` of the same
buffer, and the output of group 0 into the spare region (``SPARE_BASE``, one
group slot, 1 MB at most). Within its slot the output is cell-major and
channel-contiguous:

.. code-block:: text

   value (bin b, Doppler bin k, channel v) at
       slot + ((b D + k) V + v) * 4

A beat therefore holds eight consecutive channels of one cell. Slot ``K/16 -
1`` keeps its range rows.

Raw capture
-----------

When the descriptor selects chirps for capture, the readout of each captured
chirp is also written, before any processing, to the raw region at
``RAW_ADDRESS``. Capture ``i`` (chirp ``RAW_FIRST + i``) is laid out as

.. code-block:: text

   sample (rx, n) at RAW_ADDRESS + ((i * 16 + rx) * N + n) * 4

The capture is taken from the two readout lanes. Each lane covers eight rows
of a capture (lane 0 RX 0 to 7, lane 1 RX 8 to 15), which are contiguous in
the raw region, and is written in bursts of eight beats (64 samples), so a
burst never holds samples of two MMICs. The rows of a missing or bad fragment
and every row of an empty chirp are written as zeros. A lane writes the zero
rows of a chirp once it has moved past that chirp.

Raw writes have the lowest write priority and a FIFO of their own, which
holds per lane 64 beats of samples, 16 bursts and 16 chirps of zero rows. A
lane starts a burst only when its FIFO has room for the whole burst, and
queues the zero rows of a chirp only when it has room for them. When it has
no room, the capture of that chirp ends on both lanes: the bursts already
started are completed and written, no later burst or zero row of that chirp
is written, its bit in ``RAW_STATUS.INCOMPLETE`` is set and
``IRQ_STATUS.RAW_INCOMPLETE`` is set. Capture never stalls the lanes. The
FIFO drains whenever the memory port takes a raw burst and never waits for a
write response, of its own frame or of another (section Write tags).
``RAW_STATUS.INCOMPLETE`` is cleared when the first captured chirp of a frame
reaches the raw writer, and bit 3 of the frame header status is set when any
capture of the frame ended early. An abort discards every raw write that has
not been issued.

Raw writes are issued frame by frame. Every raw write of a frame, zero rows
included, is issued before any raw write of the next frame. Within one frame,
queued samples are written ahead of queued zero rows. The next frame's
samples wait in the FIFO until the previous frame's last raw write has been
issued. If the FIFO fills meanwhile, the capture of the next frame's chirp
that finds no room ends early and is flagged as above. Two frames can therefore capture to the same
addresses, and the later frame's samples are never overwritten by the earlier
frame's zero rows.

Detection list
--------------

The list region starts at ``LIST_ADDRESS``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Content
   * - 0
     - 64
     - Frame header
   * - 64
     - ``32 ceil(C / 2)``
     - Records, 16 bytes each, record ``i`` at ``64 + 16 i``. The slots from
       the record count on are not written, except the zero upper half of an
       odd last beat.
   * - ``S = 64 + 32 ceil(C / 2)``
     - 256
     - Statistics block
   * - ``S + 256``
     - ``32 ceil(T D / 64)``
     - Fragment map, bit ``4 c + m`` set when the fragment of chirp ``c``
       from MMIC ``m`` was good, bit 0 in the lowest bit of byte 0. The bits
       above ``4 T D - 1`` of the last beat are written as zero.

Frame header (16 words of 32 bits):

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Magic 0x4852_4448
   * - 1
     - Frame number
   * - 2
     - Descriptor tag
   * - 3
     - Records written
   * - 4
     - Detections from CFAR, including those not forwarded
   * - 5
     - Records dropped because the list was full
   * - 6
     - Status: bit 0 memory error, bit 1 fragments missing, bit 2
       saturation (word 8 or word 9 above zero), bit 3 raw capture incomplete, bit 4 list overflow
       (detections not forwarded or records dropped)
   * - 7
     - Missing fragments
   * - 8
     - Saturation events in the ingest chain (calibration, range FFT and
       cube conversion)
   * - 9
     - Saturation events in the post chain, the sum of the unclamped counts of
       statistics words 25, 59 and 60, clamped to ``2**32 - 1``
   * - 10
     - Detections not forwarded by CFAR
   * - 11
     - Map clamp events (statistics word 60)
   * - 12 to 15
     - Zero

Record (16 bytes):

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0, 1
     - Range bin ``r``
   * - 2, 3
     - Doppler bin ``k`` (unsigned)
   * - 4, 5
     - Azimuth, Q8.8 signed bins
   * - 6, 7
     - Elevation, Q8.8 signed bins
   * - 8, 9
     - SNR, Q8.8 dB
   * - 10, 11
     - Flags: bit 0 set on the second peak's record, bit 1 set on both
       records of a detection that has a kept second peak
   * - 12 to 15
     - Azimuth power of the peak, ``P[a]`` with the block exponent undone
       (Magnitude in Angle engine)

Statistics block (64 words of 32 bits, counts saturate at 2**32 - 1):

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Chirps closed with all four fragments good
   * - 1
     - Chirps closed with at least one fragment missing, empty chirps
       included
   * - 2
     - Chirps closed without any good fragment (empty)
   * - 3 + m
     - Bad headers of port ``m``
   * - 7 + m
     - CRC errors of port ``m``
   * - 11 + m
     - Length errors of port ``m``
   * - 15 + m
     - Sequence gaps of port ``m``
   * - 19 + m
     - Late or duplicate fragments of port ``m``
   * - 23
     - Fragments late at the aligner (sum of words 38 to 41)
   * - 24
     - Range saturation events, range FFT and cube conversion (sum of words
       47 and 48)
   * - 25
     - Doppler saturation events, Doppler FFT and output conversion
   * - 26
     - Flagged samples (sum of words 49 and 50)
   * - 27
     - Flagged samples that reached ``ADC_LEVEL`` (sum of words 51 and 52)
   * - 28
     - CFAR detections, including those not forwarded
   * - 29
     - Records written
   * - 30, 31, 32, 33
     - Memory errors of the cube writer, Doppler engine, angle engine and
       report writer
   * - 34 + m
     - Good fragments of MMIC ``m`` (fragment-map bits set)
   * - 38 + m
     - Fragments of MMIC ``m`` late at the aligner
   * - 42 + m
     - Largest arrival offset of MMIC ``m`` over the frame's chirps (0 when
       no header of the MMIC joined a chirp)
   * - 46
     - Calibration saturation events
   * - 47
     - Range FFT saturation events
   * - 48
     - Cube conversion saturation events
   * - 49, 50
     - Flagged samples of lane 0 (RX 0 to 7) and lane 1 (RX 8 to 15)
   * - 51, 52
     - Flagged samples that reached ``ADC_LEVEL``, lane 0 and lane 1
   * - 53
     - Frame number in 15:0
   * - 54
     - Descriptor tag in 15:0
   * - 55 + m
     - Headers of MMIC ``m`` that joined a chirp (the headers counted in the
       skew histogram)
   * - 59
     - Angle engine saturation events
   * - 60
     - Map clamp events
   * - 61 to 63
     - Zero

The block covers its frame alone. Each event is charged to the frame that
owns the chirp, fragment or sample that raised it, never to the frame nearest
in time, so words 0 to 27 and 34 to 58 add up to the frame's own events:

* A port event is charged to the open ingest context whose frame number the
  fragment's header carries. A bad header whose frame number matches no open
  context, and a CRC or length error of a fragment whose context has closed
  or reopened since its header was checked, are charged to no frame. They
  still count in the registers at 0x0100.
* Aligner events, fragment-map bits and arrival offsets are charged to the
  chirp's context, and ingest saturation and flag events to the context of
  the sample that raised them. A range FFT event is raised by a transform,
  and it is charged to the context of that transform's channel, even when
  the last transform of one frame and the first of the next are in the
  pipeline together. An ingest event is charged only while its context is
  open, so a late fragment seen after the close of its frame's context is
  charged to no frame.
* Doppler and angle saturation, map clamp events, CFAR detections and records belong to the
  frame in post.
* Memory errors are charged as for header status bit 0 and split by AXI ID.
  Raw-capture errors (ID 1) are not counted in the block. The block is
  assembled when the last record has been taken, which is before the header
  waits for the frame's last responses, so words 31 to 33 can miss an error
  that returns later (a Doppler output write of the last groups, a record, the
  block itself or the fragment map). Word 30 is exact, because a buffer passes
  to post only after its cube writes have their responses. Header status bit 0
  and the counter at 0x0170 count every error.

Memory port and ordering
========================

Requesters and IDs
------------------

.. list-table::
   :header-rows: 1

   * - Requester
     - AXI ID
     - Traffic
   * - Cube writer
     - 0
     - Range rows (writes)
   * - Raw capture
     - 1
     - Raw samples (writes)
   * - Doppler engine
     - 2
     - Tile reads, output writes
   * - Angle engine
     - 3
     - Gather reads
   * - Report writer
     - 4
     - List, statistics, fragment map and header writes

Responses of one ID return in order. The memory may reorder across IDs.

Write tags
----------

Every write carries a tag for its region, and the memory port keeps an
outstanding-write count per tag. The count rises when the port accepts a
write command from its requester and falls when the write response returns.
The tags are: cube buffer A, cube buffer B, raw capture A, raw capture B,
report, and one per Doppler output group. The raw tag of a frame is the one of
its cube buffer (raw capture A for a frame in buffer A), whatever its
``RAW_ADDRESS``. A count of zero says nothing about writes that are not yet
issued, so every tag is also closed by its writer after its last write is
issued:

* the cube writer closes the buffer tag when the frame's end-of-frame marker
  passes its last row write;
* the Doppler engine closes the tag of group ``g`` after the last output
  block of that group;
* the report writer's tag is closed before the header is written;
* the raw writer closes the frame's raw tag once the end-of-frame marker of
  the frame has passed both lanes and the last raw write of the frame has been
  issued, for every frame with or without capture.

After reset every tag is open with a count of zero, so no region is
readable. The frame sequencer opens a tag again before the region's next
use, which it does only while the tag's count is zero. At an accepted
``frame_start`` that takes a buffer, it opens the buffer tag and the raw tag
of that buffer in the same cycle. Once the raw writer has closed it, the raw
tag of a buffer is therefore readable exactly when every raw write of the
frame that holds the buffer has its response, and it stays readable until
the next frame takes the buffer.

The raw writer never waits for a write response. Every raw write of a frame,
zero rows included, is issued before any raw write of the next frame, each
on its own frame's tag, so a capture at the start of a frame waits for the
previous frame's raw writes to be issued but not for their responses.

A region is readable only when its tag is closed and its count is zero. The
Doppler engine starts reading a buffer only after this holds for the
buffer's tag, and the angle engine gathers a detection of group ``g`` only
after it holds for that group's tag. No range tile is therefore read before
all of its write responses have returned.

Arbitration
-----------

Reads are arbitrated by weighted round robin on AR between the Doppler engine
and the angle engine, with the weights of ``MEM_READ_WEIGHTS``, and an AR is
issued only when no earlier AR waits for ``arready``. Writes are
arbitrated by W beats. An AW is issued only when its whole burst is buffered,
no earlier AW waits for ``awready`` and at most one burst of W beats is
queued ahead of it. The round-robin
weights count beats: the ingest class (cube writer, then raw capture) and the
post class (Doppler engine and report writer, in turn) share W beats by
``MEM_WRITE_WEIGHTS``. The defaults give ingest 60 % of the W beats while
both classes have a burst ready, within the bound given below.
``MEM_RESERVED.INGEST_SLOTS`` of the 32 write slots (14 by default) are
reserved for ingest: the post class may hold at most ``32 - INGEST_SLOTS``
outstanding writes. A write holds its
slot from its grant to its write response. A weight of 0 counts as 1, and
an ``INGEST_SLOTS`` above 31 counts as 31.

The arbiter keeps a balance, the lead of ingest in weighted beats, which is
0 after reset. While both classes have a whole burst ready, every granted
ingest beat adds ``w_p`` and every granted post beat takes ``w_i``, where
``w_i`` and ``w_p`` are the ingest and post weights. Post is granted only
when the balance has reached ``64 * w_i``, the cost of the longest burst, and
ingest otherwise, so the balance stays between 0 and ``64 * (w_i + w_p) - 1``.
A class granted alone is not charged, and a change of either weight clears
the balance.

Over every window in which the weights are unchanged and ingest has a whole
burst ready at each post grant, ingest therefore receives at least
``w_i / (w_i + w_p)`` of the W beats granted in the window, less fewer than
64 beats. A post burst granted while the next ingest burst is still being
filled ends such a window and is not paid back, so over a longer interval
the ingest share can fall short of the weights by those bursts. The read
arbiter uses the same scheme with the read weights.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Cube writes of frame N+1 and post reads or writes of frame N
     - Different buffers, so the order is free.
   * - Doppler output of group ``g`` into slot ``g - 1`` and the tile reads
       of slot ``g - 1``
     - Every read of slot ``g - 1`` has returned its data before the first
       write of group ``g`` is issued.
   * - Doppler output of group ``g + 1`` into slot ``g`` and gathers of group
       ``g`` from slot ``g - 1``
     - Different slots, so the order is free.
   * - Doppler writes and angle gathers of the same group
     - A gather waits until the group's tag is closed with a zero count.
   * - Spare region and the next frame
     - The spare region belongs to the frame in post and is released with
       its buffer, so the next frame's Doppler pass cannot touch it earlier.
   * - Records and the header
     - The header is written last, after every other write of the frame,
       raw capture included, has its response.
   * - Raw capture writes and any other traffic
     - Separate region, so the order is free.
   * - Raw capture writes of two frames
     - Every raw write of the earlier frame, zero rows included, is issued
       on ID 1 before any raw write of the later frame. Samples go ahead of
       zero rows only within one frame. The header of each frame waits only
       for the responses of its own raw writes.
   * - Two writes of one requester
     - Issued and completed in issue order (one ID).

Errors
------

A write response or read beat with SLVERR or DECERR marks the frame that owns
the transaction bad. A write on the tag of cube buffer A or B belongs to the
frame of that buffer. A write on raw capture tag A or B belongs to the frame
whose ingest context took cube buffer A or B, which is the frame whose chirps
were captured, in the same way as a write on that frame's cube buffer tag. This
holds even when another frame is in post while the write is answered. Every
read, and every write on a Doppler group tag or the report tag, belongs to the
frame in post. The frame runs to completion with its data as returned,
its header status bit 0 is set, and ``IRQ_STATUS.MEM_ERROR`` is set. The next
frame starts clean. Responses are never retried. A response whose ID has
nothing outstanding is dropped. A read is outstanding from its AR handshake
until its last beat, and a write from its AW handshake until its write
response. The memory may interleave the read beats of different
IDs, and the beats of one ID arrive in order.

A bad frame is not stopped or shortened. A Doppler tile read or an angle
gather read with an error uses the beats as they arrive, and a range row
whose write failed in ingest is read back from DRAM as it stands. The frame
writes its records, statistics block, fragment map and header, is counted by
the frames-done counter, and sets ``IRQ_STATUS.FRAME_DONE`` and
``IRQ_STATUS.MEM_ERROR`` in the same cycle once the header's write response
has returned. An error on the header's own write response sets
``MEM_ERROR`` with ``FRAME_DONE`` but cannot appear in the header. The
memory-error counter counts one per write response with an error and one per
read burst with an error on any of its beats.

Frame sequencing
================

Cube buffers
------------

Each cube buffer (A at ``CUBE_A_BASE``, B at ``CUBE_B_BASE``) has exactly one
owner: free, ingest or post. At an accepted ``frame_start`` ingest takes
buffer A if it is free, otherwise buffer B. When the buffer's tag is closed
with a zero count, the buffer is complete. A complete buffer passes to post
when no other frame is in post. Post releases the buffer and the spare region
when every Doppler group tag is closed with a zero count, every read of the
buffer has completed and the header's write response has returned.
``IRQ_STATUS.FRAME_DONE`` is then set, together with ``MEM_ERROR``,
``LIST_OVERFLOW``, ``FRAGMENT_MISSING`` and ``SATURATION`` where bits 0, 4, 1
and 2 of the frame header's status are set. ``INGRESS_ERROR`` is set when a
port counts a bad header, CRC error, length error, late or duplicate fragment,
or the aligner counts a late fragment (see Checks and outcomes), and
``RAW_INCOMPLETE`` when a capture ends early.

Frame start
-----------

A ``frame_start`` pulse is accepted when ``CTRL.ENABLE`` is 1 and no abort
runs. A ``chirp_trigger`` in the same cycle as an accepted ``frame_start``
belongs to the new frame. Every accepted pulse takes the next frame number: ``EXPECTED_FRAME``
for the first pulse after a reset or an abort, then one more than the
previous (modulo 2**16). The sequencer decides in this order. When no buffer is free or both
ingest contexts are open, the frame is skipped, ``IRQ_STATUS.FRAME_SKIPPED``
is set and the ring is untouched. When the ring is empty, the last loaded
descriptor is used if its repeat bit is set, and otherwise the frame is
skipped in the same way. When the head descriptor breaks a limit, it leaves
the ring, the frame is skipped and only ``IRQ_STATUS.DESC_REFUSED`` is set.
The frames-skipped counter counts refused frames too. Reset and abort
forget the last loaded descriptor. The
fragments of a skipped frame fail the frame-number check and are dropped.

A descriptor leaves the ring (the consumer index advances) when it is loaded
or refused. When the ring is empty and the last loaded descriptor has its
repeat bit set, that descriptor is used again without consuming an entry.

Interrupts
----------

``irq_frame_done`` is ``IRQ_STATUS.FRAME_DONE and IRQ_ENABLE.FRAME_DONE``.
``irq_error`` is the OR over the other bits of ``IRQ_STATUS`` and
``IRQ_ENABLE``. Both are registered outputs.

When the header's write response of a frame is accepted in cycle ``n``
(``bvalid`` and ``bready`` high), ``FRAME_DONE`` is set from cycle ``n + 7``
and the frames-done counter holds the new count from cycle ``n + 8``. With
``IRQ_ENABLE.FRAME_DONE`` set, ``irq_frame_done`` is high from cycle
``n + 8``. When an event sets a bit of ``IRQ_STATUS`` at the clock edge at
which a write of 1 clears it, the bit stays set.

Registers
=========

The APB4 target decodes ``paddr[15:0]``. It may insert wait states, so you
must wait for ``pready`` on every access. A read of a register or counter
returns its value in the cycle before ``pready``, and a register write takes
effect at the end of that cycle. ``pslverr`` is raised, and a write has no
effect, for an address that is not word aligned or not mapped, for a write to
a read-only register, for a table write with ``pstrb`` other than 0xF, for a
table write to a locked bank, and for a ring producer write that would
overfill the ring. Register writes honour ``pstrb`` byte by byte. Reserved
bits read as zero.

Control and status
------------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4852_5350
     - Block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - Major in 31:16, minor in 15:0
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``ABORT`` (write 1 to start, reads 1 while it runs)
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x0000_0001
     - 0 ``ABORT_DONE`` (also set after reset, cleared by the next accepted
       ``frame_start``), 1 ingest busy (a buffer owned by ingest), 2 post busy
       (a buffer owned by post), 5:4 owner of buffer A,
       7:6 owner of buffer B (0 free, 1 ingest, 2 post), 10:8 ring count,
       12 context 0 open, 13 context 1 open
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``FRAME_DONE``, 1 ``FRAME_SKIPPED``, 2 ``DESC_REFUSED``,
       3 ``MEM_ERROR``, 4 ``LIST_OVERFLOW`` (detections not forwarded or
       records dropped), 5 ``FRAGMENT_MISSING``,
       6 ``SATURATION``, 7 ``RAW_INCOMPLETE``, 8 ``ABORT_DONE``,
       9 ``INGRESS_ERROR`` (bad header, CRC, length or late fragment)
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x0018
     - ``EXPECTED_FRAME``
     - RW
     - 0
     - 15:0 frame number of the first frame after a reset or an abort
   * - 0x001C
     - ``STATUS_MASK``
     - RW
     - 0xFF
     - 7:0 header status bits that make a header bad
   * - 0x0020, 0x0024
     - ``CUBE_A_BASE``
     - RW
     - 0
     - Address bits 31:12 in 31:12 of the low word, 39:32 in 7:0 of the high
       word
   * - 0x0028, 0x002C
     - ``CUBE_B_BASE``
     - RW
     - 0
     - As ``CUBE_A_BASE``
   * - 0x0030, 0x0034
     - ``SPARE_BASE``
     - RW
     - 0
     - As ``CUBE_A_BASE``
   * - 0x0038
     - ``MEM_WRITE_WEIGHTS``
     - RW
     - 0x0000_0406
     - 7:0 ingest weight, 15:8 post weight (beats per turn, 1 or more)
   * - 0x003C
     - ``MEM_READ_WEIGHTS``
     - RW
     - 0x0000_0101
     - 7:0 Doppler weight, 15:8 angle weight
   * - 0x0040
     - ``MEM_RESERVED``
     - RW
     - 14
     - 5:0 ``INGEST_SLOTS``, 0 to 31
   * - 0x0044
     - ``RING_PRODUCER``
     - RW
     - 0
     - 2:0 producer index (modulo 8)
   * - 0x0048
     - ``RING_CONSUMER``
     - RO
     - 0
     - 2:0 consumer index (modulo 8)
   * - 0x004C
     - ``FRAME_NUMBER``
     - RO
     - 0
     - 15:0 number taken by the last accepted ``frame_start``, skipped or
       not
   * - 0x0050
     - ``RAW_STATUS``
     - RO
     - 0
     - 15:0 ``INCOMPLETE``, bit ``i`` set when capture ``i`` of the last
       frame whose capture has started ended early

The ring holds four descriptors. Its count is
``(RING_PRODUCER - RING_CONSUMER) mod 8``. Entry ``i mod 4`` is the one at
index ``i``. You write the descriptor into the entry at the producer index
and then advance ``RING_PRODUCER`` by one. A ``frame_start`` pulse in the
cycle before that write completes with ``pready``, or in any later cycle,
sees the new entry, and an earlier pulse does not. A write that would make
the count exceed 4 is refused with ``pslverr``. Entries between the consumer
and the producer must not be rewritten.

Counters
--------

Counters are 32-bit, read-only, saturate at their maximum and clear on reset.
They count since reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
   * - 0x0100 + 4 m
     - Bad headers of port ``m``
   * - 0x0110 + 4 m
     - CRC errors of port ``m``
   * - 0x0120 + 4 m
     - Length errors of port ``m``
   * - 0x0130 + 4 m
     - Sequence gaps of port ``m``
   * - 0x0140 + 4 m
     - Late or duplicate fragments of port ``m``
   * - 0x0150
     - Fragments late at the aligner
   * - 0x0154
     - Missing fragments
   * - 0x0158
     - Chirps closed
   * - 0x015C
     - Frames done
   * - 0x0160
     - Frames skipped
   * - 0x0164
     - Range saturation events (range FFT and cube conversion, without the
       calibration)
   * - 0x0168
     - Doppler saturation events (map clamp events are not counted here)
   * - 0x016C
     - List overflow: records dropped plus detections not forwarded by CFAR
   * - 0x0170
     - Memory errors, one per write response and one per read burst that
       carried SLVERR or DECERR

Logs and histograms
-------------------

Each ingress port keeps a CRC-error log and an arrival-time log, each aligner
input keeps a skew histogram, and each skid FIFO reports its high-water mark.
All of them are read-only (a write is refused with ``pslverr``), clear on
reset, keep their values across an abort and do not change when read. Log
entries that have not been written read 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Content
   * - 0x0200 + 0x40 m + 8 e
     - CRC-error log of port ``m``, entry ``e`` (0 to 7), first word: frame
       number in 15:0 and chirp index in 25:16, both from the fragment's
       header
   * - 0x0204 + 0x40 m + 8 e
     - CRC-error log of port ``m``, entry ``e``, second word: cycle stamp of
       the fragment's trailer beat
   * - 0x0300 + 0x40 m + 4 e
     - Arrival-time log of port ``m``, entry ``e`` (0 to 15):
       ``min(offset, 65535)`` in 15:0 and chirp index in 25:16
   * - 0x0400 + 0x40 m + 4 b
     - Skew histogram of MMIC ``m``, bin ``b`` (0 to 15): number of headers of
       MMIC ``m`` with ``min(offset >> SKEW_SHIFT, 15) = b``, saturating at
       2**32 - 1
   * - 0x0500 + 4 m
     - CRC-error log pointer of port ``m``: 2:0 next entry, 3 set once the
       log has wrapped
   * - 0x0510 + 4 m
     - Arrival-time log pointer of port ``m``: 3:0 next entry, 4 set once the
       log has wrapped
   * - 0x0520
     - ``SKEW_SHIFT`` (RW, 4:0, reset 4)
   * - 0x0530 + 4 m
     - ``SKID_HIGH_WATER`` of port ``m``: 6:0 largest number of beats held in
       the port's skid FIFO in any cycle since reset (0 to 64)

Cycle stamps come from one 32-bit cycle counter. It reads 0 in the cycle that
begins at the second rising edge of ``clk`` with ``rst_n`` high, in which the
synchronized reset is released, and then rises by one every cycle, modulo
2**32. A beat is stamped with the counter value of the cycle in which it is
accepted on its port (``tvalid`` and ``tready`` both high). The first beat
that can be accepted after a reset therefore has stamp 1. An abort does not
affect the counter.

The CRC-error log takes one entry for each fragment that its port counts as a
CRC error, and for no other outcome: length errors, bad headers and late or
duplicate fragments are not logged. The entry is written at the pointer, and
the pointer then advances modulo 8. Bit 3 of the pointer is set when it first
passes from 7 to 0 and stays set until reset, so the eight entries before
the pointer are the newest once it is set.

The arrival offset of a header is measured against the first header of its
chirp. A header joins its chirp when the aligner accepts it into the open
chirp, which means it passed every ingress check (it was neither a bad header
nor late or duplicate at the port) and was not late at the aligner. For each
MMIC ``m`` whose header joined chirp ``c``, ``offset = (s_m - s_0) mod
2**32``, where ``s_m`` is the stamp of that header beat and ``s_0`` the
earliest stamp among the headers that joined ``c`` on any port. Stamp ``a``
is earlier than stamp ``b`` when ``(a - b) mod 2**32`` is 2**31 or more, so
the order holds across the wrap of the counter. The earliest header therefore
has offset 0. A header that was dropped, for whatever
reason, is not counted and does not set ``s_0``. The offset does not depend on
skid FIFO occupancy or on the order in which the aligner sees the headers.

When a chirp closes, each header that joined it is entered in the arrival-time
log of its port and counted in the skew histogram of its MMIC, with the
``SKEW_SHIFT`` in effect at that close (0 to 31). You should change
``SKEW_SHIFT`` only while no chirp is open. A chirp that closes without a
joined header adds nothing, and chirps dropped by an abort are neither logged
nor counted. Each port's arrival-time log holds the last 16 entries, with a
pointer that works as the CRC-error pointer does, modulo 16 and with its wrap
flag in bit 4. Because chirps close in sequence order, a port's entries follow
the order in which its headers were accepted.

Because ``tready`` is low after reset only while the skid FIFO is full, a port
that has held ``tready`` low after the third rising edge of ``clk`` with
``rst_n`` high reads 64 in ``SKID_HIGH_WATER``. Lower values depend on how
fast the block drains the FIFO and are given for information.

Descriptors
===========

Descriptor entry ``e`` (0 to 3) occupies the 16 words at
``0x0800 + 0x40 e``. Fields are written by software before the producer
index advances and are read by the sequencer at ``frame_start``. Descriptor
words are read-write. A write honours ``pstrb`` as a register write does, and
reserved bits read as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Limits
   * - 0
     - 3:0
     - ``T``, TX slots per Doppler period
     - 1 to ``TX_MAX``
   * - 0
     - 7:4
     - ``log2 D``
     - 4 to ``log2 DOPPLER_LEN_MAX``
   * - 0
     - 11:8
     - ``log2 N``
     - 4 to ``log2 RANGE_LEN_MAX``
   * - 0
     - 21:12
     - ``K``
     - 16 to ``min(N, KEPT_BINS_MAX)``, a multiple of 16, ``K D`` at most
       ``MAP_CELLS_MAX``
   * - 0
     - 22
     - Repeat
     -
   * - 0
     - 27:23
     - Bank selects: range window, RX calibration, Doppler window,
       virtual-array calibration, antenna table (bit 23 to 27)
     -
   * - 1
     - 31:0
     - TX indices of slot positions 0 to 7, 4 bits each (position 0 in 3:0)
     - below 12 for every position below ``T``
   * - 2
     - 15:0
     - TX indices of slot positions 8 to 11
     -
   * - 2
     - 31:16
     - Descriptor tag, copied into the frame header
     -
   * - 3
     - 9:0
     - ``RANGE_SCALE``
     -
   * - 3
     - 13:10
     - ``RANGE_SHIFT``
     - 0 to 8
   * - 3
     - 21:14
     - ``DOPPLER_SCALE``
     -
   * - 3
     - 25:22
     - ``DOPPLER_SHIFT``
     - 0 to 8
   * - 3
     - 30:26
     - ``MAP_SHIFT``
     - 0 to 31
   * - 4, 5
     - 31:5 and 7:0
     - ``LIST_ADDRESS`` (bits 39:5, 32-byte aligned)
     -
   * - 5
     - 20:8
     - ``C``, list capacity in records
     - 1 to ``LIST_RECORDS_MAX``
   * - 6, 7
     - 31:12 and 7:0
     - ``RAW_ADDRESS``
     -
   * - 7
     - 17:8
     - ``RAW_FIRST``
     - below ``T D``
   * - 7
     - 22:18
     - ``RAW_COUNT``, chirps to capture
     - 0 to 16, ``RAW_FIRST + RAW_COUNT`` at most ``T D``
   * - 8
     - 19:0
     - Chirp timeout in cycles
     - 1 or more
   * - 9
     - 23:0
     - Frame-end timeout in cycles
     - 1 or more
   * - 10
     - 7:0
     - Interference ``ratio`` (Q4.4)
     -
   * - 10
     - 11:8
     - ``tc``
     -
   * - 10
     - 12
     - Detector enable
     -
   * - 10
     - 31:16
     - ``ADC_LEVEL``
     - 1 to 32768
   * - 11
     - 15:0
     - ``EST_INIT``
     -
   * - 12
     - 4:0
     - ``GR``
     - 0 to 16
   * - 12
     - 9:5
     - ``TR``
     - 1 to 16
   * - 12
     - 15:10
     - ``RANK``
     - 1 to ``2 TR``
   * - 12
     - 18:16
     - ``GD``
     - 0 to 7
   * - 12
     - 21:19
     - ``TD_LOG2``
     - 0 to 4, ``GD + 2**TD_LOG2`` below ``D / 2``
   * - 13
     - 15:0
     - ``OFFSET_RANGE`` (Q5.11)
     -
   * - 13
     - 31:16
     - ``OFFSET_DOPPLER`` (Q5.11)
     -
   * - 14
     - 3:0
     - ``log2 A``
     - 4 to ``log2 AZIMUTH_LEN_MAX``
   * - 14
     - 10:4
     - ``AZ_SCALE``
     -
   * - 14
     - 14:11
     - ``AZ_SHIFT``
     - 0 to 8
   * - 14
     - 18:15
     - ``EL_SCALE``
     -
   * - 14
     - 22:19
     - ``EL_SHIFT``
     - 0 to 8
   * - 14
     - 30:23
     - ``SECOND_THRESHOLD`` (Q0.8)
     -
   * - 15
     - 31:0
     - ``RECIPROCAL``, ``round(2**32 / (T D))``
     -

Bits of a scaling schedule above the transform's own length are ignored. A
descriptor that breaks a limit in this table, or whose ``T D`` exceeds 1,024,
is refused at load. The sequencer does not check ``RECIPROCAL``.
``RAW_FIRST`` must keep its limit even when ``RAW_COUNT`` is 0.

Choose ``DOPPLER_SHIFT`` as small as the strongest target you expect allows
without saturating ``z``. The accumulator holds any sum of ``V`` powers, and
``MAP_SHIFT`` places the map's 32 octaves over the sums you expect. A cell
clamps at 65,535 when its sum reaches about ``2**(32 + MAP_SHIFT)``, and a
sum below ``2**MAP_SHIFT`` maps to 16 or less. The map keeps 11 fraction bits
of every cell whatever the shift, so a larger shift costs nothing for cells
above ``2**MAP_SHIFT``. Because the angle engine scales every detection itself,
``AZ_SCALE``, ``AZ_SHIFT``, ``EL_SCALE`` and ``EL_SHIFT`` depend on the
antenna table and the calibration, not on the scene. With calibration gains
of at most 1, a grid point that holds one channel has a magnitude of at most
23,170 (16,384 sqrt(2)). Let ``nc`` be the most enabled channels in one row,
``nr`` the occupied rows, and ``a`` and ``b`` the scaled stages in
``AZ_SCALE`` and ``EL_SCALE``. Nothing saturates when
``Zmax = 23,170 nc / 2**(a + AZ_SHIFT)`` and ``nr Zmax / 2**(b + EL_SHIFT)``
stay below 32,768 and ``nr Zmax**2`` stays below ``2**32``. The smallest
shifts that meet these bounds give the interpolation the most bits. For 16
columns in 4 rows without scaled stages they are ``AZ_SHIFT`` 4 and
``EL_SHIFT`` 2.

Tables
======

Every table has two banks, written through APB as one 32-bit word per entry.
A descriptor names the bank of each table that its frame uses. Reserved bits
of table entries read as zero.

.. list-table::
   :header-rows: 1

   * - Table
     - Bank 0
     - Bank 1
     - Entries
     - Entry format
   * - Range window
     - 0x4000
     - 0x5000
     - 1,024, entry ``n``
     - 15:0 signed Q1.15
   * - Doppler window
     - 0x6000
     - 0x6400
     - 256, entry ``d``
     - 15:0 signed Q1.15
   * - RX calibration
     - 0x6800
     - 0x6840
     - 16, entry ``rx``
     - 15:0 re, 31:16 im, signed Q2.14
   * - Virtual-array calibration
     - 0x7000
     - 0x7400
     - 192, entry ``v``
     - 15:0 re, 31:16 im, signed Q2.14
   * - Antenna table
     - 0x7800
     - 0x7C00
     - 192, entry ``v``
     - 3:0 elevation row, 10:4 azimuth column, 15 enable

The entry counts are those of the full build. A build with smaller maxima
maps only ``RANGE_LEN_MAX`` range-window entries, ``DOPPLER_LEN_MAX``
Doppler-window entries and ``16 TX_MAX`` virtual-array calibration and
antenna entries, and refuses an access to any other entry with ``pslverr``.

Table reads return the entry. A bank is locked while any frame in flight
(from its accepted ``frame_start`` until it is done or dropped by an abort)
or any descriptor in the ring names it, and an APB write to a locked bank is
refused with ``pslverr``. A descriptor used again from an empty ring locks
its banks from the third cycle after the ``frame_start`` pulse, and a table
write whose access phase begins before then is not refused for that frame. A
bank named only by a frame that is done becomes writable no later than the
cycle in which that frame sets ``IRQ_STATUS.FRAME_DONE``. To change a table,
write the other bank and name it in the next descriptor.
