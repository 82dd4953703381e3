Verification
============

The block is verified against one transaction-level reference model. The model
is a linear search over the raw rules valid in the key's epoch, and the lowest
index wins. It never sees a label, a range slot, a class or a bank, so every
step that turns addresses and ports into the search key is checked end to end.
The model, the host model and the top-level tests are written from
``interface.rst`` and the top-level ports, without the RTL bodies. Expected
values always come from the model or from an independent implementation in the
testbench, never from the design.

The testbench is plain SystemVerilog under Verilator, with classes, queues and
tasks. Every test runs with assertions on, from random initial state of flops
and SRAMs (``--x-initial unique`` and ``+verilator+rand+reset+2``), on a fixed
seed.

Models
------

.. list-table::
   :header-rows: 1

   * - Model
     - File
     - Job
   * - Reference model
     - ``dv/tb/cay_tb_rules.svh``
     - Raw rules, rule sets per epoch and the linear-search classifier
   * - Label encoder
     - ``dv/tb/cay_tb_encoder.svh``
     - Basic, exclusive and adaptive schemes of "Scalable Packet
       Classification for IPv6 by Using Limited TCAMs", section 2, with every
       ID at least one bit and a 20-bit budget
   * - Trie image builder
     - ``dv/tb/cay_tb_trie.svh``
     - Bitmap nodes, leaf words, skip bytes, roots and results, placed over
       stages 1 to 15
   * - Host model
     - ``dv/tb/cay_tb_host.svh``
     - Rule, class, range and action images, bank masks and make-before-break
       command sequences
   * - Image model
     - ``dv/tb/cay_tb_image.svh``
     - Applies a command stream to a software copy of the tables, walks the
       tries as specified, and flags any write that changes what the current
       epoch sees
   * - Key source, result sink, AXI master, scoreboard
     - ``dv/tb/cay_acl_tb*.sv*``
     - Flows drawn from the rule set with random gaps, random and long sink
       stalls, AXI4-Lite with FIFO_FREE flow control and optional
       backpressure, and the checks below

The scoreboard checks that every result equals the reference model's answer in
that result's epoch, that results leave in key order with none lost or
duplicated (by tag), that a key's epoch is the old one when it was accepted
before the FLIP was pushed and the new one once ENGINE shows the new epoch and
never goes back, and that the latency is exactly 44 cycles whenever the result
queue is empty.

The AXI master checks the window's side of the protocol on every channel.
A response must stay valid and stable until it is taken, AW and W must be
taken together, one cycle before BVALID, and never while a write response
waits. AR must be taken one cycle before RVALID, and never while read data
waits. Every response must answer exactly one request, in order. A write
offered on both channels with no response waiting must be taken at once. The
master also checks that its own requests stay valid and stable until taken.

By default the master offers AW and W together and keeps BREADY and RREADY
high. These plusargs change that:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+AXI_SKEW=P``
     - 0
     - Percent of writes whose AW and W are offered apart: AW first, W
       first, or both after a common gap
   * - ``+AXI_GAP_MAX=N``
     - 4
     - Longest gap in cycles between AW and W
   * - ``+AXI_BREADY_LOW=P``
     - 0
     - Percent chance per cycle that BREADY drops for a stretch
   * - ``+AXI_RREADY_LOW=P``
     - 0
     - The same for RREADY
   * - ``+AXI_STALL_MAX=N``
     - 8
     - A stretch lasts 1 to N + 1 cycles and is followed by a ready cycle

Test plan
---------

Every test is listed in ``dv/tests/list.txt`` and run by ``make test``. Tests
whose names end in ``_min`` run the smallest build, where the source trie,
the ranges and the counters are absent and the tests check the reduced
behaviour.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``wrappers``, ``wrappers_macros``
     - SRAM, FIFO, delay line and clock gate wrappers, behavioural and tiled
       over the ASAP7 macro models, against a plain array model
   * - ``host_model``
     - Encoder example (maximum lengths 7, 6 and 4), budget rejection, single
       prefix and only child, image packing against the specification, the
       four 8,192-prefix capacity shapes walked against a plain longest-prefix
       match, make-before-break sequences checked by the image model
   * - ``frontend_unit``
     - Admission and credits, one key per cycle, slot planning, epoch stamp,
       class table priority and ternary match, default masks, range edges,
       double buffers and retire, reset in mid-traffic
   * - ``trie_unit``, ``trie_unit_macros``
     - Random prefix sets with /0, /128, every length mod 8, leaves, skip
       nodes and stage jumps, both epochs, epoch faults, empty roots, keys
       next to a slot that rewrites their path, read-back
   * - ``match_unit``
     - Label qualification, priority in and across banks, disabled banks,
       both epochs and retire, actions and default actions, counters with
       interleaved flows and READ-clear at every offset, 44-cycle timing,
       counter clearing after reset
   * - ``engine_unit``
     - Slot timing and hold, staging during a held slot, FLIP behind slots in
       flight, drain under a long sink stall, retire, halt and discard, every
       invalid and range case, read-back capture
   * - ``formal_sim``
     - The SVA form of the formal properties (``formal.rst``) under random
       legal stimulus, with resets in mid-traffic
   * - ``acl_reg_access``
     - Identification, ENGINE, unmapped and read-only accesses, IRQ_ENABLE,
       STATUS write-one-to-clear against a hardware set, ``irq_o``
   * - ``acl_first_keys``
     - First keys after reset miss with the default action and set no status
       bit, a key and an AXI access in the first cycle the block is open
   * - ``acl_cmd_errors``
     - Invalid opcode and table, absent tables, out-of-range indexes, FIFO
       overflow, the halt discarding a FLIP, the flush on clearing, recovery
   * - ``acl_basic_classify``
     - A random rule set loaded through the host, random keys at full rate
   * - ``acl_throughput``
     - Keys per cycle with no updates and with one write every 64 cycles,
       latency
   * - ``acl_banks``
     - Banks compared per lookup on the 8-class rule mix
   * - ``acl_flip_traffic``, ``acl_flip_stall``, ``acl_flip_behind_write``
     - Epoch boundary under full traffic, FLIP under a long sink stall with
       retire writes overflowing the FIFO and recovery, FLIP right behind a
       write to each double-buffered table
   * - ``acl_reencode``
     - Full re-encode of 1,000 referenced prefixes with 2,048 rules under
       full-rate traffic
   * - ``acl_capacity_*``
     - 8,192 prefixes per direction in each capacity shape
   * - ``acl_corners``
     - /0 and /128, port ranges at 0 and 65535, full range, lo above hi, key
       under an ancestor against a rule on a zero-extended descendant label,
       single prefix and only child
   * - ``acl_slot_adjacent``
     - Keys in the cycles around a slot that rewrites the node or rule they
       read
   * - ``acl_counters``
     - Exact counts, READ-clear at every offset, counter cleared before an
       index is reused
   * - ``acl_reset_traffic``
     - Reset in mid-traffic, mid-update and mid-drain, then normal operation
   * - ``acl_axi_backpressure``
     - ``acl_reg_access`` and ``acl_cmd_errors`` with AW and W skewed and
       BREADY and RREADY dropped at random, responses held while further
       writes and reads wait, and a classification with one update
   * - ``acl_axi_readback_meet``
     - A READ pushed at every offset around the capture of the READ ahead
       of it, read-back valid sampled in the push cycle and after it, and
       exactly one offset where both meet and the bit ends clear
   * - ``acl_axi_fifo_full_pop``
     - A FLIP held in its drain with the FIFO full behind it, and a WRITE
       beside a FIFO_FREE read at every offset around the first pop once
       the sink resumes. The answer, STATUS and the written entry must agree
       with the FIFO_FREE value of that cycle

Cover points
------------

The RTL carries ``CAY_COVER`` points next to its assertions (credits
exhausted, a slot while a key waits, class hits, and others in each unit).
The test plan's own cover points are the items of the table above. Each one is
counted as reached only when the test that owns it passes.

``acl_axi_readback_meet`` reaches ``ReadPushMeetsSet_C`` of the register
window, and ``acl_axi_backpressure`` reaches the arms that hold BVALID and
RVALID while the ready is low. This was checked by running the three default
``acl_axi_*`` tests on the default coverage build of
``dv/coverage/run_coverage.py``. ``PushPopFull`` of ``cay_fifo`` cannot be
reached from the top-level ports. A CMD or DATA write that meets the first pop
from a full command FIFO reads FIFO_FREE as zero in its cycle, so it must be
dropped, and ``acl_axi_fifo_full_pop`` checks that it is. Only the
``wrappers`` unit test pushes and pops a full FIFO in one cycle.

Formal and protocol models
--------------------------

``make formal`` runs the SymbiYosys proofs described in ``formal.rst``.
``make model`` runs the Murphi models of the update protocol described in
``protocol_model.rst``. ``make formal`` runs in CI, and ``make model`` does
not.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults drawn with ``shuf``
from a fixed random source by ``dv/mutants/draw.py``, about half of them on
control lines, each with the test that must catch it. These are deliberate
test bugs. ``make mutants`` applies each one to a copy of the tree under
``build/mutants`` and runs its test there. A build failure or a wall-clock
time-out does not count as a kill.

In the last ``make mutants`` run, 28 of the 30 were killed and the other two
(M04 and M21, reset values of flops that reach no output) were proved
equivalent with eqy, so none is waived. M13 and M14 sit in the resolve's
branch without counters, which only the smallest build contains, so their test
is ``match_unit_min``. M11, which keeps read-back valid from ever rising,
survived ``acl_reg_access`` at first. That test now reads a table back and
follows read-back valid, and kills it. M12 is caught by ``formal_sim``.

Continuous integration
----------------------

CI runs ``bash .ci/run`` on a clean clone. The script installs what is missing
from Debian, checks that every tool is on the path, and then runs six make
targets on every core that ``nproc`` reports. ``make test`` and then ``make
coverage`` run at normal priority. ``make lint``, ``make elab``, ``make
formal`` and ``make mutants`` run beside them at a lower priority (``nice``
10), so that they fill the cores that the tests leave idle without delaying
the top-level testbench. Each step writes its own log under ``build/ci/``,
which is printed whole when the step ends, followed by its time and the load
average. The script closes with a table of the steps and then the test
runner's own ``N passed, M failed`` line, and it exits non-zero when any step
fails.

``dv/run_tests.py`` builds each testbench once per build and runs every test
of that testbench on the one binary. The two builds of ``cay_acl_tb`` start
first, with half the cores each, because their C++ takes longest. Every test
starts as soon as its testbench is built, and among the tests that are ready
the longest expected one starts first. The expected time is the test's time in
the last run (``build/test/durations.json``), or its ``timeout=`` field when
there is none, as on a clean clone. A long test must therefore carry a
``timeout=`` that ranks it ahead of the short ones. The model is compiled at
``-O1``, except code that runs once and the one large coroutine that holds the
top-level test sequences, which are compiled at ``-O0``.

``make mutants`` builds each mutant's testbench at ``-O0``, because each
mutant's test runs for seconds, and runs the mutants side by side on two cores
each, the mutants of the top-level testbench first. A mutant with a proof in
``dv/mutants/eqy/`` is not simulated. Its proof compares the mutated unit with
the unmutated one in eqy, with every flop started from its reset value and the
asynchronous resets turned into logic, so that a changed reset value is
compared like any other value. M04 and M21 are proved equivalent this way. A
proof that eqy cannot close fails the step, as does a surviving mutant.

The table gives the step times of the last run of ``.ci/run`` on a clean clone
with all 8 cores, next to the earlier serial script, at a load average of 4 to
16 with little other work on the machine. ``make test`` ran beside the chain
of lint, elab, formal and mutants. ``make mutants`` failed in that run on the
two eqy proofs, whose file lists lacked the shared SRAM array module. With the
lists fixed, ``python3 dv/mutants/run.py --ids M04 M21`` proves both
equivalent in 10 s.

.. list-table::
   :header-rows: 1

   * - Step
     - Serial script, 8 cores
     - This script, 8 cores
   * - ``make lint``
     - 85 s
     - 59 s
   * - ``make test`` (64 tests)
     - 1,565 s (46 tests)
     - 2,200 s
   * - ``make elab``
     - 116 s
     - 112 s
   * - ``make coverage``
     - not in CI
     - 1 s, on the data of ``make test``
   * - ``make formal``
     - 122 s
     - 51 s
   * - ``make mutants``
     - 1,582 s
     - 1,849 s
   * - Whole run
     - about 58 minutes
     - 2,201 s

The whole run missed the half hour that CI aims at by about 7 minutes. The
length is set by ``make test``, whose twelve change tests at capacity each
load an 8,192-prefix trie (1.1 to 1.6 million cycles) and took 572 s to
1,160 s each beside the mutants. The test wall times of that run add up to
12,864 s and the mutant times to 6,839 s, each mutant on two cores, so a run on
two cores needs several hours of work at that load and would not fit the
two-hour limit of CI. A run on two cores (``taskset -c 0,1``) was started and
its figures are in ``known_issues.rst``.


Timing
------

``make synth`` synthesizes the default build at full size with the stock ORFS
Yosys flow on ASAP7 (``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``)
and times the netlist with OpenSTA at the slow corner against the 2,222 ps
clock of ``syn/cay_acl.sdc``, with the macro Liberty files. Every instance of
the rule entry, the bank, the trie stage, the trie root and the trie result
table elaborates to one module, which ``syn/merge_modules.tcl`` compares and
keeps, so that each is mapped once. The flat netlist takes too much memory in
OpenSTA, so the bank is timed on its own and then stands in the top level as
the timing model that OpenSTA writes for it. ``syn/timing_report.py`` prints
the summary into ``build/synth/timing_summary.txt`` and fails the target when
a section is missing or a slack is negative.

No net is buffered before placement, so a gate that drives many loads shows a
large delay, and so does the gate after it, because of the slow edge it
receives. The summary therefore splits each path into the delay of the cells
that drive 32 or more loads or 40 fF (fan-out) and the rest (logic).

The figures below come from ``make synth`` on the default build. Synthesis
took 25 minutes with a peak of 0.8 GB. The two OpenSTA runs took 1.1 GB and
2.5 GB.

.. list-table:: Full-size netlist
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 4,153,122
   * - Flops
     - 706,870
   * - Clock gates
     - 2,080
   * - Macros
     - 480 ``fakeram7_256x256``, 34 ``fakeram7_2048x39``, 16
       ``fakeregfile_128x64``
   * - Area
     - 2,044,913 um2, of which 1,438,400 um2 in macros

.. list-table:: Worst slack of each path group (ps)
   :header-rows: 1

   * - Group
     - Slack
     - Path
   * - reg2reg
     - -4,036
     - Slot bus data bit 0 to the trie roots and the default actions
   * - in2reg
     - 611
     - ``test_en_i`` to the bank clock gates
   * - reg2out
     - 1,327
     - Result queue read pointer to ``result_o``
   * - in2out
     - 1,214
     - ``s_axi_awvalid_i`` to ``s_axi_wready_o``

The ten worst register paths all start at the slot bus register. One inverter
in the update engine drives each data bit to 173 loads (703 fF), mostly the
write data pins of the trie macros, and takes 4.5 ns before placement. The
logic behind it is one AND-OR gate, which takes 1.6 ns on the 9.9 ns edge.

.. list-table:: Named paths and bank stages (ps)
   :header-rows: 1

   * - Path
     - Slack
     - Arrival
     - Fan-out
     - Logic
   * - Slot bus to the tables
     - -4,036
     - 6,188
     - 4,500
     - 1,688
   * - Slot bus to the bank update registers
     - -3,342
     - 5,498
     - 4,500
     - 997
   * - Hit vector into the bank encoders (bank encode stage)
     - 1,624
     - 577
     - 0
     - 577
   * - Trie access cycle (rank popcount, base add, address mux to 16 macro
       address pins)
     - 554
     - 1,618
     - 536
     - 1,082
   * - Root epoch select and root decode
     - 865
     - 1,349
     - 0
     - 1,349
   * - Counter bypass (read slot decode, forward select)
     - 369
     - 1,817
     - 966
     - 851
   * - Register window read mux
     - 1,761
     - 449
     - 0
     - 449
   * - Bank operand load (assembly stage, to the bank pins)
     - 768
     - 205
     - 0
     - 205
   * - Bank compare stage
     - 587
     - 1,616
     - 998
     - 618
   * - Bank entry write
     - 482
     - 629
     - 0
     - 629
   * - Cross-bank encode stage
     - 1,647
     - 566
     - 0
     - 566

The bank encode row adds the bank model's clock to ``hits_o`` delay (91 ps)
to the 486 ps that OpenSTA reports from ``hits_o`` to the encoder registers.
The model carries the clock gate latency of the bank (488 ps) on its clock
pin, and OpenSTA subtracts it from the output arcs while the top-level clock is
ideal, so the summary itself shows this path 488 ps too short.

In the compare stage the key's epoch register drives 641 pins in the 128
entries (580 fF), which takes 1.0 ns before placement. Every bank stage holds
less than 1.1 ns of logic, so the banks keep one cycle per stage. The write
data of a rule reaches its entries through a register in each bank, loaded at
the assembly step, so that the slot bus drives 16 bank registers instead of
2,048 entries.


Gate level
----------

``make gate-reset`` and ``make gate-test`` check the synthesized netlist of
the ``small`` build, which ``rtl/cay_acl_small.f`` defines as the smallest
build with one bank of 16 rules, 64 trie words per stage and 256 trie
results. Both targets take the parameters from that file list, so the netlist
and the testbench cannot drift apart. ORFS synthesizes the top with them as
``make synth`` does, and make writes them into ``cay_acl_netlist_pkg`` beside
the netlist. ``dv/gate/cay_acl_gate.sv`` stands in for ``cay_acl`` in the
top-level testbench and stops the simulation at time zero when the
testbench's parameters differ from the netlist's. Neither target runs in CI.

``make gate-reset`` simulates the netlist in Icarus with the ASAP7 Verilog
cell models (typical corner) and the macro models of ``dv/macros``, so every
flop, latch and SRAM word starts at X. Reset is held for 8 cycles with idle
inputs and every sink ready. The eight control outputs (``key_ready_o``,
``result_valid_o``, the five AXI ready and valid outputs and ``irq_o``) must
be known in reset and in each of the 400 cycles after it, no response may be
valid in reset, and ``key_ready_o`` must rise.

``make gate-test`` runs one top-level test (``GATE_TEST``, by default
``small_classify``) on the netlist under Verilator, with the seed that ``make
test`` gives ``acl_small_classify``. Verilator did not finish the netlist with
the vendor cell models. It inlines each cell instance in a time that grows
with the square of the instances of that cell (inlining the trie stage's
12,000 cells took 4 s and the trie root's 38,000 took 95 s), and a first
version of the target was stopped by the kernel at 7.0 GB after 26 minutes,
still in Verilator. The target therefore first writes a functional netlist
(``make gate-functional``), in which Yosys replaces every standard cell by the
function and flop or latch of its cell in the Liberty files that synthesis
mapped to. The design hierarchy and the macro instances are kept. Verilator is
two-state and ignores specify blocks, so the vendor models would add only
their logic function, which the Liberty files give directly. The X behaviour
of the vendor models is checked by ``make gate-reset``. ``GATE_TB_LIST`` names
another testbench file list when needed.

The figures below were measured with two cores on a shared machine at a load
average of 8 to 20, so wall times exceed CPU times.

.. list-table:: Gate-level netlist of the ``small`` build
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Cells
     - 349,100, of which 33,837 flops, 18 clock gate latches and 409
       ``fakeram7_2048x39`` macros
     - ``make gate-test`` (synthesis report)
   * - Cells in distinct modules
     - 154,117 (the 15 trie stages and the 16 rule entries are one module
       each)
     - ``make gate-test`` (synthesis report)
   * - Synthesis
     - 609 s, 372 s CPU, 0.43 GB
     - ``make gate-test``
   * - Functional netlist (Yosys)
     - 72 s, 1.8 GB
     - ``make gate-test``
   * - Verilator
     - 394 s, 388 s CPU, 5.7 GB
     - ``make gate-test``
   * - C++ compile, two jobs at ``-O0``
     - 401 s, 789 s CPU, 2.2 GB
     - ``make gate-test``
   * - ``small_classify``
     - passed at seed 1 in 64 s, 3,001 keys with no mismatch. Run again at
       the seed of ``acl_small_classify``, it checked the same 3,181 keys in
       the same 10,342 cycles, with the same 1,867 hits, as that test on the
       RTL
     - ``make gate-test``, then its binary
   * - Icarus build and run
     - 539 s and 93 s, 3.6 GB
     - ``make gate-reset``
   * - Reset from X
     - passed: every control output known in reset and after it, and
       ``key_ready_o`` high 2 cycles after the release
     - ``make gate-reset``

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

These faults were planted on purpose in a copy of the functional netlist
outside the repository, to show what ``make gate-test`` catches. Each copy was
built with the target's Verilator and compiler options and run at the seed of
``acl_small_classify``. Neither is a switch in the netlist flow or the design.

.. list-table::
   :header-rows: 1

   * - Test bug
     - Change in the copy
     - Outcome
   * - Inverted result bit
     - The resolve's result register takes result bit 10 (action bit 9)
       inverted
     - Failed: all 3,181 results mismatched, the first one at cycle 4,478
   * - Label compare of one bit
     - In the rule entry (all 16 instances), the equality of destination
       label bit 1 with the rule's value is replaced by the key bit, so a key
       bit of 1 also matches a rule bit of 0
     - Not caught: the same figures as without the fault. A label bit is
       compared only within the key's label length, so bit 1 counts only for
       destination labels of 19 or 20 bits, and the test's labels are shorter
