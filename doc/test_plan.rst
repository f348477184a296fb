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
     - Skewed ports, a stalled MMIC past the timeout, trailers accepted one
       cycle before the chirp deadline, at it and one cycle after on each
       MMIC, a gap, late and duplicate fragments, a fragment needing an open
       slot, back-to-back
       frames with ``frame_start`` before the last trailer, a header of one
       frame taken in the cycle the next frame opens, triggers that stop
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
       complete, an abort in mid-capture, a flush with cube rows and cut
       channels held, idle lanes after it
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
   * - ``random``, ``random-1`` to ``random-3``, ``random-31``
     - Five frames with random link faults, backpressure, reordering, errors
       and descriptor changes. ``random`` keeps its three original seeds, and
       ``random-<seed>`` draws everything from its own seed. ``make random
       SEEDS=N`` runs seeds 1 to N. Seed 31 fails and is a known issue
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
     - 48 targets from 10 to 60 dB integrated SNR in eight scenes of three
       noise realizations, at input noise of 4, 16 and 64 LSB with one
       descriptor and one set of tables. The bit-exact model runs against a
       float64 chain written from the processing steps, and one scene of
       each noise level runs through the design. The run fails when a
       target is outside either limit or when the float noise floor spans
       less than 24 dB over the levels
   * - Detection
     - ``make detection``
     - 750 targets at 15 dB integrated SNR in 25 scenes through the model,
       every miss printed, 25 noise-only frames with the same descriptor
       for the false alarms per frame and per cell, and the first scene
       through the design

Coverage
--------

``make coverage`` builds every unit test variant and the top-level cases of
``make test`` again in ``build/coverage`` with Verilator line and user
coverage, runs them, merges their counts with ``verilator_coverage`` and
prints the line and branch figures of every file and folder under ``rtl/``.
It then prints every cover point and covergroup bin with its count.
A branch is an ``if`` or ``else`` arm, an ``else if`` arm, a ``case`` item or
an arm of a ``?:`` operator in a procedural block. Verilator counts no
continuous assignment, so a file made only of instances and assignments has no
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
   * - ``write_response_cg.response.decerr``
     - No top-level case answers with DECERR. The memory model of the
       ``mem_port`` unit test does, but ``hr_top_cover`` is not bound there
   * - ``write_response_cg.requester_x_response.cube_x_decerr``
     - As ``write_response_cg.response.decerr``
   * - ``write_response_cg.requester_x_response.raw_x_decerr``
     - As ``write_response_cg.response.decerr``
   * - ``write_response_cg.requester_x_response.doppler_x_decerr``
     - As ``write_response_cg.response.decerr``
   * - ``write_response_cg.requester_x_response.report_x_decerr``
     - As ``write_response_cg.response.decerr``
   * - ``read_response_cg.response.decerr``
     - As ``write_response_cg.response.decerr``, for read beats
   * - ``read_response_cg.requester_x_response.doppler_x_decerr``
     - As ``read_response_cg.response.decerr``
   * - ``read_response_cg.requester_x_response.angle_x_decerr``
     - As ``read_response_cg.response.decerr``
   * - ``write_response_cg.requester_x_response.raw_x_slverr``
     - No top-level case answers a raw-capture write with an error
   * - ``write_response_cg.requester_x_response.report_x_slverr``
     - No top-level case answers a write of the report writer with an error.
       The error cases answer cube rows, Doppler output blocks, tile reads
       and gathers
   * - ``descriptor_cg.samples_x_kept.min_x_mid``
     - ``K`` must not exceed ``N``, so ``N`` of 16 allows only ``K`` of 16
   * - ``descriptor_cg.samples_x_kept.min_x_max``
     - As ``descriptor_cg.samples_x_kept.min_x_mid``
   * - ``descriptor_cg.tx_x_doppler.max_x_max``
     - ``T D`` must not exceed 1,024, which forbids ``T`` of 12 with ``D`` of
       256 in the full build. The reduced build allows 4 with 64, but its only
       case (``reduced``) has ``D`` of 16
   * - ``descriptor_cg.kept_x_doppler.max_x_max``
     - ``K D`` must not exceed ``MAP_CELLS_MAX``, which forbids ``K`` of 512
       with ``D`` of 256 in the full build. The reduced build allows 128 with
       64, but its only case has ``D`` of 16

Measured coverage
~~~~~~~~~~~~~~~~~

``make coverage JOBS=2`` was started twice on this build and stopped both
times, because on the loaded machine it could not finish in the time
available. The second run had built 28 of the 39 unit test variants when it
was stopped. Its remaining work was then run as make targets in the same
folder with the target's coverage flags: the two ``hr_top`` harnesses, 18 of
the 44 top-level cases of ``make test`` and the 28 unit test variants that
were built. ``scripts/coverage.py`` was run on their 46 count files, and every
one of these runs passed. The counted top-level cases are ``abort-ingest``,
``abort-overlap``, ``abort-post``, ``adc-interference``, ``backpressure``,
``chirp-gap``, ``desc-change``, ``ingress-faults``, ``list-overflow``,
``mem-error``, ``raw-full``, ``raw-stress``, ``review-1``, ``seq-regs``,
``skid-full``, ``smoke``, ``stalled-mmic`` and ``write-error``. The unit tests
of ``ingest_chain``, ``range_fft``, ``regs``, ``report``, ``reset_sync``,
``round_sat`` and ``skid`` were not run. The figures below are therefore
those of the counted runs alone, and the other runs can only add to them.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
   * - ``rtl/common/``
     - 889 of 908 (97.9 %)
     - 551 of 555 (99.3 %)
   * - ``rtl/ingest/``
     - 1,705 of 1,713 (99.5 %)
     - 667 of 675 (98.8 %)
   * - ``rtl/post/``
     - 2,188 of 2,194 (99.7 %)
     - 892 of 902 (98.9 %)
   * - ``rtl/top/``
     - 889 of 897 (99.1 %)
     - 376 of 383 (98.2 %)
   * - Total
     - 5,671 of 5,712 (99.3 %)
     - 2,486 of 2,515 (98.8 %)

Of the cover points, 26 of 30 were hit, and of the covergroup bins,
81 of 156. The points and bins on the list above were not hit. The counted cases
also missed the points and bins below, which are not on that list, because
the cases not counted may reach them. ``make coverage`` fails on each of them
that a complete run still misses.

.. list-table::
   :header-rows: 1

   * - Checker or covergroup
     - Missed points and bins
   * - ``hr_top_cover`` and unit checkers
     - ``c_stall_angle_report``, ``c_stall_axi_r``, ``c_stall_cfar_angle``
   * - ``abort_cg``
     - ``ingest_x_post.closed_x_angle``, ``ingest_x_post.closed_x_cfar``, ``ingest_x_post.closed_x_doppler``, ``ingest_x_post.closed_x_wait_responses``, ``ingest_x_post.open_x_angle``, ``ingest_x_post.open_x_cfar``, ``ingest_x_post.open_x_doppler``, ``ingest_x_post.open_x_wait_responses``, ``post.angle``, ``post.cfar``, ``post.doppler``, ``post.wait_responses``
   * - ``descriptor_cg``
     - ``antenna_rows.max``, ``azimuth.max``, ``azimuth.mid``, ``doppler.max``, ``kept.max``, ``kept.min``, ``kept_x_doppler.max_x_mid``, ``kept_x_doppler.max_x_min``, ``kept_x_doppler.mid_x_max``, ``kept_x_doppler.min_x_max``, ``kept_x_doppler.min_x_mid``, ``kept_x_doppler.min_x_min``, ``samples.max``, ``samples.min``, ``samples_x_kept.max_x_max``, ``samples_x_kept.max_x_mid``, ``samples_x_kept.max_x_min``, ``samples_x_kept.mid_x_max``, ``samples_x_kept.mid_x_min``, ``samples_x_kept.min_x_min``, ``tx.max``, ``tx_x_doppler.max_x_mid``, ``tx_x_doppler.max_x_min``, ``tx_x_doppler.mid_x_max``, ``tx_x_doppler.min_x_max``
   * - ``ingress_error_cg``
     - ``port_x_kind.mmic_0_x_bad_header``, ``port_x_kind.mmic_0_x_late``, ``port_x_kind.mmic_0_x_late_duplicate``, ``port_x_kind.mmic_1_x_crc``, ``port_x_kind.mmic_1_x_late_duplicate``, ``port_x_kind.mmic_1_x_length``, ``port_x_kind.mmic_2_x_bad_header``, ``port_x_kind.mmic_2_x_late``, ``port_x_kind.mmic_3_x_crc``, ``port_x_kind.mmic_3_x_late_duplicate``, ``port_x_kind.mmic_3_x_length``
   * - ``stall_cg``
     - ``read_beat.angle``, ``read_beat.doppler``, ``read_command.angle``, ``table_request.antenna``, ``table_request.doppler_window``, ``table_request.range_window``, ``table_request.rx_calibration``, ``table_request.va_calibration``, ``write_beat.cube``, ``write_beat.raw``, ``write_beat.report``, ``write_command.doppler``, ``write_command.report``

Every abort that started while a frame was in post counted as ``report``,
because the report writer is busy for the whole post stage. The ``post``
coverpoint therefore cannot tell the Doppler, CFAR and angle phases apart
(``abort-post`` starts its first abort during the Doppler tile reads), so its
misses above say nothing yet about those phases. Its decode must name the
earliest busy unit instead. This was found in the count and is not fixed.

The covergroups add little to the ``hr_top`` harness. Verilating it with the
coverage flags gave 79,773,297 bytes of C++, against 79,726,599 for the build
before without the covergroups (0.06 % more). The two harness builds of this count took 770 s (full) and
686 s (reduced) of Verilator wall time at ``-O0``, both at once on the loaded
machine.

The figures of the build before this one, measured by ``make coverage``
(``JOBS=6``, 1,006 s on 8 cores) with every unit test, before ``hr_top_cover``
and its covergroups existed, were 5,467 of 5,483 lines (99.7 %) and 2,413 of
2,432 branches (99.2 %), with each of the eight cover points of the unit
checkers hit.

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
that a ring write goes to an open slot.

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
and above the last chirp of the same port and context. Skew between the MMICs
and lane back-pressure are free. One accepted header is picked at will, and
its payload carries 1 in bit 0 of every sample while every other payload
carries 0, so the origin of any sample in the ring or on a lane is known
from one bit. No abort is applied. The deadline compare is narrowed to 8 bits
(``DEADLINE_WIDTH``), which is exact while stamps differ by less than 128
cycles, as they do within every bound below.

The tasks cut what their properties do not depend on, each cut being a free
value and therefore covering more behaviour than the block has:

* ``order``, ``received`` and ``ring`` cut the builder's deadline compare
  (``close_drained`` and ``close_in_time``), so every timing of the chirp
  deadline is covered, and the lanes' side of the readout and the ring read
  data. A context then closes on the readout's frame end. ``order`` also
  leaves the ports' requests and end reports free.
* ``lane`` cuts only the deadline compare.
* ``deadline`` stamps each beat with the harness cycle count at its first
  offer, as the ingress does, and passes the oldest stamp held (the beat on
  offer, or the current cycle). It cuts the lanes' side of the readout. One
  (chirp, MMIC) held over the run is checked. To reach the close of a good
  fragment within the bound, this task runs one frame of two chirps with the
  longest frame-end timeout, so neither a frame-end close nor a close forced
  by a chirp three places later (both outside the rule) can occur. The chirp
  timeout is free from 1 to 15 cycles. Every longer timeout puts the
  deadline past the bound, as 15 does, so 15 stands for them.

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
       marker comes once, after the last chirp is recorded (no duplicate or
       lost record)
     - ``hr_aligner`` (task ``order``)
     - 2 MMICs, N = 2, frames of 2, 4 or 6 chirps
     - BMC, ``smtbmc yices``
     - 16 cycles
     - Pass (17 s)
   * - The watched fragment is recorded at most once, and as received only
       if it was delivered whole and good
     - ``hr_aligner`` (task ``received``)
     - as above
     - BMC, ``smtbmc yices``
     - 17 cycles
     - Pass (20 s)
   * - Watched samples are written only into the ring slot of their own
       chirp (sequence number modulo 3), only from their own MMIC and never
       after that chirp is recorded, so a late fragment never reaches a
       later chirp's slot
     - ``hr_aligner`` (task ``ring``)
     - 2 MMICs, N = 8, frames of 2, 4 or 6 chirps
     - BMC, ``smtbmc yices``
     - 17 cycles
     - Pass (34 s)
   * - A lane sample carries the watched bit exactly when it belongs to the
       watched (frame, chirp, MMIC), appears only after that fragment was
       recorded received, and the lane passes the chirp only after all
       32 watched samples (4 RX of 8) have left it
     - ``hr_aligner`` (task ``lane``)
     - as ``ring``
     - BMC, ``smtbmc yices``
     - 17 cycles
     - Pass (51 s), vacuous: no sample reaches a lane
   * - When the checked chirp closes because its fragments ended or by its
       deadline, the checked fragment is recorded received exactly when it
       was delivered whole and good and its trailer stamp is before
       ``F(c) + TIMEOUT`` (see Chirp deadline in the interface
       specification)
     - ``hr_aligner`` (task ``deadline``)
     - 2 MMICs, N = 2, one frame of 2 chirps, chirp timeout 1 to 15,
       stamps from the cycle count
     - BMC, ``smtbmc yices``
     - 17 cycles
     - Pass (103 s)
   * - Reachability of a frame end (cycle 13), a delivered checked fragment
       recorded missing (cycle 10), a received watched fragment (cycle 16),
       and a chirp closed by its deadline with the checked fragment
       received (cycle 17)
     - ``hr_aligner`` (task ``cover``)
     - as ``deadline``
     - Cover, ``smtbmc yices``
     - up to 18 cycles
     - All reached (68 s)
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

The aligner proofs are bounded, and the bounds leave much out. The
requirements ask for unbounded proofs of no loss and no duplication. The run
times above were measured with ``make formal``'s command for this file while
the build machine carried other jobs. IC3 (``abc pdr``) was run on the ``order``, ``received``, ``ring`` and ``lane``
properties, with the same cuts, and stopped without a result after 200 s
(lane) and 400 s (the other three). K-induction was not tried, because no
set of strengthening invariants was written. BMC of the whole block slows sharply
once fragments complete. A ``deadline`` run to 18 cycles took 294 s with
chirp timeouts up to 31 cycles, and with timeouts up to 15 it took 176 s
once and did not finish within 600 s on a more heavily loaded machine, so
the task stops at 17 cycles. With ``N`` = 2 a fragment's trailer is taken at
cycle 6 at the earliest and its record is written at cycle 16. The
``received`` bound therefore reaches the records of chirps whose fragments
all ended. The ``deadline`` bound reaches a good fragment missed by its
deadline (cycle 10) and a received fragment in a chirp whose fragments all
ended (cycle 16), but not a received fragment in a chirp closed by its
deadline, which only the cover reaches (cycle 17). The ``order``
task leaves the ports' requests and end reports free, so its records need no
fragment at all. With ``N`` = 8 the ``ring`` bound reaches ring writes but
no record.
No sample reaches a lane within the ``lane`` bound, so the lane properties
hold there only vacuously, and the cover of a watched lane sample is not in
the cover task. The lane readout is covered in simulation by the unit test
and by the concurrent assertions of ``rtl/sva/hr_aligner_lane_chk.sv``.
Frames of 2, 4 and 6 chirps are shorter than the descriptor allows (``D``
of at least 16). The event builder uses the chirp count only to find the
frame's last chirp and the place of the next frame's chirps in the sequence,
and frames of 2, 4 and 6 chirps start the next frame in each of the three
ring slots.
