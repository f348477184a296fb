Mutation testing
================

The mutant table ``dv/mutants/mutants.csv`` lists one-line faults in the RTL.
Each row names a line, the fault placed on it and the unit test that must
catch it. These are deliberate test faults. ``scripts/mutants.py`` applies
each one only to a copy of the tree under ``build/mutants/``, and the product
files do not contain them. A row passes when its test fails on the faulty
copy, which shows that the test notices a real change in the logic.

The first draw holds 30 rows, half of them in control logic, drawn at random
from the units whose unit tests pass. The table is committed before any row
is run. A row leaves the table only if it does not build or its line is gone,
and a later draw only adds rows.

Running the table
-----------------

Run every row with::

   make mutants

This calls ``python3 scripts/mutants.py run -j $(JOBS)``. You can run the
script directly to pick rows or change the limits::

   python3 scripts/mutants.py run M03 M17 -j 4 --timeout 1800

The script first copies the unchanged ``rtl/``, ``dv/`` and ``Makefile`` to
``build/mutants/base/`` and runs every test that the selected rows name, so
that a test that already fails is not counted as a kill. For each row it
then copies the same files to ``build/mutants/<id>/``, replaces the one line
and builds and runs only the named test::

   make -C build/mutants/<id> build/test/<test>/<variant>/status

The old text is matched with any spacing, and the new line keeps the
indentation of the old one. Rows run in parallel, one per job, and every
finished row is reported as it completes. A summary table follows, and the
last line has the form ``N passed, N failed``. The script exits non-zero if
any row failed. It writes each outcome to the ``status`` column of the table,
so the results are committed with the table.

.. list-table:: Row outcomes
   :header-rows: 1
   :widths: 18 56 26

   * - Status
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
     - failed until removed
   * - ``does not apply``
     - The old text is not on the named line. The script says where the
       text now is if it appears once in the file. A row whose line is gone
       leaves the table.
     - failed until removed
   * - ``timeout``
     - The build and run did not finish within ``--timeout`` seconds
       (1,800 by default). A wall-clock limit is no kill.
     - failed
   * - ``no baseline``
     - The named test fails on the unchanged copy.
     - failed
   * - ``waived``
     - Set by hand, with the reason in the ``reason`` column. At most two
       rows may be waived, and any further waived row fails.
     - passed, not run
   * - ``equivalent``
     - Set by hand once a proof shows that the faulty line changes no
       output. The ``reason`` column begins with the proof file. The script
       runs the proof on every run, and a missing file, a failed or
       undecided proof, an error or a time-out fails the row.
     - passed when the proof passes

A row that survives needs a new test that kills it, or a proof that the
fault cannot change any output. A new test that fails on the unchanged
design stays in the suite as a known issue.

Equivalence proofs
------------------

A proof is kept in ``dv/mutants/proofs/<id>/`` as a SymbiYosys file
``<id>.sby`` and the Yosys script ``miter.ys`` that it runs. Both are written
by ``scripts/mutant_miter.py <id>``, which holds the files, parameters and
cut points of each proof. For a row marked
``equivalent`` the script copies the unchanged ``rtl/`` to
``build/mutants/<id>/gold/`` and the faulty one to
``build/mutants/<id>/gate/``, copies the proof files beside them and runs::

   sby -f <id>.sby

The row passes when SymbiYosys ends with ``PASS`` and the engine reports
``Property proved``. The summary line of the row quotes that line.

``miter.ys`` elaborates both copies with ``read_slang`` at the parameters of
the row's test and builds a miter that compares every output of the two
copies in every cycle. Both copies start from the same state, with every
flop and memory word at zero, and ``rst_n`` is a free input, so reset can be
asserted in any cycle and the reset values of the two copies take effect
together. The engine is ``abc pdr``, which proves the property for every
cycle with no depth limit.

A large unit can be cut at its submodules. Each submodule named with
``--blackboxed-module`` is removed by ``expose -evert``. Its inputs become
outputs of the miter, so they are compared like the unit's own outputs, and
its outputs become inputs that both copies share. This is sound because the
two copies of an unchanged submodule give the same outputs whenever their
inputs have always been the same. A cut can also fail a true equivalence,
when a submodule input differs only in a cycle where the submodule ignores
it, and such a row needs a larger proof.

The requirements name eqy or mcy for these proofs. The faults drawn so far
change reset values, which only a sequential proof from a common reset can
judge, so a SymbiYosys miter is used in place of the partitions of eqy.

Table columns
-------------

The first line of the table states that the rows are deliberate test faults.
Each draw adds a comment line with its seed, its rows and its command.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Column
     - Contents
   * - ``id``
     - ``M01`` upwards, not reused after a row is removed
   * - ``file``, ``line``
     - RTL file and line number of the fault
   * - ``class``
     - ``control`` or ``datapath``
   * - ``operator``
     - Name of the operator applied, from the list below
   * - ``old_text``, ``new_text``
     - The line before and after the fault, without its indentation
   * - ``test``
     - Unit test and variant that must catch the fault, as in
       ``build/test/<test>/<variant>``
   * - ``status``
     - Blank until the row is run, then one of the outcomes above
   * - ``reason``
     - Reason of a waiver, or the proof file of an equivalent row

Drawing rows
------------

A draw lists every candidate line of the selected units, splits the list
into control and datapath lines, and draws 15 lines from each with the GNU
``shuf`` command. ``shuf`` reads its random bytes with ``--random-source``
from a stream that the script expands from the seed with SHA-256, so the
same seed, RTL and script give the same rows. The first draw was made with::

   python3 scripts/mutants.py draw --seed 1

You can write the whole candidate list, with the fault each line would get,
to ``build/mutants/candidates.csv`` with::

   python3 scripts/mutants.py list

A later draw must use a new seed, skips the lines already in the table and
appends its rows with new ids. The angle engine, the memory port and
``hr_top`` are not in the unit list of the script yet. Once their unit tests
pass, add them to ``UNITS`` in ``scripts/mutants.py`` and draw their share
with ``--units`` and ``--control`` and ``--datapath`` counts.

Candidate lines
~~~~~~~~~~~~~~~

A candidate is a line of logic that one of the operators below can change:

- a line of an ``assign`` statement,
- a statement line inside an ``always`` block or a function, including the
  conditions of ``if`` and ``case``,
- a line of a ``localparam`` of ``logic`` type whose value is written as
  literals (a polynomial, a register address, a table entry).

These lines are never candidates: comments and blank lines, declarations,
port lists and instance connections, ``import``, ``begin``, ``end`` and
``else`` alone, case labels, loop headers, generate conditions, the reset
test of a flop (``if (!rst_n)``), ``int`` and ``bit`` localparams and
parameters, and the bodies of functions that are only called to compute
localparams. These size or select the structure rather than the logic, so a
fault there mostly fails to build or changes nothing. Files
``hr_pkg.sv`` and the generated ``hr_twiddle_rom.sv`` are not drawn.

Control and datapath
~~~~~~~~~~~~~~~~~~~~

A line is control when any of these holds, and datapath otherwise:

- it is part of an ``if`` or ``case`` condition, or it contains ``?:``,
- the signal it assigns has an enum type (FSM state),
- the signal it assigns is one bit (a one-bit signal or struct field, or
  one bit of a vector), unless its value is computed with arithmetic or
  bitwise operators and no comparison, as a parity or rounding bit is,
- the signal is a counter, that is, it is assigned from its own value plus
  or minus something,
- the name of the signal, split at underscores and case changes, contains
  one of: valid, ready, enable, fire, take, accept, stall, mode, count,
  counter, pointer, address, addr, index, slot, producer, consumer, cursor,
  timer, credit, remaining, pending, busy, done, start, open, full, empty,
  grant, request, select, last, first, pulse, irq, error, kind, phase,
  push, pop, load, hit, active.

A line that continues a statement takes the class of the statement. The
rule works from names, types and operators, so a few lines land in the class
that a reader would not pick (a vector of per-slot flags counts as datapath).

Operators
~~~~~~~~~

The operators are tried in this order, and the first one that applies to the
line is used, at its first place from the left. An operator acts on the
right-hand side of an assignment or on the condition of ``if`` and ``case``.
Operators inside an index or part-select, in a cast width or in a replication
count are skipped, and so is a comparison, shift, add or subtract between two
constants (literals, parameters and loop indices). Such a change resizes the
design rather than its logic.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Order
     - Name
     - Change
   * - 1
     - ``eq``
     - ``==`` to ``!=``
   * - 2
     - ``ne``
     - ``!=`` to ``==``
   * - 3
     - ``lt``
     - ``<`` to ``<=``
   * - 4
     - ``le``
     - ``<=`` (comparison) to ``<``
   * - 5
     - ``gt``
     - ``>`` to ``>=``
   * - 6
     - ``ge``
     - ``>=`` to ``>``
   * - 7
     - ``and``
     - ``&&`` to ``||``
   * - 8
     - ``or``
     - ``||`` to ``&&``
   * - 9
     - ``not``
     - ``!`` dropped
   * - 10
     - ``add``
     - Binary ``+`` to ``-``, which turns an increment into a decrement
   * - 11
     - ``sub``
     - Binary ``-`` to ``+``
   * - 12
     - ``ternary``
     - The two branches of ``?:`` swapped, when both are on the line
   * - 13
     - ``shift``
     - ``<<`` to ``>>``, ``>>`` to ``<<``, ``>>>`` to ``>>``
   * - 14
     - ``bitand``
     - ``&`` to ``|``
   * - 15
     - ``bitor``
     - ``|`` to ``&``
   * - 16
     - ``xor``
     - ``^`` to ``|``
   * - 17
     - ``invert``
     - ``~`` dropped
   * - 18
     - ``literal``
     - Lowest bit of a number flipped (``1'b1`` to ``1'b0``, ``8'd128`` to
       ``8'd129``)
   * - 19
     - ``fill``
     - ``'0`` to ``'1`` and ``'1`` to ``'0``
   * - 20
     - ``index``
     - A constant bit index or part-select moved down by one, or up by one
       when its low index is zero

Units and tests
~~~~~~~~~~~~~~~

Each row names the unit test whose testbench builds the file. Where a test
has variants, the one listed here is used.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Files
     - Test
   * - ``rtl/common/hr_fft_*.sv``, ``hr_cmul3.sv``
     - ``fft_core/default``
   * - ``rtl/common/hr_crc32_128.sv``
     - ``crc32/default``
   * - ``rtl/common/hr_log2.sv``
     - ``log2/default``
   * - ``rtl/common/hr_div_pipe.sv``
     - ``div/a32_b16_q16``
   * - ``rtl/common/hr_fifo.sv``, ``hr_fifo_flops.sv``
     - ``fifo/flop_w16_d16``, and ``fifo/ram_w32_d16`` for the ``g_ram``
       block of ``hr_fifo``
   * - ``rtl/common/hr_fifo_ram.sv``
     - ``fifo/ram_w32_d16``
   * - ``rtl/common/hr_skid.sv``
     - ``skid/default``
   * - ``rtl/common/hr_ram_sp.sv``, ``hr_ram_1r1w.sv``
     - ``ram/behavioural``, and ``ram/macros`` for lines under
       ``HR_ASAP7_MACROS``
   * - ``rtl/common/hr_round_sat.sv``
     - ``round_sat/in8_out5``, and ``round_sat/in6_out8`` for the ``g_wide``
       block
   * - ``rtl/common/hr_reset_sync.sv``
     - ``reset_sync/default``
   * - ``rtl/ingest/hr_ingress*.sv``
     - ``ingress/default``
   * - ``rtl/ingest/hr_aligner*.sv``, ``hr_frag_map.sv``
     - ``aligner/default``
   * - ``rtl/ingest/hr_conditioner*.sv``
     - ``conditioner/default``
   * - ``rtl/ingest/hr_range_fft*.sv``
     - ``range_fft/default``
   * - ``rtl/ingest/hr_cube_writer*.sv``
     - ``ingest_chain/default``
   * - ``rtl/post/hr_doppler*.sv``
     - ``doppler/full``
   * - ``rtl/post/hr_cfar*.sv``
     - ``cfar/full``
   * - ``rtl/post/hr_report*.sv``
     - ``report/default``
   * - ``rtl/top/hr_regs*.sv``
     - ``regs/default``
   * - ``rtl/top/hr_frame_seq*.sv``
     - ``frame_seq/default``

Reproducing a draw
~~~~~~~~~~~~~~~~~~

A draw can be repeated only on the same RTL with the same script, because
the candidate list changes with both, and only with GNU ``shuf``, because
another ``shuf`` uses the random bytes differently. The first draw used GNU
coreutils 9.7. The committed table, not a rerun, is the record of a draw.
