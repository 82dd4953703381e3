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
   * - Full-size timing at 450 MHz (``make synth``)
     - Missed after two attempts. ``make synth`` now ends with a netlist of
       the whole default build (4,153,122 cells) and a timing report, but the
       worst register-to-register slack is -4,036 ps at 2,222 ps, before
       placement. The ten worst paths start at the slot bus register of the
       update engine. One inverter drives each slot bus data bit to 173
       loads (703 fF, mostly trie macro write-data pins) and takes 4.5 ns
       unbuffered, and the one AND-OR gate behind it takes 1.6 ns on that
       slow edge. The first attempt showed -34,590 ps on the same bus, which
       then drove every one of the 2,048 rule entries; the bank update
       registers removed that load. The remaining fix is in the update
       engine: hold the slot bus data in a clock-gated register without the
       recirculating hold mux, with a copy per group of tables. A multicycle
       exception for the bus was tried and not kept, because the hold mux
       feeds the same net (-3,663 ps). Every other named path meets, the
       tightest being the counter bypass at +369 ps.
   * - Bank timing model in ``make synth``
     - The flat netlist needs more than 12 GB in OpenSTA, so the bank is
       timed alone and stands in the top-level run as a timing model. The
       model carries the bank's clock gate latency (488 ps) on its clock
       pin, and OpenSTA subtracts it from the output arcs while the top-level
       clock is ideal, so the top-level run shows paths out of a bank 488 ps
       short. The bank-encode figure in the verification guide is corrected
       by hand.
   * - Timing margin of the trie stages
     - ``make synth-unit`` (slow corner, before placement) shows the trie
       data cycle at 1.01 ns after the SRAM clock-to-output, or 1.13 ns
       counted from the row-select flop, which drives 1,024 row-mux inputs.
       The access cycle holds 0.80 ns of logic plus about 530 ps for one gate
       driving the address pins of 16 macros. After clock tree synthesis of
       the 256-word stage in ``make pnr``, the access path met with +22.1 ps,
       with about 1.08 ns of logic and 640 ps of buffers. The margin must be
       checked again on a routed full-size stage.
   * - Layout (``make pnr``)
     - Missed. ``cay_trie_stage`` at 256 words did not complete global routing
       (8,210 congestion overflows at 35 % utilization). Its first attempt
       stopped in clock tree synthesis at the buffer limit with -235 ps hold at
       the macro write-data pins, which the port delays now counted from a
       flop's clock pin remove. ``cay_port_range`` at full size passes (``make
       pnr-cay_port_range``: every net routed, no DRC, lowest slack +28.5 ps,
       hold at BC). The rule bank with 8 entries was stopped in detailed
       routing (5,159 violations at 30 % of the first pass, after 40 minutes),
       and the key front end, update engine and register window were not run.
       ``cay_resolve`` is fixed in size by the rule count and is not in the
       unit set. No release is claimed.
   * - Gate-level checks (``make gate-test``, ``make gate-reset``)
     - Passed on the ``small`` build only (one bank of 16 rules, 64 trie
       words per stage, 256 results, no source trie, ranges or counters).
       No netlist with the source trie, the ranges, the counters or the full
       sizes has been simulated. ``make gate-test`` runs one test,
       ``small_classify``, on a netlist in which every cell is replaced by
       its Liberty function, because Verilator did not finish the netlist
       with the vendor cell models (see the gate-level section of
       ``verification.rst``). The vendor models run only in the Icarus reset
       check, which watches the control outputs and sends no keys, and the
       Liberty functions were not compared with the vendor models cell by
       cell. The test's build takes 13 minutes on two cores of a shared
       machine and 5.7 GB in Verilator. A deliberate fault in the netlist's
       compare of destination label bit 1 was not caught, because that bit
       counts only for labels of 19 or 20 bits and ``small_classify`` makes
       shorter ones.
       The 64-word trie stages are tiled from 27 ``fakeram7_2048x39`` macros
       each, because ``cay_sram_array`` tiles only the 256 x 256 and 2048 x
       39 one-port macros, so the area of this netlist says nothing about a
       64-word stage. ``fakeram7_64x256`` would fit one.
   * - Init done registered twice
     - Not folded. The register window delays init done by one cycle to open
       its ports, and the key front end's ready register plans key ready from
       init done, slots and credits. Sharing one register needs a new
       connection at the top and a new proof of both units' reset
       properties.
   * - CI run time (``.ci/run``)
     - Missed. The last run on 8 cores took 2,201 s against the half hour
       that CI aims at, with ``make test`` (64 tests) the longest step at
       2,200 s. The twelve change tests at capacity each load an 8,192-prefix
       trie and took 572 s to 1,160 s each.
   * - CI on two cores
     - Not measured to the end. A run of ``.ci/run`` pinned to two cores
       (``taskset -c 0,1``) was stopped after 68 minutes, before
       it ended. By then it had passed ``make lint`` (369 s), ``make elab``
       (1,236 s) and ``make formal`` (746 s), built both top-level testbenches
       (342 s and 238 s), run 12 of the 64 tests (the change, re-encode and
       capacity tests, 292 s to 756 s each, two at a time) and 7 of the 30
       mutants. A two-core machine would therefore likely pass the two-hour
       limit of CI. Cutting the change tests' load time (each 8,192-prefix load
       is 1.1 to 1.6 million cycles of slot writes) and the mutant builds is
       the open work.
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
   * - Prefix changes at capacity
     - Prefixes are added and deleted in place and labels stay stable. On
       all four 8,192-prefix shapes every single-prefix change committed
       (``host_model``, 60 per shape, and the ``acl_churn_*`` tests, 30 per
       shape in each build). This relies on the host leaving 256 words free
       in each stage at the initial load. Packed full, the clustered shape
       (stages 3 to 5 at 1,024 of 1,024 words) rejected most changes, and
       with 128 words left free it rejected 35 of 200, because a block of 45
       to 57 nodes found no free run. The limit is the host's placement, not
       the hardware: the shape needs about 4,020 of 15,360 words.
   * - Rule changes at 2,040 of 2,048 entries
     - A modify or move needs an entry free in the current epoch with no
       overlapping rule between it and the rule's place. ``acl_rule_churn``
       rejected 19 of 200 changes (default build) and 59 of 200 (smallest
       build), and ``host_model`` 195 of 300 with heavily overlapping rules.
       The limit is the hardware's structure (priority is the index), made
       worse by the host's placement, which never moves neighbouring rules
       over several updates to bring a free entry closer.
   * - Long change tests
     - The CI variants of the churn tests make 30 changes per shape. The
       variants with 200 changes are in ``dv/tests/list_long.txt``, outside
       CI (``python3 dv/run_tests.py --test-list dv/tests/list_long.txt``),
       because each 8,192-prefix load takes 1.1 to 1.6 million cycles. Two
       of the eight were run and passed (``acl_churn_clustered_min_long``,
       ``acl_churn_host_per_64_min_long``).
   * - Capacity tests
     - Only the clustered shape fills the source trie to 8,192 prefixes. The
       other three shapes fill the destination trie, to keep the test time
       down. An initial load writes each trie word twice (next epoch, then
       the retire write), which doubles the load time.
   * - Full command FIFO at the top
     - A push and a pop on a full command FIFO cannot happen through the
       ports, because the window drops a command write while FIFO_FREE is
       zero. The cover point ``PushPopFull`` is hit by the directed cases of
       the ``wrappers`` test, which ``make coverage`` counts.
   * - Verilator and SVA
     - Verilator 5.052 does not report a failure of a property whose
       antecedent spans several cycles and whose consequent is a top-level
       ``||`` (for example ``a [*2] |=> (!a || b)``). No RTL assertion uses
       that form.
   * - Protocol models
     - The Murphi models leave out the range error, counter READ-clear,
       back-to-back updates, AXI timing, reset and key contents, as
       ``protocol_model.rst`` explains.
