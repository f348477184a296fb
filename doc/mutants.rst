Mutation testing
================

The mutant table ``dv/mutants/mutants.csv`` lists deliberate one-line faults
in the RTL and the unit test that must catch each of them. A fault is applied
only to a copy of the tree under ``build/mutants/``, and the product files
never contain it. A row passes when its test fails on the faulty copy, which
shows that the test notices a real change in the logic.

Rows
----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Column
     - Contents
   * - ``id``
     - ``M01`` upwards, never reused
   * - ``file``, ``line``
     - RTL file and line of the fault
   * - ``class``
     - ``control`` or ``datapath``
   * - ``operator``
     - Name of the fault, from the list below
   * - ``old_text``, ``new_text``
     - The line before and after the fault, without its indentation
   * - ``test``
     - Unit test and variant that must catch the fault
   * - ``status``
     - Outcome of the last run, or ``waived`` or ``equivalent`` set by hand
   * - ``reason``
     - Reason of a waiver, or the proof file of an equivalent row

The first line of the table states that the rows are deliberate test faults,
and each draw adds a comment line with its seed and command.

Drawing rows
------------

A draw appends rows with::

   python3 scripts/mutants.py draw --seed 4 --count 30

The script lists every candidate line of the files in its unit list, shuffles
the list with GNU ``shuf`` and takes the first ``--count`` lines. File names or
patterns after the options restrict the draw to those files::

   python3 scripts/mutants.py draw --seed 4 --count 10 rtl/top/hr_frame_seq.sv 'rtl/top/hr_mem_port_*.sv'

The random source of ``shuf`` is a byte stream expanded from the seed with
SHA-256, so the same seed, RTL and script give the same rows. A later draw must use a new
seed and skips lines already in the table. The committed table, not a rerun,
is the record of a draw.

A candidate is a statement line that ends in ``;`` or ``begin`` and is an
assignment or an ``if`` condition. Declarations, port lists, loop and case
headers, the reset branch of a flop (``if (!rst_n)``) and functions that only
compute localparams are not drawn. Constant loads are not drawn either: the
``fill`` operator is skipped, and so is every assignment whose right-hand side
is only a sized number or a fill (``busy_q <= 1'b0;``). Reset values and
constant loads are left out because most of them are reloaded before use,
which makes the fault equivalent. The fault is the first operator of the list
below that fits the right-hand side or the condition, at its first place from
the left.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Operator
     - Change
   * - ``eq``, ``ne``
     - ``==`` to ``!=`` and back
   * - ``lt``, ``le``, ``gt``, ``ge``
     - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
   * - ``and``, ``or``
     - ``&&`` to ``||`` and back
   * - ``not``, ``invert``
     - ``!`` or ``~`` dropped
   * - ``add``, ``sub``
     - Binary ``+`` to ``-`` and back
   * - ``shift``
     - ``<<`` to ``>>``
   * - ``bitand``, ``bitor``, ``xor``
     - ``&`` to ``|``, ``|`` to ``&``, ``^`` to ``|``
   * - ``literal``
     - Lowest bit of a sized number flipped (``1'b1`` to ``1'b0``)
   * - ``fill``
     - ``'0`` to ``'1`` and back

A line is ``control`` when it holds an ``if`` or ``?:`` or its fault is a
comparison or a logical operator, and ``datapath`` otherwise. Rows drawn by
earlier versions of the script also use ``ternary`` (branches of ``?:``
swapped) and ``index`` (a constant index moved by one), and a few of them are
reset values.

Each file belongs to one unit test, listed in ``UNITS`` in the script. Lines
inside the ``g_ram`` block of ``hr_fifo``, the ``g_wide`` block of
``hr_round_sat`` and the ``HR_ASAP7_MACROS`` part of the RAM wrappers name
the test variant that builds them (``fifo/ram_w32_d16``,
``round_sat/in6_out8`` and ``ram/macros``). ``hr_top`` is not in the unit list.
The raw capture files name ``cube_writer/default``, which checks the raw
image word by word, and the angle engine names ``angle/reduced``. After a
run, a row's test can be changed by hand to a faster variant of the same unit
test, provided that variant kills it too. The Doppler and CFAR rows name
their ``reduced`` variants where these kill them.

Draws
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Seed
     - Rows
     - Files
   * - 1
     - M01 to M30
     - Every file of the unit list, before constant loads were left out.
   * - 2
     - M31 to M70
     - The units with the hardest control: the aligner builder, readout and
       lane, the conditioner detector, raw capture, Doppler accumulation and
       output writer, CFAR rank and engine, angle search, elevation and
       correction, the memory-port arbiters, round robin and tag tracking,
       and the frame sequencer (19 files, 404 candidate lines).
   * - 3
     - M71
     - The files of seed 2, one row to replace M64.
   * - 6
     - M83 to M85
     - The write and read arbiter's round robin (``hr_mem_port_wrr.sv``), after
       it was rewritten as a balance counter.
   * - 7
     - M86 to M88
     - The report writer, the memory port's tag tracking and the frame
       sequencer, after the abort changes. All three rows fell on the frame
       sequencer.

The lines of ``hr_aligner_builder.sv``, ``hr_angle_elevation.sv`` and
``hr_angle_correct.sv`` were drawn from the versions of these files that were
about to be merged at the time of the draw. Their rows apply by old text, so
they hold as long as those lines are unchanged.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

No row has been redrawn, and no row's fault (its old and new text) has been
changed since its draw. Rows have only moved to the current line of their
unchanged text, had their status set by a run or a proof, and had their test
changed to a faster variant of the same unit test that also kills them. Three
rows left the table:

- M64 narrows a width cast. Its copy does not build, because Verilator stops on
  the width warning at that line, and a build error is no kill. It was
  replaced by M71 (seed 3). It was run again on this build with the same
  result.
- M42 and M47 changed the credit counters of the write and read round robin
  (``hr_mem_port_wrr.sv``). The file was rewritten as a balance counter, and
  the counters are gone. Both rows were killed when they left. The same
  faults on the lines that now do their jobs are M85 (the comparison that
  decides whose turn it is) and M83 (the charge of a class 0 burst), both
  killed.

M59 left with M42 and M47, but its line (the zero weight of class 1 counted
as one) is still in the rewritten file, so the row is back unchanged and is
killed by ``mem_port/default``.

Current table
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Draw
     - Rows
     - Control
     - Killed
     - Equivalent
     - Waived
     - Survived
   * - Seed 1
     - 30
     - 15
     - 24
     - 6
     - 0
     - 0
   * - Seeds 2 and 3
     - 37
     - 26
     - 34
     - 3
     - 0
     - 0
   * - Seeds 4 and 5
     - 11
     - 5
     - 9
     - 2
     - 0
     - 0
   * - Seeds 6 and 7
     - 6
     - 6
     - 6
     - 0
     - 0
     - 0
   * - All
     - 84
     - 52
     - 73
     - 11
     - 0
     - 0

Seeds 4 and 5 drew rows on the files rewritten for area and for the stamp
close: the FFT core and twiddle stage, the multiplier's carry-save tree, the
accumulator and the aligner's builder. M73 and M75 survived their tests and
are proved equivalent (``dv/mutants/proofs``). The rows of seeds 2 and 3 that
first survived got a test or a proof: M42
(the memory-port arbiter alone against a round-robin reference in the
``mem_port`` test, which now runs against the balance counter), M56 (two frames of zero rows entering raw capture with
the memory held, in the ``cube_writer`` test), M40 and M65 (equivalence
proofs) and M36 (an invariant proof). M36 adds writes to the odd-bin bank of
the accumulator: a stage-4 item held by a stall writes its sum before the
stall ends, the last item held in stage 4 writes its sum again while no item
follows it, and a flush item writes the cell that it has just drained. Each
extra write either repeats the item's own write or fills a cell that the
first channel of the next group or frame writes before any item reads it. An
abort (``clear``) restarts the feeder at the first channel of group 0, which
reads no cell. No test can see these writes, so the row is proved, as
described under Equivalence proofs.

Running the table
-----------------

Run every row with::

   make mutants JOBS=2

This calls ``python3 scripts/mutants.py run -j $(JOBS)`` with the names of
``dv/known_issues.txt`` after ``--known``. You can name rows
to run only those::

   python3 scripts/mutants.py run M03 M17 -j 4 --timeout 1800

The script first needs a pass of every named test on the unchanged tree. It
takes the result of ``make test`` when ``build/test/<test>/status`` reads
``pass`` and is newer than every file of ``rtl/``, ``dv/`` and the
``Makefile``, and otherwise builds and runs the test on an unchanged copy in
``build/mutants/base/``, which is made only when a test needs it. A row whose
test fails there ends as ``no baseline``. For each other row it copies ``rtl/``, ``dv/``, the
``Makefile`` and the test runner to ``build/mutants/<id>/``, replaces the one
line and runs only the named test::

   make -C build/mutants/<id> build/test/<test>/status

The old text is looked up at the row's line. If the line moved, because the
file was edited after the draw, the row applies at the one line of the file
whose text, without indentation, is exactly the old text. If the old text is
gone or found more than once, the row ends as ``does not apply``.

Every copy compiles into the ``ccache`` folder of ``make test``
(``build/test/ccache``). Both hash paths relative to their own tree, and a
copy has the same layout as the tree, so the Verilator runtime, the
testbench and the reference model come from the cache. The generated model
is compiled again in full, because a one-line fault changes the names that
Verilator gives to merged signals and with them the header that every model
file includes. Rows run in parallel, each result is printed as it finishes,
and the last line has the form ``N passed, N failed, N known issues``. The
script exits non-zero if any row failed and writes ``killed`` or ``survived``
back to the ``status`` column.

The proofs start first, then the rows whose test took longest to build in
``make test``, so that no long job is left for the end. ``make check`` runs
the mutant rows last, after lint, elaboration, the tests and the proofs,
because the rows take the results of ``make test`` as their baseline. The
proofs use one core each and run one after the other beside the tests. The
measured times are given in the README, in the section on building and
testing.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 20 56 24

   * - Outcome
     - Meaning
     - Counted as
   * - ``killed``
     - The test failed on the faulty copy. A ``FAIL`` line, a non-zero exit,
       an assertion and the testbench's cycle watchdog all count.
     - passed
   * - ``survived``
     - The test passed on the faulty copy.
     - failed
   * - ``build error``
     - The faulty copy does not build. This is no kill, and the row must
       leave the table.
     - failed
   * - ``does not apply``
     - The old text is gone or not unique in the file.
     - failed
   * - ``timeout``
     - No result within ``--timeout`` seconds (1,800 by default). A
       wall-clock limit is no kill.
     - failed
   * - ``no baseline``
     - The named test fails on the unchanged copy.
     - failed
   * - ``equivalent``
     - The row's proof passed.
     - passed
   * - ``undecided``, ``not proved``, ``no proof``
     - The proof ran out of time, failed or is missing.
     - failed
   * - ``waived``
     - Set by hand with a reason. At most two rows may be waived, and any
       further waived row ends as ``bad waiver``.
     - passed, not run

A row that survives needs a new test that kills it, or a proof that the
fault cannot change any output.

Equivalence proofs
------------------

A row marked ``equivalent`` has its proof in ``dv/mutants/proofs/<id>/``, a
SymbiYosys file ``<id>.sby`` and, for a miter, the Yosys script ``miter.ys``
that it runs, both written by ``python3 scripts/mutant_miter.py <id>``. The ``reason``
column begins with the path of the ``.sby`` file. On every run the script
copies the unchanged ``rtl/`` to ``build/mutants/<id>/gold/`` and the faulty
one to ``build/mutants/<id>/gate/`` and runs ``sby -f <id>.sby`` there. The
row passes only when SymbiYosys ends with ``PASS``.

``miter.ys`` elaborates both copies with ``read_slang`` at the parameters
named in ``scripts/mutant_miter.py`` and builds a miter that compares every output of the two
copies in every cycle. Both copies start with every flop at zero, and
``rst_n`` is a free input, so reset can be asserted in any cycle and the
reset values of the two copies take effect together. The engine first runs
ABC's signal correspondence (``scorr``), which merges the registers of the two
copies that it proves equal by induction from the common start state, and
then ``abc pdr``, which proves the property for every cycle with no depth
limit. A miter whose fault changes no output is often settled by ``scorr``
alone. To show that the step does not pass a real difference, the killed row
M01, which lies in the same module as M25, was put into the M25 miter, and
the same engine returned a counterexample at step 4.

A proof runs at smaller parameters than the row's test when its reason does
not depend on the size, and the row's reason then names the parameters and
says why. M06, M07 and M25 run at the sizes of the reduced build, M65
with a single rank stage, and M73 with an FFT core of at most 16 points.

A large unit is cut to keep the proof small, and every cut is sound:

- A submodule named with ``--blackboxed-module`` is removed by
  ``expose -evert``. Its inputs become outputs of the miter and are compared,
  and its outputs become inputs that both copies share.
- In a flat proof the kept submodules are flattened, and every flop without a
  reset is removed by ``expose -evert-dff``. Its next value is compared, and
  its present value becomes an input that both copies share, which also
  covers any power-up value of these flops. A flat proof with ``cut=False``
  keeps these flops, for a fault whose effect on them is undone a few cycles
  later.
- A flat proof can name flops whose power-up value is left open (``free`` in
  the script). They are kept when the other flops without a reset are cut,
  and they get no zero start value, so the solver may start them at any
  value. M73 needs this because its fault reads the twiddle stage's context
  pipe, which has no reset, and with a zero start both copies would agree
  trivially. A trial run whose faulty copy also added that pipe's output to
  its saturation count failed at step 2, which shows that the open start
  value reaches the outputs.
- A proof can also take a wrapper of its own from its folder, read into both
  copies unchanged. The proof of M06 connects the Doppler reader and feeder
  as the engine does and leaves every other input free, which covers every
  value the rest of the engine can drive.
- A wrapper can constrain the inputs with ``assume`` to what the neighbouring
  unit sends. Such a proof holds only for that traffic, and the assumption is
  not proved by it. The proof of M40 assumes that the raw capture lane
  receives every RX row whole, in sample order and at least two samples long,
  and that a row starts at sample 0 after a flush. The same proof without the
  assumptions fails within two cycles, which shows that the fault is visible
  to the miter. The raw lane checker (``hr_cube_writer_raw_lane_chk``)
  asserts the same rule on the lane's tap in every RTL simulation that
  builds the lane, which includes ``cube_writer/default``,
  ``ingest_chain/default`` and every top-level case. A copy whose raw capture
  writer drops sample 1 of every row before the lane fails
  ``cube_writer/default`` on that assertion.

M20 changes the reset value of ``log_chirp`` in the ingress checker, and its
miter compares ``hr_ingress`` at its own size, with the skid FIFO, the CRC,
the header decoder and the output skid boxed. ``log_chirp`` is read only into
the CRC-error log, in a cycle with ``crc_error_pulse`` high, and the event
that raises the pulse loads ``log_chirp`` on the same edge. Every output of
``hr_ingress`` is compared, so the log words that the register file reads
through ``hr_top`` are covered. ``scorr`` alone settles the proof, in 28
seconds under ``python3 scripts/mutants.py run M20``. Two trial runs show that
the miter can fail. The killed row M03, in the same module, fails at step 4.
With both copies changed to load ``log_chirp`` on every event except a CRC
error, and the fault in the faulty copy only, the reset value reaches the log
and the miter fails at step 9.

M30 changes the reset value of ``cfg_spare_base_q`` in the Doppler engine. Its
miter keeps ``hr_doppler`` at the full build sizes with its own frame control
and the output writer, flattened, and boxes every other submodule. The writer
reads the spare base only in its slot step, and it leaves its idle state only
for a full half of the output corner turn. A boxed corner turn could report a
full half at any time, so the local file ``quiet.sv`` binds an assumption into
both copies that both halves stay empty from reset until the first
``run_start``. A ``run_start`` comes only in ``FrameWait``, after the start
that loads ``cfg_spare_base_q`` in both copies. The proof passes in 49 seconds
(27 seconds of CPU time) under ``python3 scripts/mutants.py run M30``. Without
the assumption it fails at step 2. With the killed row M49, which swaps the
writer's choice between the spare base and the next slot, in place of M30 it
fails at step 4.

The assumption holds because the reader issues no read before ``run_start``
and the memory port returns only beats that were asked for, so no item reaches
the corner turn. The checker ``hr_doppler_quiet_chk`` asserts it in every
simulation that contains the engine. On a copy with the killed row M12, which
resets the corner turn's full flags to one, the ``doppler/reduced`` test stops
on that assertion. The same folder also holds ``engine.sby``, which proves the
assumption for the whole engine and is not part of ``make mutants``. You run
it by hand in ``build/mutants/M30`` after a run of the row. It binds
``engine.sv`` into ``hr_doppler`` at ``DOPPLER_LEN_MAX`` 16, ``TX_MAX`` 2 and
``CORNER_HALF_BYTES`` 8192, cuts the RAMs, the twiddle ROMs, the multipliers,
the rounding and the log2 units, whose outputs become free, and proves with
ABC's ``pdr`` that both halves stay empty until the first ``run_start``. It
assumes that no read beat arrives outside an abort before the first read
command since reset. ``a_beat_owed`` in ``hr_doppler_chk`` asserts in
simulation that a beat comes only while beats are owed, which implies this.
Three runs passed in 37 to 43 seconds of CPU time, and with the killed row M12
it fails at step 2. It is not shown that the memory rule is needed, because a
bounded run of a similar check without it found no counterexample in 181
steps. ``make mutants`` runs only the miter, because ``pdr`` on the whole
engine is not predictable. An invariant that the writer takes the spare base
only after a load passed once in 49 seconds, and the same file ran for more
than ten minutes without a verdict on a later run.

A fault that only the traffic of a whole unit keeps harmless can be proved
with an invariant in place of a miter. Such a row is listed in
``INVARIANTS`` in the script, and its folder holds the ``.sby`` file and a
small checker bound into the faulty module, or a harness of its own. The
proof reads the faulty copy alone with the unit's harness from ``dv/formal``
or the local one and proves the checker's assertion, together with every
assertion of the harness, by k-induction. The checker states that the faulty
line gives its old value wherever its result is used. Both copies then make
the same step from every reachable state, so they are equivalent from reset,
for the traffic that the harness allows.

M75 uses a harness of its own, ``frames.sv``, which drives the builder alone
at the product's sizes, with four ports and a 32-bit deadline. Reset and
``discard`` are free inputs, so an abort can start in any cycle and last any
number of cycles. The harness models the frame sequencer's two contexts. A
frame start opens a free context with 1 to ``ChirpsMax`` chirps, triggers
count up to the chirp count of the newest context, and a context closes once
the builder has closed its last chirp, or in any cycle of a discard. A port takes a header in any cycle without a discard and
requests a decision in the next cycle, as ``hr_aligner_port`` does. The
header names an open context and a chirp below its trigger count, which is
the ingress checker's rule, assumed where the header enters the port as in
the aligner harness. Every other input of the builder is free, and the four
close terms that compare stamps (``close_drained``, ``close_in_time``,
``close_settled`` and ``close_header_in_time``) are cut, so they can take any
value in any cycle.

Its checker ``open.sv`` asserts that no pending header wants to open a chirp
while the builder has no current frame (``cur_valid_q || wants_open == '0``).
``open_exists`` is read only by ``open_fire``, which also needs
``wants_open``, so the fault cannot change an open. The harness adds the
invariants that make the proof inductive:

- A pending header with a distance of zero or more lies within the chirps
  still to close in the current and next frames.
- The builder's current and next frames are distinct contexts that the
  sequencer model holds open and whose frames have not ended, their chirp
  counts are the ones taken at frame start, and the close pointer lies below
  the current frame's chirp count.
- A request on its way from a port names a chirp below the chirp count of
  its context, if the builder holds that context.
- A frame start pulse names an open context whose frame has not ended.

A discard clears ``pend_q`` and ``cur_valid_q`` together, and a header that
arrives while no frame is current gets a negative distance and is answered
late, so the invariant holds through a discard. ``smtbmc`` with Bitwuzla
proves all of them at depth 2, in 55 seconds under ``python3
scripts/mutants.py run M75``. A cover run of the same harness reaches a
state with ``cur_valid_q`` low and the faulty expression high at step 4, so
the fault does change ``open_exists`` itself. It also reaches a discard while
a header wants to open at step 5, and after such a discard a new current
frame with a header that wants to open at step 8. A bounded run whose faulty
copy also keeps ``pend_q`` through a discard fails the open check at step 6,
which shows that the proof sees the discard. The proof relies on the ingress
rule. A header for a chirp at or above the chirp count of the current frame
would stay pending after that frame's last close, and the faulty copy can
then open a slot with no current frame. Without the trigger-count part of the
rule, and with the harness invariants left out, a bounded run fails the open
check at step 6.

M36 uses a harness of its own, ``cells.sv``, which drives the accumulator at
``DOPPLER_LEN_MAX`` 2 with free samples, tags, configuration, stalls,
aborts and resets, and reads the faulty copy's odd-bin bank by hierarchical
reference. Beside it, the harness keeps the bank of the unchanged copy, an
array written with the original write enable. The fault touches only that
bank's write enable, so the two copies make the same step as long as every
read of the bank returns the same value from both. The harness assumes the
feeder's order: an item reads an odd-bin cell only if a first-channel item
has written it since the last abort and the last flush item at that cell,
and only if no item in stages 2 to 4 holds the same cell. Under this
assumption it asserts that every read returns the unchanged bank's value,
together with three invariants that make the proof inductive:

- Every written cell holds the same value in both banks, except the cell of
  a valid item in stage 4.
- That cell holds, in the faulty bank, either the unchanged value or the
  sum that the item is about to write.
- While stage 4 is empty and its last item was no flush item, the unchanged
  bank holds that item's sum at its cell, if the cell is marked written.

``smtbmc`` with Bitwuzla proves all four at depth 2, in 31 seconds under
``python3 scripts/mutants.py run M36``. A trial run of the same ``.sby``
file at ``DOPPLER_LEN_MAX`` 16, started by hand, passed in 4 minutes 20
seconds on a loaded machine. Two more trial runs show that the checks can
fail. Without the feeder assumption a bounded run fails at step 3. With the
assumption but a different fault in place of M36, which drops the last
channel's odd-bin write, it fails at step 7. A cover run shows that the
checks are not vacuous. It reaches a read of a drained cell that was written
earlier at step 7, and a state where the two banks differ at a written cell
in stage 4 at step 8, so the fault does change the bank. The
proof reads the flop model of the RAM wrappers, not the ``HR_ASAP7_MACROS``
part. The feeder assumption is not proved here. The accumulator checker
(``hr_doppler_accumulate_chk``) asserts it in every RTL simulation, at every read
of the odd-bin bank, which includes ``doppler/reduced``, ``doppler/full``
and every top-level case. A copy whose feeder marks channel 1 as the first
channel fails ``doppler/reduced`` on that assertion.

A cut can fail a true equivalence, when a cut input differs only in a cycle
where the submodule or flop ignores it. Such a row needs a larger proof. The
requirements name eqy or mcy for these proofs. Most faults proved so far
change reset values or need an input assumption, which only a sequential
proof from a common reset can judge, so a SymbiYosys miter is used in place
of the partitions of eqy.
