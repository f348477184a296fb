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
   * - ``crc32``, ``log2``, ``div``, ``round_sat``
     - Arithmetic library
     - Against independent references written in the test: a bitwise CRC,
       the log2 formula (exhaustive below 2**16 and random), C++ division,
       convergent rounding
   * - ``fifo``, ``skid``, ``ram``, ``reset_sync``
     - Storage library
     - Random traffic against a queue model, both FIFO storage styles, full
       and empty, reset in mid-traffic, RAM shapes with the macro tiling
   * - ``ingress``
     - ``hr_ingress``
     - Every header error alone (including a chirp index at the trigger
       count), late, duplicate and gap fragments, CRC and length faults,
       skid-full behaviour, discard, reset in mid-fragment, a beat in the
       first cycle after reset, header stamps, the CRC-error log across its
       wrap, the frame each event is charged to and the skid high-water mark
   * - ``aligner``
     - ``hr_aligner``
     - Skewed ports, a stalled MMIC past the timeout, a gap, late and
       duplicate fragments, a fragment needing an open slot, back-to-back
       frames with ``frame_start`` before the last trailer, triggers that stop
       early, one MMIC dead for a frame with the skids never full, skew
       histograms and arrival-time logs at seven ``SKEW_SHIFT`` values with
       offsets across the stamp wrap, at the edge of the last bin and past
       the 16-bit log field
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
     - Both paths at 16 to 1,024 points, schedules, gaps and output stalls
   * - ``ingest_chain``
     - Conditioner, range FFT and cube writer
     - DRAM image bit-exact over eleven frames of two contexts, skipped
       channels writing nothing, tag close after the last row command
   * - ``cube_writer``
     - ``hr_cube_writer`` (raw capture)
     - Raw region bit-exact against an image built from the samples sent, at
       N of 16 to 1,024, with zero rows for missing MMICs and empty chirps,
       16 captures at full lane rate without loss, two frames overlapping,
       truncation under memory stalls matching ``RAW_STATUS`` and the
       header bit, the raw tag closed per frame, an abort in mid-capture, a
       flush with cube rows and cut channels held, idle lanes after it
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
       antenna table, two channels on one grid point, cycles per detection.
       Block exponents at both ends (a largest part of 32,767, -32,768,
       16,384, 16,383, -16,384 and 1, parts of only 0 and -1, all zeros,
       every part at full scale), and saturation events per frame equal to
       the model's, with every event of a detection out before its last
       record
   * - ``report``
     - ``hr_report``
     - Capacity below the record count with two-peak detections, 4 KB
       splits, header last and only after every other response, statistics
       block words from the event collector and the writer's own words
   * - ``mem_port``
     - ``hr_mem_port``
     - Random bursts of every requester, tag counts and readable bits,
       ingest share and reserved slots, error routing, reset in mid-traffic
   * - ``regs``, ``frame_seq``
     - ``hr_regs``, ``hr_frame_seq``
     - Register access types and ``pslverr`` cases, descriptor limits, ring
       and repeat rule, buffer ownership, skipped frames, abort, every log,
       histogram, pointer and high-water word read through its window

Top-level cases
---------------

The cases of ``dv/top/README.rst`` (smoke, backpressure, review-1 to
review-4, review-8, ingress-faults, mem-error, adc-interference,
raw-capture, raw-full, raw-stress, raw-frames, skew, skid-full,
range-saturation and latency)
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

The full-size cases run the same checks at the product's sizes. In
``make test`` they run in short forms: ``full-array-short`` (12 TX, 192
channels, a 128-point azimuth grid, a 16-row antenna table with two channels
on one grid point and a detection in every range group), ``full-range``
(1,024-sample chirps, 512 kept bins), ``full-doppler`` (D = 256),
``full-list`` (a list filled to its 4,096 records with records dropped),
``full-steady-short`` (three frames back to back at full duty, none skipped)
and ``sustained-short``. The long forms have their own targets:
``make full`` runs ``full-array`` (N = K = 512, D = 64, a 25 MB cube) and
``full-steady`` (four frames of 1,024 chirps of 256 samples at D = 256, back
to back at full duty).

The control cases run the same checks and also read back the statistics
block of every frame and the counters:

.. list-table::
   :header-rows: 1

   * - Cases
     - What must hold
   * - ``abort-ingest``, ``abort-post``, ``abort-overlap``
     - ``ABORT_DONE`` within the specified bound after the last response, no
       request issued after the abort begins, both buffers free, ring empty,
       no frame-done interrupt, a second abort write and a ``frame_start``
       without effect, an error response during the abort counted but
       raising no status bit, then a clean frame bit-exact
   * - ``reset-traffic``
     - After a reset with reads outstanding, a W burst half sent and
       fragments in flight, and accesses on every interface in the first
       cycle after reset: the reset values, the release timing of
       ``tready`` and ``pready``, and the next frame bit-exact
   * - ``chirp-gap``, ``stalled-mmic``, ``desc-change``, ``list-overflow``,
       ``write-error``
     - The corner cases of the requirements except the ADC saturation and
       interference burst, against the model
   * - ``seq-regs``
     - Skipped and refused frames, the repeat rule, bank locks, ``pslverr``
       cases, interrupt enables and W1C
   * - ``random``
     - Five frames with random link faults, backpressure, reordering, errors
       and descriptor changes on fixed seeds
   * - ``reduced``
     - The reduced build refuses every descriptor past its limits and runs a
       frame at its largest N, K, T, A and C

Targets
-------

Each target of the requirements has its own make target, which prints its
figures as it runs. ``dv/top/README.rst`` gives the method of each. The
fixed-point side of the accuracy and detection runs is the bit-exact C++
model, not the design. The top-level cases check that the design matches
the model bit for bit, and ``accuracy-rtl`` runs the first accuracy scene
through the design.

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
     - 48 targets from 10 to 60 dB in eight scenes of three noise
       realizations, the bit-exact model against a float64 chain written
       from the processing steps, and one scene through the design. The
       descriptor's shifts bring the 60 dB target near full scale in the
       Doppler output and the angle engine (``DOPPLER_SHIFT`` 0,
       ``AZ_SHIFT`` 3, ``EL_SHIFT`` 2)
   * - Detection
     - ``make detection``
     - 750 targets at 15 dB range-Doppler SNR per channel in 25 scenes
       through the model, every miss printed

Coverage
--------

``make coverage`` builds every unit test variant and the top-level cases of
``make test`` again in ``build/coverage`` with Verilator line and user
coverage, runs them, merges their counts with ``verilator_coverage`` and
prints the line and branch figures of every file and folder under ``rtl/``.
A branch is an ``if`` or ``else`` arm, an ``else if`` arm, a ``case`` item or
an arm of a ``?:`` operator in a procedural block. Verilator counts no
continuous assignment, so a file made only of instances and assignments has no
counts. Counts from every build and instance of a module add up, so a line
counts as hit when any test reaches it. The target fails when either total is below
90 %, when a cover point below is missed, when a run wrote no counts, when an
exclusion matches nothing or when a file of ``rtl/hr.f`` has no counts and no
exclusion.

The exclusions, each with its reason, are listed in
``dv/coverage_exclusions.txt``. The bound checkers in ``rtl/sva/`` are
verification code and are left out of the figures. Their cover points are
counted on their own.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in the cover checkers of
``rtl/sva/``, bound by ``rtl/sva/hr_cover_bind.sv``.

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
     - An opened chirp closed by its chirp timer, with fragments missing
   * - ``c_frame_end_close``
     - ``hr_aligner_builder_cover``
     - A chirp closed by the frame-end timer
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

Measured coverage
~~~~~~~~~~~~~~~~~

These figures were measured by ``make coverage`` (``JOBS=6``, 1,006 s on 8
cores), after the exclusions. That run's 72 test runs passed, and the target
then stopped because the reduced ``hr_top`` harness was built without the
coverage flags. The harness rule was corrected, the ``reduced`` case was run
again in the same build folder, and ``scripts/coverage.py`` was run on all 73
count files. Every total meets the 90 % target and every cover point was hit.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
   * - ``rtl/common/``
     - 850 of 853 (99.6 %)
     - 530 of 533 (99.4 %)
   * - ``rtl/ingest/``
     - 1,660 of 1,668 (99.5 %)
     - 643 of 651 (98.8 %)
   * - ``rtl/post/``
     - 2,071 of 2,075 (99.8 %)
     - 854 of 861 (99.2 %)
   * - ``rtl/top/``
     - 886 of 887 (99.9 %)
     - 386 of 387 (99.7 %)
   * - Total
     - 5,467 of 5,483 (99.7 %)
     - 2,413 of 2,432 (99.2 %)

The least covered file is ``hr_top_events.sv`` with 78 of 79 branches. The
cover point ``c_tag_readable_at_close`` is reached only by ``review-8``, in
which the cut frame's last rows have their responses long before the
end-of-frame marker closes the buffer's tag.

Formal proofs
-------------

``make formal`` runs every task of every ``dv/formal/*.sby`` file with SymbiYosys and prints one line per proof with its engine, its depth or
"proved by induction", and its run time. A counterexample, an error, a
time-out or an undecided proof fails the target. Each harness in
``dv/formal/`` drives the unit from free inputs under assumptions and keeps
shadow state of its own, and a cover task shows that the events the
assertions talk about are reached. The same properties run in Verilator as
concurrent assertions in ``rtl/sva/hr_aligner_map_chk.sv`` and
``rtl/sva/hr_frame_seq_owner_chk.sv``, which every unit test and top-level
case that contains the unit compiles.

The aligner harness (``dv/formal/hr_aligner_formal.sv``) builds ``hr_aligner``
with ``NUM_MMIC`` = 2 and ``RANGE_LEN_MAX`` = 16, the shortest chirps the
descriptor allows. It models the ingest contexts of the sequencer: frame
starts, trigger counts, a free buffer choice, chirp timeouts of 0 to 31
cycles and frame-end timeouts of 0 to 63 cycles, and a context closes only
after its end-of-frame marker has left both lanes. The fragment streams are
those the ingress checkers deliver: a header, at most ``N`` payload beats
and a trailer, a good trailer only after exactly ``N`` beats, beats held
until taken, and a header offered only for an open context, below its
trigger count and above the last chirp of the same port and context. Skew
between the MMICs and lane back-pressure are unbounded. One (chirp, MMIC)
is watched through free inputs held constant, so the shadow counters cover
every (chirp, MMIC) at once. Every payload sample carries the MMIC, context,
frame parity and chirp of its fragment in its low bits. No abort is
applied.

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
       marker comes once, after the last chirp is recorded; the watched
       (chirp, MMIC) is recorded exactly once by the end of its frame, as
       received only if its fragment was delivered whole and good, and as
       received if it was delivered at least 9 cycles before the close
     - ``hr_aligner`` (task ``map``)
     - 2 MMICs, N = 16, frames of 2, 4 or 6 chirps
     - BMC, ``abc bmc3``
     - 24 cycles
     - Pass
   * - Each fragment's samples are written into the ring slot of its own
       chirp (sequence number modulo 3), for its own frame and MMIC, and
       never after that chirp is recorded
     - ``hr_aligner`` (task ``ring``)
     - as above
     - BMC, ``abc bmc3``
     - 21 cycles
     - Pass
   * - Reachability of a frame end, a received fragment and a ring write
       of MMIC 1
     - ``hr_aligner`` (task ``cover``)
     - as above
     - Cover, ``smtbmc yices``
     - up to 40 cycles
     - All reached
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
     - Proved by induction
   * - An abort never runs on for more than 3 consecutive cycles in which
       the memory port and the units are idle (``a_abort_bound``)
     - ``hr_frame_seq`` (task ``prove``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction
   * - The abort bound and the ownership properties of
       ``hr_frame_seq_owner_chk``
     - ``hr_frame_seq`` (``dv/formal/abort_bound.sby``)
     - Full build
     - IC3, ``abc pdr``
     - Unbounded
     - Proved by induction
   * - Reachability of a frame done, a clean abort with both buffers
       free, and one buffer in post with the other in ingest
     - ``hr_frame_seq`` (task ``cover``)
     - Full build
     - Cover, ``smtbmc boolector``
     - up to 24 cycles
     - All reached

The aligner proofs are bounded, and the bound leaves much out. A fragment
takes 18 cycles at the aligner, so no good fragment reaches the close of its
chirp within 24 cycles. The bound therefore checks the order of the map
writes, the frame ends (the first is reached at cycle 10) and the missing
side of the watched fragment, but not its received side, which the cover
task first reaches at cycle 29. The readout side, that the lanes carry each
sample under the chirp of its fragment, is not proved, because no sample
reaches a lane within a depth that runs in five minutes. Frames of 2, 4 and
6 chirps are shorter than the descriptor allows (``D`` of at least 16), so
that frame ends fall inside the bound. The event builder uses the chirp
count only to find the frame's last chirp and the place of the next frame's
chirps in the sequence, and frames of 2, 4 and 6 chirps start the next frame
in each of the three ring slots. An unbounded proof of the map properties with
``abc pdr`` was stopped after 11 minutes without a result.
