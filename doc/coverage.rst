Coverage
========

Code coverage is measured with Verilator on the top-level testbench
``cay_acl_tb`` in the default build and the smallest build, where the source
trie, the port ranges and the counters are left out (``rtl/cay_acl_min.f``).
Together the two builds elaborate both arms of every build option, so no line
is excluded for being absent from one build. The one test of the ``small``
build (``acl_small_classify``) is counted as well. The
macro-tiled SRAM wrappers (``CAY_USE_MACROS``) are not elaborated in either
build and have no coverage points. The ``wrappers_macros`` and
``trie_unit_macros`` tests of ``make test`` exercise them. The wrappers
testbench ``cay_wrappers_tb`` is counted too, because its directed FIFO cases
push and pop a full FIFO in one cycle, which the window never allows at the
top (a command write is dropped while FIFO_FREE is zero).

``make test`` builds ``cay_acl_tb`` once per build with ``--coverage-line`` and
``--coverage-user`` added to its usual flags, and every top-level test writes
its counts to ``build/test/coverage/<test>.dat``. The coverage run therefore
needs no build of its own, and the tests run with assertions on exactly as
they do for their pass or fail verdict. Toggle coverage is off. Verilator
counts a point for every procedural block and for every arm of an ``if``, a
``case`` or a conditional operator inside one. Continuous assignments carry no
points. Every ``CAY_COVER`` property in the RTL becomes a user point. These
properties are the cover points of the test plan, and there is no other kind.

Running coverage
----------------

You run the measurement with ``make coverage``, which calls
``dv/coverage/run_coverage.py``. The script does the following:

#. runs every ``cay_acl_tb`` and ``cay_wrappers_tb`` test of
   ``dv/tests/list.txt`` through
   ``dv/run_tests.py``, which builds the two testbenches if they are out of
   date,
#. takes the data file of every test that passed, and counts a test that
   failed, is missing or left no data as a failed check (a test marked
   ``known-fail`` is left out without failing the run),
#. merges the data into ``build/coverage/merged.dat`` with
   ``verilator_coverage`` and writes an annotated copy of the sources to
   ``build/coverage/annotated/``,
#. applies ``dv/coverage/exclusions.txt`` and prints a table of lines and
   branches per RTL file, the total and every cover point with its hit count,
#. lists the uncovered lines per file in ``build/coverage/uncovered.txt``.

With ``COVERAGE_ARGS=--reuse`` the script skips the first step and takes the
data and verdicts of the last ``make test`` (``build/test/results.json``).
CI runs it this way right after ``make test``. A data file older than its
testbench is refused.

Points are merged over instances, so a source line or branch arm counts as hit
when any instance of its module reaches it. A source line counts as hit only
when every block that spans it was reached. A cover point likewise counts per
source location, so ``FullSeen`` in ``cay_fifo.sv`` is hit when either FIFO
fills.

The run passes when line coverage and branch coverage are each at least 90%
and every cover point is hit. A cover point that is never hit fails the run.
A failed test, a missing tool and an exclusion that matches no point each
count as a failed check. The script ends with a line ``N passed, M failed``
and exits non-zero on any failure.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion a line: a file glob, the
place (a line, a line range, a regular expression on the source text or a
cover point name) and the reason. Only code that the design cannot reach is
excluded.

The file holds no exclusions at present. Every line and branch point that the
two builds elaborate is counted.

Result
------

The figures below were printed by ``make coverage COVERAGE_ARGS=--reuse`` in
the six-core run of ``.ci/run`` on the current tree (Verification, Continuous
integration). They cover the data of 90 tests of ``make test``, which all
passed: 88 of ``cay_acl_tb`` (45 in the default build, 42 in the smallest and
``acl_small_classify`` in the ``small`` build) and the two of
``cay_wrappers_tb``. The merge and the report took 1 s.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``cay_tcam_bank.sv``
     - 11 of 11
     - 8 of 10 (80.0%)
   * - The other 23 files
     - 430 of 430
     - 264 of 264
   * - Total
     - 441 of 441 (100.0%)
     - 272 of 274 (99.3%)

Both totals are above 90%. Two branch arms are not reached:

.. list-table::
   :header-rows: 1

   * - Place
     - Arm
     - Test that would reach it
   * - ``cay_tcam_bank.sv`` line 85
     - Operand clock running with ``load_i`` low
     - None in the suite. The arm runs only with ``test_en_i`` asserted,
       which the top-level testbench ties low.
   * - ``cay_tcam_bank.sv`` line 102
     - Update clock running with ``request_i`` low
     - None in the suite, for the same reason.

Every one of the 15 cover points is hit:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Hits
   * - ``FullSeen``, ``PushPopFull``, ``FlushBusy``
     - ``cay_fifo``
     - 1,958,016, 44,818, 1,577
   * - ``CreditsExhausted_C``, ``SlotWithKeyWaiting_C``, ``ClassHit_C``
     - ``cay_key_frontend``
     - 635,619, 77,176, 573,909
   * - ``SrcMatch_C``, ``DstMatch_C``, ``RangeRead_C``
     - ``cay_port_range``
     - 680,069, 670,634, 218
   * - ``DropWhenFull_C``, ``ReadPushMeetsSet_C``, ``SetMeetsClear_C``
     - ``cay_reg_window``
     - 2,267, 2, 6
   * - ``FlipBehindSlot_C``, ``DataWhileHeld_C``, ``DiscardWhileHeld_C``
     - ``cay_update_engine``
     - 660, 2,146,437, 97

``ReadPushMeetsSet_C`` is reached by ``acl_axi_readback_meet`` and
``PushPopFull`` by the directed cases of the ``wrappers`` test.
