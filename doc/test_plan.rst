Test plan
=========

Hatchel-RSP is tested at two levels. Every unit has a C++ Verilator
testbench of its own in ``dv/unit/<unit>/``, and the top-level testbench in
``dv/top/`` drives ``hr_top`` through its ports. Expected values come from the
C++ reference model in ``dv/model/``, which is written from the interface
specification, or from a checker model written from the specification inside
the testbench. Every test runs with assertions on, from random initial
state, with fixed seeds and a cycle watchdog, and ends with a ``PASS`` or
``FAIL`` line.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - Unit
     - Cases
   * - ``fft_core``
     - ``hr_fft_sdf``
     - Every length from 16 to 1,024 points on the 1,024-point core, the
       128-point and 16-point cores, scaling schedules, saturating inputs with
       the event total checked, bubbles, enable stalls, length changes,
       reset in mid-transform
   * - ``twiddle_rom``, ``twiddle_terms``
     - ``hr_twiddle_rom``, ``hr_twiddle_terms_rom``
     - Every address, in order and at random, against the model's twiddles
       (cosine and sine, or their sum and difference), and the output held
       while the enable is low. ``make gate SYN_TOP=<ROM>`` runs the same
       test on the ROM's netlist from ``make synth``
   * - ``crc32``, ``log2``, ``div``, ``round_sat``
     - Arithmetic library
     - Against independent references written in the test: a bitwise CRC,
       the log2 formula (exhaustive below 2**16 and random), C++ division,
       convergent rounding
   * - ``square``
     - ``hr_square_csa``
     - Corner values, every pair of 5-bit values and random value sets
       against C++ integer arithmetic, at the two sizes the angle engine uses
   * - ``fifo``, ``skid``, ``ram``, ``reset_sync``
     - Storage library
     - Random traffic against a queue model, both FIFO storage styles, full
       and empty, reset in mid-traffic, RAM shapes with the macro tiling
   * - ``ingress``
     - ``hr_ingress``
     - Every header error alone (including a chirp index at the trigger
       count), late, duplicate and gap fragments, CRC and length faults,
       skid-full behaviour, discard, reset in mid-fragment, a beat in the
       first cycle after reset, one-beat fragments, the stamp of every beat
       (inserted trailers included) and the oldest-stamp bound, the
       CRC-error log across its wrap, the frame each event is charged to and
       the skid high-water mark
   * - ``aligner``
     - ``hr_aligner``
     - Skewed ports, a stalled MMIC past the timeout, trailers accepted one
       cycle before the chirp deadline, at it and one cycle after on each
       MMIC, a gap, late and duplicate fragments, a fragment needing an open
       slot, such a header right behind its own port's trailer of the chirp it
       cuts, back-to-back
       frames with ``frame_start`` before the last trailer, a header of one
       frame taken in the cycle the next frame opens, triggers that stop
       early, one MMIC dead for a frame with the skids never full, skew
       histograms and arrival-time logs at seven ``SKEW_SHIFT`` values with
       offsets across the stamp wrap, at the edge of the last bin and past
       the 16-bit log field, and late fragments with a CRC fault or a short
       payload, stamped at the deadline or after a later chirp's header,
       also with that header held behind its own port's skid
   * - ``conditioner``
     - ``hr_conditioner``
     - Bit-exact against the model with random tables in both banks, two
       contexts, table reads through the table port, the interference
       detector at its edges (bursts at the first and last sample, tapers
       of two bursts overlapping, ratio 0, 1 and 255, tc 0 and 15,
       ``ADC_LEVEL`` 1 and 32,768, detector off in one context) and with
       random settings, flagged-sample counts, two samples per cycle with
       the detector on, a flush in mid-channel
   * - ``range_fft``
     - ``hr_range_fft``
     - Both paths at 16 to 1,024 points, schedules, gaps and output stalls,
       saturation counts per context, and a saturating chirp as the last of
       one frame and the first of the next, back to back at 512 and 1,024
       points, with each context's count as the model gives it
   * - ``ingest_chain``
     - Conditioner, range FFT and cube writer
     - DRAM image bit-exact over eleven frames of two contexts, skipped
       channels writing nothing, tag close after the last row command
   * - ``cube_writer``
     - ``hr_cube_writer`` (cube rows and raw capture), behavioural and on the
       macro stand-ins
     - Cube rows bit-exact against rows built from the values sent in
       bit-reversed order, at N of 16 to 1,024 and K of 16 to 512, with the
       input never held while the memory is ready. Raw region bit-exact
       against an image built from the samples sent, at N of 16 to 1,024,
       with zero rows for missing MMICs and empty chirps, 16 captures at full
       lane rate without loss, two frames overlapping, truncation under
       memory stalls matching ``RAW_STATUS`` and the header bit, each burst
       and close on the raw tag of its frame's buffer, two frames back to
       back under a write latency longer than a frame with every capture
       complete, two frames capturing to the same address with the memory
       held across the frame boundary, the first frame's zero rows written
       before the second frame's samples, every raw command of a frame
       ahead of the next frame's, an abort in mid-capture, a flush with cube
       rows and cut channels held, idle lanes after it
   * - ``doppler``
     - ``hr_doppler``
     - Doppler output, map and addresses bit-exact at D of 16, 64 and 256
       and V of 16 to 192 (G below and equal to V), zero rows from the
       fragment map, late buffer tag, memory backpressure, cycles per group
   * - ``cfar``
     - ``hr_cfar``
     - Directed maps (range edges, Doppler wraparound, ties, rank ties,
       capacity) and random maps against the model, abort in mid-group
       (long and single-cycle) with no detection after it, ``busy`` low
       within 8 cycles and the next frame bit-exact, and cells per cycle at
       K of 16, 64 and 512 and D of 16, 64 and 256 within the map size of
       the build. The rate is counted from the cycle of the first map read
       to the cycle that writes the last verdict into the result slots, both
       included, and a run below 1.0 fails. The figure from the first
       group done to the done pulse, which adds the readout of the last
       group, is printed beside it and not checked
   * - ``angle``
     - ``hr_angle``
     - Records bit-exact for random detections, two-peak scenes, a 16-row
       antenna table, a four-row table, a table in rows 12 to 15 only, a
       table with no channel enabled, two channels on one grid point, cycles
       per detection (see below).
       Block exponents at both ends (a largest part of 32,767, -32,768,
       16,384, 16,383, -16,384 and 1, parts of only 0 and -1, all zeros,
       every part at full scale), and saturation events per frame equal to
       the model's, with every event of a detection out before its last
       record. Each abort ends with a table read taken in the last, second
       last or third last cycle of the abort and answered after it
   * - ``report``
     - ``hr_report``
     - Capacity below the record count with two-peak detections, 4 KB
       splits, header last and only after every other response, statistics
       block words from the event collector and the writer's own words, and
       aborts from three cycles before the header's write response to two
       cycles after its readable bit, with the readable bit 1, 3 and 6 cycles
       after the response. The frame is done when the response came back no
       later than the cycle of the abort input, and a frame with dropped
       records keeps its counts through the abort and writes the same list
       image as without the abort. The header is also answered a few cycles
       after its last beat, with each command counted two cycles after it is
       taken, in one burst and split at a page end. In two more frames the testbench holds
       the header beats and answers the header in the cycle of its count or
       one cycle after it, which no port does, and each case passes only when
       the checker reports it in the cycle of the answer
       (``a_header_count_shown`` and ``a_header_counted_first``)
   * - ``mem_port``
     - ``hr_mem_port``
     - Random bursts of every requester, tag counts and readable bits,
       ingest share and reserved slots, error routing, reset in mid-traffic.
       Report responses held before the abort return in the cycle of the
       abort input and the cycle after, and ``report_answered`` follows the
       last report response taken before the port's abort flag rose. B and
       R responses on IDs with nothing outstanding on the bus are dropped,
       also while an address of the same ID waits for its ready, in the
       cycle of its handshake and while a stray beat waits in the port
       behind beats a slow reader has not taken
   * - ``regs``, ``frame_seq``
     - ``hr_regs``, ``hr_frame_seq``
     - Register access types and ``pslverr`` cases, descriptor limits, ring
       and repeat rule, buffer ownership, skipped frames, abort, every log,
       histogram, pointer and high-water word read through its window.
       ``abort_next`` against the reference's next abort state in every
       cycle, and a frame in post whose report writer signals done 0 to 12
       cycles into an abort, released before the abort ends
   * - ``top_events``
     - ``hr_top_events`` with ``hr_regs_counters``
     - The list-overflow counter against the running counts of records
       dropped and detections not forwarded, with two detections not
       forwarded in one cycle, both counts rising in one cycle, unit starts
       that return a count to zero and random rises past the step's low bits

The ``angle`` test prints the cycles per detection of the azimuth feed (from
its first grid read to its last) and the steady-state rate fitted to the
completion cycles of each measured frame, and it fails when either is above
the frame's bound. The bound is 256 for any table and 160 for a table in one
grid half, which allows 128 cycles for the half and up to 32 cycles of waits
(Microarchitecture, Angle engine). Both bounds apply to the full and the
reduced build. The figures below come from the two frames of 96 detections
with every port ready, in the full build (A = 128, 12 TX for the 16-row
table and 4 TX for the four-row table), run by ``make test``.

.. list-table:: Angle engine cycles per detection
   :header-rows: 1

   * - Frame
     - Antenna table
     - Bound
     - Feed
     - Steady state
   * - ``throughput``
     - 16 rows
     - 256
     - 256.0
     - 256.0
   * - ``throughput four rows``
     - Rows 0 to 3
     - 160
     - 154.6
     - 155.0

Top-level cases
---------------

The cases of ``dv/top/README.rst`` (smoke, backpressure, review-1 to
review-4, review-8, ingress-faults, mem-error, adc-interference,
raw-capture, raw-full, raw-stress, raw-frames, skew, skid-full,
range-saturation, raw-frame-order, raw-frame-order-full, late-faults,
cutoff-example, timer-close-1024, same-cycle-headers and latency)
compare the range cube, the Doppler output, the detection list and the
statistics block with the model, read back the logs and histograms, and
check ownership of every memory access, the raw capture region included.

.. list-table::
   :header-rows: 1

   * - Case
     - What must hold
   * - ``adc-interference``: bursts on several RX of several chirps, at
       sample 0 and the last sample, some beyond ``ADC_LEVEL``
     - Flagged samples zeroed and tapered exactly as the model, cube,
       Doppler output, list and statistics block bit-exact, captured bursts
       in the raw region as sent
   * - ``raw-capture``: an empty chirp, chirps with dropped fragments and
       CRC errors, and the largest capture up to a frame's last chirp
     - Raw buffer equal to the samples sent, zeros for missing channels,
       nothing flagged
   * - ``raw-full``: two consecutive chirps captured at a 25 % grant with the
       previous frame in post, capture FIFO filling
     - The capture ends and is flagged in ``RAW_STATUS``, ``IRQ_STATUS`` and
       the header, a correct prefix and nothing past it, ``tready`` never
       low, both frames bit-exact
   * - ``raw-stress``: sixteen short captures at a 25 % grant with the
       previous frame writing, an empty chirp and missing fragments among
       them
     - Every cut capture flagged with a correct prefix, zero rows only after
       a lane's samples, every other capture exact
   * - ``skew`` and ``ingress-faults``: link skews, jitter, stalls, CRC
       faults that wrap the log, a frame starting before the previous one's
       last trailer
     - CRC-error and arrival-time logs, pointers, skew histograms, skid
       high-water marks and statistics blocks as the model of the port
       events, each event charged to the frame in its header
   * - ``raw-frames``: captures at the end of one frame and the start of
       the next, the frames overlapping, long write latency
     - Each frame's captures in its own region and flagged in its own
       header
   * - ``review-8``: a dead MMIC for a whole frame, then a frame whose
       triggers stop early followed by the next frame, all at full duty
     - ``tready`` never low, every missing fragment reported once in the
       fragment map, header, statistics block and counter, every frame
       bit-exact
   * - ``skid-full``: triggers faster than the readout, so ``tready``
       drops
     - No sample lost, a high-water mark of 64 on every port held back
   * - ``range-saturation``: a tone that saturates the range FFT and the
       cube conversion in every chirp of two frames that meet
     - Saturation counts of each frame in its header and statistics block
       as the model
   * - ``raw-frame-order``: two frames capturing into one region, the first
       its last chirp with a missing fragment and the second its chirp 0,
       with the memory held across the frame boundary
     - Every raw write of the first frame, zero rows included, issued before
       any raw write of the second, and the region holding the second frame's
       samples after its frame-done
   * - ``raw-frame-order-full``: as ``raw-frame-order`` at a W grant so
       low that the capture FIFO fills
     - The same order, and a capture of the second frame ended early and
       flagged
   * - ``late-faults``: fragments whose headers come after the first header
       of the chirp three places on, with a CRC error, a long and a short
       payload
     - Each counted at its port as that error (the CRC error also logged) and
       at the aligner as late, counters and statistics block as the model
   * - ``cutoff-example``: the example of the specification's close by a
       later chirp, with the later header behind a full skid
     - The trailer after the cutoff missing and the header after it late,
       although both reach the aligner before the later header
   * - ``timer-close-1024``: two frames of T D = 1,024 chirps (T = 4 and
       D = 256, then T = 8 and D = 128) with three chirps sent, the rest
       closed by the frame-end timer
     - Both frames bit-exact, with the readout walking all 1,024 chirps and
       its walk counter wrapping after the last one
   * - ``same-cycle-headers``: port 3 on a slow link falls behind, so that
       ports 0 to 2 back up behind the ring and their headers of one chirp
       reach the aligner in the same cycle
     - Fragment map, cube and statistics block as the stamps decide them.
       The chirp deadline counts from the earliest of the headers taken
       together

The full-size cases run the same checks at the product's sizes. In
``make test`` they run in short forms: ``full-array-short`` (12 TX, 192
channels, a 128-point azimuth grid, a 16-row antenna table with two channels
on one grid point and a detection in every range group), ``full-range``
(1,024-sample chirps, 512 kept bins), ``full-doppler`` (D = 256),
``full-list`` (a list filled to its 4,096 records with records dropped),
``full-steady-short`` (three frames back to back at full duty, none skipped)
and ``sustained-short``. The long forms have their own targets:
``make full`` runs ``full-array`` (N = K = 512, D = 64, a 25 MB cube),
``full-steady`` (four frames of 1,024 chirps of 256 samples at D = 256, back
to back at full duty) and ``full-cube`` (two frames of the largest cube, 32
MB at T = 8, D = 128 and K = 512, with buffer B right after buffer A and the
spare region elsewhere).

The control cases run the same checks and also read back the statistics
block of every frame and the counters:

.. list-table::
   :header-rows: 1

   * - Cases
     - What must hold
   * - ``abort-ingest``, ``abort-post``, ``abort-overlap``
     - ``ABORT_DONE`` within the specified bound after the last response, no
       AW or AR taken during the abort unless it was raised by two cycles
       after the ``CTRL`` write, or (for an AW) its burst's first W beat was
       sent by then, both buffers free, ring empty,
       no frame-done interrupt, a second abort write and a ``frame_start``
       without effect, an error response during the abort counted but
       raising no status bit, then a clean frame bit-exact
   * - ``reset-traffic``
     - After a reset with reads outstanding, a W burst half sent and
       fragments in flight, and accesses on every interface in the first
       cycle after reset: the reset values, the release timing of
       ``tready`` and ``pready``, and the next frame bit-exact
   * - ``chirp-gap``, ``stalled-mmic``, ``desc-change``, ``list-overflow``,
       ``write-error``, ``write-error-decerr``, ``raw-error``
     - The corner cases of the requirements except the ADC saturation and
       interference burst, against the model (see Review findings and
       corner cases)
   * - ``response-errors``
     - DECERR on a raw write and a Doppler output write, SLVERR and DECERR on
       header writes, each charged to its own frame. A header's own error
       raises ``MEM_ERROR`` with ``FRAME_DONE`` and leaves header status bit
       0 clear. Late fragments on MMIC 0 and 2 and a length error on MMIC 1
       in the statistics block and the counters
   * - ``abort-phases``, ``abort-after-header``
     - Aborts while CFAR waits for the angle engine, while the angle engine
       has the last detection and while the report writer writes the
       statistics block, with and without an ingest context open, checked as
       ``abort-ingest``. Descriptors of extreme sizes are loaded by the
       ``frame_start`` that opens the context. An abort whose ``CTRL`` write
       completes after the header's write response must leave that frame
       done
   * - ``abort-window``
     - Frames that drop records, each aborted with the ``CTRL`` write
       completing 0 to 3 cycles after the header's write response: each frame
       done with ``FRAME_DONE`` and ``LIST_OVERFLOW`` before ``ABORT_DONE``,
       counted by the frames-done counter, its header and list as the model
   * - ``abort-memory-post``, ``abort-memory-output``,
       ``abort-memory-ingest``
     - Aborts swept over the Doppler output, the report writes, and the cube
       and raw writes of ingest (some with the previous frame in post),
       each under one memory setting: a W grant of 8 %, AW or AR ready at
       2 %, responses 1,200 cycles late, interleaved R beats or AW and W
       held across the abort. Each abort checked as ``abort-ingest``, with
       every issued burst given all its W beats, no W beat without its AW
       and nothing valid 3,000 cycles after ``ABORT_DONE``, then a clean
       frame bit-exact with its statistics block
   * - ``abort-burst``
     - Twelve small frames, each aborted in post while AW and W are refused,
       W runs at a 5 % grant or AR is refused, so that the Doppler output
       writer is caught with part of a burst in the memory port. Each abort
       checked as ``abort-ingest``, at least one inside a Doppler output
       burst at the port (a probe bound into the port reports each writer's
       command and beat streams), then a clean frame bit-exact. The
       memory-port checker asserts in every run that a writer takes back a
       stalled command or beat only in an abort and only before the port
       holds any of its burst, that a begun burst keeps its last flag, and
       that every writer stands at a burst boundary when the abort ends
       (``a_abort_ends_whole``), and that no address is granted while another
       waits on its channel (``a_aw_alone``, ``a_ar_alone``)
   * - ``abort-read-stall``
     - An abort 50 cycles into a 600-cycle stall of AR, which meets a Doppler
       read command that the memory port has not taken. The abort checked as
       ``abort-ingest``, then a clean frame bit-exact. The read command
       checker of the memory port excuses a command withdrawn in an abort,
       as the write command and beat checkers do
   * - ``read-interleave-long``
     - A frame of T = 4 with detections in all eight range groups under a
       slow R channel, so that Doppler and angle reads wait together in the
       memory. Bit-exact with its statistics block, and at least 200 read
       beats interleaved into another ID's burst
   * - ``mem-throttle``
     - A frame bit-exact under a 20 % W grant with one post write slot and a
       25 % AR ready, every table entry read back while the units use it
   * - ``seq-regs``
     - Skipped and refused frames, the repeat rule, bank locks, ``pslverr``
       cases, interrupt enables and W1C
   * - ``random``, ``random-1`` to ``random-3``, ``random-31``
     - Five frames with random link faults, backpressure, reordering, errors
       and descriptor changes. ``random`` keeps its three original seeds, and
       ``random-<seed>`` draws everything from its own seed. ``make random
       SEEDS=N`` runs seeds 1 to N, and ``FIRST_SEED=M`` starts at seed M.
       The tracker decides every fragment from its stamps and the cutoff of
       its chirp, also when a later chirp closes the chirp. Seed 31 drops two
       chirps of one MMIC, so that its next header needs the slot of a chirp
       whose trailers came a few cycles earlier. Four trailers of frame 0
       (chirps 23 and 24, MMIC 0 and 3) come at or after that header, so
       their fragments must be missing, and ``random-31`` fails on the
       design, which writes their rows
   * - ``chirp-deadline``
     - Trailers two and one cycles before the chirp deadline, on it and one
       after, in three chirps, with the missing flags computed from the port
       stamps by the rule of the interface specification (Chirp deadline)
   * - ``raw-back-to-back``
     - Two frames back to back, each capturing its first chirps while the
       previous frame's raw writes are answered late, every capture complete
   * - ``saturation-edge``
     - Saturating chirps as the last of one frame and the first of the next,
       passing the range FFT back to back, each frame's saturation words
       equal to the model's
   * - ``reduced``
     - The reduced build refuses every descriptor past its limits and runs a
       frame at its largest N, K, T, A and C
   * - ``reduced-corners``
     - The reduced build runs a frame at its largest K and D (``K D`` equal
       to ``MAP_CELLS_MAX``) and one at its largest T, D and A (``T D`` of
       256), both bit-exact with their statistics blocks and counters
   * - ``write-hold``
     - A frame bit-exact with its statistics block and counters after the
       memory refused every AW and W for 20,000 cycles in mid-ingest, with a
       raw capture running, again for 20,000 cycles in the Doppler pass and
       for 5,000 cycles from the first report write
   * - ``one-beat-fragment``
     - A fragment of one beat (its header with ``tlast``) counted as a
       length error at its port and missing from the fragment map, both
       alone into an empty skid FIFO and among CRC, length, sequence-gap and
       late faults, with both frames bit-exact
   * - ``overflow-count``
     - The list-overflow counter equal to the model's records dropped plus
       detections not forwarded when detections beyond the capacity lie in
       neighbouring cells: an all-zero frame at C = 1, in which every cell
       is detected, and clamped targets beyond a capacity of 3
   * - ``stray-read-waiting``
     - In the reduced build, an R beat on the Doppler engine's ID while
       that ID's only read waits for ``arready`` dropped, and the frame
       completed bit-exact

Review findings and corner cases
--------------------------------

Every finding of the design review and every corner case of the
requirements has the tests and runs below. Each entry was checked by reading
the test's code, for its stimulus and for the check that compares the
outcome with the model or with the interface specification. The unit tests
were read only for the stimulus and check named here, and the SystemVerilog
assertions that some findings also name were not read, because they sit in
the RTL tree.

.. list-table::
   :header-rows: 1
   :widths: 4 22 74

   * - #
     - Tests and runs
     - Stimulus and check
   * - 1
     - ``ingest_chain``, ``mem_port``, ``review-1``
     - ``ingest_chain`` counts the row commands of each frame and fails a
       tag close before the last of them or a second close. ``mem_port``
       compares every tag's readable bit in every cycle with a tag model
       that is readable only with the tag closed and its count at zero.
       ``review-1`` (T = 1, D = 64) triggers the last chirp 5,000 cycles
       late and answers its rows 3,000 cycles late at a 20 % ready. The
       tracker fails a Doppler read of any row whose write has no response,
       and the Doppler output is compared with the model
   * - 2
     - ``aligner`` (``back_to_back``), ``review-2``
     - The unit case runs three frames of different N and T, the second
       starting 300 cycles after the first frame's last trigger, against its
       event-building reference. ``review-2`` starts a frame of N = 128,
       K = 48, T = 3 30 cycles after the last trigger of a frame of N = 64,
       K = 32, T = 2, with skews up to 270 cycles. Both frames must be
       bit-exact with no fragment-map bit clear
   * - 3
     - ``report`` (``capacity-two-peaks``), ``cfar``, ``review-3``,
       ``list-overflow``
     - ``review-3`` refuses a scene without dropped records or second peaks
       and runs it with C = 7. The tracker fails any list write past the
       records written, and header words 3 to 5 and 10 are compared with the
       model
   * - 4
     - ``doppler``, ``review-4``, ``full-cube``
     - ``review-4`` places buffer B right after buffer A and the spare
       region elsewhere, and starts frame 1 200 cycles after frame 0's last
       trigger. The tracker fails a Doppler write outside slot ``g - 1`` and
       the spare region, and a cube write outside the buffer of a frame in
       ingest. It runs at N = 64 and K = 32. ``full-cube`` (``make full``)
       makes the same placement at the largest cube of 32 MB, with frame 1
       filling B while frame 0's post stage reads A
   * - 5
     - ``doppler`` (cycles per group), ``full-steady-short``,
       ``full-steady`` (``make full``)
     - ``full-steady-short`` runs three frames at D = 256 back to back at
       full duty and a 50 % grant. The case fails on a skipped frame (the
       frames-skipped counter must read 0) and compares every frame with the
       model. The probe prints the Doppler cycles per group against the
       compute rate and does not check them
   * - 6
     - ``report``, ``mem_port``, ``mem-error``, ``write-error``,
       ``write-error-decerr``
     - ``mem-error`` answers the last Doppler output beat of frame 0 with
       SLVERR. The tracker fails a header issued before every other write of
       the frame has its response. Header status bit 0 and ``MEM_ERROR``
       beside ``FRAME_DONE`` must be set for frame 0 and clear for frame 1
   * - 7
     - ``ingress``, ``mem_port``, ``reset-traffic``
     - ``reset-traffic`` resets for four cycles with reads outstanding, a W
       burst half sent and a fragment in flight, resets the memory and link
       models alongside, offers a fragment, an APB read, a ``frame_start``
       and every memory ready in the first cycle after reset, and checks the
       reset values and the next frame against the model
   * - 8
     - ``aligner`` (``dead_mmic``, ``cut_short``), ``doppler``, ``review-8``
     - ``review-8`` silences MMIC 2 for a whole frame at full duty and cuts
       the next frame after chirp 23. ``tready`` must never be low, no row
       may be written for a missing fragment, and the fragment map, header
       word 7, statistics block and missing-fragment counter must count
       each missing fragment once
   * - 9
     - ``mem_port`` (``share_*`` phases), ``sustained-short``,
       ``sustained`` (``make sustained``)
     - The sustained probe fails on any cycle with ``tready`` low and on a
       previous post stage that ends before the measured frame has arrived,
       and prints the W-beat share of each requester. The ``mem_port`` share
       phases fail when any window in which ingest had a whole burst ready at
       each post grant falls 64 beats or more short of the ingest share, and
       ``share_full_long_ingest`` runs at five stimulus seeds, the last one
       with weights of 192 and 128
   * - 10
     - ``angle`` (cycles per detection with a 16-row and a four-row table),
       ``latency``, ``latency-rows`` (``make latency``)
     - ``latency-rows`` refuses a scene with fewer than 512 detections or any
       detection below range group 13, and fails above 750,000 cycles from
       the last trailer to the header's write response
   * - 11
     - ``ingress`` (chirp index at the trigger count)
     - The unit case offers a header whose chirp index equals the trigger
       count of its context and checks that it is refused as a bad header
   * - 12
     - ``raw-full``, ``raw-stress``
     - Both capture at a 25 % grant while the previous frame is in post, and
       fail unless a capture ends early, a raw beat is written during that
       post stage and ``tready`` stays high. Each cut capture must be a
       correct prefix and flagged in ``RAW_STATUS``, ``IRQ_STATUS`` and the
       header
   * - 13
     - ``aligner`` (``frame_end``)
     - The unit case stops the triggers after chirp 20 of 32 and checks the
       outcome of every fragment against its reference

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Corner case
     - Tests
     - Stimulus and check
   * - A gap in one MMIC's chirp index
     - ``chirp-gap``, ``aligner`` (``stall_gap``), ``ingress``
     - ``chirp-gap`` drops chirps 5 to 7 of MMIC 2 and chirp 12 of MMIC 0.
       One sequence gap per port must be counted in the statistics block and
       the counters, and the four fragments must be missing in the map,
       header word 7 and the missing-fragment counter, with the frame
       bit-exact
   * - A stalled MMIC whose chirp arrives after the timeout
     - ``stalled-mmic``, ``aligner`` (``stall_gap``)
     - With a chirp timeout of 400 cycles, the fragments of chirp 7 (MMIC 1)
       and chirps 20 and 21 (MMIC 3) leave 900 cycles late. Each must be
       counted late at the aligner and missing once, no row of it may be
       written, and the frame must be bit-exact
   * - A descriptor change while the previous frame's Doppler pass runs
     - ``desc-change``
     - Once frame 0 has issued its first post transaction, a write to
       bank 0 must be refused, and bank 1 tables and a descriptor of N = 128,
       K = 48, T = 3 are written. Frame 1 starts 20 cycles later, and the case
       fails unless frame 0 is still in post then. Both frames must be
       bit-exact
   * - An ADC saturation and interference burst
     - ``adc-interference``, ``conditioner``
     - Bursts of up to 50,000 on several RX, at sample 0 and the last
       sample, with the detector on and ``ADC_LEVEL`` 30,000 and 32,768. The
       case refuses scenes in which the model flags no sample at
       ``ADC_LEVEL`` or none by the detector alone. Statistics words 26 and
       27, the cube and the Doppler output are compared with the model, and
       the captured chirps must reach the raw region as sent
   * - Detection-list overflow
     - ``list-overflow``, ``review-3``, ``full-list``
     - ``list-overflow`` fails unless the model both drops records and leaves
       detections unforwarded at C = 5, then runs C = 1. Records, header
       words 3 to 6 and 10, ``LIST_OVERFLOW`` and the list-overflow counter
       are compared with the model, and no list write may pass the records
       written
   * - A write error mid-frame followed by a clean frame
     - ``write-error``, ``write-error-decerr``, ``raw-error``, ``mem-error``
     - ``write-error`` answers one row write in the middle of frame 1's
       buffer with SLVERR and fails unless frame 0 is in post when the
       response returns. Tile and gather read errors follow in frames 2
       and 3, and frame 4 is clean. Only the owning frame may carry header
       status bit 0 and ``MEM_ERROR`` beside its ``FRAME_DONE``, statistics
       words 30 to 33 and the memory-error counter must match, and every
       frame must be bit-exact. ``write-error-decerr`` does the same with
       DECERR on B and R. ``raw-error`` answers frame 1's first raw write
       with SLVERR while frame 0 is in post

Targets
-------

Each target of the requirements has its own make target, which prints its
figures as it runs. ``dv/top/README.rst`` gives the method of each. The
fixed-point side of the accuracy and detection runs is the bit-exact C++
model, not the design. The top-level cases check that the design matches
the model bit for bit, and ``accuracy-rtl``, ``accuracy-rtl-noise16``,
``accuracy-rtl-noise64`` and ``detection-rtl`` run the first scene of each
accuracy noise level and of the detection run through the design.

.. list-table::
   :header-rows: 1

   * - Target
     - Make target
     - Run
   * - Sustained ingest
     - ``make sustained``
     - 64 chirps of 512 samples at K = 512 and 25 Msample/s at full duty,
       25 % grant, 144-cycle latency, the previous frame's post stage
       running throughout. ``tready`` must never be low, no chirp may be
       missing, and the run prints the worst ``SKID_HIGH_WATER`` and the
       W-beat share of each requester
   * - Frame latency
     - ``make latency``
     - ``latency`` and ``latency-rows`` (a 16-row antenna table and the
       512 detections in the last three range groups)
   * - Accuracy
     - ``make accuracy``
     - 48 targets from 10 to 60 dB per-channel SNR in eight scenes of three
       noise realizations, at input noise of 4, 16 and 64 LSB with one
       descriptor and one set of tables. The bit-exact model runs against a
       float64 chain written from the processing steps, and one scene of
       each noise level runs through the design. The run fails when a
       target is outside either limit or when the float noise floor spans
       less than 24 dB over the levels. It also fails on a map clamp event,
       a noise cell mapped to 0 or a detection within two bins of a target
       of 30 dB or more. ``accuracy-rtl-strong`` runs six targets of 35 to
       60 dB at 64 LSB of input noise through the design with the accuracy
       descriptor and again with ``MAP_SHIFT`` 0, and fails on a detection
       beside a strong target that the model does not give or on a map
       clamp count (header word 11, statistics word 60) other than the
       model's
   * - Detection
     - ``make detection``
     - 750 targets at 15 dB integrated SNR (at the detector, after the sum
       over the ``V`` channels) in 25 scenes through the model with the
       detection descriptor, every miss printed, 25 noise-only frames with
       the same descriptor for the false alarms per frame and per cell, and
       the first scene through the design. The run fails when fewer than
       98 % of the targets are detected, on any false alarm, and when the
       model's detections differ from the specification's CFAR applied to
       the model's map

Coverage
--------

``make coverage`` builds every unit test variant and the top-level cases of
``make test`` again in ``build/coverage`` with Verilator line and user
coverage, runs them, merges their counts with ``verilator_coverage`` and
prints the line and branch figures of every file and folder under ``rtl/``.
It then prints every cover point and covergroup bin with its count.
A branch is an ``if`` or ``else`` arm, an ``else if`` arm, a ``case`` item or
an arm of a ``?:`` operator, in a procedural block or in a continuous
assignment. Verilator counts no other continuous assignment and no port
connection, so a file made only of instances and such assignments has no
counts. Counts from every build and instance of a module add up, so a line
counts as hit when any test reaches it. The target fails when either total is
below 90 %, when a cover point or bin is missed and not listed under Cover
points not reached, when a listed one is hit, when a run wrote no counts, when
an exclusion matches nothing or when a file of ``rtl/hr.f`` has no counts and
no exclusion.

The exclusions, each with its reason, are listed in
``dv/coverage_exclusions.txt``. The bound checkers in ``rtl/sva/`` are
verification code and are left out of the figures. Their cover points and
bins are counted on their own.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements and covergroups in the
cover checkers of ``rtl/sva/``, bound by ``rtl/sva/hr_cover_bind.sv``. A
``cover property`` point counts once per cycle in which its expression holds,
and a covergroup bin once per sample that falls into it, summed over every run
and build. The unit checkers carry these points.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Event
   * - ``c_both_contexts_open``
     - ``hr_frame_seq_cover``
     - Both ingest contexts open at once
   * - ``c_chirp_timeout``
     - ``hr_aligner_builder_cover``
     - An opened chirp closed by its chirp deadline, with fragments missing
   * - ``c_frame_end_close``
     - ``hr_aligner_builder_cover``
     - A chirp closed by the frame-end timer
   * - ``c_later_chirp_close``
     - ``hr_aligner_builder_cover``
     - An opened chirp closed by a later chirp that needs its slot
   * - ``c_tag_readable_at_close``
     - ``hr_mem_port_cover``
     - A tag whose write responses all returned before its close, so that it
       becomes readable at the close
   * - ``c_tag_readable_at_response``
     - ``hr_mem_port_cover``
     - A closed tag that becomes readable at its last write response
   * - ``c_abort_reads_outstanding``
     - ``hr_mem_port_cover``
     - Abort while reads are outstanding
   * - ``c_write_error``
     - ``hr_mem_port_cover``
     - An error response to a write
   * - ``c_list_overflow``
     - ``hr_report_source_cover``
     - A detection record past the list capacity

The checker ``hr_top_cover`` is bound into ``hr_top`` and reads the units
through the bind, so it is counted only by the top-level cases. Its
``cover property`` points cover the corner cases of the requirements, the
error classes that have one signal each and back-pressure on the ports.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_gap_one_mmic``
     - A chirp-index gap on exactly one port
   * - ``c_stalled_mmic_late``
     - A fragment arriving for a chirp that its timer already closed
   * - ``c_desc_change_in_doppler``
     - A descriptor with other ``N``, ``K``, ``D`` or ``T`` loaded while the
       Doppler engine runs the previous frame
   * - ``c_adc_saturation``, ``c_interference_burst``
     - A sample flagged past ``ADC_LEVEL``, and one flagged by the
       interference detector
   * - ``c_clean_after_write_error``
     - A frame done without the memory-error status after a frame done with it
   * - ``c_error_timeout``
     - A chirp closed with fragments missing
   * - ``c_error_write``
     - A write error reported by the memory port
   * - ``c_error_list_overflow``, ``c_error_raw_truncation``
     - A step of the dropped-record count, and a raw capture cut short
   * - ``c_stall_s0_axis`` to ``c_stall_s3_axis``
     - ``tvalid`` high and ``tready`` low on each ingress port
   * - ``c_stall_axi_aw``, ``_w``, ``_ar``
     - ``valid`` high and ``ready`` low on AW, W and AR
   * - ``c_stall_axi_b``, ``_r``
     - ``bvalid`` or ``rvalid`` high with the block's ``bready`` or
       ``rready`` low
   * - ``c_stall_apb``
     - An APB wait state (``psel`` and ``penable`` high, ``pready`` low)
   * - ``c_stall_cfar_angle``, ``c_stall_angle_report``
     - Back-pressure on the detection and record streams

Covergroups
~~~~~~~~~~~

The covergroups of ``hr_top_cover`` cover the descriptor ranges, the phase in
which an abort starts, the ingress errors of each port, the memory responses
of each requester and back-pressure on every internal stream. A bin is
reported as ``<covergroup>.<coverpoint or cross>.<bin>``, and a cross bin
joins its two bins with ``_x_`` (for example
``abort_cg.ingest_x_post.open_x_cfar``). Verilator builds every cross as the
plain product of its two coverpoints and ignores ``binsof``, so a cross also
has bins that a descriptor limit forbids. They are listed under Cover points
not reached.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled
     - Coverpoints and bins
     - Crosses
   * - ``descriptor_cg``
     - At each descriptor load
     - ``samples`` (``N``), ``kept`` (``K``), ``doppler`` (``D``), ``tx``
       (``T``), ``azimuth`` (``A``) and ``antenna_rows`` (``16 T``), each
       with ``min``, ``mid`` and ``max``
     - ``samples_x_kept``, ``tx_x_doppler``, ``kept_x_doppler``
   * - ``abort_cg``
     - In the first cycle of an abort request
     - ``ingest`` (``closed``, ``open``), ``post`` (``idle``,
       ``wait_responses``, ``doppler``, ``cfar``, ``angle``, ``report``)
     - ``ingest_x_post``
   * - ``ingress_error_cg``
     - Once for each port and error event
     - ``port`` (``mmic_0`` to ``mmic_3``), ``kind`` (``bad_header``,
       ``crc``, ``length``, ``gap``, ``late_duplicate``, ``late``)
     - ``port_x_kind``
   * - ``write_response_cg``
     - At each B handshake
     - ``requester`` (``cube``, ``raw``, ``doppler``, ``report``),
       ``response`` (``okay``, ``slverr``, ``decerr``)
     - ``requester_x_response``
   * - ``read_response_cg``
     - At each R handshake
     - ``requester`` (``doppler``, ``angle``), ``response`` (``okay``,
       ``slverr``, ``decerr``)
     - ``requester_x_response``
   * - ``stall_cg``
     - In each cycle with a stall on an internal stream
     - ``ingress_aligner`` (``mmic_0`` to ``mmic_3``),
       ``aligner_conditioner``, ``conditioner_fft`` and ``fft_writer``
       (``lane_0``, ``lane_1``), ``write_command`` and ``write_beat``
       (``cube``, ``raw``, ``doppler``, ``report``), ``read_command`` and
       ``read_beat`` (``doppler``, ``angle``), ``table_request``
       (``range_window``, ``doppler_window``, ``rx_calibration``,
       ``va_calibration``, ``antenna``)
     - None

Each descriptor range has a bin at its minimum, one at the build's maximum
and one for every value in between. The reduced build has its own maxima, and
its counts add to the same bins.

.. list-table::
   :header-rows: 1

   * - Coverpoint
     - Descriptor field
     - Minimum
     - Maximum
   * - ``samples``
     - ``N``
     - 16
     - ``RANGE_LEN_MAX``
   * - ``kept``
     - ``K``
     - 16
     - ``KEPT_BINS_MAX``
   * - ``doppler``
     - ``D``
     - 16
     - ``DOPPLER_LEN_MAX``
   * - ``tx``
     - ``T``
     - 1
     - ``TX_MAX``
   * - ``azimuth``
     - ``A``
     - 16
     - ``AZIMUTH_LEN_MAX``
   * - ``antenna_rows``
     - Antenna-table rows in use (``16 T``)
     - 16
     - ``16 TX_MAX``

The ``post`` coverpoint of ``abort_cg`` names the latest post unit that is
busy when the abort starts, in the order report writer, angle engine, CFAR and
Doppler engine, because the units overlap. A frame in post with every unit
idle counts as ``wait_responses``, and no frame in post as ``idle``. The
``ingest`` coverpoint is ``open`` while either ingest context is open.

In ``ingress_error_cg``, ``late_duplicate`` is the ingress outcome Late or
duplicate, and ``late`` is a fragment that the aligner drops because its
chirp is already closed. The corner case of a stalled MMIC is the ``late``
kind, and a gap in one MMIC's chirp index is ``gap`` on one port.

Cover points not reached
~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/coverage.py`` reads the table below. A missed cover point or bin
fails ``make coverage`` unless it is listed here, and a listed one that is hit
fails it too, so that the list stays current. The reasons are of three kinds:
the design or the testbench cannot produce the event, a descriptor limit
forbids the combination, or no top-level case produces it yet.

.. list-table::
   :header-rows: 1

   * - Cover point or bin
     - Reason
   * - ``c_stall_axi_b``
     - The block holds ``bready`` high from the end of reset, so B never
       waits on it
   * - ``descriptor_cg.samples_x_kept.min_x_mid``
     - ``K`` must not exceed ``N``, so ``N`` of 16 allows only ``K`` of 16
   * - ``descriptor_cg.samples_x_kept.min_x_max``
     - As ``descriptor_cg.samples_x_kept.min_x_mid``
   * - ``c_stall_axi_r``
     - The R skid of ``hr_mem_port_resp`` lowers ``rready`` only when a
       requester's four-beat FIFO is full, and neither requester refuses a
       beat (rows below). ``dv/formal/hr_mem_port_resp.sby`` proves
       ``rready`` high from the second cycle after reset under that
       condition, and no read can be outstanding in the first
   * - ``stall_cg.read_beat.angle``
     - ``hr_angle_gather`` reserves room in its 128-beat buffer for every
       beat of a read before it issues the command.
       ``dv/formal/hr_angle_gather.sby`` proves its ``rd_beat_ready`` high
       whenever a beat is offered, for a memory that returns only the beats
       it was asked for
   * - ``stall_cg.read_beat.doppler``
     - ``hr_doppler_reader`` holds ``rd_beat_ready`` high except in reset and
       in the first cycle after an abort. An abort ends only after the
       memory port was idle, with no read outstanding and its beat FIFOs
       empty, and no read is issued during the abort
   * - ``stall_cg.table_request.antenna``
     - ``hr_angle_tables`` holds an access for one cycle and serves it
       ahead of the lookups, and ``hr_regs`` presents its next request three
       cycles after a write is taken at the earliest, and after a read's
       response. ``dv/formal/hr_table_access.sby`` proves every request of
       the four tables taken in the cycle it is made, with the APB and the
       units' other inputs free
   * - ``stall_cg.table_request.range_window``
     - ``hr_conditioner`` is ready once no access is pending, and both lanes
       take a write in the cycle after its request, while ``hr_regs``
       answers a read only after the conditioner's response. Proved with the
       angle tables in ``dv/formal/hr_table_access.sby``
   * - ``stall_cg.table_request.rx_calibration``
     - As ``stall_cg.table_request.range_window``, whose owner it shares
   * - ``stall_cg.table_request.va_calibration``
     - As ``stall_cg.table_request.antenna``, whose owner it shares
   * - ``stall_cg.write_beat.cube``
     - A cube row command is two beats, and a beat enters the memory port
       only after its command has entered the cube writer's issue skid. The
       128-beat buffer then holds the beats of at most 14 commands (8 in the
       port's command FIFO, 2 in the writer's issue skid and 4 in the port's
       write data order FIFO), which is 28 beats. ``write-hold`` refuses
       every AW and W for 20,000 cycles in mid-ingest with a capture
       running: the cube command stream stalled for 19,879 cycles and
       ``tready`` was low on every port for 28,357, and the cube beat stream
       never stalled
   * - ``stall_cg.write_beat.raw``
     - The raw writer sends one burst of eight beats at a time and starts the
       next once the port has its command and every beat. The buffer then
       holds at most 13 bursts (8 in the command FIFO, 4 in the write data
       order FIFO and the current one), which is 104 beats. In ``write-hold``
       the capture's 256 bursts met no stall of the raw command stream, so
       that case did not press this point
   * - ``stall_cg.write_command.report``
     - The report writer's fence offers a command only after every beat of
       the burst before it is in the port, so each report command waiting in
       the eight-entry FIFO has all its beats in the 128-beat buffer. At most
       four report bursts of a frame are shorter than 64 beats (a first
       burst cut at a 4 KB page, the last records and the tail in up to two
       pieces), and the header waits for every earlier response, so no more
       than five report commands can wait at once

Measured coverage
~~~~~~~~~~~~~~~~~

``make coverage JOBS=3`` ran to the end on this build's RTL and passed, with
the testbench before its reset and header probe changes. All 123 tests of
``make test`` passed, none of them as a known issue, and each of the 120
Verilator runs (every test but the three model self-tests) wrote its counts.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
   * - ``rtl/common/``
     - 1,199 of 1,201 (99.8 %)
     - 837 of 839 (99.8 %)
   * - ``rtl/ingest/``
     - 1,829 of 1,838 (99.5 %)
     - 716 of 723 (99.0 %)
   * - ``rtl/post/``
     - 2,253 of 2,258 (99.8 %)
     - 937 of 945 (99.2 %)
   * - ``rtl/top/``
     - 920 of 920 (100.0 %)
     - 388 of 388 (100.0 %)
   * - Total
     - 6,201 of 6,217 (99.7 %)
     - 2,878 of 2,895 (99.4 %)

Of the cover points, 29 of 31 were hit, and of the covergroup bins, 145 of
156. The 13 not reached are exactly those listed under Cover points not
reached.

The 16 lines and 17 branches not reached are given below. A branch-only row
is the implied ``else`` of a line that was reached. Ten of the lines and nine
of the branches are in functions that leave through a ``return`` inside an
``if``, and Verilator 5.052 does not count such an arm even when it is taken.
A one-off probe (not part of any make target) of a function with one such arm
showed it at zero after three calls that took it. Those rows are marked as
early returns, and whether the tests reach them is not known. The reachability
of the other rows, apart from ``hr_cfar_rank.sv``, was not analysed.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Not reached
   * - ``hr_fft_stage.sv``
     - 56 to 57
     - The clamp of ``scale_saturate`` (early return)
   * - ``hr_fft_twiddle.sv``
     - 93 to 94
     - The clamp of ``round_saturate`` (early return)
   * - ``hr_aligner_builder.sv``
     - 177 to 180
     - Both context arms of ``header_distance`` and the arm after them (early returns)
   * - ``hr_aligner_builder.sv``
     - 784 to 785
     - A late context taken from ``owed_ctx_q``
   * - ``hr_aligner_port.sv``
     - 256 to 257
     - Payload beyond the ring row, which sets ``excess_q``
   * - ``hr_cube_writer_path.sv``
     - 331
     - The ``default`` item of the drain state
   * - ``hr_cube_writer_raw.sv``
     - 394 to 395
     - A zero beat dropped by ``drop_zero_q``
   * - ``hr_angle_azimuth.sv``
     - 208 (branch only)
     - A cycle with neither ``clear`` nor ``advance``
   * - ``hr_angle_correct.sv``
     - 107 to 108
     - The right shift of ``scale_part`` for a negative exponent (early return)
   * - ``hr_angle_elevation.sv``
     - 148 (branch only)
     - The feed phase without ``in_take``
   * - ``hr_angle_grid.sv``
     - 95 to 99
     - Both clamps of ``add_saturate`` (early returns)
   * - ``hr_angle_record.sv``
     - 114 to 115
     - A negative bin in ``signed_bin`` (early return)
   * - ``hr_cfar_rank.sv``
     - 36 to 37
     - An odd level width in ``count_ones``, which never occurs at ``COUNT`` 64,
       the window of both CFAR instances (mutant M65 is proved equivalent there)
   * - ``hr_report_source.sv``
     - 189 (branch only)
     - The header state without ``push_ready``

The abort covergroup names the earliest busy post unit, so an abort during
the Doppler pass counts as ``doppler`` although the report writer is busy for
the whole post stage.

The covergroups add little to the ``hr_top`` harness. Verilating it with the
coverage flags gave 79,773,297 bytes of C++, against 79,726,599 for the build
before without the covergroups (0.06 % more).

Formal proofs
-------------

``make formal`` runs every task of every ``dv/formal/*.sby`` file with SymbiYosys and prints one line per proof with its engine, its depth or
"proved by induction", and its run time. A counterexample, an error, a
time-out or an undecided proof fails the target. Each harness in
``dv/formal/`` drives the unit from free inputs under assumptions and keeps
shadow state of its own, and a cover task shows that the events the
assertions talk about are reached. The same properties run in Verilator as
concurrent assertions, which every unit test and top-level case that
contains the unit compiles: ``rtl/sva/hr_frame_seq_owner_chk.sv`` for the
sequencer, ``a_map_order``, ``a_frame_end``, ``a_map_received`` and
``a_map_deadline`` of ``rtl/sva/hr_aligner_map_chk.sv`` for the aligner's
``order``, ``received`` and ``deadline`` tasks, and the four assertions of
``rtl/sva/hr_aligner_lane_chk.sv`` for its ``lane`` task. The lane checker
compares plain and position-weighted sums of each channel's samples with
those of the fragment it came from, so a sample written into another
chirp's slot fails it. The ring task's slot rule has no exact twin: in
simulation ``a_write_open`` of ``rtl/sva/hr_aligner_chk.sv`` checks only
that a ring write goes to an open slot. The ``lane`` invariants that read
only the block's own state also run in Verilator:
``rtl/sva/hr_aligner_readout_chk.sv`` keeps the readout queue in order and
each lane on the readout's current job, and ``rtl/sva/hr_aligner_port_chk.sv``
finishes a fragment's ring writes before its end report. The ``deadline``
invariants that read only the block's own state run in Verilator as well.
``a_oldest_header``, ``a_oldest_trailer`` and ``a_end_stamp`` of
``rtl/sva/hr_aligner_port_chk.sv`` keep a port's oldest stamp at or before its
header awaiting a decision and its trailer in the mean pipeline, and its end
report on that trailer's stamp. ``rtl/sva/hr_aligner_deadline_chk.sv`` keeps
each pending header's stamp equal to its port's and its deadline equal to
that stamp plus its context's chirp timeout, and an older open chirp's
deadline no later than a younger one's of the same frame. With the header
branch of the port's oldest-stamp update removed on a copy of the tree, the
aligner unit test stops at ``a_oldest_header`` in its first frame. The
invariants that read the harness's watched fragment, checked fragment, cycle
counter or context model have no twin.

The aligner harness (``dv/formal/hr_aligner_formal.sv``) builds ``hr_aligner``
with ``NUM_MMIC`` = 2 and ``RANGE_LEN_MAX`` = 16. The ``ring`` and ``lane``
tasks run ``N`` = 8, the shortest fragment that fills a ring word, so a
fragment is ten beats (header, eight payload beats, trailer). The other tasks
do not look at the ring and run ``N`` = 2, a fragment of four beats, which
the port never writes into the ring. Both are below the descriptor's
smallest ``N`` of 16. A fragment's end report reaches the event builder
seven cycles after its trailer. The harness models the ingest contexts of the
sequencer: frame starts, trigger counts, a free buffer choice, a chirp
timeout of 1 to 31 cycles and a frame-end timeout of 1 to 63 cycles chosen
freely at each frame start, and a context that closes only after its
end-of-frame marker has left both lanes. The fragment streams are those the
ingress checkers deliver: a header, at most ``N`` payload beats and a
trailer, a good trailer only after exactly ``N`` beats, beats held until
taken, and a header offered only for an open context, below its trigger count
and above the last chirp of the same port and context. Skew between the
MMICs and lane back-pressure are free. One accepted header is picked at
will, and its payload carries 1 in bit 0 of every sample while every other
payload carries 0, so the origin of any sample in the ring or on a lane is
known from one bit. No abort is applied. The deadline compare is narrowed to
8 bits (``DEADLINE_WIDTH``), which is exact while stamps differ by less than
128 cycles. The ``deadline`` task's invariants show that they do, while the
harness's cycle counter wraps. The other tasks cut the compare.

The tasks cut what their properties do not depend on, each cut being a free
value and therefore covering more behaviour than the block has:

* ``order``, ``received`` and ``ring`` cut the builder's deadline compare
  (``close_drained`` and ``close_in_time``), so every timing of the chirp
  deadline is covered, and the lanes' side of the readout and the ring read
  data. A context then closes on the readout's frame end. ``order`` also
  leaves the ports' requests and end reports free.
* ``lane`` cuts only the deadline compare and keeps the full stimulus of
  both MMICs and frames of 2, 4 or 6 chirps. To reach a watched sample on a
  lane within its bound, ``lane_cover`` runs one frame of two chirps and
  sends fragments on MMIC 0 only, without the induction invariants.
* ``deadline`` stamps each beat with the harness cycle count at its first
  offer, as the ingress does, and passes the oldest stamp held (the beat on
  offer, or the current cycle). It cuts the lanes' side of the readout. One
  (chirp, MMIC) held over the run is checked. The task runs one frame of two
  chirps with the longest frame-end timeout, so neither a frame-end close
  nor a close forced by a chirp three places later (both outside the rule)
  can occur. The chirp timeout is free from 1 to 31 cycles.
  ``deadline_cover`` runs the same stimulus without the induction
  invariants.

The ``order``, ``received``, ``ring`` and ``lane`` tasks are proved by
k-induction (``mode prove``, ``smtbmc bitwuzla``, depth 4), and the
``deadline`` task at depth 10. A property of
this block holds for many cycles in states that can never be reached, so the
harness also asserts invariants that tie the block's state to its own shadow
state and make the properties inductive. They are checked like every other
assertion, in the base case and the induction step. ``HR_FORMAL_FRAMES``
keeps every open context in exactly one phase (the builder's current frame,
its next frame, recorded whole with its end-of-frame marker still in the
readout, or ended), keeps the frames in order from the readout's walk
through its queue to the builder, and counts the records of each frame.
``HR_FORMAL_SLOTS`` keeps the open slots in a window of at most three chirps
behind the close pointer, places every busy slot in exactly one of the
window, the readout queue, the lanes or a pending release, follows each
port's fragment from its header through the decision, the ring writes and
the chirp means to its end report, and ties the watched fragment to the
slot bits that record it. One of these invariants shows that a header never
waits at a port, because the trailer before it waits for the decision on its
own header, so a context can never close and reopen under a waiting
header. The ``ring`` task adds the slot numbering of each
context and the watched bits in each port's word buffers. The ``lane`` task
runs all of these with the lanes and the ring read data in place, and adds
invariants that follow the watched bit from the word buffers through the ring
rows, the readout queue and each lane's job, ring read, word queue and output
register:

* The ring rows of a slot whose fragment ended good, of a queued chirp, of a
  fragment whose end report is on its way and of the words already written
  from a port's word buffers carry the watched bit exactly when they belong
  to the watched (frame, chirp, MMIC).
* Every item in a lane belongs to an open frame whose end-of-frame marker
  has not left that lane, and to a chirp the readout's walk has passed. No
  item of a frame follows its end-of-frame marker, and a frame that the
  readout has ended has exactly one marker in each lane until it leaves.
* The queue holds only opened chirps and frame ends, in rising chirp order
  within a frame, each already recorded. Each lane works on the readout's
  current job, reads only the slot the readout holds, and keeps its word
  queue count equal to the reads it has reserved.
* A watched chirp recorded received is queued with its MMIC's good bit until
  the walk passes it. From then on, the watched samples that have left the
  lane plus those still in it number 32 if the chirp was recorded received
  and 0 otherwise, and no watched sample follows a later item of its frame.

The ``deadline`` task runs the frame and slot invariants with the stamps in
place and adds invariants that keep every live stamp close to the harness's
cycle counter, so that the 8-bit compares are exact although the counter
wraps:

* Only context 0 ever opens, no slot has a cut, and a busy slot never lies
  ahead of the open window. A port that holds a beat, awaits a decision or
  has an end report on its way keeps its stamps at most 8, 8 and 16 cycles
  behind the counter, and its oldest stamp at most 18 cycles behind and at
  or before each of them. A pending header's deadline is its stamp plus the
  chirp timeout. A fragment of a chirp not yet closed is still awaiting its
  decision or being written, and one of a chirp not yet open is awaiting
  its decision.
* The deadline of every open slot lies from 20 cycles behind the counter to
  one chirp timeout ahead of it, and no open chirp's deadline is earlier
  than that of the chirp at the close pointer.
* The checked chirp's deadline is never earlier than ``F(c) + TIMEOUT`` of
  the harness's first stamp, and equals it unless a header with that stamp
  is still on its way to the builder. While the chirp is open, the checked
  fragment's header and trailer stamps lie between the first stamp and the
  counter, and its good flag and trailer stamp match either the slot's
  ended, good and end-stamp bits or its port's end report on its way.

With the header branch of the port's oldest-stamp update removed on a copy
of the tree, the ``deadline`` task fails in its base case at cycle 6, on the
invariant that keeps the oldest stamp at or before a pending header.

The invariants read these internal signals, which must be checked again
after a change to the aligner:

.. list-table::
   :header-rows: 1

   * - Module
     - Signals
   * - ``hr_aligner_builder``
     - ``cur_valid_q``, ``cur_ctx_q``, ``next_valid_q``, ``next_ctx_q``,
       ``close_chirp_q``, ``close_slot_q``, ``open_count_q``,
       ``ctx_chirps_q``, ``ctx_last_q``, ``ctx_buffer_q``,
       ``builder_readout_params_q``, ``slot_open_q``, ``slot_busy_q``,
       ``slot_ctx_q``, ``seen_q``, ``ended_q``, ``good_q``, ``pend_q``,
       ``pend_ctx_q``, ``dist_q``, for the cuts ``close_drained`` and
       ``close_in_time``, and in the ``deadline`` task ``deadline_q``,
       ``cut_valid_q``, ``pend_stamp_q``, ``pend_deadline_q`` and
       ``ctx_chirp_timeout_q``
   * - ``hr_aligner_readout``
     - ``queue_q``, ``read_pointer_q``, ``write_pointer_q``, ``fill_q``,
       ``walk_valid_q``, ``walk_ctx_q``, ``walk_chirp_q``, ``frame_end_q``,
       ``end_job_q``, ``held_q``, ``held_slot_q``, ``busy_q``,
       ``readout_builder_free_q``, ``readout_builder_free_slot_q``
   * - ``hr_aligner_port``
     - ``mode_q``, ``beat_count_q``, ``excess_q``, ``frag_slot_q``,
       ``frag_log2_samples_q``, ``port_builder_request_q``,
       ``port_builder_ctx_q``, ``port_builder_chirp_q``, ``trailer_end``,
       ``mean_busy_q``, ``mean_last_q``, ``mean_slot_q``, ``mean_good_q``,
       ``port_builder_end_q``, ``port_builder_end_slot_q``,
       ``port_builder_end_good_q``, ``collect_full_q``, and in the ``ring``
       and ``lane`` tasks ``move_now``, ``collect_q``, ``hold_q``,
       ``hold_count_q``, ``hold_rx_q``, ``hold_slot_q``, and in the ``lane``
       task ``mean_rx_q``, ``hold_word_q`` and ``collect_word_q``, and in the
       ``deadline`` task ``port_builder_stamp_q``, ``port_builder_oldest_q``,
       ``mean_stamp_q``, ``port_builder_end_stamp_q`` and ``mean_idle``
   * - ``hr_aligner_lane`` (``lane`` task)
     - ``state_q``, ``job_q``, ``select_q``, ``rx_q``, ``word_q``,
       ``pending_valid_q``, ``pending_q``, ``pending_select_q``, ``fifo_q``,
       ``read_pointer_q``, ``write_pointer_q``, ``fill_q``, ``reserved_q``,
       ``position_q``
   * - ``hr_ram_sp`` of each ``hr_aligner_bank`` (``lane`` task)
     - ``storage_q``
   * - ``hr_aligner``
     - ``port_bank_write``, ``port_bank_address``, ``port_bank_data``,
       ``bank_lane_data``, and for the cuts ``port_builder_*`` and
       ``lane_readout_ready``

The ``deadline`` task also reads ``close_fire``, ``force_close``,
``frame_expired_q``, ``close_opened``, ``ended_q`` and ``close_slot_q`` of
the builder to tell the close cause.

The sequencer harness (``dv/formal/hr_frame_seq_formal.sv``) leaves every input
of ``hr_frame_seq`` free, including the descriptor words, the tag readable
bits, the end-of-frame pulses, the idle flags and the completions of post,
except that the ring producer stays within four entries of the consumer. Its
shadow owner of each buffer is stepped only by the sequencer's event pulses.
The proof also carries the abort bound of ``rtl/sva/hr_frame_seq_chk.sv``,
which ``dv/formal/abort_bound.sby`` proves on ``hr_frame_seq`` alone. That
proof reads the whole checker list, so it also proves the concurrent
ownership properties of ``rtl/sva/hr_frame_seq_owner_chk.sv`` with every
input of the sequencer free.

Three harnesses show that stall bins of ``stall_cg`` and ``c_stall_axi_r``
cannot be reached (see Cover points not reached). The read response harness
(``dv/formal/hr_mem_port_resp_formal.sv``) leaves every input of
``hr_mem_port_resp`` free, AXI R included, and assumes only that each
requester takes a beat in the cycle the port offers it. The gather harness
(``dv/formal/hr_angle_gather_formal.sv``) leaves the detections, the frame
settings, the tag readable bits, the command ready and the correction
stage free, keeps ``T`` from 1 to 12, and models the memory as a count of
beats owed: a command taken outside an abort adds its length, a beat may
come only while the count is not zero and no abort runs, the port may drop
owed beats during an abort, and an abort ends only with nothing owed. Its
invariants tie the gather's credits, its beat FIFO and that FIFO's prefetch
stage to the count, which makes the property 3-inductive. They read
``issue_q``, ``valid_s5_q``, ``beats_s5_q``, ``first_beats_s5_q``,
``second_beats_s5`` and ``credit_q`` of ``hr_angle_gather`` and the counts
and ready flags of ``hr_fifo_ram`` and its ``hr_fifo_flops`` prefetch. The
table access harness (``dv/formal/hr_table_access_formal.sv``) connects
``hr_regs``, ``hr_conditioner`` and ``hr_angle_tables`` as ``hr_top`` does
and leaves the APB, the lanes, the lookups, the sequencer inputs and the
Doppler window free. In simulation, ``a_beat_room`` of
``rtl/sva/hr_angle_chk.sv``, bound to ``hr_angle``, checks the gather's
property. The other two properties have no concurrent twin,
and the read response one cannot have one in ``hr_mem_port_chk``, because
the memory port's unit test holds read beats back on purpose.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Size
     - Method
     - Depth
     - Result
   * - Every chirp of a frame is recorded once, in order, into the
       frame's buffer and only while its context is open; the end-of-frame
       marker comes once, after the last chirp is recorded (no duplicate or
       lost record)
     - ``hr_aligner`` (task ``order``)
     - 2 MMICs, N = 2, frames of 2, 4 or 6 chirps
     - k-induction, ``smtbmc bitwuzla``
     - Unbounded (induction depth 4)
     - Proved by induction (36 s)
   * - The watched fragment is recorded at most once, and as received only
       if it was delivered whole and good
     - ``hr_aligner`` (task ``received``)
     - as above
     - k-induction, ``smtbmc bitwuzla``
     - Unbounded (induction depth 4)
     - Proved by induction (81 s)
   * - Watched samples are written only into the ring slot of their own
       chirp (sequence number modulo 3), only from their own MMIC and never
       after that chirp is recorded, so a late fragment never reaches a
       later chirp's slot
     - ``hr_aligner`` (task ``ring``)
     - 2 MMICs, N = 8, frames of 2, 4 or 6 chirps
     - k-induction, ``smtbmc bitwuzla``
     - Unbounded (induction depth 4)
     - Proved by induction (109 s)
   * - A lane sample carries the watched bit exactly when it belongs to the
       watched (frame, chirp, MMIC), appears only after that fragment was
       recorded received, and the lane passes the chirp only after all
       32 watched samples (4 RX of 8) have left it
     - ``hr_aligner`` (task ``lane``)
     - 2 MMICs, N = 8, frames of 2, 4 or 6 chirps
     - k-induction, ``smtbmc bitwuzla``
     - Unbounded (induction depth 4)
     - Proved by induction (467 s)
   * - When the checked chirp closes because its fragments ended or by its
       deadline, the checked fragment is recorded received exactly when it
       was delivered whole and good and its trailer stamp is before
       ``F(c) + TIMEOUT`` (see Chirp deadline in the interface
       specification)
     - ``hr_aligner`` (task ``deadline``)
     - 2 MMICs, N = 2, one frame of 2 chirps, chirp timeout 1 to 31,
       stamps from the cycle count
     - k-induction, ``smtbmc bitwuzla``
     - Unbounded (induction depth 10)
     - Proved by induction (348 s)
   * - Reachability of the record of a second chirp (cycle 7), a frame end
       (cycle 10) and a watched fragment recorded received (cycle 8), with
       the ports' requests and end reports free
     - ``hr_aligner`` (task ``order_cover``)
     - as ``order``
     - Cover, ``smtbmc yices``
     - up to 16 cycles
     - All reached (34 s)
   * - Reachability of a frame end (cycle 10) and a watched fragment recorded
       received (cycle 16)
     - ``hr_aligner`` (task ``received_cover``)
     - as ``received``
     - Cover, ``smtbmc yices``
     - up to 17 cycles
     - All reached (64 s)
   * - Reachability of a frame end (cycle 10), a watched ring write (cycle
       14) and a watched fragment recorded received (cycle 21)
     - ``hr_aligner`` (task ``ring_cover``)
     - as ``ring``
     - Cover, ``smtbmc yices``
     - up to 24 cycles
     - All reached (74 s)
   * - Reachability of a frame end (cycle 10), a watched fragment recorded
       received (cycle 21) and a watched sample on lane 0 (cycle 25)
     - ``hr_aligner`` (task ``lane_cover``)
     - as ``lane``
     - Cover, ``smtbmc yices``
     - up to 28 cycles
     - All reached (132 s)
   * - Reachability of a frame end (cycle 13), a delivered checked fragment
       recorded missing (cycle 10), a received watched fragment (cycle 17),
       and a chirp closed by its deadline with the checked fragment
       received (cycle 17)
     - ``hr_aligner`` (task ``deadline_cover``)
     - as ``deadline``, without the induction invariants
     - Cover, ``smtbmc yices``
     - up to 18 cycles
     - All reached (71 s)
   * - Each cube buffer has exactly one owner, the one its events name;
       ingest and post never hold the same buffer; a buffer is taken only at
       an accepted ``frame_start``, passes to post only with its tag closed
       with a zero count, its frame ended and post free, and leaves post
       only after the Doppler completion, the header response and every
       group tag of its frame, or at the end of an abort
     - ``hr_frame_seq`` (task ``prove``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction (46 s)
   * - An abort never runs on for more than 3 consecutive cycles in which
       the memory port and the units are idle (``a_abort_bound``)
     - ``hr_frame_seq`` (task ``prove``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction (same run as above)
   * - The abort bound and the ownership properties of
       ``hr_frame_seq_owner_chk``
     - ``hr_frame_seq`` (``dv/formal/abort_bound.sby``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction (39 s)
   * - Reachability of a frame done, a clean abort with both buffers
       free, and one buffer in post with the other in ingest
     - ``hr_frame_seq`` (task ``cover``)
     - Full build
     - Cover, ``smtbmc boolector``
     - up to 24 cycles
     - All reached (78 s)
   * - ``m_axi_rready`` is high from the second cycle after reset when
       each requester takes every beat it is offered
     - ``hr_mem_port_resp`` (``dv/formal/hr_mem_port_resp.sby``, task
       ``prove``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction (6 s)
   * - Reachability of a beat delivered to each requester and a beat
       dropped during an abort
     - ``hr_mem_port_resp`` (task ``cover``)
     - Full build
     - Cover, ``smtbmc boolector``
     - up to 12 cycles
     - All reached (7 s)
   * - The gather takes every read beat that the port offers
     - ``hr_angle_gather`` (``dv/formal/hr_angle_gather.sby``, task
       ``prove``)
     - Full build
     - k-induction, ``smtbmc yices``
     - Unbounded (induction depth 3)
     - Proved by induction (17 s)
   * - Reachability of a beat taken and of the second read of a detection
       split at a 4 KB page
     - ``hr_angle_gather`` (task ``cover``)
     - Full build
     - Cover, ``smtbmc boolector``
     - up to 16 cycles
     - All reached (13 s)
   * - Every request to the range window, RX calibration, virtual-array
       calibration and antenna tables is taken in the cycle it is made
     - ``hr_regs``, ``hr_conditioner`` and ``hr_angle_tables``
       (``dv/formal/hr_table_access.sby``, task ``prove``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction (121 s)
   * - Reachability of a read and a write of each of the four tables, and
       of a request three cycles after the one before
     - As above (task ``cover``)
     - Full build
     - Cover, ``smtbmc yices``
     - up to 12 cycles
     - All reached (141 s). The request after a take comes at cycle 5, three
       cycles after the first at cycle 2

The run times above were measured with ``nice make formal`` on the 8-core
build machine while it carried other jobs, at a load average of about 20 to
25, and each proof runs on one core. The ``lane`` induction was timed on its
own with ``sby`` at the same load. ``make formal`` gives every proof 3,000 s
(``FORMAL_TIMEOUT``), because a proof's run time grows steeply with the
machine's load. The ``deadline`` and ``deadline_cover`` rows were measured
with ``sby``, one task at a time, at a load average of about 20. The
requirements ask for
unbounded proofs of aligner no loss and no duplication. The record order,
the received rule, the ring slot rule, the lane readout and the chirp
deadline are proved unbounded, each at the sizes of its task:

* The ``lane`` induction was first closed with one frame of two chirps and
  fragments on MMIC 0 only (314 s), the stimulus of the earlier bounded
  task, and then with the full stimulus, which ``make formal`` runs. IC3 (``abc pdr``) ran 14 minutes on the harness without
  the lane invariants, reached frame 12 and was stopped, and ``abc bmc3``
  had spent 228 s of solver time by cycle 30, 90 s of it on the last cycle,
  so a bound that lets a whole chirp of 32 samples pass a lane (about 60
  cycles) was out of reach.
* The ``deadline`` induction runs at depth 10, and smaller depths were
  not tried. It covers one frame of two chirps in context 0, so a close by a later
  chirp and frames in both contexts are outside it. The harness's 8-bit
  cycle counter wraps freely, and the invariants keep every live stamp
  within 51 cycles of it. IC3 was not tried again.

The table below gives the run time of every aligner proof before and after
the ``deadline`` task moved to k-induction, each measured with ``sby`` one
task at a time at a load average of about 10 to 23. Only ``deadline`` and
``deadline_cover`` changed, so the other rows differ by the load alone. The
proofs of the other harnesses were not run again.

.. list-table::
   :header-rows: 1

   * - Proof
     - Before
     - After
   * - ``hr_aligner/order``
     - 32 s
     - 48 s
   * - ``hr_aligner/order_cover``
     - 37 s
     - 46 s
   * - ``hr_aligner/received``
     - 95 s
     - 92 s
   * - ``hr_aligner/received_cover``
     - 105 s
     - 58 s
   * - ``hr_aligner/ring``
     - 263 s
     - 130 s
   * - ``hr_aligner/ring_cover``
     - 156 s
     - 101 s
   * - ``hr_aligner/lane``
     - 1,274 s
     - 829 s
   * - ``hr_aligner/lane_cover``
     - 190 s
     - 159 s
   * - ``hr_aligner/deadline``
     - 158 s (BMC, 18 cycles, ``abc bmc3``)
     - 348 s (k-induction, depth 10, ``smtbmc bitwuzla``)
   * - ``hr_aligner/deadline_cover``
     - 89 s
     - 71 s

With ``N`` = 2 a fragment's trailer is taken at cycle 6 at the earliest and
its record is written at cycle 16. The induction did not close at depth 3 for
``ring`` nor at depth 2 for ``received``. On an earlier version of the
invariants, ``smtbmc yices`` took 296 s (``received``) and 409 s (``ring``)
against 75 s and 112 s for ``smtbmc bitwuzla``, while the earlier ``lane``
BMC ran slower with bitwuzla and its cover slower with boolector. IC3
(``abc pdr``) stopped without a result after 200 s to 400 s on the earlier
harness without the invariants and was not tried again for these three
tasks. The cover tasks were not changed. ``ring_cover`` once took 695 s on a
loaded machine and took 93 s and 74 s in the two runs above.

Frames of 2, 4 and 6 chirps are shorter than the descriptor allows (``D``
of at least 16). The event builder uses the chirp count only to find the
frame's last chirp and the place of the next frame's chirps in the sequence,
and frames of 2, 4 and 6 chirps start the next frame in each of the three
ring slots.

Netlist checks
--------------

Two checks run on the netlist that ``make synth SYN_TOP=<unit>`` writes for
one unit or for a small build of ``hr_top``, and a third times the whole
block from the netlists of its units.
None is part of CI, and the README gives their last results.

``make gate SYN_TOP=<unit>`` builds the unit test of the range FFT, the cube
writer or the angle engine with Verilator on the unit's netlist and the
macro models of the RAM test, and runs it with the same checks against the
model as the RTL test. Yosys first flattens the netlist onto its own gates,
taking each cell's function from the platform's Liberty files, because
Verilator did not finish reading 184,000 cells built from the platform's
Verilog cell models. The netlist has the
unit's default parameters, so only the test variant with the same parameters
runs.

``make reset-x SYN_TOP=<unit>`` runs ``dv/gate/tb_reset_x.sv`` in Icarus
Verilog on the netlist with the platform's cell models, in which every flop
starts unknown, and the same macro models. Yosys lists the netlist's ports
and ``scripts/gate_ports.py`` writes the instance and one check per output.
Every input is held low through 16 cycles of reset and after it. The
control outputs are every one-bit output and every output whose name ends in
``valid``, ``ready``, ``pulse``, ``irq_set`` or ``counter_step`` (the last
two are the interrupt and counter strobes of ``hr_top_events``). Each must
be known in each of the 32 cycles after reset. The run names every one that
is not and fails, and it
also fails when the unit has no control output. The other outputs are taken
as data, address and count buses. The run names those with unknown bits and
counts the bits, but they do not fail it, so a multi-bit control field (a
state or an owner carried in a bus) is not checked by this target.

``hr_top`` can be synthesized at smaller sizes for the netlist checks.
``make synth SYN_TOP=hr_top SYN_BUILD=small`` synthesizes it at the sizes
below under ``build/syn_small``, and ``make reset-x`` and ``make gate`` take
that netlist when you give them the same ``SYN_BUILD=small``. The sizes are
those of the ``smoke`` case, except that ``DOPPLER_LEN_MAX`` is 32, because
``hr_doppler_reader`` does not elaborate at 16 (its burst counter has no
bits). Most of the logic does not shrink with these sizes, so the small
build is still too large for a Verilator model or an Icarus run of the whole
netlist here (see the README for its size and what was run).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Reduced build
     - Small build
   * - ``RANGE_LEN_MAX``
     - 1,024
     - 256
     - 64
   * - ``KEPT_BINS_MAX``
     - 512
     - 128
     - 32
   * - ``DOPPLER_LEN_MAX``
     - 256
     - 64
     - 32
   * - ``TX_MAX``
     - 12
     - 4
     - 2
   * - ``AZIMUTH_LEN_MAX``
     - 128
     - 64
     - 16
   * - ``MAP_CELLS_MAX``
     - 65,536
     - 8,192
     - 512
   * - ``LIST_RECORDS_MAX``
     - 4,096
     - 1,024
     - 256

``make gate SYN_TOP=hr_top SYN_BUILD=small`` runs one top-level case,
``GATE_CASE`` (``smoke`` by default), with the top-level testbench on that
netlist, flattened onto the Liberty cell functions as for a unit. The scenes,
the model and every comparison are those of ``make test``. The bound
checkers and cover points of ``rtl/sva`` are not built, because the signals
they watch are not in a netlist, so the run checks only what the testbench
sees at the ports and in its memory model. ``GATE_FROM=rtl`` builds the same
harness from the RTL at the same sizes, also without the checkers, so that
you can compare a failing netlist run with the RTL.

``GATE_TOP_UNITS`` runs the same case on part of the netlist. It names
instances of ``hr_top`` (``u_regs``, ``u_doppler``, or a path such as
``u_angle.u_search``) whose kept modules ``scripts/gate_units.py`` cuts from
the hierarchical netlist and flattens one by one. The RTL files of those
modules are left out of the file list, and the rest of ``hr_top`` is built
from the RTL at the same sizes. A module must have one instance only,
because every instance of it binds to the netlist of the one named, and the
script refuses one with other kept instances. A module with an unpacked
array port cannot be named either, because its netlist has a flat vector in
its place and Verilator refuses the connection (``hr_cfar_engine``,
``hr_cfar_emit``, ``hr_angle_azimuth``, ``hr_angle_grid``,
``hr_angle_profile`` and ``hr_angle_elevation`` have one). Synthesis
dissolved the top modules of the aligner, the conditioner, the memory port
and the angle engine into ``hr_top``, so only their kept sub-units can be
named. The four ingress checkers share one module, and so do the two
conditioner lanes, so none of them can be named.
For example::

   make gate SYN_TOP=hr_top SYN_BUILD=small GATE_TOP_UNITS="u_regs u_report"

``make hier-timing`` times ``hr_top`` at the slow corner from its units. The
full build is too large to buffer in one OpenROAD run, and a unit timed alone
sees a third of the period outside each port, so a path that leaves one unit
late and enters the next late is timed nowhere else. The target first
synthesizes ``hr_top`` with every unit as a black box, which leaves the
top-level glue. Each unit instance is then synthesized alone with the
parameters that ``hr_top`` gives it and timed by ``syn/timing.tcl``, which
buffers its ports and its nets and writes it out as a timing model with
``write_timing_model``. Last, ``syn/hier_timing.tcl`` times the glue in sta
with the models in place of the units. Every path between units is timed
with the real drive and load on both sides, including the paths from an
input to an output of a unit (the aligner's ``frag_beat`` to ``frag_ready``
is one). Paths from reset are left out, as in the unit runs.

The target prints the worst and total negative slack, the number of failing
endpoints, the 20 worst endpoints with their start points, and a table with
each unit's slack alone, the worst top-level path through it, its run time
and peak memory, and the commit its netlist was synthesized from (marked
``+modified`` when its sources differed from that commit).

It also lists every path that runs from one unit's logic into another's with
no register between. With each model, ``syn/timing.tcl`` writes a port list
(``<model>.ports``) that follows each port through buffers and inverters to
the first cell on the unit's own side and marks the port as logic, register,
wire, constant, through (a wire to a port of the other direction) or open.
Every pair of a logic output and a logic input that it reaches, through glue
logic or through another model's input-to-output arc, is timed on its own.
The pairs are written to ``build/hier/reports/hier_crossings.txt`` and the
worst bit of each pair of buses to ``hier_crossing_buses.txt``. A crossing
does not fail the run by itself, only by negative slack. A model has no registers of its own, so a path that
starts at a model's output pin starts at a register inside that unit, and a
path that ends at a model's input pin ends at one. The full paths are
written to ``build/hier/reports/hier_paths.txt``. It fails on negative slack, on a
missing model, and on a unit left out with ``HIER_ABSENT``, whose paths are
then not timed. A unit is synthesized again only when its own sources or the
flow settings change, and its model is written again when the timing script
changes. The units run one at a time. ``HIER_LAST`` names the instances that
run after all others (by default the range FFT, the Doppler engine and the
angle engine), ``HIER_ONLY`` limits a run to the instances it names, and
``HIER_SETTINGS`` adds flow settings to one instance, for example
``HIER_SETTINGS=u_doppler:HR_BUFFERING=design``. ``make hier-top`` runs the
last step alone on the glue and models as they stand, without synthesizing
the glue again or checking the models against the sources, so you can time
models that are older than the checked-out RTL. The commit column then tells
which RTL each one was built from.

You can run the reset check on a netlist written by ``make hier-timing`` by
naming it, for example ``make reset-x SYN_TOP=hr_aligner
RESET_X_NETLIST=build/hier/hr_model_u_aligner/results/asap7/hr_aligner/base/1_2_yosys.v``. A unit cut from
the ``hr_top`` netlist is named the same way, with its own module name as
``SYN_TOP`` and its piece before flattening as the netlist. ``make gate``
leaves the pieces in ``build/gate/<run>/units/<instance>.v``, and
``scripts/gate_units.py --cut-only`` writes them without flattening, for a
unit that cannot run in the RTL of ``hr_top``, for example::

   python3 scripts/gate_units.py u_angle.u_profile --cut-only \
     --netlist build/syn_small/results/asap7/hr_top/base/1_2_yosys.v \
     --out build/cut --rtl-list rtl/hr.f
   make reset-x SYN_TOP=hr_angle_profile RESET_X_NETLIST=build/cut/u_angle.u_profile.v
