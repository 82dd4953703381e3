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
     - Met before placement only. The worst slack of ``make synth`` on
       revision 1.1 is +487.4 ps (register to register, in a bank) and
       +611.1 ps (input to register) at 2,222 ps with an ideal clock and no
       wire load, and no path runs from a block input to a block output.
       The layout of the whole block has not been timed (see Layout below).
   * - Timing margin of the trie stages
     - ``make synth`` on revision 1.1 (slow corner, before placement) shows
       the trie data cycle at 1,232 ps from the macro read data (+982.4 ps
       slack) and the access cycle at 1,258 ps (+914.1 ps), of which 531 ps
       is one gate driving the address pins of 16 macros. The routed 64-word
       stage has its tightest setup path in the data cycle, at +283.0 ps (WC,
       ``make pnr-cay_trie_stage``). After clock tree synthesis of the
       256-word stage in ``make pnr``, the access path met with +22.1 ps in
       the earlier floorplan and +249.0 ps with the macros in facing
       columns. The margin must be checked again on a routed full-size
       stage.
   * - Memory macros at the slow and fast corners
     - Missed. The PDK has one Liberty view of each macro, at the typical
       corner (``tt_1.0_25.0``, 0.7 V, 25 C), and ``syn/config.mk`` adds the
       views of ``fakeram7_256x256``, ``fakeram7_64x256``,
       ``fakeram7_2048x39`` and ``fakeregfile_128x64`` to the libraries of
       both the WC and the BC corner. No derate is applied in this revision,
       so every macro arc (read access, write setup and write hold) is timed
       at typical in both corners. The WC and BC slacks of ``cay_trie_stage``,
       ``cay_trie_result`` and ``cay_resolve`` in ``make pnr`` and the slacks
       of ``make synth`` and ``make synth-unit`` are therefore not slow- and
       fast-corner figures on the paths that start or end at a macro. These
       are the macro read data to flops (among them the trie stage's data
       cycle, the tightest setup path of all layouts at +283.0 ps at WC), the
       flops to the macro address, enable and write data pins, and the hold
       repairs at the write data pins of the trie result table and the
       resolve, whose 50 ps margin was met against the typical hold
       requirement. This misses the requirement of no negative setup or hold
       slack at the slow and fast corners on those paths.
   * - Layout (``make pnr``)
     - Passed by all nine units, the rule bank (8 of 128 entries), the trie
       stage (64 words) and the trie result table (2,048 of 16,384 entries)
       at reduced sizes. Eight units were laid out on revision 1.1. The
       update engine keeps its release 1.0 layout, because 1.1 synthesizes
       it to the same netlist. The trie result table and the resolve need
       hold repaired at a 50 ps margin (``HOLD_SLACK_MARGIN`` in
       ``syn/units.mk``). The whole block is not laid out (see Logic in no
       layout run). Figures are in the verification guide, section Layout.
   * - Trie stage at 256 words
     - Missed after three attempts on the RTL before the port change
       (``make pnr-cay_trie_stage`` with ``Words 256``). The last, on a 230 x
       206 um die at 28 %, had no global routing overflow and no violation at
       20 % of the first detailed routing pass, but was stopped there at
       10.7 GB. The stage is now laid out at 64 words on four
       ``fakeram7_64x256`` macros, where it passes.
   * - Detailed routing memory
     - Detailed routing memory follows die area. The row power vias of the
       whole die sit in the router's region query, so the pin-sized dies of
       the earlier runs (8 % to 28 % utilization) needed several GB more than
       their cells. The 64-word trie stage still peaks at 10.4 GB on its
       144 um die (``make pnr-cay_trie_stage``) and the trie root at 15.9 GB
       on its 140 um die (``make pnr-cay_trie_root``), both set by their
       2,500 to 2,600 pins, and the resolve at 18.6 GB on its 200 x 192 um
       die (``make pnr-cay_resolve``), so no second job of any size can
       share the machine with their detailed routing.
   * - Gate-level checks (``make gate-test``, ``make gate-reset``)
     - Passed on the ``small`` build only (one bank of 16 rules, 64 trie
       words per stage, 256 results, no source trie, ranges or counters).
       ``make gate-reset`` and ``make gate-test`` passed on revision 1.1.
       No netlist with the source trie, the ranges, the counters or the full
       sizes has been simulated. ``make gate-test`` runs one test,
       ``small_classify``, on a netlist in which every cell is replaced by
       its Liberty function, because Verilator did not finish the netlist
       with the vendor cell models (see the verification guide, section Gate
       level). The vendor models run only in the Icarus reset
       check, which watches the control outputs and sends no keys, and the
       Liberty functions were not compared with the vendor models cell by
       cell. The test's build takes 5.7 GB in Verilator and 26 minutes to
       two hours on two jobs of a shared machine. The preload of the top-level
       testbench writes the RTL's hierarchy, which a netlist lacks, so the
       gate-level build leaves it out (``CAY_TB_NETLIST``). Without that the
       gate-level build had failed since the preload was added. The 64-word
       trie stages now map to four ``fakeram7_64x256`` macros each. A
       deliberate fault in the compare of destination label bit 1, planted
       on a copy of the netlist of the RTL before the registered AXI
       channels, was not caught, because that bit counts
       only for labels of 19 or 20 bits and ``small_classify`` makes shorter
       ones. An inverted result bit on a copy was caught.
   * - Slot control bits read only by assertions
     - Every unit takes the whole 25-bit slot control. The trie root reads
       its index bits, the array and the resolve the index bits above the
       rule index, and the array the clear bit only in assertions, so
       synthesis leaves those pins of the unit unconnected. The data and
       read-back ports carry only bits that the unit uses.
   * - Logic in no layout run
     - ``make pnr`` lays out the children of the array and of each label
       trie, but not the logic those two modules hold around their children,
       and not the top level. That logic (slot register copies, key assembly,
       the rule valid read select, read-back merges and the nets between the
       units) is timed only by ``make synth``, before placement and without
       wires. The verification guide lists it in section Layout.
   * - Slot load path across the units
     - The engine's load enable and next operation reach the slot registers
       of eight table groups combinationally. The path starts at the
       register window's channel buffer flops (+573.3 ps in ``make synth``)
       and at the engine's own flops (+816.4 ps), no longer at an AXI input.
       ``make synth`` times it without wires. A layout of the whole block
       has not been made, so its length on the die is not known.
   * - Init done registered twice
     - Not folded. The register window delays init done by one cycle to open
       its ports, and the key front end's ready register plans key ready from
       init done, slots and credits. Sharing one register needs a new
       connection at the top and a new proof of both units' reset
       properties.
   * - CI on two cores (``.ci/run``)
     - Missed. A ``.ci/run`` of the current tree on two cores, beside
       layouts on the other six, was stopped after 96 minutes
       in ``make test`` with 19 of 89 tests passed and none
       failed, so it missed the specification's half hour by far and its
       full length is not known. The last complete two-core run, before the shared builds,
       passed in 5,645 s. The three top-level testbench builds now take 19
       minutes instead of 59, but the preloaded change tests ran three to
       four times longer than in that run while the window-loaded
       ``acl_capacity_clustered`` did not. The CPU time of
       ``acl_churn_hosts_in_32`` did not grow. It took 342 s of user time on
       the current tree and 397 s on the tree of that run, side by side
       (``make test`` binaries under ``/usr/bin/time``), so its longer wall
       time came from the machine and its load, not from the testbench or
       its build. The two-core run recorded no CPU times, and it has to be
       repeated to find its length and where the time went (see
       Verification, Continuous integration). The scheduler groups of the
       other sessions on the machine are a likely cause (see Verification,
       Layout).
   * - Mutant builds that change the model's members
     - A fault that ties a signal to a constant, such as M14 (counter valid)
       or M22 (a trie fault flag), lets Verilator remove logic and changes the
       class header or most generated files of the model, so nearly every file
       is compiled again and the cache does not help. On two cores beside other
       work (``make mutants``) M14 took 402 s against 65 s to 120 s for the
       other ``cay_match_tb`` mutants, and M22 and M26 took 647 s and 395 s
       against 145 s to 201 s for the other ``cay_trie_tb`` mutants.
   * - Whole-block drain bound
     - The drain bound of 44 + 64 + 1 cycles is checked in simulation
       (``acl_flip_stall`` in ``make test``) and in the pipeline model
       (``make model``), but the proof of the engine in ``make formal``
       assumes that results return within 8 cycles. A proof with the full
       bound did not close in 15 minutes. No make target runs that proof,
       and its command and run are not recorded.
   * - Trie stages
     - Deviation. The requirements place all 16 trie stages in stage-local
       SRAM macros. Stage 0, the root, is held in flops with one copy per
       epoch, and only stages 1 to 15 are SRAM. The root is a single word
       that every key reads.
   * - Builds with one option left out
     - Not simulated. ``make lint``, ``make elab`` and ``make test`` build the
       default build with all three options on and the smallest builds with
       all three off. The builds that leave out ``SrcTrieEn``,
       ``PortRangeEn`` or ``CountersEn`` alone have their own targets
       (``make lint-no_counters elab-no_counters`` and the like), outside
       CI because each costs two to three minutes of CPU time. Each passed
       once on the RTL of revision 1.1. No test runs them.
   * - Smallest build and the full suite
     - The smallest build runs 45 of the 49 default top-level tests. Only one
       of the four capacity shapes (``acl_capacity_min``, one host per /64)
       runs in it, ``acl_readback_counter_clears`` needs the counters that it
       leaves out, and ``frontend_unit`` has no smallest-build variant.
   * - Slot write under a key at the top level
     - ``acl_trie_slot_adjacent`` rewrites one path per trie under keys that
       read it: a node without skip bytes in each stage, leaf record 3 of one
       leaf word, three result entries and the root. Skip bytes, child
       indices that count several set bits and the other leaf records are
       not rewritten under keys at the top level, and no top-level test runs
       on the macro build.
   * - Release 1.1 and the VERSION register
     - Revision 1.1 keeps VERSION at 0x00010000, the value of release 1.0,
       although the read-back valid rule of the last READ pushed changes
       what the host sees. A release 1.1 that sets VERSION to 0x00010001
       changes the register window's netlist by that constant, so it needs
       one more layout of ``cay_reg_window`` (``make pnr-cay_reg_window``)
       and ``make gate-reset`` and ``make gate-test`` again.
   * - Assertion labels of the wrappers and the FIFO
     - The assertions and cover points of the SRAM, clock gate, delay line
       and FIFO wrappers lack the ``_A`` and ``_C`` suffixes that the other
       modules use. The coverage report and the test plan name the cover
       points of the FIFO as they are, so they were left unchanged.
   * - Clock gate cell
     - The clock gate wrapper holds a behavioural latch and AND, which
       synthesis maps to separate latch and AND cells, not to an integrated
       clock gate cell of the library. The unit layouts passed with these
       cells, but an integrator should map the wrapper to the library's
       clock gate cell.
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
       all four 8,192-prefix shapes every single-prefix change committed in
       ``make test`` (``host_model``, 60 per shape, and the ``acl_churn_*``
       tests, 30 per shape in each build). This relies on the host leaving
       256 words free in each stage at the initial load. Packed full, the
       clustered shape (stages 3 to 5 at 1,024 of 1,024 words) rejected most
       changes, and with 128 words left free it rejected 35 of 200, because
       a block of 45 to 57 nodes found no free run. These two runs changed
       the host's margin, which no make target does, and their commands are
       not recorded. The limit is the host's placement, not the hardware,
       because the shape needs 3,976 of 15,360 words (``host_model`` in
       ``make test``).
   * - Rule changes at 2,040 of 2,048 entries
     - A modify or move needs an entry free in the current epoch with no
       overlapping rule between it and the rule's place. In ``make test``
       (six-core ``.ci/run`` of the current tree) ``acl_rule_churn`` rejected
       18 of 200 changes, ``acl_rule_churn_min`` 61 of 200, and
       ``host_model`` 195 of 300 with heavily overlapping rules.
       The limit is the hardware's structure (priority is the index), made
       worse by the host's placement, which never moves neighbouring rules
       over several updates to bring a free entry closer.
   * - Long change tests
     - The CI variants of the churn tests make 30 changes per shape. The
       variants with 200 changes are in ``dv/tests/list_long.txt``, outside
       CI (``python3 dv/run_tests.py --test-list dv/tests/list_long.txt``).
       They still load through the window, 1.1 to 1.6 million cycles each.
       Two of the eight were run and passed (``acl_churn_clustered_min_long``,
       ``acl_churn_host_per_64_min_long``).
   * - Capacity tests
     - Only the clustered shape fills the source trie to 8,192 prefixes. The
       other three shapes fill the destination trie only. A load through the
       window writes each trie word twice (next epoch, then the retire
       write), which doubles the load time, so only
       ``acl_capacity_clustered`` loads its tables through the window. The
       other shapes are preloaded.
   * - Preloaded first tables
     - The preload writes the tables by hierarchical reference, so its
       writes bypass the register window and the update engine. Its
       read-back compares a sample, and rule values, cares and label halves
       cannot be read back at all, so these are checked only by
       classification. RULE_VALID is read at every 43rd index, which meets
       only one or two valid rules in the 48-rule set of
       ``acl_preload_classify``. A READ returns only the next epoch's copy of
       a flop table, so the epoch-0 copies are not compared, and the retire
       copy of the FLIP that follows the preload overwrites them. The
       smallest build no longer loads 8,192 prefixes through the window in
       ``make test``. Its largest window load is ``acl_reencode_min`` (1,000
       destination prefixes and 2,048 rules). The preload does not support
       the macro build.
   * - Slot spacing in the unit testbenches
     - The front-end and trie unit testbenches can start a slot in the cycle
       after the previous one ends, one cycle earlier than the engine allows.
       The units handle it, but the engine's exact spacing is exercised only
       by the engine testbench and the top-level tests.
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
       back-to-back updates, AXI timing, reset and key contents, as the
       update protocol models document explains in sections Command model and
       Pipeline model.
   * - Model counterexamples
     - Two of the twelve counterexamples of the protocol models are covered by
       tests of their rule but not by their own stimulus. No test drops the
       last DATA word of a retire write and then accepts its WRITE before an
       early clear, and no test clears STATUS while a WRITE waits for a held
       slot. Two more cannot be seen at the ports (a key in the flip cycle, the
       slot bus hold). The update protocol models document names the test or
       the reason for each case in section Counterexamples.
   * - Reduced build test (``acl_small_classify``)
     - The host places trie words and results from the bottom of each
       table, so keys walk only the lowest few words of each stage and the
       lowest results. The top and middle of the reduced tables are checked
       by write and read-back only, not by a walk. The sink is back-pressured
       throughout, so the exact 44-cycle latency is checked on few results
       (7 of 3,008 in ``make test``, six-core ``.ci/run`` of the current
       tree). ``+KEYS`` cuts the keys outside the updates, but the
       initial load and the two updates always take about 10,000 cycles.

Route lookup
------------

The route lookup is under development and has no release. These items are
open against its plan and specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status and reason
   * - Layout of the route units (``make pnr-route``)
     - Missed. The front end, the window and the result unit passed at full
       size. Both level forms (``cay_route_level_upper`` and
       ``cay_route_level_route``, with narrower words than the product,
       because every word bit is a pin) routed with no violation and met
       setup, but missed hold at the macro write data pins by up to 19.8 ps
       at BC on their first attempt. Their second attempt, with hold repaired
       at the 50 ps margin that the classifier's units with the same path
       use, has not been run. The engine has no size parameter, and its 8,320
       pins set a 460 um die, so it has not been laid out. The figures are in
       the route verification guide, section Layout.
   * - Memory macros at the slow and fast corners
     - Missed. ``syn/route_config.mk``, which the unit layouts read through
       ``syn/route_units_config.mk``, adds the typical Liberty views of
       ``fakeram7_256x256``, ``fakeram7_64x256`` and ``fakeram7_2048x39``
       (0.7 V, 25 C, the only view that the PDK has) to the libraries of both
       the WC and the BC corner, with no derate in this revision. The WC and
       BC slacks of ``cay_route_frontend``, ``cay_route_level_upper`` and
       ``cay_route_level_route`` and the slacks of ``make synth-route`` are
       therefore typical figures on the paths that start or end at a macro:
       the macro read data to flops, the flops to the macro address, enable
       and write data pins, and the hold at the write data pins that both
       level forms missed. This misses the requirement of no negative setup
       or hold slack at the slow and fast corners on those paths.
   * - Nets left to placement
     - In ``make synth-route`` the slot data of the route level drives the
       write data pins of all 80 rows (80 loads per bit, +1,426.9 ps before
       buffering) and ``rst_ni`` has 15,435 loads. Both are left to buffering
       after placement, which no run has done.
   * - Gate-level checks
     - Not run for the route lookup. ``make gate-reset`` and ``make
       gate-test`` take the classifier's ``small`` build only.
   * - Macro simulation models
     - The ``route_macros`` build runs 15 route tests, the preloaded ones,
       both parity tests and two reset tests included, because the preload and the parity
       flips also write the macro models. The other route tests and
       ``route_formal_sim`` run on the flop models only. The level unit
       testbench stays on the flop model, because its bit flips write
       ``gen_flops``. The macro models in ``dv/macros`` are written for the
       project and are not views from the PDK. They leave the read data
       undefined after a write and hold it on an idle cycle, which the
       Liberty views do not specify.
   * - Host write orders
     - The host model drives both orders of the specification. By default it
       links every change with one write (new buckets in free places, then
       one in-place write of the lowest common upper bucket or the VRF
       entry). With ``+IN_PLACE_PERCENT`` it plans a single route edit as
       in-place rewrites of the route's bucket and then of each route-level
       bucket whose default route changes, in ascending, descending or random
       order (``route_in_place_defaults``, ``route_in_place_churn`` and
       ``route_churn_in_place``). Not driven are an in-place edit of several
       routes in one change, an in-place withdrawal followed in the same
       change by a merge and its unlink write, and in-place edits on the full
       public table, whose churn keeps the one-link plan. The host model's
       self-test (``route_host_model``) does not apply in-place plans one
       write at a time.
   * - Churn under backpressure
     - Every result of every route test is now timed to its exact cycle
       under any backpressure, and no key may be accepted with 64 results
       outstanding (route verification, Result timing), by the rule of the
       interface specification (Handshakes and latency) that a result that
       waited is shown in the cycle after the previous handshake. The
       link cycle of a change is still known exactly only with the sink
       always ready. The 20,000-change run (``route_churn_long``) runs
       outside CI, its figures predate the result timing check, and its
       table shrank by 2,445 routes over the run, because an announce of an
       existing route becomes a next-hop change.
   * - Key source
     - The key source can withdraw or replace a waiting key and spread keys
       over all 1,024 VRFs (``+SOURCE_WITHDRAW``, ``+SOURCE_SPREAD``).
       ``route_basic_withdraw``, ``route_churn_small_withdraw``,
       ``route_vrf_replace_withdraw`` and the two reset tests turn them on.
       The other tests, the capacity tests among them, still hold every key
       until it is taken and use few VRFs. A key can be withdrawn only while
       ``key_ready_o`` is low, because a key offered while it is high is
       taken.
   * - Reset tests
     - ``route_reset_random`` (seeds 1 to 3) checks the first reset from
       random initial state, and ``route_reset_mid_command`` resets among
       DATA words, with the engine halted, with READs queued, during the VRF
       clear and swept across the slot of a write. A read cannot show that
       the bucket memories started random, because the flop model stores each
       word XOR an address pattern, so the random start rests on the runner's
       Verilator flags. ``route_reset_random_1_macros`` and
       ``route_reset_mid_command_macros`` run the same on the macro models,
       and the other two seeds run on the flop models only. Reset is checked
       only at the ports (no gate-level reset check, see Gate-level checks).
       Reset is the block's only clock domain.
   * - Level unit testbench build
     - ``cay_route_level_tb`` holds the level at the parameters of level 1,
       level 3 and the route level, and its C++ takes about 5.5 minutes to
       build (333 s in ``make test`` on a loaded machine).
   * - Preload geometry
     - The preload writes rows of 64 words (level 1) and 256 words (the
       other levels) through the hierarchy of the flop models. A change of
       the levels' row geometry must be followed by the preload.
   * - FIFO order in the window proof
     - ``cay_route_window.sby`` proves the command FIFO's count at depth 64,
       not its order, which ``route_formal_sim`` checks in simulation and
       ``cay_fifo.sby`` proves at depth 4 (formal document, route section).
   * - Upper-level miss
     - An upper-level bucket in which no entry matches ends the walk with
       NO_ROUTE. The form check makes this unreachable through the engine, so
       only a corrupted memory with correct parity could show it, and no
       test does (cover point ``UpperMiss_C``).
