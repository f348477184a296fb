Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Each row below is a fault that the
review could show with a failing case, the change made to the design, and
the test or run that covers it. A row whose test does not exist yet says so,
and the finding stands in the known-issues list of the README until its test
lands.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With one TX and 64 Doppler bins, chirp 62's writes all have responses
       when chirp 63 is released. A zero write count alone would hand the
       buffer to post, and the Doppler engine would read group 0 before chirp
       63's rows were issued.
     - High
     - Every write tag is closed by its writer after its last write is
       issued. The end-of-frame marker follows the last chirp, and the cube
       writer closes the buffer tag when the marker passes. A region is
       readable only with its tag closed and its count at zero.
     - ``ingest_chain`` unit test (tag close after the last row command)
       and ``mem_port`` unit test (readable only with the tag closed and its
       count at zero). The top-level test with delayed responses on the last
       chirp is ``review-1`` of ``dv/top``.
   * - 2
     - Back-to-back frames at full duty with ``frame_start`` before the last
       trailer: closing chirps at the pulse lost every frame's last chirp and
       put chirp 255 into chirp 0's slot with the wrong descriptor.
     - High
     - Two ingest contexts, each chirp carrying its context to its last row
       write. Slots come from a chirp sequence number that runs across
       frames. Only the frame-end timer closes a frame's remaining chirps.
     - ``aligner`` unit test (back-to-back frames with different ``N``,
       ``frame_start`` before the last trailer) and ``review-2`` of
       ``dv/top`` (two frames of different ``N``, ``K`` and ``T``, both
       bit-exact, no fragment missing).
   * - 3
     - Capacity 512 with 40 second peaks among 512 detections wrote 552
       records, 640 bytes past the list, with an overflow count of 0.
     - High
     - The report writer owns the record count, the capacity and the
       overflow count. CFAR also stops at the capacity. Records drop in CFAR
       order, first peak before second.
     - ``report`` unit test (capacity below the record count with two-peak
       detections), ``cfar`` unit test (capacity reached), ``review-3`` and
       ``list-overflow`` of ``dv/top`` (detections not forwarded and records
       dropped).
   * - 4
     - T = 8, D = 128, K = 512: a spare slot inside a buffer made it 33 MB,
       so with B placed right after A, ingest of frame N overwrote the slot
       that the angle engine gathered frame N-1 from.
     - Medium
     - No spare slot inside a buffer. Group 0's output goes to one spare
       region with its own base register, owned by the frame in post.
     - ``doppler`` unit test (writes only into slot ``g - 1`` or the spare
       region) and ``review-4`` of ``dv/top`` (A and B adjacent, ownership
       checked on every access). ``review-4`` runs at N = 64 and K = 32,
       and ``full-cube`` (``make full``) makes the same placement at the
       largest cube of 32 MB.
   * - 5
     - T = 4, D = 256, 1,024 chirps: 128 KB corner-turn halves gave
       one-beat bursts that needed 37 write slots, so the Doppler pass took
       as long as a frame.
     - Medium
     - Corner-turn halves of 256 KB, ``G`` the largest multiple of 8 that
       divides ``V`` and fits, ``G = V`` merging cells into longer bursts.
     - ``doppler`` unit test reports cycles per group at D = 256 (98.9 % of
       the compute rate at a 50 % grant) and D = 64 (99.8 %). ``make full``
       runs ``full-steady``, four frames of 1,024 chirps of 256 samples at
       D = 256 back to back at full duty: no frame skipped and every frame
       bit-exact. Each post stage took 2.66 M cycles of the 3.81 M-cycle
       frame, with the Doppler reads at 75 % of the compute rate while the
       next frame arrives at a 50 % grant (89 % for the last frame, alone),
       and ``full-array`` read at 97 % at D = 64 and V = 192. ``make test``
       runs ``full-steady-short`` (three frames, none skipped).
   * - 6
     - No detections in the last groups: the header's response returned
       while the last Doppler block was still queued, so a later SLVERR was
       charged to the next, clean frame.
     - High
     - The header is written, and the buffer and spare region released,
       only when every Doppler group tag is closed with a zero count and all
       reads are complete.
     - ``report`` unit test (header only after all responses) and
       ``mem_port`` unit test (errors reported with their tag). The
       top-level SLVERR test is ``mem-error`` of ``dv/top``.
   * - 7
     - A short reset with reads outstanding and a write burst half sent let
       stale beats and responses reach the restarted block.
     - High
     - ``rst_n`` is ARESETn of every AXI4 and AXI4-Stream port, every
       handshake output is low in reset, and the first frame number after a
       reset comes from a register. Where the memory network does not reset
       with ``rst_n``, its port to the block must complete and discard every
       transaction that the block has outstanding, remaining W beats
       included, and drop the W beats of a burst whose AW was not sent,
       before the block leaves reset. Otherwise the block is aborted with
       ``CTRL.ENABLE`` cleared, and ``rst_n`` is asserted only after
       ``ABORT_DONE``.
     - ``ingress`` and ``mem_port`` unit tests (reset in mid-traffic with
       the memory model reset alongside, an access in the first cycle after
       reset) and ``reset-traffic`` of ``dv/top`` (reset with reads
       outstanding, a W burst half sent and fragments in flight, the memory
       and link models reset alongside, an access on every interface in the
       first cycle after reset, the next frame bit-exact). Every top-level
       reset resets the memory model too, so the condition for a memory
       network that does not reset with the block is not run.
   * - 8
     - An early ``frame_start`` or a dead link made 156 empty chirps each
       read out zero-filled for 4,096 cycles, which filled the skids of the
       next frame.
     - Medium
     - Channels of missing or bad fragments are not read out and their rows
       are not written. The Doppler engine substitutes zero rows from the
       fragment map.
     - ``aligner`` unit test (one MMIC dead for a frame, skid never full)
       and ``doppler`` unit test (zero rows from the fragment map).
       ``review-8`` of ``dv/top`` runs three frames at full duty: MMIC 2
       silent for the whole first frame, then a frame whose triggers stop
       after chirp 23, so that its frame-end timer closes chirps 24 to 31,
       and a third frame that starts 200 cycles after that expiry. ``tready``
       is never low, every frame is bit-exact, no row is written for a
       missing fragment, and the fragment map, header word 7, statistics
       block and missing-fragment counter report each missing fragment
       once. The case runs at N = 64, not at the N = 512 of the failing
       case. A dead MMIC still leaves lane 0 eight channels per chirp, so
       the first frame loads the skids no more than a clean frame. The load
       comes from the cut frame, whose eight empty chirps sit in the ring
       ahead of the next frame's first chirps.
   * - 9
     - Doppler bursts queued ahead of ingest in W order starved the cube
       writer, which fell 15 chirps behind in one post pass.
     - High
     - W-beat arbitration, an AW only with its burst buffered and at most one
       burst ahead, beat-counted weights giving ingest 60 %, and 14 write
       slots reserved for ingest.
     - ``mem_port`` unit test (beat-counted share of at least 60 % with
       two-beat rows at a 25 % grant, whole-burst AW, reserved slots).
       ``make sustained`` at K = 512 and a 25 % grant with the previous
       frame's post stage running over the whole window: ``tready`` never
       low, no chirp missing, a skid high-water mark of 1 beat, and the cube
       writer took 56.1 % of 0.246 W beats per cycle. ``make test`` runs
       ``sustained-short``.
   * - 10
     - A 16-row antenna table at two samples per cycle needed 1,024 cycles
       per detection and a frame latency of 1.06 M cycles.
     - High
     - The azimuth stage transforms eight samples per cycle, 256 cycles per
       detection for any table, and leaves out a grid half that holds no
       channel.
     - ``angle`` unit test, frames ``throughput`` (16-row table, 256.0
       cycles per detection against a bound of 256) and ``throughput four
       rows`` (155.0 against a bound of 160). ``make latency`` measured
       546,718 cycles with a four-row table (``latency``) and 568,004 cycles
       with a 16-row table and the 512 detections in range groups 13 to 15
       (``latency-rows``).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - One flipped bit in the chirp index of an unprotected header (5 read as
       133, same TX slot) opened a chirp far ahead. The aligner forced
       earlier chirps closed, dropped the real fragments of chirps 5 to 133
       as late and stored the damaged fragment as chirp 133.
     - High
     - A header whose chirp index is not below the number of
       ``chirp_trigger`` pulses its context has received is a bad header and
       never reaches the aligner.
     - ``ingress`` unit test (chirp index at and above the trigger count).
   * - 12
     - Capturing two chirps doubled their write traffic, which the budget
       left out. At a 25 % grant with post active, the readout fell behind,
       and a later chirp's wait for a ring slot filled the skids and lost
       live samples.
     - Medium
     - Raw capture has its own FIFO and the lowest write priority. When the
       FIFO is full the capture of that chirp ends and is flagged
       incomplete. Capture never stalls the lanes.
     - ``raw-full`` of ``dv/top`` (two consecutive chirps of 512 samples
       captured at a 25 % grant while the previous frame writes its Doppler
       output: both captures end flagged with a correct prefix, ``tready``
       never low, every frame bit-exact, raw writes inside the capture
       region) and ``raw-stress`` (sixteen captures, cut and complete,
       among missing fragments).
   * - 13
     - The triggers of a 256-chirp frame stopped after 200 and no further
       ``frame_start`` came, so the frame-end timeout never started, the
       buffer stayed with ingest and no interrupt was raised.
     - Medium
     - The frame-end timer starts at the frame's own ``frame_start`` and
       restarts at each of its triggers, so a frame whose triggers stop
       early ends and is processed with its missing chirps reported.
     - ``aligner`` unit test (triggers stopping early).

Third review
------------

The third review took the four later changes to the specification: raw
capture tags per cube buffer, the chirp deadline on ingress stamps, the
close by a later chirp decided by the stamps, and the floating Doppler
accumulator with its map shift and clamp count. It found no fault in the
accumulator. The cell never carries out of 32 bits before its shift (at most
``2**28 - 1 + 2**31``), its exponent stays at 11 or less for 192 channels of
full-scale power, the extended logarithm fits 17 bits (at most 79,888), it
equals ``lg`` of the mantissa plus 2,048 per unit of exponent, both clamp
edges agree between the specification and the microarchitecture, and word 60
is complete before the statistics block is assembled. Stamps compared modulo
``2**32`` stay within ``2**31`` of each other because the chirp timeout has
20 bits and the frame-end timeout 24. A raw tag always has a zero count when
the sequencer opens it again, because its buffer is released only after the
header, which waits for that tag. The rows below are the faults that could
be shown.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - The worked example of the specification: chirp 5 opens at stamp 4000
       on port 2 and the header of chirp 8 is taken at stamp 4600 on port 3,
       whose skid holds 40 beats. Port 0 sends its trailer of chirp 5 at
       stamp 4620 and it reaches the builder before the header of chirp 8.
       The specification makes that fragment missing, because its trailer is
       at or after the cutoff of 4600. The microarchitecture still closes a
       chirp that a later chirp needs by arrival, so the aligner keeps the
       fragment as good and writes its rows. The fragment map, statistics
       words 0, 1 and 34, the missing counter and the cube all differ from
       the model. The ``random`` cases accept either outcome, so no test
       shows it.
     - Medium
     - Done: the stamp rule is described in the microarchitecture and built
       in the aligner. A waiting header of chirp ``c + 3`` or later lowers the
       cutoff of chirp ``c`` to its stamp, the chirp closes once every
       port's stamp bound has passed the cutoff, and a fragment is kept only
       with its header and trailer stamped before the cutoff. Then remove the
       "good or cut" tolerance from the random cases, so that the model's
       stamp rule decides each fragment.
     - The aligner now closes such a chirp by the stamp rule, and the
       top-level tracker predicts every fragment from the port stamps with
       no either-outcome acceptance. ``random-31`` has six fragments in a
       race with a later chirp's header, each checked against that
       prediction, and the ``aligner`` unit test checks the rule against
       its own reference. ``cutoff-example`` of ``dv/top`` runs the
       specification's example with the header of chirp 8 behind at least 40
       beats of port 3's skid, a trailer of chirp 5 after the cutoff and a
       header of chirp 5 after it, both taken while that header waits.
   * - 15
     - Frames N and N+1 use the same ``RAW_ADDRESS``. Frame N captures only
       its last chirp, in which the MMIC 0 fragment is missing, and frame N+1
       captures only chirp 0 complete, so both are capture 0 at the same
       addresses. The memory model holds W off across the frame boundary, so
       lane 0 has queued N's zero rows when N+1's samples arrive. The rule
       that queued samples go ahead of zero rows lets N+1's samples of RX 0
       to 3 be written first, and N's zero rows then overwrite them. N+1
       reports its capture complete while the raw region holds zeros. The
       write-tag section and the request table instead say that the raw
       writes of two frames are issued in order, which leaves the samples
       in place. The two readings differ in the AW order on ID 1, in the
       raw region and in ``RAW_STATUS``.
     - Medium
     - Done: the raw capture section, the write-tag section and the request
       table now state that every raw write of a frame, zero rows included,
       is issued before any raw write of the next frame, and that samples go
       ahead of zero rows only within one frame. The next frame's samples
       queue in the FIFO meanwhile, and its capture ends early and is
       flagged if the FIFO fills. The raw writer already behaved this way,
       because a frame end enters both queues of each lane and holds the
       next frame's bursts until both lanes have issued the frame's last
       burst and zero row, so its RTL is unchanged.
     - ``cube_writer`` unit test, phase ``same address``, with the setup
       above and the memory held until both frames have passed the lanes.
       At N = 16 both captures must be complete and the shared region must
       end with N+1's samples. At N = 64 N+1's bursts do not fit behind
       N's, so its capture must end early and be flagged, and every word
       N+1 wrote must still hold N+1's value. Every phase of the test now
       fails a raw command of a frame taken after the next frame's first.
       A copy of the raw writer without the frame end in the burst queue
       fails the phase. At the top level, ``raw-frame-order`` of
       ``dv/top`` runs the setup above at N = 16 and holds the memory for
       500 cycles from the deadline of N's captured chirp. It checks that
       all of N's raw AWs on ID 1 come before N+1's, with the data that
       the model gives, and that the raw region holds N+1's samples after
       its frame-done. ``raw-frame-order-full`` checks the same order at a
       W grant that fills the capture FIFO, so that a capture of N+1 ends
       early and is flagged.
   * - 16
     - The header of a chirp 5 fragment on port 1 is stamped at 4650, after
       the cutoff of 4600, and its payload fails the CRC. The checks table
       lets the first failing check decide the outcome and places the CRC
       check ahead of the late row, so the fragment counts only as a CRC
       error of port 1. The aligner decides lateness at the header, before
       the port knows the CRC, and the outcome table of the close by a later
       chirp counts every first fragment whose header is late as late,
       marked bad or not. Read that way the fragment counts both as a CRC
       error and as late at the aligner. Statistics words 23 and 39 and the
       counter at 0x0150 differ between the readings, and so does a length
       error in place of the CRC error.
     - Low
     - Done: the late row is out of the checks table, whose first failing
       check now decides only the port's outcome. The aligner decides
       lateness at the header, whatever the port finds later, and a late
       fragment whose CRC or length also fails is counted and logged at its
       port as that error and counted at the aligner as late. The outcome
       table of the close by a later chirp and its worked example say the
       same. The RTL already counted this way, because the ingress checker
       counts its errors ahead of the skid FIFO and neither late decision
       of the aligner looks at the trailer's good bit, so it is unchanged.
     - ``aligner`` unit cases ``late_bad`` and ``late_bad_held``, checked
       against the unit's reference with the late count of each port. In
       ``late_bad`` a fragment with a CRC fault and one with a short
       payload are stamped after the first header three chirps later, and
       one of each at the chirp deadline itself, and all must be late. A
       bad fragment stamped one cycle before the deadline must be missing.
       ``late_bad_held`` is the worked example with a CRC fault: the later
       header waits behind its own port's skid, so the late header joins
       its chirp and must be counted late at the close. A copy of the
       aligner that counts a joined late header only with a good trailer
       fails ``late_bad_held`` and passes every other case. The
       ``ingress`` unit test counts and logs CRC and length faults at the
       port, which does not see the cutoff. At the top level,
       ``late-faults`` of ``dv/top`` sends three fragments stamped after
       the cutoff set by a later chirp, one with a CRC fault and two with
       length faults (long and short), and compares the port and aligner
       counters, the CRC-error log and the statistics block with the
       model.
