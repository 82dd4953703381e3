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
       stalls, AXI4-Lite with FIFO_FREE flow control, and the checks below

The scoreboard checks that every result equals the reference model's answer in
that result's epoch, that results leave in key order with none lost or
duplicated (by tag), that a key's epoch is the old one when it was accepted
before the FLIP was pushed and the new one once ENGINE shows the new epoch and
never goes back, and that the latency is exactly 44 cycles whenever the result
queue is empty.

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

Cover points
------------

The RTL carries ``CAY_COVER`` points next to its assertions (credits
exhausted, a slot while a key waits, class hits, and others in each unit).
The test plan's own cover points are the items of the table above. Each one is
counted as reached only when the test that owns it passes.

Formal and protocol models
--------------------------

``make formal`` runs the SymbiYosys proofs described in ``formal.rst``.
``make model`` runs the Murphi models of the update protocol described in
``protocol_model.rst``. Neither runs in CI.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults drawn with ``shuf``
from a fixed random source by ``dv/mutants/draw.py``, about half of them on
control lines, each with the test that must catch it. These are deliberate
test bugs. ``make mutants`` applies each one to a copy of the tree under
``build/mutants`` and runs its test there. A build failure or a wall-clock
time-out does not count as a kill.

In the last ``make mutants`` run, 28 of the 30 were killed and two were waived
as equivalent in ``dv/mutants/waivers.tsv`` (M04 and M21, reset values of flops
that reach no output). M13 and M14 sit in the resolve's branch without
counters, which only the smallest build contains, so their test is
``match_unit_min``. M11, which keeps read-back valid from ever rising,
survived ``acl_reg_access`` at first. That test now reads a table back and
follows read-back valid, and kills it.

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
