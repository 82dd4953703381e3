Known issues
============

Every failing test, missed target, skipped or waived check and feature not yet
built is listed here with its reason. Figures name the make target that
measured them.

Targets and checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status and reason
   * - Full-size synthesis and timing (``make synth``)
     - Missed: the full-size design has not been synthesized to a netlist, so
       no cell count or slack of the whole block exists yet. Two attempts
       were made with ``make synth``. The flat synthesis sat in Yosys's
       ``share`` pass for over 40 minutes and was stopped (peak memory 5.6 GB).
       With ``SYNTH_HIERARCHICAL = 1`` the run passed ``share`` but then maps
       each of the 2,048 rule entries as its own module, at about 25 modules
       a minute, and had not finished after about 100 minutes. The best
       figures are the unit runs of ``make synth-unit`` in the README, which
       all meet 2,222 ps. Keeping each bank as one module that is mapped once
       for all 16 instances should bring the run within an hour.
   * - Timing margin of the trie stages
     - Unit synthesis (ORFS Yosys and OpenSTA, slow corner, before
       placement) meets 2,222 ps in every unit, but three paths hold more
       than the 1.1 ns of logic that the architecture allows per stage: the
       trie data cycle (about 1.23 ns after the SRAM's clock-to-output), the
       trie access cycle (about 1.15 ns plus the fan-out to 16 macro address
       pins) and the root epoch select (about 1.19 ns). They must be
       checked again after placement.
   * - Layout (``make pnr``)
     - Not built. It is a release step outside the per-landing CI.
   * - Coverage (``make coverage``)
     - Measured by ``make coverage`` (run with ``--no-build`` on builds made
       by hand with the script's own Verilator command) over 12 top-level
       tests in each build: 100.0 % of lines (403 of 403) and 98.8 % of
       branches (247 of 250), with no exclusion. Two of 15 cover points were
       never hit: ``PushPopFull`` (``cay_fifo``, a push and a pop on a full
       FIFO) and ``ReadPushMeetsSet_C`` (``cay_reg_window``, a READ pushed in
       the cycle its predecessor's data is captured), so the check fails. The
       uncovered branch arms are the held B and R responses of the window
       (the top-level testbench keeps ``bready`` and ``rready`` high) and the
       operand register's idle arm under ``test_en_i``. Coverage is not yet in
       CI, because each of its two builds took over 30 minutes on a shared
       machine, and the script's build step has not been run end to end.
   * - CI run time
     - ``.ci/run`` takes longer than the ten minutes it aims at, because the
       top-level testbench of the full design takes several minutes to
       compile and every mutant builds its own testbench. On this 8-core machine
       the steps took 85 s (lint), 1,565 s (test), 116 s (elab), 122 s
       (formal) and 1,582 s (mutants), about 58 minutes in all.
   * - Mutants M04 and M21
     - Waived in ``dv/mutants/waivers.tsv`` as equivalent. Each changes the
       reset value of a flop that reaches no output (M04 feeds only an
       assertion, M21 is masked by a valid bit that resets to zero). The
       argument is written down, not proved with eqy.
   * - Whole-block drain bound
     - The drain bound of 44 + 64 + 1 cycles is checked in simulation
       (``acl_flip_stall``) and in the protocol model, but the formal proof
       of the engine assumes results return within 8 cycles. A proof with
       the full bound did not close in 15 minutes.
   * - Register window testbench
     - The window has no testbench of its own. It is covered by the
       top-level tests and by the formal proof of its STATUS, flush and
       interrupt rules.

Test infrastructure
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status and reason
   * - Host model, prefix-set changes near capacity
     - When the prefix set changes, the host copies the whole trie into free
       words, so such an update is rejected above about 4,000 prefixes per
       direction. A re-encode of an unchanged prefix set is done in place and
       works at any size.
   * - Host model, rule changes
     - Rules are placed by their raw index, so a change to anything but a
       rule's prefixes is made as a delete in one update and an add in a
       later one.
   * - Capacity tests
     - Only the clustered shape fills the source trie to 8,192 prefixes. The
       other three shapes fill the destination trie, to keep the test time
       down. An initial load writes each trie word twice (next epoch, then
       the retire write), which doubles the load time.
   * - Verilator and SVA
     - Verilator 5.052 does not report a failure of a property whose
       antecedent spans several cycles and whose consequent is a top-level
       ``||`` (for example ``a [*2] |=> (!a || b)``). No RTL assertion uses
       that form.
   * - Protocol models
     - The Murphi models leave out the range error, counter READ-clear,
       back-to-back updates, AXI timing, reset and key contents, as
       ``protocol_model.rst`` explains.
