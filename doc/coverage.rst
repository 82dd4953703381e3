Coverage
========

Code coverage is measured with Verilator on the top-level testbench
``cay_acl_tb`` in two builds: the default build and the smallest build, where
the source trie, the port ranges and the counters are left out
(``rtl/cay_acl_min.f``). Together the two builds elaborate both arms of every
build option, so no line is excluded for being absent from one build. The
macro-tiled SRAM wrappers (``CAY_USE_MACROS``) are not elaborated in either
build and have no coverage points. The ``wrappers_macros`` and
``trie_unit_macros`` tests of ``make test`` exercise them.

Each testbench is built with the flags of ``make test`` plus
``--coverage-line`` and ``--coverage-user``. Toggle coverage is off. Verilator
counts a point for every procedural block and for every arm of an ``if``, a
``case`` or a conditional operator inside one. Continuous assignments carry no
points. Every ``CAY_COVER`` property in the RTL becomes a user point.

Running coverage
----------------

You run the measurement with ``make coverage``, which calls
``dv/coverage/run_coverage.py``. The script does the following:

#. builds ``cay_acl_tb`` in both builds under ``build/coverage/``,
#. runs the tests listed below on the seeds and plusargs of
   ``dv/tests/list.txt``, each writing its own data file to
   ``build/coverage/data/``,
#. merges the data into ``build/coverage/merged.dat`` with
   ``verilator_coverage`` and writes an annotated copy of the sources to
   ``build/coverage/annotated/``,
#. applies ``dv/coverage/exclusions.txt`` and prints a table of lines and
   branches per RTL file, the total and every cover point with its hit count,
#. lists the uncovered lines per file in ``build/coverage/uncovered.txt``.

The script uses four jobs (``--jobs`` changes this). ``--no-build`` reuses the
builds already in ``build/coverage/``. ``--units`` adds the unit tests that run
in seconds (``wrappers``, ``frontend_unit``, ``trie_unit``, ``engine_unit``,
``engine_unit_min``, ``match_unit``, ``match_unit_min`` and ``formal_sim``).

Points are merged over instances, so a source line or branch arm counts as hit
when any instance of its module reaches it. A source line counts as hit only
when every block that spans it was reached. A cover point likewise counts per
source location, so ``FullSeen`` in ``cay_fifo.sv`` is hit when either FIFO
fills.

The run passes when line coverage and branch coverage are each at least 90%
and every cover point is hit. A build or test failure, a missing tool and an
exclusion that matches no point each count as a failed check. The script ends
with a line ``N passed, M failed`` and exits non-zero on any failure.

Tests
-----

Every test below runs in both builds. The tests that take minutes
(``reencode``, ``capacity`` and ``banks``) are left out to keep the run short.

.. list-table::
   :header-rows: 1

   * - Test
     - Reaches
   * - ``acl_reg_access``
     - Register window decode, read-only and unmapped accesses, interrupt
   * - ``acl_first_keys``
     - Reset release, default action, first-cycle access
   * - ``acl_cmd_errors``
     - Every command error, FIFO overflow, halt and flush
   * - ``acl_basic_classify``, ``acl_throughput``
     - Full-rate key path, slots stolen by updates
   * - ``acl_flip_traffic``, ``acl_flip_stall``, ``acl_flip_behind_write``
     - Epoch flip, drain under sink stall, retire
   * - ``acl_corners``, ``acl_slot_adjacent``
     - Prefix and range edges, keys beside a rewriting slot
   * - ``acl_counters``
     - Counter read, clear and bypass
   * - ``acl_reset_traffic``
     - Reset in mid-traffic, mid-update and mid-drain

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

The figures below were printed by ``python3 dv/coverage/run_coverage.py
--no-build`` on the two builds of ``cay_acl_tb``, which had been built with the
same Verilator command as the script's build step. The unit tests were not
part of this run. The 24 tests took 42 s on four jobs. Each coverage build
took about 35 minutes on a shared machine, almost all of it in the C++
compiler.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``cay_reg_window.sv``
     - 78 of 78
     - 28 of 30 (93.3%)
   * - ``cay_tcam_bank.sv``
     - 7 of 7
     - 5 of 6 (83.3%)
   * - The other 20 files
     - 318 of 318
     - 214 of 214
   * - Total
     - 403 of 403 (100.0%)
     - 247 of 250 (98.8%)

Both totals are above 90%. Three branch arms are not reached:

.. list-table::
   :header-rows: 1

   * - Place
     - Arm
     - Test that would reach it
   * - ``cay_reg_window.sv`` line 241
     - ``bvalid_q`` held while ``s_axi_bready_i`` is low
     - ``formal_sim``, whose AXI master drops ``bready`` at random
   * - ``cay_reg_window.sv`` line 347
     - ``rvalid_q`` held while ``s_axi_rready_i`` is low
     - ``formal_sim``, which drops ``rready`` at random
   * - ``cay_tcam_bank.sv`` line 66
     - Operand clock running with ``load_i`` low
     - None in the suite. The arm runs only with ``test_en_i`` asserted,
       which the top-level testbench ties low.

Two of the 15 cover points are not hit, so the run fails its cover point
check:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
     - Test that would reach it
   * - ``PushPopFull`` (``cay_fifo.sv`` line 111)
     - Push and pop in one cycle on a full FIFO
     - A top-level test that keeps the command FIFO full while the engine
       pops, for example ``acl_cmd_errors`` with writes issued during a
       drain
   * - ``ReadPushMeetsSet_C`` (``cay_reg_window.sv`` line 384)
     - A READ command pushed in the cycle that the read-back capture sets
     - Back-to-back READ commands written without waiting for the capture,
       or ``formal_sim``
