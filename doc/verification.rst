Verification
============

The block is verified against one transaction-level reference model. The model
is a linear search over the raw rules valid in the key's epoch, and the lowest
index wins. It never sees a label, a range slot, a class or a bank, so every
step that turns addresses and ports into the search key is checked end to end.
The model, the host model and the top-level tests are written from the
interface specification and the top-level ports, without the RTL bodies.
Expected values always come from the model or from an independent
implementation in the testbench, never from the design.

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

The AXI master drives AW, W and AR from queues of their own, so an address
can be taken before, with or after its data, and several requests can be in
flight on each channel. It checks the window's side of the protocol on every
channel. A response must stay valid and stable until it is taken, and every
response must answer exactly one request, in order. No more than four writes
and four reads may be accepted and unanswered, which is two in the input
buffer and two waiting responses. No AXI ready may rise after reset before
``key_ready_o`` does. The master also checks that its own requests stay valid
and stable until taken.

The ``acl_axi_*`` tests, and any test given ``+AXI_EXACT``, also check the
channel timing of the AXI4-Lite behaviour section in every cycle. The monitor
counts the entries of the five buffers from the handshakes it sees, works out
the cycle in which each write and read must execute, and compares
``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` with those
counts. The same execute cycles drive the register model of
``acl_axi_random``, which steps every write and read in execute order, with a
read ahead of the write executed in its cycle. Only the AXI tests turn the
check on, so that a change of the window's timing shows up in them and not
across the whole suite.

By default the master offers AW and W together and keeps BREADY and RREADY
high. These plusargs change that:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+AXI_SKEW=P``
     - 0
     - Percent of writes whose AW and W wait apart at the head of their
       queues: AW first, W first, or both after a common gap
   * - ``+AXI_GAP_MAX=N``
     - 4
     - Longest gap in cycles between AW and W, and before a delayed AR
   * - ``+AXI_AR_GAP=P``
     - 0
     - Percent of reads offered after a gap
   * - ``+AXI_BREADY_LOW=P``
     - 0
     - Percent chance per cycle that BREADY drops for a stretch
   * - ``+AXI_RREADY_LOW=P``
     - 0
     - The same for RREADY
   * - ``+AXI_STALL_MAX=N``
     - 8
     - A stretch lasts 1 to N + 1 cycles and is followed by a ready cycle
   * - ``+AXI_EXACT``
     - off
     - Check the channel timing in every cycle, as the AXI tests do

Test plan
---------

Every test is listed in ``dv/tests/list.txt`` and run by ``make test``. Tests
whose names end in ``_min`` run the smallest build, where the source trie,
the ranges and the counters are absent and the tests check the reduced
behaviour. ``acl_small_classify`` runs the ``small`` build
(``rtl/cay_acl_small.f``), which is the smallest build with one bank of 16
rules, 64 trie words per stage and 256 trie results. It is the test that the
gate-level netlist of that build must pass.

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
       next to a slot that rewrites their path, read-back, every stage SRAM
       enable against the stages that the model's walk reaches
   * - ``match_unit``
     - Label qualification, priority in and across banks, disabled banks,
       both epochs and retire, actions and default actions, counters with
       interleaved flows and READ-clear at every offset, 44-cycle timing,
       counter clearing after reset, bank operands loaded only for banks in
       the key's mask and held otherwise, and no clock edge on any entry's
       value and care flops without a field write to that entry
   * - ``match_unit_counter_carry``
     - ``match_unit`` with one counter set through the memory to just below
       a carry into its high half (and below the 64-bit wrap), then hit back
       to back, one to three cycles apart and around a READ-clear, so that
       every forward path of the high half carries a nonzero value
       (a copy of ``rtl/cay_counters.sv`` with the carry into the high half
       removed passed ``match_unit`` and failed this test)
   * - ``engine_unit``
     - Slot timing and hold, staging during a held slot, FLIP behind slots in
       flight, drain under a long sink stall, retire, halt and discard, every
       invalid and range case. A register window beside the engine takes
       READs over AXI with returns of its own, 3 to 9 cycles after each pop,
       and its READBACK words and read-back valid are checked in every cycle
       against a model of the last-READ rule
   * - ``formal_sim``
     - The properties of the six formal proofs (*Formal proofs*), run as
       SVA on their five wrappers under random legal stimulus, with resets
       in mid-traffic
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
   * - ``acl_preload_classify``
     - ``acl_basic_classify`` with its tables preloaded (below), the quick
       check of the preload and its read-back
   * - ``acl_throughput``
     - Keys per cycle with no updates and with one write every 64 cycles,
       latency
   * - ``acl_banks``
     - Banks compared per lookup on the 8-class rule mix, BANKS against the
       banks that the model's class table enables for the accepted keys
   * - ``acl_flip_traffic``, ``acl_flip_stall``, ``acl_flip_behind_write``
     - Epoch boundary under full traffic, FLIP under a long sink stall with
       retire writes overflowing the FIFO and recovery, FLIP right behind a
       write to each double-buffered table
   * - ``acl_reencode``
     - Full re-encode of 1,000 referenced prefixes with 2,048 rules under
       full-rate traffic
   * - ``acl_capacity_*``
     - 8,192 prefixes per direction in each capacity shape.
       ``acl_capacity_clustered`` loads both tries through the window, the
       other shapes are preloaded
   * - ``acl_corners``
     - /0 and /128, port ranges at 0 and 65535, full range, lo above hi, key
       under an ancestor against a rule on a zero-extended descendant label,
       single prefix and only child
   * - ``acl_slot_adjacent``
     - Keys in the cycles around a slot that rewrites the action, result
       entry or rule they read. No trie word or root is rewritten
   * - ``acl_trie_slot_adjacent``
     - Keys on two /128 hosts around every slot that writes a word on their
       path, in each trie of the build. Each path is one bitmap node in
       every stage from 1 to 15, a leaf word in stage 15 and three result
       entries. Each node, the leaf word and each result entry is cut in
       place and then restored, and the expected rule changes at the slot.
       The next epoch's root is cut and restored four times, each time
       followed by a FLIP, and no key sees it before its FLIP. Two
       make-before-break switches to a second copy of the path then delete
       one host and add it back. Ahead of each FLIP every old word is
       rewritten valid in the current epoch only, and the retire writes
       follow behind it. The in-place cuts change words that the current
       epoch uses, which the host must not do, because only such a change
       shows which keys a write reaches
   * - ``acl_counters``
     - Exact counts, READ-clear at every offset, counter cleared before an
       index is reused
   * - ``acl_reset_traffic``
     - Reset in mid-traffic, mid-update and mid-drain, then normal operation
   * - ``acl_small_classify``
     - Range errors one past the reduced trie word and result indices, and
       write and read-back of the highest, a middle and the lowest ones. A
       full bank of rules with /0 and /128 prefixes, keys with random gaps
       and sink backpressure, and two FLIPs under traffic: one removing rules
       while catch-all rules are written at absent indices, one adding rules
       ahead of older ones at 30 % sink ready. LOOKUPS must count every key
       and BANKS only banks that are present
   * - ``acl_axi_backpressure``
     - ``acl_reg_access`` and ``acl_cmd_errors`` with AW and W skewed, AR
       delayed, and BREADY and RREADY dropped at random. Six writes under a
       held BREADY, of which four must be accepted and two executed, reads
       going on under a held RREADY, and a classification with one update
   * - ``acl_axi_readback_meet``
     - A READ pushed at every offset around the capture of the READ ahead
       of it, read-back valid sampled in every cycle, clear from the second
       push to the second READ's own capture, and exactly one offset where
       the push meets the first capture
   * - ``acl_readback_two_reads``
     - Two READs of different images in tables of both builds, the second
       0, 1, 2 and more cycles behind the first up to past the first
       capture, with keys offered in every cycle. The read steps for the
       second must return its own image
   * - ``acl_readback_counter_clears``
     - Counter READ-clears back to back under keys hitting known rules, then
       one counted READ by the read steps, whose value must be the reference
       model's count for that rule
   * - ``acl_readback_lost_reads``
     - The last READ dropped at a full FIFO, discarded after a command error,
       flushed by the clearing STATUS write and cut by a reset. Read-back
       valid must stay clear past every earlier capture where the last READ
       was lost, and a later READ must set it and return its own data
   * - ``acl_axi_fifo_full_pop``
     - A FLIP held in its drain with the FIFO full behind it, and a WRITE
       beside a FIFO_FREE read at every offset around the first pop once
       the sink resumes. The answer, STATUS and the written entry must agree
       with the FIFO_FREE value of that cycle
   * - ``acl_axi_random``
     - Random AW, W and AR valid and random BREADY and RREADY against a
       register model stepped in execute order. Twelve rounds with the
       engine running, each of at most 60 pushes of ACTION writes, DATA
       words, IRQ_ENABLE, STATUS, read-only registers and unmapped or
       unaligned addresses, with FIFO_FREE bounded by the pushes and the
       actions read back through the engine at the end. Eight rounds with
       a FLIP held in its drain, where FIFO_FREE, the overflow SLVERR,
       STATUS, ENGINE and the flush by a clearing write are exact. Every
       response is checked in order, and ``irq_o`` after each round
   * - ``acl_axi_throughput``
     - 64 writes with BREADY high in 64 consecutive AW, W and B handshakes,
       64 reads in 64 consecutive AR and R handshakes, both together, and
       64 CMD and DATA pushes, each answered exactly two cycles after its
       acceptance. The log gives the writes and reads per cycle and the
       cycles from acceptance to BVALID and RVALID
   * - ``acl_axi_status_clear``
     - A STATUS write that clears an overflow (engine held in a drain) or
       an invalid command (engine running), followed in the next four
       cycles by DATA 0, DATA 1, a WRITE and a READ of an action. Address
       and data are taken together, address two cycles ahead, and data two
       cycles ahead. FIFO_FREE is read in every cycle around the clear, and
       the action must come back through READBACK with STATUS clear
   * - ``acl_axi_fifo_full``
     - 67 DATA pushes, then 67 CMD pushes, one per cycle into a FIFO held by
       a drain, with FIFO_FREE read beside each one. FIFO_FREE counts down
       from 64 to 0 beside push 65, pushes 65 to 67 answer SLVERR, STATUS
       overflow is set from the cycle after push 65 executes, ``irq_o``
       follows, and the clearing write empties the FIFO
   * - ``acl_axi_read_after_write``
     - A read of IRQ_ENABLE and of STATUS (clearing an invalid command)
       accepted one cycle before, beside and one to three cycles after a
       write of it. A read once BVALID is seen under a held BREADY, a third
       write held back by two waiting responses, and a read delayed by two
       waiting read responses beside a write
   * - ``acl_axi_reset``
     - Reset with BREADY and RREADY held and every buffer full, with AW
       taken ahead of its W, with W taken ahead of its AW, and in random
       traffic. No response for a transfer taken before the reset, readies
       low until the cycle after init done (2,049 cycles with counters, 2
       without), a write and reads offered from the first cycle out of
       reset taken in that cycle and answered correctly, and an access
       offered only in that cycle
   * - ``acl_axi_status_no_flush``
     - STATUS written with 0x1F while only the epoch fault is set, between
       DATA 8 and DATA 9 of a 32-word trie word write queued behind a FLIP
       held in its drain. FIFO_FREE must read 55 before and after the write
       and 31 with the whole write queued, STATUS must read zero, and the
       word must read back unchanged in all 32 words. Busy is held by the
       drain in this case, so FIFO_FREE and the read-back are what tell a
       flush apart. Then, with only overflow set and the FIFO full, STATUS
       0x0E must keep the FIFO full (a CMD push answers SLVERR) and 0x1F
       must empty it and the staging buffer. Last, with only the invalid
       command bit set, STATUS 0x04 must leave it set and the engine must
       still discard a WRITE
   * - ``acl_axi_recovery_held``
     - An invalid command as the second write of an update, and a range
       error right behind a FLIP, each pushed under a held BREADY so that
       two more writes of the update wait in the AW and W buffers and the
       rest wait at the master when the error is raised. The recovery steps
       of the specification are followed in order. The update sent again
       ahead of the FLIP, or only its retire writes behind it, runs under
       random BREADY stalls, and the tables, STATUS and the classified keys
       must agree with the reference model
   * - ``acl_axi_readback_poll_held``
     - A READ pushed under a held BREADY while the data of the READ ahead
       of it is valid, once behind two waiting write responses and once
       executed at once. A poll before the READ executes must see the old
       data still valid. The first read-back valid seen once the READ's
       response has been taken must come with the new READ's data
   * - ``acl_axi_readback_pair_held``
     - READBACK 0 and 1 read under RREADY held for 1, 12 and 60 cycles and
       the next READ pushed once their data has returned, which must give
       the first READ's pair. With both reads executed and their data still
       held, a READ pushed then must not change that data. With an ENGINE
       read ahead of them, READBACK 1 waits in the AR buffer, and a READ
       pushed before the data returns must give the first READ's low word
       with the second READ's high word
   * - ``acl_axi_wstrb_prot``
     - IRQ_ENABLE and an action written with WSTRB 0x0, 0x1, 0x6, 0x8, 0xE
       and 0xF and AWPROT and ARPROT at six values, each read back whole

Interface rules and their tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below lists each rule of the interface specification that you can
observe at the ports, with the top-level tests that check it. A unit test is
named only where no top-level test checks the rule. A rule is checked exactly
when the value or cycle seen is compared with the one the specification gives,
and loosely when only a bound, a sample or a side effect is compared. The
``acl_spec_*`` tests cover the rules that were unchecked or checked loosely.
Each runs in the default build and, with the suffix ``_min``, in the smallest
build.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Rule (specification section)
     - Tests
     - Check
   * - ID, VERSION, BUILD, register reset values, IRQ_ENABLE width
       (Registers)
     - ``acl_reg_access``
     - Exact
   * - Table reset values: class entries, default masks, ranges, default
       action, roots, rule valid bits, counters (Tables, Counters)
     - ``acl_spec_reset_values``. ``acl_cmd_errors`` reads every present
       table but does not compare the data
     - Exact
   * - Reset in mid-traffic: outputs low, epoch 0, ENGINE, STATUS,
       FIFO_FREE, default action (Reset)
     - ``acl_reset_traffic``, ``acl_axi_reset``
     - Exact
   * - Reset in mid-traffic: tables, counters, IRQ_ENABLE, LOOKUPS, BANKS,
       READBACK and the staging buffer (Reset)
     - ``acl_spec_reset_values``
     - Exact
   * - First key and AXI transfer 2,049 cycles (2 without counters) after
       reset is released (Handshakes and latency)
     - ``acl_axi_reset``, ``acl_first_keys``
     - Exact
   * - Latency of 44 cycles, results in key order, none lost or duplicated
     - Scoreboard of every top-level test
     - Exact
   * - Result-queue credits: 64 keys under a stalled sink, ``key_ready_o``
       high exactly while a credit is left, a returned credit used in the
       next cycle (Handshakes and latency, Where requests meet)
     - ``acl_spec_credits``. The other tests only show that no result is
       lost
     - Exact
   * - One key per cycle without updates, 0.98 with one write every 64
       cycles
     - ``acl_throughput``
     - Exact, bound
   * - Slot in cycle c + 5, one cycle per WRITE or READ, none for DATA, FLIP
       and discarded commands, slots at least 44 cycles apart (Commands)
     - ``acl_spec_slot_timing``. ``acl_throughput`` checks only the rate and
       ``acl_slot_adjacent`` finds a slot without its cycle
     - Exact
   * - Keys before a slot see the old entry and keys after it the new one
       (Where requests meet)
     - ``acl_slot_adjacent``, ``acl_trie_slot_adjacent`` (trie words,
       results and roots), ``acl_counters``
     - Exact
   * - Command codes, invalid and range errors, absent tables, halt and
       discard, recovery (Errors)
     - ``acl_cmd_errors``, ``acl_axi_recovery_held``
     - Exact
   * - Invalid checked before range, FLIP with clear, reserved CMD bits and
       the table and index of FLIP ignored (Commands, Errors)
     - ``acl_spec_cmd_decode``
     - Exact
   * - STATUS write-one-to-clear, a set winning over a clear, the flush only
       on a set command error, ``irq_o`` (Registers)
     - ``acl_reg_access``, ``acl_axi_status_no_flush``,
       ``acl_axi_status_clear``, ``acl_axi_random``
     - Exact
   * - FIFO_FREE, overflow with SLVERR, a push beside a pop from a full FIFO
     - ``acl_axi_fifo_full``, ``acl_axi_fifo_full_pop``, ``acl_axi_random``
     - Exact
   * - READBACK capture, read-back valid cleared by a READ push and at a
       meet with a capture
     - ``acl_axi_readback_meet``, ``acl_axi_readback_poll_held``,
       ``acl_axi_readback_pair_held``
     - Exact
   * - Read-back valid set only by the capture of the last READ pushed:
       two READs 0 to past the first capture apart, counter READ-clears back
       to back before a counted READ, and the last READ dropped, discarded,
       flushed or cut by a reset (Registers, Counters)
     - ``acl_readback_two_reads``, ``acl_readback_counter_clears``,
       ``acl_readback_lost_reads``, and their ``_min`` twins but the counter
       test
     - Exact
   * - Read-back valid cleared by a READ dropped at a full FIFO and never
       set by a discarded READ, READBACK zero-extended (Registers, Commands)
     - ``acl_spec_cmd_decode``. The register model of ``acl_axi_random``
       covers the dropped READ only
     - Exact
   * - Staging buffer kept after a WRITE, only its low bits written, cleared
       by a flush and by reset (Commands)
     - ``acl_spec_cmd_decode``, ``acl_spec_reset_values``, ``acl_cmd_errors``
       (flush)
     - Exact
   * - AXI buffers and response timing, SLVERR for unmapped, unaligned and
       read-only addresses, WSTRB and PROT ignored, a read beside a write
       (AXI4-Lite behaviour)
     - ``acl_axi_*``
     - Exact in every cycle
   * - FLIP, drain and retire copy of the flop tables, FLIP behind slots in
       flight (Epochs)
     - ``acl_flip_traffic``, ``acl_flip_stall``, ``acl_flip_behind_write``,
       ``acl_spec_classes``
     - Exact
   * - Drain within 44 + 64 + 1 cycles once the sink is ready (Drain bound)
     - ``acl_flip_stall``
     - Bound, with 4 cycles for the ENGINE polling
   * - Both epoch bits of RULE_VALID, their retire copy, RULE and RULE_VALID
       writes changing only the next epoch (Rule, Epochs)
     - ``acl_spec_epoch_bits``. The preload reads only rules whose two bits
       are equal
     - Exact
   * - A result entry not valid in the key's epoch gives length 0 and an
       epoch fault, a root with its valid bit clear gives neither (Trie
       structure)
     - ``acl_spec_epoch_bits``, ``trie_unit``. ``acl_reg_access`` covers a
       node not valid in the key's epoch
     - Exact
   * - Lowest matching class entry, invalid entries, default mask, a
       disabled bank reporting no match, the class table of the key's epoch
       (Classification)
     - ``acl_spec_classes``, with the class table in the reference model.
       ``frontend_unit`` and ``match_unit`` check it below the top
     - Exact
   * - LOOKUPS and BANKS, keys whose mask is zero included (Registers)
     - ``acl_spec_classes``, ``acl_spec_reset_values``, ``acl_first_keys``,
       ``acl_small_classify``. ``acl_banks`` bounds BANKS only
     - Exact
   * - Port ranges, bounds 0 and 65535, lo above hi (Classification)
     - ``acl_corners``
     - Exact
   * - Range reset value, range i matching port 0 only (Ranges and default
       action)
     - ``acl_spec_reset_values``
     - Exact
   * - Counters, READ-clear at the slot, clear before an index is reused
       (Counters)
     - ``acl_counters``
     - Exact
   * - Default action of the key's epoch (Classification)
     - Scoreboard, ``acl_flip_traffic``
     - Exact
   * - A cared label bit beyond the key's label length never matches
       (Search key)
     - ``acl_corners``, ``match_unit``
     - Exact
   * - Absent rules and banks of the reduced sizes (Build parameters)
     - ``acl_small_classify``
     - Exact

These rules are still not checked at the ports:

* LOOKUPS and BANKS wrapping at 2^32, which takes 2^32 keys.
* A key accepted in the cycle of the flip taking the old epoch. The flip cycle
  cannot be seen at the ports, so the scoreboard accepts either epoch from the
  FLIP's acceptance until ENGINE shows the new epoch, and then only forward.
* A rule that cares on two range bits of one field, or overlapping ranges,
  because the host model gives each rule at most one range per field.
* The drain bound to the cycle.

.. list-table:: ``acl_spec_*`` tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Checks
   * - ``acl_spec_credits``
     - With the sink stalled from an empty pipeline and a key offered in
       every cycle, exactly 64 keys are accepted. Then 24 single result
       handshakes must each let exactly one key in, in the next cycle. With
       the sink ready and the queue full, a key must be accepted in every
       cycle of 2,000, and with the sink ready in 50 %, 10 % and 90 % of
       cycles, ``key_ready_o`` must be high in exactly the cycles that start
       with fewer than 64 keys between their key and result handshakes
   * - ``acl_spec_slot_timing``
     - With keys in every cycle and the sink ready, ``key_ready_o`` must be
       low only in cycle c + 5 after a WRITE of ACTION and RULE_VALID, a READ
       of ACTION and DEFAULT_MASK, and a READ-clear of COUNTER, each accepted
       in cycle c with the engine idle. DATA writes, FLIP, an invalid opcode,
       a WRITE behind it, an index out of range and a READ of RULE must take
       no slot. Four WRITEs and two READs pushed back to back must take six
       cycles at least 44 apart, and their data must read back. The window's
       timing is checked in every cycle as in the ``acl_axi_*`` tests
   * - ``acl_spec_classes``
     - Six rules in banks 0, 1, 2, 3, 4 and 8, and a class table with an
       invalid catch-all entry ahead of the others, an entry shadowed by a
       lower one, a zero mask, a VRF and next-header range and a default mask.
       Keys are spread over the classes with random gaps and 70 % sink ready.
       The table is changed in the next epoch and flipped under traffic, and
       then flipped back. Every result is checked against the reference model
       with the class table of its epoch, and LOOKUPS and BANKS must equal
       the key count and the sum of enabled banks
   * - ``acl_spec_reset_values``
     - Every entry of the flop tables, the roots in all 33 words, and the
       rule valid bits and counters of the programmed and edge indices are
       read after power-up. Keys must see every bank enabled. Every table is
       then programmed and flipped, keys hit the rules, READBACK, IRQ_ENABLE,
       STATUS and the staging buffer are left set, and reset is asserted in
       mid-traffic. The same reads must return reset values again, as must
       LOOKUPS, BANKS, READBACK and a WRITE with no DATA. In the default
       build, rules on range bits that were never written must match port 0
       only
   * - ``acl_spec_cmd_decode``
     - A WRITE and a READ with CMD bits 15:9 set, a FLIP with table 31, index
       0xFFFF and those bits set, and a FLIP with clear. Eleven commands
       that are both invalid and out of range, and six more on absent tables
       in the smallest build, must set only invalid command. A READ discarded behind an error
       and a READ dropped at a full FIFO must leave read-back valid clear and
       READBACK unchanged. The staging buffer must keep its words across
       WRITEs, and a root, a default mask, a class entry and an action written
       from one full staging buffer must read back as their own low bits with
       READBACK zero above them
   * - ``acl_spec_epoch_bits``
     - RULE_VALID read after a RULE write in the next epoch, after a FLIP,
       after RULE_VALID writes of 0, 0xFFFFFFFE and 1, after a RULE rewrite
       with valid clear and after the next FLIP, with keys checked at each
       step. Keys of epoch 1 reaching a result entry valid in epoch 0 only
       must get length 0 and set epoch fault, and keys outside the prefix must
       not. Once the entry is valid, its rule must hit. A root with its valid
       bit clear and internal bits set must give length 0 and no fault

.. list-table:: ``acl_spec_*`` results (``make test TEST_ARGS="--jobs 1 acl_spec"``)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Test
     - Default build
     - Smallest build
     - Figures
   * - ``acl_spec_credits``
     - Pass, 16,600 cycles, 10.9 s
     - Pass, 14,600 cycles, 7.4 s
     - 64 keys under the stall, 24 of 24 credits used in the next cycle,
       the credit rule held in 14,549 cycles
   * - ``acl_spec_slot_timing``
     - Pass, 4,600 cycles, 3.6 s
     - Pass, 2,500 cycles, 2.6 s
     - Slot in cycle c + 5 for every probed command, 46 cycles between
       slots. The specification said c + 3 until this test failed on it
       (design review R30)
   * - ``acl_spec_classes``
     - Pass, 18,000 cycles, 8.2 s
     - Pass, 16,000 cycles, 7.3 s
     - 10,212 results checked in the default build, LOOKUPS and BANKS
       exact
   * - ``acl_spec_reset_values``
     - Pass, 20,900 cycles, 9.2 s
     - Pass, 9,100 cycles, 4.5 s
     -
   * - ``acl_spec_cmd_decode``
     - Pass, 4,200 cycles, 2.8 s
     - Pass, 2,300 cycles, 1.3 s
     -
   * - ``acl_spec_epoch_bits``
     - Pass, 4,000 cycles, 2.3 s
     - Pass, 2,000 cycles, 1.7 s
     -

Times are the processor time of the simulation that Verilator reports. The
machine was shared with a layout run, and the wall-clock time of one test
reached 108 s. The six-core ``.ci/run`` of the current tree (``make test``)
ended every one of these tests at the same cycle count.

Requirements and their evidence
-------------------------------

Each obligation of the customer's requirements is listed below with the run
that shows it and its status. Figures are copied from the section or document
named, with the make target that measured them. An obligation is met only
where that run checks it in full, and every other status says what is
missing.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Obligation
     - Evidence
     - Status
   * - Key front end with a valid/ready skid buffer and a 16-entry class
       table that gives the bank mask
     - ``make test``, ``frontend_unit`` and ``acl_spec_classes``
     - Met
   * - Source and destination tries, tree bitmap with 8-bit strides in 16
       stages, 20-bit label and its length
     - ``make test``, ``trie_unit``, ``trie_unit_macros`` and
       ``acl_capacity_*``
     - Met with a deviation. Stage 0 is the root, held in flops, and stages
       1 to 15 are SRAM macros (Known issues, Trie stages)
   * - A stage's SRAM enabled only while the walk continues
     - ``make test``, ``trie_unit`` and its variants compare the chip enable
       of every stage macro in every cycle with the stages that the
       testbench's own walk of each key reaches
     - Met. No enable without a walk or slot in either trie (a copy with the
       enable tied high failed)
   * - Port range encoder with 8 programmable ranges per port field
     - ``make test``, ``acl_corners``, ``frontend_unit`` and
       ``acl_spec_reset_values``
     - Met
   * - 16 banks of 128 entries, value and mask flops clocked only on writes
     - ``make test``, ``match_unit``, ``match_unit_min`` and
       ``match_unit_counter_carry`` count every clock edge of the value and
       care flops of all 2,048 entries against the field writes sent to each
     - Met. Each entry gates its value and care flops with a clock gate of
       their own, opened only by a write of the rule's fields, and no edge
       without a field write was seen (135 edges in ``match_unit``). A copy
       with the release 1.0 gating failed (Deliberate test bugs)
   * - Operands isolated in the banks that the class mask leaves off
     - ``make test``, ``match_unit`` and ``match_unit_min`` check after every
       clock edge that a bank's operand registers load only for a key whose
       mask enables the bank and hold otherwise
     - Met (a copy with the operand load forced failed)
   * - Bank stages of at most 1.1 ns of logic
     - ``make synth``, *Timing*, named paths and bank stages
     - Met before placement for the logic. The compare stage holds 619 ps
       of logic and 1,033 ps on the unplaced epoch net (1,652 ps in all). No
       bank of 128 entries has been laid out
   * - In-bank and cross-bank priority encoders, 2,048 x 64-bit action SRAM
     - ``make test``, ``match_unit`` and the scoreboard of every top-level
       test
     - Met
   * - Per-rule packet counters with read-modify-write bypass
     - ``make test``, ``match_unit`` and ``acl_counters``
     - Met
   * - Valid bits for two epochs on trie words, results and rules, writes in
       the next epoch only, one key slot per write
     - ``make test``, ``acl_spec_epoch_bits``, ``acl_spec_slot_timing``,
       ``acl_slot_adjacent``, ``acl_trie_slot_adjacent`` and ``trie_unit``
     - Met
   * - FLIP, drain of the old epoch's keys through any backpressure, then
       retire
     - ``make test``, ``acl_flip_stall``, ``acl_flip_traffic`` and
       ``engine_unit``. ``make formal``, ``cay_engine_epoch``
     - Met. The proof assumes that results return within 8 cycles (Known
       issues, Whole-block drain bound)
   * - AXI4-Lite register window with a 64-deep command FIFO and error status
     - ``make test``, ``acl_axi_*`` and ``acl_cmd_errors``. ``make formal``,
       ``cay_window``
     - Met
   * - Source trie, range encoder and counters each left out alone
     - ``make lint-no_src_trie``, ``lint-no_port_range``, ``lint-no_counters``
       and the matching ``elab-`` targets, outside ``make lint`` and ``make
       elab``
     - Partly met. Each single-option build passed lint and elaboration
       once on the RTL of revision 1.1. None is simulated (Known issues, Builds with
       one option left out)
   * - The smallest build runs the full suite
     - ``make test``, the ``_min`` tests
     - Partly met. 45 of the 49 default top-level tests run in it. Three of
       the four capacity shapes and ``acl_readback_counter_clears``, which
       reads counters, run in the default build only, and
       ``frontend_unit`` has no smallest-build variant (Known issues,
       Smallest build and the full suite)
   * - At least 0.98 keys per cycle with one word written every 64 cycles and
       the sink always ready
     - ``make test``, ``acl_throughput``
     - Met, 0.9844 (18,900 keys in 19,200 cycles)
   * - Exactly 1.0 keys per cycle with no updates
     - ``make test``, ``acl_throughput``
     - Met, 1.0000 (20,000 keys in 20,000 cycles)
   * - Latency from key to result fixed at 44 cycles
     - ``make test``, ``acl_throughput``, and the scoreboard of every
       top-level test whenever the result queue is empty
     - Met, 44 for all 39,104 results checked in ``acl_throughput``
   * - At most 3.0 banks compared per lookup, rules split across 8 classes
       and 16 banks
     - ``make test``, ``acl_banks``. The figure is the BANKS register, which
       the test compares with the banks that the model's class table enables
       for each key
     - Met, 1.910 (34,408 banks for 18,010 keys, equal to the model's count)
   * - Full re-encode of 1,000 referenced prefixes with no key lost, stalled
       beyond its slot or misclassified
     - ``make test``, ``acl_reencode``
     - Met, 179,438 keys in 183,424 cycles with 3,986 slots, none
       misclassified
   * - Key source with random gaps, sink with random backpressure, host model
       with the encoder and image builders
     - *Models*
     - Met
   * - Reference model as a linear search over the raw rules of the key's
       epoch, lowest index first, with no labels
     - *Models*, ``dv/tb/cay_tb_rules.svh``
     - Met
   * - Encoder example of fourteen prefixes, maximum lengths 7, 6 and 4
     - ``make test``, ``host_model``
     - Met, 7, 6 and 4
   * - Every result equals the reference model's answer in its epoch
     - ``make test``, the scoreboard of every top-level test
     - Met, 101 of 101 tests passed (1,474 s in ``.ci/run``)
   * - Results in key order, none lost or duplicated
     - ``make test``, the scoreboard's tag check. ``make formal``,
       ``cay_fifo`` and ``cay_frontend``
     - Met
   * - No key matches state from both epochs
     - ``make test``, ``acl_reencode``, ``acl_flip_traffic`` and
       ``acl_spec_epoch_bits``. ``make model``, pipeline model
     - Met. A key accepted in the flip cycle is not pinned to the old epoch
       at the ports (*Interface rules and their tests*)
   * - /0 and /128 prefixes
     - ``make test``, ``acl_corners``, ``trie_unit`` and
       ``acl_small_classify``
     - Met
   * - Nesting deeper than the label budget, rejected by the host
     - ``make test``, ``host_model`` (21 nested prefixes rejected by every
       scheme, 20 accepted)
     - Met
   * - Epoch flip under a sustained sink stall
     - ``make test``, ``acl_flip_stall``
     - Met
   * - Port ranges touching 0 and 65535
     - ``make test``, ``acl_corners``
     - Met
   * - A write to a node that a key reads in the same cycle
     - ``make test``. ``trie_unit`` rewrites nodes, leaf records, results
       and roots on a key's path with keys up to two cycles either side of
       the slot. ``acl_trie_slot_adjacent`` and its smallest-build variant
       rewrite a node in every stage, a leaf word, results and roots of each
       trie with keys on their path in the cycles before and after the slot.
       ``acl_slot_adjacent`` writes actions, results and rules
     - Met. Only one path per trie is rewritten at the top level (Known
       issues, Slot write under a key at the top level)
   * - Reset in mid-traffic (the block has one clock domain and one reset)
     - ``make test``, ``acl_reset_traffic`` (in traffic, in an update and in
       a drain), ``acl_axi_reset`` and ``acl_spec_reset_values``
     - Met
   * - An access in the first cycle after reset ends
     - ``make test``. ``acl_reset_traffic`` and ``acl_first_keys`` offer a
       key, a read and a write from the first cycle and check that all three
       are taken in the first open cycle. ``acl_axi_reset`` checks that
       cycle and an access offered only in it
     - Met, taken 2,049 cycles after release (2 without counters)
   * - No port accepts a transfer while its logic is in reset
     - ``make test``, ``acl_axi_reset`` and the key source and result sink
       checks in reset. ``make gate-reset``
     - Met
   * - Interface specification with the outcome wherever requests meet
     - Interface specification, *Where requests meet*. *Interface rules and
       their tests*
     - Met. Four rules are not checked at the ports, as listed there
   * - Register header where software sees the block
     - ``sw/include/cay_acl_regs.h``, ``make lint`` (``lint-header``)
     - Met. The header compiles with ``-Wall -Wextra -Werror -pedantic``,
       its offsets agree with the register map and its table codes and
       opcodes with the package
   * - Verilator ``-Wall`` and slang on each build, every waiver with a
       reason
     - ``make lint``
     - Met on the default, smallest, ``small`` and macro builds (461 s in
       ``.ci/run``)
   * - No unintended latch, combinational loop, undriven or multiply driven
       net
     - ``make elab``
     - Met (233 s in ``.ci/run``)
   * - RTL house rules that no tool checks (one module per file, assertions
       on handshakes and FIFOs, no loop that searches a RAM, no divide)
     - None beyond ``make lint`` and ``make elab``
     - Not checked by any target
   * - Self-checking unit and top-level tests from random initial state, with
       assertions on and fixed seeds
     - ``make test``
     - Met, 101 of 101 tests passed
   * - Coverage of at least 90 % of lines and branches, every cover point,
       every exclusion with a reason
     - ``make coverage`` after ``make test`` (*Coverage*)
     - Met, 441 of 441 lines and 272 of 274 branches (99.3 %) over 90 tests,
       all 15 cover points hit, no exclusion (``.ci/run`` on six cores)
   * - SymbiYosys proofs, each property also run as SVA in Verilator
     - ``make formal``. ``make test``, ``formal_sim``
     - Met, 6 of 6 unbounded proofs passed
   * - 30 mutants, half on control lines, in one table, at most two waived
     - ``make mutants``
     - Met, 28 killed and 2 proved equivalent by eqy (M04, M21), none
       waived, 15 on control lines, on release 1.0. Of the four rows that
       revision 1.1 replaced, three were killed and M32 was proved
       equivalent by eqy (Mutants)
   * - CI within half an hour
     - ``.ci/run``
     - About met on eight cores: the last run, with 171 tests beside no
       other job, took 1,825 s, 25 s over the half hour. Not measured on
       two cores (Known issues, CI on two cores)
   * - Design review table
     - Design review
     - Met, 30 findings, each with the test or run that covers it
   * - Murphi models of the commands and the pipeline, each under five
       minutes, with what they leave out
     - ``make model``, Update protocol models
     - Met, 45,889 states in about 1 s and 490,369 states in 60 s to 105 s
   * - Each model counterexample becomes a test
     - ``make test``, the tests named in the last column of Update protocol
       models, *Counterexamples*
     - Partly met. Ten of the twelve cases have tests, of which two (the
       half-staged word and the zeroed word under a waiting WRITE) check the
       rule without the counterexample's stimulus. The other two cannot be
       seen at the ports and are covered by an assertion and ``make formal``
       (Known issues, Model counterexamples)
   * - Layout of every unit, all nets routed, no router DRC violation, no
       negative setup or hold slack at WC and BC
     - ``make pnr``, see *Layout*
     - Met for the cell arcs and missed for the macro arcs. All nine units
       pass with the netlists of revision 1.1, with the tightest setup at
       +283.0 ps (``cay_trie_stage``, WC) and the tightest hold at +19.4 ps
       (``cay_key_frontend``, BC). The macros of ``cay_trie_stage``,
       ``cay_trie_result`` and ``cay_resolve`` are timed with their typical
       views at both corners (Known issues, Memory macros at the slow and
       fast corners). The logic around the
       array's banks and the tries' stages and the top level are in no
       layout run (Known issues, Logic in no layout run)
   * - Separate minimum and maximum delays on every port
     - ``make pnr``, see *Layout*, pass criteria
     - Met in all nine units
   * - Full-size design synthesized and timed at 450 MHz
     - ``make synth``
     - Met before placement on revision 1.1, +487.4 ps register to
       register, +611.1 ps input to register, +1,317.0 ps register to output,
       with the macro arcs at typical (*Timing*)
   * - Every timing exception with a reason
     - ``syn/cay_acl.sdc``
     - Met. The constraints hold no exception
   * - The synthesized netlist passes one top-level test
     - ``make gate-test``
     - Met on the ``small`` build of revision 1.1 only, ``small_classify``
       with 3,008 results and no mismatch
   * - The netlist, started from X in Icarus, leaves reset with every control
       output known
     - ``make gate-reset``
     - Met on the ``small`` build of revision 1.1 only, which has no
       counters, source trie or ranges
   * - Every feature built, no known data corruption or hang
     - Known issues
     - Met. No item reports a missing feature, data corruption or a hang

Reduced build test
------------------

The testbench takes the parameters ``TrieWords``, ``TrieResults``, ``Banks``
and ``BankRules`` with the DUT's defaults and passes them to the DUT and to
the host's trie image builder, which then places words and results only below
the reduced limits. ``acl_small_classify`` places its rules at indices bank *
128 + entry with the entry below ``BankRules``, and uses at most 32 of them.
It checks every result against the reference model like the other tests.

``+KEYS=N`` sets the number of keys (3,000 by default). The keys accepted
during the updates are counted too, so at least N keys are checked, and the
initial load and the two updates take about 10,000 cycles whatever N is. Use
a small N with ``+MAX_CYCLES`` for the gate-level netlist, so that the cycle
watchdog rather than the wall clock decides a hang.

.. list-table:: ``acl_small_classify`` on the RTL
   :header-rows: 1

   * - Figure
     - Default, current RTL (``make test``)
     - ``+KEYS=300``, earlier RTL
   * - Keys checked
     - 3,008
     - 2,393
   * - Cycles from the first access
     - 10,301
     - 9,681
   * - Hits and misses
     - 1,792 and 1,216
     - 1,391 and 1,002
   * - Results in epoch 0 and epoch 1
     - 914 and 2,094
     - 1,059 and 1,334
   * - Results checked at exactly 44 cycles
     - 7
     - not recorded
   * - Wall time of the simulation
     - 5.9 s
     - 3.6 s

The default figures come from the six-core ``.ci/run`` of the current tree,
beside the other tests. The run with ``+KEYS=300`` was made with
``python3 dv/run_tests.py`` and ``+MAX_CYCLES=40000`` on the RTL before the
AXI channels of the register window were registered, where the default run
checked 3,181 keys in 10,342 cycles. It has not been repeated on the current
RTL.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

These faults were planted on purpose, to show that a test can fail. Each was
applied to a copy of the tree outside the repository, and the test named in
the table was run on the copy. None of them is a switch in the testbench or
the design. The first two were run with ``python3 dv/run_tests.py
--no-coverage --opt 0 acl_small_classify`` on copies made from the RTL
before the registered AXI channels, where the test checked 3,181 results.
The third was run with ``python3 dv/run_tests.py --no-coverage match_unit``
on a copy of a tree with the rule entry and the match testbench of release
1.1. The fourth was run with ``python3 dv/run_tests.py
"acl_trie_slot_adjacen[t]" "acl_slot_adjacen[t]"`` on a copy of the tree
that added ``acl_trie_slot_adjacent``.

.. list-table::
   :header-rows: 1

   * - Test bug
     - Change in the copy
     - Outcome
   * - Swapped rule priorities
     - The host model writes the RULE and ACTION images of rules 0 and 1 at
       each other's index
     - Failed with 845 mismatches in 3,181 results, the first one 56 cycles
       after the keys started (rule 1 seen where the model expected rule 0,
       and the reverse)
   * - Entry index taken modulo ``BankRules``
     - The catch-all rules meant for absent indices are written at index 0
       instead of 16, as a design that dropped the high entry bits would
       store them
     - Failed with 1,274 mismatches in 3,181 results, all after the FLIP
       that carried the writes (rule 0 seen with the catch-all's action), and
       RULE_VALID of the written index read back as valid
   * - Value and care flops on the release 1.0 clock gating
     - The clock gate of the value and care flops in ``cay_tcam_entry`` is
       opened by any select of the entry and by the retire copy, as the one
       entry gate of release 1.0 was
     - ``match_unit``, ``match_unit_min`` and ``match_unit_counter_carry``
       failed. In ``match_unit`` eight RULE_VALID writes each clocked their
       entry's value and care flops (the first at cycle 2,356), and the
       first retire copy (cycle 3,313) clocked those of all 2,048 entries,
       where the test stopped at its error limit
   * - Root write into both epochs
     - ``cay_trie_root`` stores a WRITE in both of its copies instead of the
       next epoch's only, so keys of the current epoch see a new root before
       its FLIP
     - ``acl_trie_slot_adjacent`` failed with 2,276 mismatches in 21,504
       results, the first on a key accepted in cycle 13,762, after the slot
       of the first destination root write and in the old epoch (rule 10 of
       the cut root seen where the model expected rule 5).
       ``acl_slot_adjacent``, which writes its root only before its first
       FLIP, passed

Preloaded tables
----------------

A first load of 8,192 prefixes through the register window takes 1.1 to 1.6
million cycles of slot writes, most of the run time of a test that loads a
full trie. Tests given ``+PRELOAD`` therefore write their first tables
straight into the design. The host model stages the load as for the window,
and the testbench replays its DATA and CMD writes, the retire writes behind
the FLIP included, into the final image of every table entry. In one step
between two clock edges, after init done and with no key in flight, it then
writes each image by hierarchical reference into the SRAM models (through
their address scramble) and the table flops:

* trie words, result entries and both roots of each trie,
* rules, with the valid bit and the label half of both epochs,
* actions, class entries, default masks, ranges and both default actions.

The tables then stand as a window load followed by its retire copy and retire
writes would leave them, except that epoch 0 is still current. A FLIP through
the window makes epoch 1 current, as after a window load. The counter clears
of the load are skipped, because init has cleared every counter. A write in
the load that a first load never makes (RULE_VALID, a READ other than a
counter clear, a FLIP) fails the test. The preload is the only testbench code
that names storage inside the RTL, and every value it writes comes from the
host model. Only the behavioural SRAM models are written, so a testbench
built with ``CAY_USE_MACROS`` fails any test that asks for a preload.
``dv/tb/cay_acl_tb.vlt`` waives the Verilator warning about a second writer
for the flops it names.

Before the FLIP, the testbench reads a sample of every table back through the
window and compares it with the images: three trie words per used stage of
each trie (first, middle and last used word), 32 results per trie spread over
the used indices, each root, the RULE_VALID bits of both epochs of every 43rd
rule index, 32 actions, and every class entry, default mask, range and the
default action. Rule values, cares and label halves cannot be read back (a
READ of RULE is invalid), so they are checked by classification, which every
preloaded test runs end to end against the reference model after the load.

The first tables of these tests are preloaded: ``acl_capacity_host_per_64``,
``acl_capacity_hosts_in_32``, ``acl_capacity_two_hosts``,
``acl_capacity_min``, ``acl_churn_*`` (both builds), ``acl_reencode``,
``acl_reencode_full``, ``acl_reencode_full_min``, ``acl_rule_churn``,
``acl_rule_churn_min`` and ``acl_preload_classify`` (both builds). Every change after the first load
still goes through the window. ``acl_capacity_clustered`` keeps the full load
through the window in the default build: 8,192 destination and 8,192 source
prefixes and 2,048 rules, classified end to end. It is now the longest test,
so it carries the longest ``timeout=`` and starts first. In the smallest build
``acl_reencode_min`` keeps its load of 2,048 rules and 1,000 prefixes through
the window. The long variants in ``dv/tests/list_long.txt`` also load through
the window.

The table gives each changed test's wall time and its cycle count at the end,
from ``make test TEST_ARGS="--jobs 3 ..."`` on the tree before the preload
and after it. Both runs shared the machine with other jobs at a load average
of 16 to 24, so the wall times are long and vary from run to run, while the
cycle counts do not depend on the load. Before the preload,
``acl_capacity_hosts_in_32`` and ``acl_capacity_clustered`` were stopped at
their limit of 900 s. The 17 tests took 14,727 s together before (a time-out
counted as 900 s) and 4,769 s after. The cycles fell by 67 to 98 percent,
and what remains in the change tests is the changes themselves. The same
after-run also passed ``acl_preload_classify``, ``acl_first_keys``,
``acl_basic_classify`` and ``acl_flip_traffic`` in both builds and
``acl_reencode_min``, 26 tests in all. ``acl_capacity_clustered``, run
alone after them with its new limit, passed in 1,001 s.

.. list-table::
   :header-rows: 1

   * - Test
     - Before, window load
     - After, preload
     - Cycles before
     - Cycles after
   * - ``acl_capacity_host_per_64``
     - 853 s
     - 23 s
     - 1.24 M
     - 0.02 M
   * - ``acl_capacity_hosts_in_32``
     - time-out at 900 s
     - 26 s
     - not reached
     - 0.02 M
   * - ``acl_capacity_two_hosts``
     - 796 s
     - 24 s
     - 1.43 M
     - 0.02 M
   * - ``acl_capacity_min``
     - 472 s
     - 17 s
     - 1.14 M
     - 0.02 M
   * - ``acl_churn_clustered``
     - 864 s
     - 494 s
     - 1.76 M
     - 0.39 M
   * - ``acl_churn_host_per_64``
     - 878 s
     - 437 s
     - 1.49 M
     - 0.28 M
   * - ``acl_churn_hosts_in_32``
     - 1,316 s
     - 765 s
     - 2.06 M
     - 0.42 M
   * - ``acl_churn_two_hosts``
     - 1,195 s
     - 655 s
     - 1.79 M
     - 0.38 M
   * - ``acl_churn_clustered_min``
     - 953 s
     - 359 s
     - 1.69 M
     - 0.34 M
   * - ``acl_churn_host_per_64_min``
     - 814 s
     - 350 s
     - 1.40 M
     - 0.28 M
   * - ``acl_churn_hosts_in_32_min``
     - 1,356 s
     - 483 s
     - 1.96 M
     - 0.43 M
   * - ``acl_churn_two_hosts_min``
     - 1,251 s
     - 415 s
     - 1.69 M
     - 0.39 M
   * - ``acl_reencode``
     - 594 s
     - 268 s
     - 0.60 M
     - 0.20 M
   * - ``acl_reencode_full``
     - 1,102 s
     - 170 s
     - 1.51 M
     - 0.12 M
   * - ``acl_reencode_full_min``
     - 863 s
     - 132 s
     - 1.47 M
     - 0.16 M
   * - ``acl_rule_churn``
     - 300 s
     - 98 s
     - 0.62 M
     - 0.06 M
   * - ``acl_rule_churn_min``
     - 220 s
     - 53 s
     - 0.45 M
     - 0.04 M

Deliberate test bugs show that the read-back catches a wrong preload. They
were planted in a copy of the testbench, never in the tree, and each was run
with ``acl_preload_classify``.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Read-back
     - Classification
     - Outcome
   * - Trie words written one stage too deep
     - 20 of 173 entries differ
     - 5,692 mismatches
     - Fails
   * - Trie words without their epoch-0 valid bit
     - 14 of 173 entries differ
     - No mismatch, because epoch 1 is current after the FLIP
     - Fails
   * - Rules valid in epoch 1 only
     - 2 of 173 entries differ
     - No mismatch, because the retire copy sets the epoch-0 bit
     - Fails

The second fault would only show at a later FLIP back to epoch 0, and the
retire copy repairs the third, so only the read-back catches them.

Cover points
------------

The cover points of the test plan are the ``CAY_COVER`` properties that the
RTL carries next to its assertions (credits exhausted, a slot while a key
waits, class hits, and others in each unit), 15 in all. ``make coverage``
lists each with its hit count and fails when one is never hit, as the
coverage document describes. The items of the test plan table are not cover
points. Each is checked by the test that owns it, which must pass in ``make
test``.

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

``make formal`` runs the six SymbiYosys proofs described in *Formal proofs*,
all of them unbounded. In the last run, in ``.ci/run`` on six cores at ``nice``
10 beside ``make test``, all six passed in 512 s. The proofs run side by side,
so the run lasts as long as ``cay_engine_epoch`` (512 s), and the channel
buffer proof ``cay_axi_buffer`` is the shortest (6 s). Most of that time is
the wait for cores that ``make test`` holds. ``make model`` runs the
Murphi models of the update protocol described in *Update protocol models*.
``make formal`` runs in CI, and ``make model`` does not.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults drawn with ``shuf``
from a fixed random source by ``dv/mutants/draw.py``, about half of them on
control lines, each with the test that must catch it. These are deliberate
test bugs. ``make mutants`` applies each one to a copy of the tree under
``build/mutants`` and runs its test there. Only a failing test counts as a
kill, which includes the testbench's own cycle watchdog. A build failure or a
test stopped by the wall-clock limit does not.

Each mutant runs against the smallest testbench that catches it. Every row
except M11 names a unit testbench (or ``formal_sim``). The register window has
no testbench of its own, and ``formal_sim`` lets M11 pass, so M11 runs against
``acl_reg_access``, a top-level test of about 6 s.

Before any mutant is built, ``dv/mutants/run.py`` checks that the line given in
the table still holds the row's old text, and it fails the row loudly when it
does not, because the fault would otherwise land on a different statement. It
then runs every test that the table names once on the unmutated tree. A mutant
whose test fails without the fault is reported as such and not as a kill.

In the last ``make mutants`` run, 28 of the 30 were killed and the other two
(M04 and M21, reset values of flops that reach no output) were proved
equivalent with eqy, so none is waived. M13 and M14 sit in the resolve's
branch without counters, which only the smallest build contains, so their test
is ``match_unit_min``. M11, which keeps read-back valid from ever rising,
survived ``acl_reg_access`` at first. That test now reads a table back and
follows read-back valid, and kills it. M12 left the table when the window's
channels were registered, because its line was gone, and M31 was drawn in its
place. M31 is caught by ``formal_sim``.

Revision 1.1 moved the slot decode of the units into ``slot_decode``, and the
lines of M06, M09, M10 and M25 were gone, so those rows left the table. M32
to M35 were drawn in their place from the control lines of the same units
with the draw script's candidates and seed. M33, M34 and M35 were killed by
their tests. The operator list turned M32's ``credit_q - 1'b1`` into
``credit_q - 2'b1``, which is the same value, and ``dv/mutants/eqy/M32.eqy``
proves it equivalent. The other rows kept their text and follow their moved
lines. Only the four new rows were run on revision 1.1 (``make mutants
MUTANT_ARGS="--ids M32 M33 M34 M35"``).

Continuous integration
----------------------

CI runs ``bash .ci/run`` on a clean clone. The script installs what is missing
from Debian (ccache among them), checks that every tool is on the path, and
then runs six make targets on every core that ``nproc`` reports. ``make test``
and then ``make coverage`` run at normal priority. ``make lint``, ``make
elab``, ``make formal`` and ``make mutants`` run one after another beside them
at a lower priority (``nice`` 10), so that they fill the cores that the tests
leave idle without delaying the top-level testbench. On fewer than four cores
the two elaborations run one after the other, because each needs about 3.6 GB.
Each step writes its own log under ``build/ci/``, which is printed whole when
the step ends, followed by its time and the load average. The script closes
with a table of the steps and then the test runner's own ``N passed, M
failed`` line, and it exits non-zero when any step fails.

``dv/run_tests.py`` builds each testbench once per build and runs every test
of that testbench on the one binary. The three builds of ``cay_acl_tb`` start
first, with half the cores each, because their C++ takes longest. Every test
starts as soon as its testbench is built, and among the tests that are ready
the longest expected one starts first. The expected time is the test's time in
the last run (``build/test/durations.json``), or its ``timeout=`` field when
there is none, as on a clean clone. A long test must therefore carry a
``timeout=`` that ranks it ahead of the short ones. The model is compiled at
``-O1``, except code that runs once and the long coroutines that hold the test
sequences, which are compiled at ``-O0``.

Each build is converted by Verilator and compiled as two steps. A stamp of the
commands, the tool versions and every file that Verilator read marks a
finished build, and a lock beside the build folder keeps two runners from
building one testbench at once. A runner that finds a current stamp reuses
the build, and one that finds the lock held waits for it without holding one
of its job slots, so that a waiting test never keeps a core from a build.
The lock is released when the compile ends, so another runner with other
settings can rebuild a testbench while tests of the first runner still use
it. Every test therefore checks, before it starts and after it ends, that the
binary is still the one that its runner built or reused (same inode, size and
time), and it fails with ``was rebuilt by another runner`` when it is not.
Every child stays in the runner's session, so that the ``nice`` value of the
lower-priority steps still counts against ``make test``. ``make mutants``
runs its unmutated reference tests on the builds of ``make test`` in this way,
so every testbench is built once per ``.ci/run``. On fewer than four cores the
mutants start only when ``make test`` has written that its builds are done.
The top-level testbench is converted without Verilator's gate optimization
(``-fno-gate``), which took 290 s of the 420 s of its conversion. Code that
runs once is compiled at ``-O0``: the ``__Slow`` files, every coroutine of more
than 5,000 lines (the inlined test sequences) and every function of more than
1,000 lines of which at least a fifth names the preload. Such functions are
moved into a ``__Slow`` file of their own, so the rest of their file keeps
``-O1``. The files are compiled largest first, and the ``small`` build, which
serves one short test, is compiled at ``-O0`` whole. The preload takes its
table images from the testbench's image model of the register writes, gathers
the rule and trie images in one pass, and serves every preloaded test from one
process. Coverage counters are placed in the RTL only, because the coverage
report reads no testbench line. A generated file in which a function has no
closing brace in the first column cannot be split, and its build fails.

The coroutine threshold was lowered from 20,000 to 5,000 lines for the unit
testbenches. It leaves every ``cay_acl_tb`` build unchanged, because there the
only coroutines past 5,000 lines are the test sequences (about 535,000 lines)
and the preload process, which the preload rule already moves. The two default
binaries were identical. In the unit testbenches it moves six more coroutines
of ``cay_match_tb``, two of ``cay_frontend_tb`` and one each of
``cay_trie_tb``, ``cay_host_tb``, ``cay_engine_tb`` and the ``macros`` build
of ``cay_wrappers_tb``. The figures below are CPU times on one core at
``nice`` 19, on a machine that a layout run kept at a load of 10 to 15. They
were taken before the interface-rule tests were added. Each build and its
first test were run by ``make test`` with the compiler cache turned off
(``CCACHE_DISABLE=1 make test TEST_ARGS="--jobs 1 <test>"``), and each test
was then run again on its binary with the runner's arguments. The churn test
was run with ``make test TEST_ARGS="--jobs 1 acl_churn_hosts_in_32"``.

.. list-table:: Coroutine threshold, CPU time
   :header-rows: 1

   * - Measurement
     - 20,000 lines
     - 5,000 lines
   * - ``cay_match_tb`` build and ``match_unit``
     - 250 s
     - 235 s
   * - ``cay_trie_tb`` build and ``trie_unit``
     - 341 s
     - 335 s
   * - ``cay_host_tb`` build and ``host_model``
     - 344 s
     - 339 s
   * - ``match_unit``, three runs
     - 5.8 s to 7.8 s
     - 6.9 s to 8.2 s
   * - ``trie_unit``, three runs
     - 21.6 s to 24.9 s
     - 19.4 s to 24.2 s
   * - ``host_model``, four runs
     - 111 s to 117 s, mean 114 s
     - 118 s to 125 s, mean 121 s
   * - ``acl_churn_hosts_in_32``, one run (same binary)
     - 332 s
     - 326 s

A clean CI run builds ``cay_match_tb`` and ``cay_trie_tb`` twice each and
``cay_host_tb`` once, so the lower threshold saves about 50 s of compile there
and costs about 7 s in ``host_model``, the one test that became measurably
slower. It is kept for CI. With a warm compiler cache only the cost remains.

Every Verilator build compiles through ccache when it is installed. The cache
is kept in ``build/ccache`` with a limit of 2 GB, because CI runs with an
empty HOME. A clean clone starts with an empty cache, so ``make test`` gains
nothing from it in CI, but every mutant build does.

A hang must be found by the testbench's cycle watchdog, and a test that the
watchdog stops fails like any other. Every testbench has one. The match and
trie testbenches stop at 1,000,000 and 2,000,000 cycles, about twenty times
their runs, and ``+MAX_CYCLES`` changes the limit there and in the top-level
testbench. The runner's wall-clock limit only stops a
stuck process. It is four times the test's ``timeout=`` field and at least
1,200 s, which is far above the two-core runs measured so far (the twelve
change, re-encode and capacity tests took 292 s to 756 s against limits of
3,600 s and 7,200 s). A
build is stopped after 3,600 s. A test or build stopped this way is reported as
stopped by the wall-clock limit, never as a hang or a kill.

``make mutants`` first runs the tests that the table names on the unmutated
builds of ``make test`` and keeps their logs and verdicts in
``build/mutants/reference``. A build in ``build/test`` is reused only when its
stamp matches the tree. Any other build, including one that ``make test`` has
not made, is made there, where ``make test`` will reuse it in turn. Neither
target needs the other, and run alone each one builds what it lacks. Before
the reference tests start, the script hashes ``rtl/`` and ``dv/``, and every
mutant copy must match that digest before its fault is applied. A copy that
does not match fails with ``tree changed since the reference run``, so a
mutant is never judged against a reference that ran on other sources. The
script then runs the mutants side by side on one core each, the top-level one
first.

A mutant build runs Verilator on the whole testbench again, but only the
generated C++ files that the fault changes are compiled. Verilator's default
output split already keeps most faults in one to four files, so it is left as
it is. M11 changes 1 of the 130 generated files of ``cay_acl_tb`` and M01 2 of
the 42 files of ``cay_match_tb``. M08 changed 4 of the 70 files of
``cay_trie_tb`` before the long functions were moved into files of their own.
A mutant build is therefore mostly Verilator itself, which takes about 2 s
of CPU time for ``cay_frontend_tb``, 35 s for ``cay_trie_tb``, 30 s to 48 s
for ``cay_match_tb`` and 91 s to 107 s for ``cay_acl_tb``. A fault that
removes a signal can change the model's class header or most of its files.
M14, M22 and M26 are such faults, and their builds compile nearly the whole
testbench.

The reuse was checked with single mutants rather than the whole table. After
``python3 dv/run_tests.py`` had built ``cay_acl_tb`` and ``cay_match_tb``,
``python3 dv/mutants/run.py --jobs 1 --ids M01 M11`` reported both reference
builds up to date and killed both mutants. With a line added to
``rtl/cay_counters.sv``, ``python3 dv/run_tests.py --jobs 1 match_unit`` and
``python3 dv/mutants/run.py --jobs 1 --ids M01`` were started together. The
test runner rebuilt ``cay_match_tb``, and the mutant reference waited for it
and reused it. With the line removed again, ``python3 dv/mutants/run.py --jobs
1 --ids M01`` alone rebuilt ``cay_match_tb`` before its reference test, as the
stamp no longer matched.

A mutant with a proof in ``dv/mutants/eqy/`` is not simulated. Its proof
compares the mutated unit with the unmutated one in eqy, with every flop
started from its reset value and the asynchronous resets turned into logic, so
that a changed reset value is compared like any other value. M04 and M21 are
proved equivalent this way. A proof that eqy cannot close fails the step, as
does a surviving mutant.

The figures below were measured with the other cores of the machine loaded by
unrelated work (load average about 20 on 8 cores), so they are rough and
longer than on a quiet machine. Two cores means ``taskset -c 2,3``. The earlier
figures are those of the last run of ``.ci/run`` on two cores, where lint,
elaboration and proofs ran at ``nice`` 10 beside ``make test`` and waited for
it, so they measure the wait more than the work.

.. list-table:: Step figures after the two-core changes
   :header-rows: 1

   * - Measurement
     - Earlier
     - Now
     - Command
   * - One mutant built and run, M01 on ``cay_match_tb``, two cores
     - 165 s
     - 89 s
     - ``python3 dv/mutants/run.py --jobs 2 --ids M01 M11``
   * - One mutant built and run, M11 on ``cay_acl_tb``, two cores
     - 336 s
     - 175 s
     - ``python3 dv/mutants/run.py --jobs 2 --ids M01 M11``
   * - All 30 mutants, two cores
     - not measured on two cores, 6,839 s of mutant time at two cores each in
       ``.ci/run`` on 8 cores
     - 3,183 s (2,360 s of CPU time), of which 1,187 s for the reference
       builds, four of them with an empty cache
     - ``make mutants MUTANT_ARGS="--jobs 2"``
   * - ``make elab``, both builds, one core
     - 1,236 s in ``.ci/run`` on two cores
     - 514 s (189 s of CPU time, 3.6 GB)
     - ``make elab -j1``
   * - ``make lint``, one core
     - 369 s in ``.ci/run`` on two cores
     - 454 s (188 s of CPU time)
     - ``make lint -j1``
   * - ``make formal``, one core
     - 746 s in ``.ci/run`` on two cores
     - 126 s for the five proofs of that tree, of which 97 s in
       ``cay_engine_epoch``
     - ``make formal FORMAL_JOBS=1``

``make elab`` was not changed. Its time goes to ``read_slang`` and ``proc``
(about 35 s of 83 s for the default build), ``flatten`` (23 s) and ``check``
(25 s). Checking each module of the hierarchical design alone would skip the
flattening, but a combinational loop or an undriven input that crosses a module
boundary is only seen on the flat design, so the flat check stays whole.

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
loaded an 8,192-prefix trie through the window (1.1 to 1.6 million cycles) and
took 572 s to 1,160 s each beside the mutants. They now preload their first
tables (Preloaded tables, above). The test wall times of that run add up to
12,864 s and the mutant times to 6,839 s, each mutant on two cores, so a run on
two cores needs several hours of work at that load and would not fit the
two-hour limit of CI.

With the shared builds and the slot registers in the units, ``.ci/run`` on a
clean clone with an empty HOME and all 8 cores passed every step in 2,126 s,
with a gate-level testbench build (``make gate-test``) on the same machine for
its first half:

.. list-table:: ``.ci/run`` on eight cores, shared builds
   :header-rows: 1

   * - Step or part
     - Time
   * - ``make lint`` (``nice`` 10)
     - 643 s
   * - ``make elab`` (``nice`` 10)
     - 878 s
   * - ``make formal`` (``nice`` 10)
     - 71 s
   * - ``make mutants`` (30 mutants, references on the builds of ``make
       test``)
     - 534 s
   * - ``cay_acl_tb`` builds in ``make test`` (default, smallest, small),
       Verilator and C++
     - 165 s + 789 s, 129 s + 745 s, 60 s + 475 s
   * - ``make test``
     - 1,988 s, 67 of 67 tests
   * - ``make coverage``
     - 3 s
   * - Whole run
     - 2,126 s

The machine now has six cores. The current tree, with 102 tests and six
proofs, passed every step of ``.ci/run`` on a clean clone with an empty HOME
in 1,750 s, with the machine to itself.

.. list-table:: ``.ci/run`` on six cores, current tree
   :header-rows: 1

   * - Step or part
     - Time
   * - ``make lint`` (``nice`` 10)
     - 357 s
   * - ``make elab`` (``nice`` 10)
     - 196 s
   * - ``make formal`` (``nice`` 10)
     - 512 s, 6 of 6 proofs
   * - ``make mutants`` (30 mutants, references on the builds of ``make
       test``)
     - 685 s, 28 killed and 2 proved equivalent
   * - ``cay_acl_tb`` builds in ``make test`` (default, smallest, small),
       Verilator and C++
     - 109 s + 514 s, 84 s + 455 s, 43 s + 246 s
   * - ``make test``
     - 1,308 s, 102 of 102 tests
   * - ``make coverage``
     - 1 s
   * - Whole run
     - 1,750 s

The two-core run below was made before the shared builds and has not been
repeated.

Run on two cores
~~~~~~~~~~~~~~~~

The tree with the registered AXI channels, 89 tests and the build changes
above was run with ``.ci/run`` on a clean clone with an empty HOME, pinned to
two cores (``taskset -c 0,1``). Every other process of the machine was pinned
to the other six cores, which ran layouts and, for the first hour, a second
``make test``. The run did not finish within the time that could be given to
it and was stopped after 96 minutes, in ``make test`` with
19 of 89 tests passed and none failed. ``make lint`` had passed
in 1,375 s and ``make elab`` was still running at ``nice`` 10. The
specification's half hour is therefore missed on two cores.

.. list-table:: ``.ci/run`` on two cores, stopped in ``make test``
   :header-rows: 1

   * - Step or part
     - Time
   * - ``make lint`` (four builds, ``nice`` 10)
     - 1,375 s
   * - ``cay_acl_tb`` builds in ``make test`` (smallest, default, small)
     - 969 s, 1,085 s and 373 s (Verilator and C++), about 19 minutes in all
   * - Longest tests in ``make test``
     - ``acl_churn_hosts_in_32`` 1,093 s, ``acl_churn_two_hosts_min`` 853 s,
       ``acl_reencode_min`` 734 s, ``acl_capacity_clustered`` 733 s
   * - First test result
     - 22 minutes after the start

The builds now take 19 minutes instead of 59, but the preloaded change tests
ran three to four times longer than in the earlier two-core run
(``acl_churn_hosts_in_32`` 1,093 s against 291 s, ``acl_churn_clustered``
619 s against 213 s), and about three times longer than in a ``make test``
with three jobs on the other six cores (383 s). ``acl_capacity_clustered``,
which loads through the window instead of the preload, took the same 733 s as
before. What sets the two-core length is now these tests, not the builds.

The CPU time of ``acl_churn_hosts_in_32`` shows that its longer run came from
the machine and its load, not from the testbench or its build rules. The table
gives the user CPU time of ``acl_churn_hosts_in_32`` from ``/usr/bin/time``.
Each tree was built by ``make test``, and its binary was run with the command
line that ``make test`` gives the test. The two trees of a row ran side by side
at ``nice`` 19, so that both saw the same load, because CPU time on this
machine also grows with the load. The tree of the earlier two-core run needs
more CPU time than the current one.

.. list-table:: CPU time of ``acl_churn_hosts_in_32``, two trees side by side
   :header-rows: 1

   * - Tree beside the current tree
     - Its CPU time
     - Current tree
     - Command
   * - Tree of the earlier two-core run
     - 397 s (418,684 cycles)
     - 342 s (440,968 cycles)
     - ``make test`` binaries, test command under ``/usr/bin/time``
   * - Current tree with whole files at ``-O0`` instead of moved functions
     - 328 s
     - 341 s
     - ``make test`` binaries, test command under ``/usr/bin/time``

No function that the test calls per change or per clock is compiled at
``-O0``. In a profile of the current tree (``perf record`` of the same
command) about 0.1% of the samples fall in the ``-O0`` code, all of it in the
test sequence coroutine and the preload. The reference model's ``predict``
and the rule match take 23%, and the RTL model takes most of the rest. The
image model, the host model and the encoder are class files compiled at
``-O1``. Moving the rarely run functions into files of their own instead of
compiling their whole files at ``-O0`` changes neither the test nor the C++
compile beyond the spread of the machine (848 s against 802 s of compiler CPU
time for the default build in ``make test`` with two jobs and an empty cache),
so the build rules were left as they are. The same runs show how far the wall
time follows the load. The current tree's test took 352 s in one run and
2,404 s in another for about the same 341 s of CPU time. The two-core run did
not record CPU times, so it cannot tell why ``acl_capacity_clustered`` kept
its wall time there while the preloaded tests did not.

The scheduler may explain the rest. Linux shares the cores between login
sessions (autogroups) before ``nice`` counts, as the layout section describes,
so a run pinned to two cores competes with every other session's jobs on
those cores whatever their priority.

The earlier two-core run, before the shared builds, is kept below for
comparison.

With the preloaded tables, the compiler cache and the mutant reference builds,
``.ci/run`` was run on a clean clone with an empty HOME, pinned to two cores
(``taskset -c 0,1``, so ``nproc`` reports 2). The other six cores of the
machine were busy with layout runs and builds (load average 8 to 18), which
share the memory bandwidth and caches but not the two cores.

.. list-table:: ``.ci/run`` on two cores
   :header-rows: 1

   * - Step or part
     - Time
   * - ``make lint`` (four builds, ``nice`` 10)
     - 161 s
   * - ``make elab`` (two builds, one after the other, ``nice`` 10)
     - 240 s
   * - ``make formal`` (``nice`` 10)
     - 158 s
   * - ``make mutants`` (30 mutants, ``nice`` 10)
     - 2,959 s
   * - ``cay_acl_tb`` builds in ``make test`` (default, smallest, small)
     - 912 s, 1,802 s and 880 s
   * - Longest tests in ``make test``
     - ``acl_capacity_clustered`` 734 s, ``acl_churn_hosts_in_32`` 291 s,
       ``acl_churn_two_hosts`` 259 s, ``acl_churn_clustered`` 213 s
   * - First test result
     - 59 minutes after the start
   * - Whole run
     - 5,645 s, every step passed (``make test`` 5,643 s, 67 of 67 tests)

The top-level testbench builds set the length on two cores: the first result
of ``make test`` comes after 59 minutes, while the tests themselves need about
half an hour of both cores. In that run the mutant step still built its own
unmutated references of the same testbenches at the same time, and repeated
Verilator's conversion of ``cay_acl_tb``, which takes several minutes of one
core and cannot be cached. The references have used the builds of ``make
test`` since, as in the eight-core run above.

The same commit's ``make test`` on six cores (``taskset -c 2-7``, ``make test
TEST_ARGS="--jobs 6"``) passed 67 of 67 tests in 1,710 s, with the three
``cay_acl_tb`` builds at 865 s, 710 s and 514 s.


Timing
------

``make synth`` synthesizes the default build at full size with the stock ORFS
Yosys flow on ASAP7 (``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``)
and times the netlist with OpenSTA at the slow corner against the 2,222 ps
clock of ``syn/cay_acl.sdc``, with the macro Liberty files and an ideal clock.
The PDK has one Liberty view of each macro, at the typical corner (0.7 V,
25 C), so a path that starts or ends at a macro is timed with slow-corner
cells and a typical macro. Its slack is not a slow-corner figure (Known
issues, Memory macros at the slow and fast corners).
Every instance of the rule entry, the bank, the trie stage, the trie root and
the trie result table elaborates to one module, which
``syn/merge_modules.tcl`` compares and keeps, so that each is mapped once. The
flat netlist takes too much memory in OpenSTA, so the bank is timed on its own
and then stands in the top level as the timing model that OpenSTA writes for
it. ``syn/timing_report.py`` prints the summary into
``build/synth/timing_summary.txt`` and fails the target when a section is
missing or a slack is negative.

Bank timing model
~~~~~~~~~~~~~~~~~

``write_timing_model`` takes the clock latency through the bank's clock gates
from their cell delays even when the clock is ideal. It puts that latency on
the model's clock pin and subtracts it from every output arc, and a top-level
run with an ideal clock never adds it back, so paths out of a bank would start
488 ps early. Before it writes the model, ``syn/timing.tcl`` therefore sets
the clock arc of every clock gate's AND cell to zero with
``set_assigned_delay``. The model then carries no clock latency, both runs
see the same ideal clock, and a path out of a bank starts at the
clock-to-output delay of the bank's own hit register (about 100 ps). The bank
run prints how many arcs it zeroed (130 per bank, one for each entry and two
for the operand and request registers), and the report fails when that line is
missing or zero.

High fan-out nets
~~~~~~~~~~~~~~~~~

Synthesis buffers the nets inside each module, but a net whose loads lie in
other modules stays unbuffered until placement. Such a gate shows a large
delay, and so does the gate after it, because of the slow edge it receives.
The summary therefore splits each path into the delay of the cells that drive
32 or more loads or 40 fF (fan-out) and the rest (logic). Each run also lists
every net with more than 64 loads (``set_max_fanout 64`` and
``report_check_types -max_fanout``), grouped by name with bit and instance
numbers removed, with the worst path through the largest net of each group.
A net on a path with less than 222 ps of slack before placement (10 % of the
clock period) is fixed in the RTL.

Each group of tables holds its own copy of the slot register (``cay_slot_reg``)
inside the unit that owns the tables. With a single register in the update
engine, each data bit drove 173 loads and ``make synth`` showed the path from
it 4,036 ps short. Every copy is loaded from the engine's staging register by
the engine's load enable, behind its own clock gate and with no hold mux, and
carries only the data bits that its tables take. The top's assertions
``Slot*Agrees_A`` check in every top-level test that each copy holds the
destination trie's near copy, and the ``keep`` attribute on the copy
registers stops synthesis from merging the two copies of one trie.

.. list-table:: Slot register copies
   :header-rows: 1

   * - Copy
     - Tables
     - Data bits
     - Loads per data bit, counted from the RTL
   * - ``u_slot_near`` of each trie
     - Trie root and stages 1 to 8
     - 1,040
     - 34 (four macros per stage, two root copies)
   * - ``u_slot_far`` of each trie
     - Trie stages 9 to 15 and result table
     - 1,024
     - 36 (four macros per stage, eight result macros)
   * - ``u_slot`` of the key front end
     - Class table and default mask
     - 53
     - 34
   * - ``u_slot`` of the port range encoder
     - Source and destination port ranges
     - 32
     - 32
   * - ``u_slot`` of the array
     - Bank update registers
     - 241
     - 16 or fewer
   * - ``u_slot`` of the resolve
     - Action table and default action
     - 64
     - 4

The nets over 64 loads are listed below. No slot register appears in the list.
None of them lies on a path with less than 222 ps of slack, so no other change
was made. The reset tree is built in layout, and ``test_en_i`` is held low in
operation.

.. list-table:: Nets over 64 loads (``make synth``)
   :header-rows: 1

   * - Net
     - Nets
     - Largest load
     - Worst slack (ps)
   * - ``rst_ni`` at the top level
     - 1
     - 20,204
     - 1,790.5
   * - ``retire_q`` in each bank (retire copy strobe to the entry clock gates)
     - 1
     - 128
     - 487.4
   * - ``epoch_q`` in each bank (key epoch to the entries' label select)
     - 1
     - 641
     - 551.1
   * - ``test_en_i`` in each bank
     - 1
     - 258
     - 627.2
   * - ``copy_half_q`` in each bank (retire copy controls)
     - 2
     - 256
     - 677.9
   * - ``write_fields_q`` in each bank (field write to the entries' field clock
       gates)
     - 1
     - 129
     - 734.2
   * - ``key_q`` in each bank (key operands)
     - 120
     - 129
     - 1,566.2
   * - ``write_valid_q``, ``wvalid_q``, ``write_label_q`` in each bank
     - 5
     - 257
     - 1,649.2
   * - ``cover_q`` in each bank
     - 40
     - 129
     - 1,754.0
   * - ``label_value_q``, ``label_care_q`` in each bank
     - 80
     - 257
     - 1,786.3
   * - ``rst_ni`` in each bank
     - 1
     - 261
     - 1,793.8
   * - ``value_q``, ``care_q`` in each bank
     - 160
     - 129
     - 1,887.5

The epoch, retire and copy controls of the tries, ranges and front end, and
the trie row select, fan out inside the modules that take them, where
synthesis buffers them, so none of them reaches 64 loads.

Results
~~~~~~~

The figures below come from ``make synth NPROC=4`` on the default build of
revision 1.1, which adds a field clock gate to each rule entry and sets
read-back valid only for the last READ pushed. The target took 15 minutes at
``nice`` 5 beside test builds.

.. list-table:: Full-size netlist
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 4,287,399
   * - Flops
     - 711,582
   * - Clock gates
     - 4,136, all latches in ``cay_clock_gate``
   * - Macros
     - 480 ``fakeram7_256x256``, 34 ``fakeram7_2048x39``, 16
       ``fakeregfile_128x64``
   * - Area
     - 2,061,712 um2, of which 1,438,400 um2 in macros

.. list-table:: Worst slack of each path group (ps)
   :header-rows: 1

   * - Group
     - Slack
     - Path
   * - reg2reg
     - 487.4
     - Retire copy strobe ``retire_q`` to an entry's clock gate (bank run)
   * - in2reg
     - 611.1
     - ``test_en_i`` to a bank's clock gates
   * - reg2out
     - 1,317.0
     - Result queue read pointer to ``result_o``
   * - in2out
     - none
     - No path from a block input to a block output

OpenSTA checks the enable of a latch-based clock gate against the falling
edge, when the latch opens, and allows time borrowing up to the rising edge.
The worst path of the bank run (``retire_q`` to an entry's gate) ends at such
a latch, with half a cycle to spare before borrowing. Its 426 ps of fan-out
delay is the unbuffered ``retire_q`` net, which drives the gates of all 128
entries.

Every AXI input of the register window ends in the window's channel buffers,
and every AXI output is driven by a flop, so the input-to-output group is
empty. The run checks both. The label ``axi past window`` times every path
from an ``s_axi_*`` input to a flop, macro or output outside the window, and
the target fails when it finds one or when the input-to-output group has a
path. Before the change, the worst input path ran from ``s_axi_awaddr_i``
through the write decode, the STATUS clear, the engine's pop and load enable
to the clock gate of the source trie's far slot register, at +192 ps, and
``s_axi_wvalid_i`` reached ``s_axi_wready_o`` at +1,241 ps. The load enable
now starts at the window's flops. The worst top-level register path runs from
the valid flop of the window's write address buffer, through the engine's pop
and load enable, to the same gate, at +573.3 ps. From the engine's own flops
the slot register gates of every unit are reached with at least +816.4 ps.
Wires are not counted before placement (design review R23 and R25).

The key and result ports each belong to one unit, the key ports to the key
front end and ``result_ready_i`` to the resolve's result queue. Three paths
from them end in another unit. They cross the top through the key and result
handshakes, which the front end and the engine count:

.. list-table:: Block inputs that end outside their own unit (ps)
   :header-rows: 1

   * - From
     - To
     - Slack
   * - ``key_valid_i``
     - Engine in-flight counters, through the key handshake
     - 1,356.8
   * - ``result_ready_i``
     - Engine in-flight counters, through the result handshake
     - 1,494.1
   * - ``result_ready_i``
     - Front end key ready register, through the returned credit
     - 1,432.1

No path from ``key_i`` leaves the front end.

.. list-table:: Named paths and bank stages (ps)
   :header-rows: 1

   * - Path
     - Slack
     - Arrival
     - Fan-out
     - Logic
   * - Slot registers to the tables and banks (array copy to a bank's
       request gate)
     - 635.4
     - 338.6
     - 0
     - 338.6
   * - Hit vector into the bank encoders (bank encode stage)
     - 1,652.8
     - 561.5
     - 0
     - 561.5
   * - Trie access cycle (rank popcount, base add, address mux to 16 macro
       address pins)
     - 914.1
     - 1,257.9
     - 530.9
     - 727.0
   * - Trie data cycle (macro read data, row select, node decode, walk
       register)
     - 982.4
     - 1,231.8
     - 0
     - 1,231.8
   * - Root epoch select and root decode
     - 1,219.1
     - 992.8
     - 0
     - 992.8
   * - Counter bypass (read slot decode, forward select)
     - 924.5
     - 1,261.3
     - 552.8
     - 708.5
   * - Register window read mux (read select to the read response buffer)
     - 1,661.2
     - 552.2
     - 0
     - 552.2
   * - Bank operand load (assembly stage, to the bank pins)
     - 763.8
     - 209.9
     - 0
     - 209.9
   * - Bank compare stage
     - 551.1
     - 1,652.0
     - 1,033.3
     - 618.7
   * - Bank entry write (retire copy strobe to an entry's clock gate)
     - 487.4
     - 623.6
     - 426.2
     - 197.4
   * - Cross-bank encode stage
     - 1,646.0
     - 567.5
     - 0
     - 567.5

The trie access cycle ends at the macro address pins and the trie data cycle
starts at the macro read data, so both take the macro arcs at typical.

In the compare stage the key's epoch register drives 641 pins in the 128
entries, which takes 1.0 ns before placement. Every bank stage holds at most
619 ps of logic (the compare stage), so the banks keep one cycle per stage and
meet the 1.1 ns per stage of the requirements. This holds for logic only. The
compare stage arrives at 1,652 ps, of which 1,033 ps is the unplaced epoch
net, and no bank of 128 entries has been laid out (``make pnr`` lays out 8
entries), so the delay of that net on the die is not known. The write data of
a rule reaches its entries through a register in each bank, loaded at the
assembly step, so that the slot register drives 16 bank registers instead of
2,048 entries.


Layout
------

``make pnr`` lays out the units of ``PNR_UNITS`` one at a time with the stock
ORFS flow on ASAP7 and then runs ``syn/check_pnr.py`` on all of them. Every
unit is built from ``syn/config.mk``, its own settings in ``syn/units.mk`` and
the one constraint file ``syn/cay_acl.sdc`` (2,222 ps clock, port delays
counted from a flop's clock pin, reset release timed as an input). ``make
pnr-<unit>`` lays out one unit in ``build/pnr/<unit>``, with the flow log in
``flow.log`` and the wall time and peak memory in ``run_time.txt``.
``PNR_CORES`` sets the threads of each run, ``PNR_STEP`` stops a run after an
earlier ORFS step (``floorplan``, ``place``, ``cts``, ``grt``) and
``PNR_FLOW_ARGS`` passes further ORFS variables. The floorplan studies below
were run that way in a separate ``PNR_DIR``.

After clock tree synthesis and after the final report, ``syn/report_corners.tcl``
writes the worst slack of each path group at the WC and BC corners, with
propagated clocks and recovery and removal checks turned on, and counts the
signal nets that have no wire. The two corners differ in the standard cell
libraries only (SS at 0.63 V and 100 C, FF at 0.77 V and 0 C). Both read
the same typical views of the macros, the only ones that the PDK has.
``syn/check_pnr.py`` then applies the pass criteria below. A missing
report, a missing path group or corner, or a line of the corner report that
it does not recognize fails the unit.

.. list-table:: Pass criteria
   :header-rows: 1

   * - Criterion
     - Source
   * - Every signal net routed
     - ``cay_route_corners.rpt``, net count after routing
   * - No global routing overflow
     - ``5_1_grt.log``, first congestion table
   * - No router DRC violation
     - ``5_2_route.json``, ``detailedroute__route__drc_errors``
   * - Setup and hold slack at least zero at WC and BC
     - ``cay_route_corners.rpt``
   * - Recovery and removal reported and met after clock tree synthesis
     - ``cay_cts_corners.rpt``
   * - A minimum and a maximum delay on every input and output but the clock
     - ``6_final.sdc`` against the ports of ``6_final.v``

The whole block is far beyond what one layout run can take, so each unit is
laid out alone. Units without a size parameter are laid out at full size. The
trie stage and the trie result table are laid out with one row of macros
instead of four or eight, because only the row select differs, and the rule
bank with 8 of its 128 entries, which are all alike.

``PNR_UNITS`` names the children of ``cay_tcam_array`` and ``cay_label_trie``
but not these two modules, and not the top level, so the following logic is
in no layout run:

* the array's logic around its banks: the search key assembly with the label
  cover masks, the count of enabled banks, the control and tag registers of
  the operand and hit steps, the array's slot register copy, the rule slot
  decode that hands a slot to its bank, and the bank select registers and mux
  of the two-step rule valid read,
* the label trie's logic around its root, stages and result table: the near
  and far slot register copies and the read-back merge,
* the top level (``cay_acl``): the read-back merge of all units and the nets
  between the units, among them the engine's load enable to the eight slot
  register copies.

This logic is timed only by ``make synth``, before placement and without
wires.

Each unit takes the slot control (25 bits) and only the data bits of its own
tables, and returns read-back data only as wide as its widest table image.
Before this, every unit took the whole 1,081-bit slot bus and returned a
1,056-bit read-back bus, and the update engine drove seven copies of the bus.
Pin counts are the sums of the port bits of each module, from Yosys
(``read_slang`` and ``write_json``) on the RTL before and after.

.. list-table:: Unit pins
   :header-rows: 1

   * - Unit
     - Pins before
     - Pins after
   * - ``cay_key_frontend``
     - 2,879
     - 875
   * - ``cay_port_range``
     - 2,193
     - 147
   * - ``cay_label_trie``
     - 3,380
     - 2,269
   * - ``cay_trie_root``
     - 2,520
     - 2,504
   * - ``cay_trie_stage``
     - 2,633
     - 2,601
   * - ``cay_trie_result``
     - 1,240
     - 236
   * - ``cay_tcam_array``
     - 4,381
     - 2,513
   * - ``cay_tcam_bank``
     - 553
     - 553
   * - ``cay_resolve``
     - 4,305
     - 2,323
   * - ``cay_update_engine``
     - 9,740
     - 1,125
   * - ``cay_reg_window``
     - 1,229
     - 1,213

The trie root and stage still carry 1,024 or 1,040 bits each way, because
they write and read back whole trie words, and the array and the resolve
carry the 2,067-bit match word between them. Each die is sized for its cells
at about 40 % to 50 % utilization where its pins allow, because detailed
routing holds the row power vias of the whole die in its region query, so its
memory and run time grow with die area rather than with cells. A die that its
pins force larger leaves at least 0.22 um of edge per pin, and pins are placed
at least three tracks apart. ``syn/units.mk`` gives the reason for each die.
The macros of the trie units are placed by ``syn/macro_columns.tcl`` in two
columns at the left and right sides, the left column mirrored, so that the
pin edges of all macros face the logic between the columns, with 12 um to the
die edge and between macros and no cell rows within 8 um of a macro.

Two units failed before these settings, and both were studied in their
reports before being run again.

* Trie stage, 256 words, 35 % utilization (``make pnr-cay_trie_stage`` with
  ``PNR_STEP=grt``, ``CORE_UTILIZATION=35`` and ten congestion iterations).
  The macro placer put the four macros in one row 3 um above the bottom edge
  of a 191 um die, two of them with their pin edges 4 um from the back of a
  neighbour. The pin placer put 1,369 of the 2,635 pins on the bottom edge,
  104 to every 10 um (its limit) from x = 20 to 140 um, under the macro row.
  All overflow was on the horizontal layers (24 of the last 30 on M6), in the
  3 um strip under the macros and beside the pin edges of the two inner
  macros. The nets named in it were mostly slot bus inputs, whose data bits
  go to the macro write data pins (1,723 of the 2,987 net entries in the
  report after five iterations). Global routing ended with 30 overflows after ten
  iterations. With the columns, the larger die and the spread pins, global
  routing has no overflow, with the busiest layer (M6) at 12.6 % of its
  capacity.
* Rule bank, 8 entries, 50 % utilization (``PNR_STEP=place``). The die was
  70 um square for 2,316 um2 of cells, and the pin placer put 69 of the 553
  pins in the 10 um at the bottom-left corner, 50 more in the 10 um above it
  and 124 in 20 um of the right edge, with most of the edge empty. The earlier
  detailed routing was stopped at 5,159 violations in its first pass, before
  it wrote a DRC report, so the violation types are not known. The bank is
  now laid out on a 100 um die with the pins spread.

The table gives the layout of each unit's revision 1.1 netlist. Slacks are
in ps (setup and hold at WC / BC) from the routed design. Cells are counted
after detailed placement. Run times are wall times on a shared machine.
Eight units were laid out on revision 1.1 with ``make pnr-<unit>
PNR_CORES=8 PNR_DIR=build/pnr``, one layout at a time with 8 threads, and
``python3 syn/check_pnr.py build/pnr/<unit>`` printed PASS for each. The
range encoder and the trie result table ran beside tests and mutants, and
the rule bank beside tests and synthesis. The trie root, the trie stage, the
key front end, the resolve and the register window ran while synthesis,
gate-level builds and test builds ran beside them at ``nice`` 10. The update
engine keeps its release 1.0 layout, because revision 1.1 synthesizes it to
the same netlist (see below). Its build folder passed ``syn/check_pnr.py``
again after the runs.

Linux gives each login session its own scheduler group (autogroup) and shares
the cores between groups before ``nice`` counts. A layout started from one
session and builds started from three others therefore got about 1.1 of six
cores, whatever their ``nice`` values. Setting the other groups to nice 19
(``echo 19 > /proc/<pid>/autogroup``) gave the layout's detailed routing 4.6
cores. On release 1.0, the first detailed routing pass of the trie root took
42 minutes, most of it before that setting.

.. list-table:: Layout results
   :header-rows: 1

   * - Unit (``make pnr-<unit>``)
     - Size and die
     - Cells
     - Setup
     - Hold
     - Overflow
     - Detailed routing
     - Time, memory
   * - ``cay_key_frontend``
     - full, 8,586 um2 (51 %)
     - 30,172
     - 630.8 / 644.7
     - 25.9 / 19.4
     - 0
     - 0 violations after four passes (7,252 after the first), 29,125 nets
       routed, passed on revision 1.1
     - 22.6 min with 8 threads (detailed routing 12 min), 10.1 GB
   * - ``cay_update_engine``
     - full, 68 x 68 um (22 %, set by 1,125 pins)
     - 8,481
     - 853.5 / 1,125.2
     - 50.1 / 46.9
     - 0
     - 0 violations after three passes (1,024 after the first), 7,745 nets
       routed, passed on release 1.0
     - 25 min with 8 threads, 5.0 GB
   * - ``cay_port_range``
     - full, 3,086 um2 (48 %)
     - 11,686
     - 618.3 / 637.9
     - 32.8 / 30.4
     - 0
     - 0 violations after seven passes (2,890 after the first), 11,115 nets
       routed, passed on revision 1.1
     - 14.8 min with 8 threads (detailed routing 8 min), 7.4 GB
   * - ``cay_reg_window``
     - full, registered AXI channels, 82 x 82 um (48 %)
     - 22,758
     - 964.4 / 1,342.8
     - 49.6 / 41.5
     - 0
     - 0 violations after five passes (5,258 after the first), 22,655 nets
       routed, passed on revision 1.1
     - 17.3 min with 8 threads (detailed routing 10 min) beside the
       gate-level synthesis, 8.2 GB
   * - ``cay_trie_root``
     - full, 140 x 140 um (25 %, set by 2,504 pins)
     - 42,233
     - 398.1 / 910.9
     - 29.2 / 21.4
     - 0
     - 0 violations after seven passes (10,185, 1,194, 684, 13, 1, 1, 0),
       40,911 nets routed, passed on revision 1.1
     - 57.1 min with 8 threads (detailed routing 41 min), 15.9 GB
   * - ``cay_trie_result``
     - 2,048 entries, 92 x 192 um (41 % with the macros)
     - 5,123 and 2 macros
     - 897.7 / 1,341.1
     - 35.1 / 23.7
     - 0
     - 0 violations after five passes (77, 11, 2, 2, 0), 1,268 nets routed,
       passed on revision 1.1 with ``HOLD_SLACK_MARGIN`` 50 ps. Without the
       margin, the first layout of release 1.0 routed cleanly but missed
       hold by 28.9 ps (WC) and 8.0 ps (BC) from ``slot_data_i`` to the
       macro write data pins
     - 5.5 min with 8 threads (detailed routing 2 min), 4.1 GB
   * - ``cay_trie_stage``
     - 64 words, 144 x 144 um (39 % with the macros)
     - 17,034 and 4 macros
     - 283.0 / 1,092.2
     - 36.2 / 21.0
     - 0
     - 0 violations after five passes (4,586, 1,080, 820, 49, 0), 16,203
       nets routed, passed on revision 1.1
     - 23.1 min with 8 threads (detailed routing 14 min), 10.4 GB
   * - ``cay_tcam_bank``
     - 8 entries, 74 x 74 um (48 %)
     - 15,877
     - 530.7 / 587.9
     - 39.1 / 39.7
     - 0
     - 0 violations after seven passes (6,871 after the first), 15,346
       nets routed, passed on revision 1.1
     - 88.5 min with 8 threads (detailed routing 65 min), 7.1 GB
   * - ``cay_resolve``
     - full, 200 x 192 um (47 % with the macros)
     - 53,615 and 18 macros
     - 470.9 / 624.7
     - 63.3 / 22.9
     - 0
     - 0 violations after seven passes (12,469, 1,630, 960, 24, 3, 3, 0),
       49,908 nets routed, passed on revision 1.1 with
       ``HOLD_SLACK_MARGIN`` 50 ps. Without the margin, the first layout of
       release 1.0 routed with 0 violations but missed hold at BC by 5.4 ps
       from the counter flops to a register file's write data pins
     - 47.4 min with 8 threads (detailed routing 24 min), 18.6 GB

The rows of ``cay_trie_stage``, ``cay_trie_result`` and ``cay_resolve``
time every macro arc at typical in both corners. These are the macro read
data to flops, the flops to the macro address, enable and write data pins,
and the hold repairs at the write data pins of the trie result table and the
resolve, whose 50 ps margin was met against the typical hold requirement.
Their WC and BC slacks on those paths therefore miss the requirement of
slow- and fast-corner figures (Known issues, Memory macros at the slow and
fast corners).

Revision 1.1 changed the rule entry's clock gating, so the rule bank was laid
out again. The RTL of the other eight units changed by names, by the shared
slot decode and, in the register window, by the command error mask, which a
package function now builds because Icarus cannot parse a struct pattern with
member names. Each unit was synthesized with ``make synth-unit UNIT=<unit>
NPROC=2`` on a worktree of release 1.0 and on revision 1.1, and the two were
compared by cells, flops, clock gates, area and worst slack per path group.
Where the two differ, the RTL of both releases was also checked for
equivalence in Yosys (``equiv_make``, ``equiv_simple -seq 2``,
``equiv_induct``, ``equiv_status -assert``) with flops matched by name and
the slot register and memory macros as boxes. That check compares every
flop's next state and every output, but not clock nets, which neither change
touches. The rule bank was compared with the tree of its new layout, at the
layout's 8 entries. A unit that maps differently was laid out again on
revision 1.1, and its new layout is the one in the table above.

.. list-table:: Revision 1.1 against the release 1.0 netlists of each unit
   :header-rows: 1

   * - Unit
     - Cells, 1.0 / 1.1
     - Worst slack in ps, 1.0 / 1.1 (reg2reg, in2reg, reg2out)
     - Result
   * - ``cay_update_engine``
     - 5,963 / 5,963
     - 1,752.7, 1,398.4, 1,436.8 / the same
     - Same netlist statistics and slacks, so the release 1.0 layout stands
   * - ``cay_reg_window``
     - 20,324 / not measured
     - 1,458.9, 1,260.7, 1,476.0 / not measured
     - The read-back valid rule of revision 1.1 adds the READ counts, so the
       unit was laid out again on 1.1 (table above)
   * - ``cay_tcam_bank`` (8 entries)
     - 15,032 / 15,032
     - 720.9, 545.7, 1,494.5 / the same
     - Same as the tree of the new layout
   * - ``cay_key_frontend``
     - 23,366 / 23,462
     - 1,524.3, 636.2, 1,561.4 / 1,535.5, 636.2, 1,566.5
     - Mapped differently, logic equivalent (4,287 points proven). Laid out
       on 1.1
   * - ``cay_port_range``
     - 10,323 / 10,402
     - 1,633.1, 636.2, 1,586.7 / 1,623.3, 636.2, 1,586.7
     - Mapped differently, logic equivalent (1,803 points proven). Laid out
       on 1.1
   * - ``cay_trie_result``
     - 1,239 / 1,319
     - 1,695.4, 572.8, 1,423.1 / 1,700.9, 481.5, 1,423.1
     - Mapped differently, logic equivalent (1,433 points proven). Laid out
       on 1.1
   * - ``cay_trie_root``
     - 37,566 / 37,484
     - 1,223.8, 1,403.8, 1,359.2 / 1,172.3, 1,399.7, 1,359.1
     - Mapped differently, logic equivalent (11,949 points proven). Laid out
       on 1.1
   * - ``cay_trie_stage`` (1,024 words)
     - 20,122 / 19,935
     - 965.0, 362.8, 1,374.4 / 949.9, 423.6, 1,375.0
     - Mapped differently, logic equivalent (20,705 points proven). Laid out
       on 1.1 at 64 words
   * - ``cay_resolve``
     - 42,870 / 43,035
     - 894.2, 636.2, 1,326.7 / 839.0, 636.2, 1,326.7
     - Mapped differently, logic equivalent (51,118 points proven). Laid out
       on 1.1

The shared slot decode is the same logic as the decode it replaced in each
unit, and the names do not change logic, but synthesis maps a changed source
text differently even when its logic is unchanged. The register window, for
one, came out with 36 fewer cells until an address helper function and its
extra net were removed again. Synthesized with the names of revision 1.1 and
the slot decode of release 1.0, the range encoder and the trie result table
gave the netlist statistics and slacks of release 1.0, so the names alone
keep those netlists and the shared decode moves them.

The logic that revision 1.1 changed outside the laid-out units was checked
with eqy at full size, each unit's children being boxes: the top level
(``cay_acl``, 272 partitions) and the rule array (``cay_tcam_array``, 2,537
partitions) passed. ``cay_label_trie`` itself is unchanged, and Yosys gives
it the same cells on both releases with its children as boxes. Its eqy run
was stopped after 4,015 of its 15,738 partitions, all proven.

Recovery and removal were reported and met at both corners for every unit
above. No path failed after placement, so no RTL change was needed for
layout. The tightest setup path of the current layouts is the trie stage's
data cycle, from the macro read data to the stage's state register (+283.0 ps
at WC after routing, ``make pnr-cay_trie_stage``), with the macro read at
typical.

Detailed routing memory follows die area more than cells. The router's region
query holds the M1 and V1 shapes of the row power rails and their vias, which
grow with the die. The rule bank on a 100 um die (24 %) held 1.0 million V1
shapes for 14,438 cells. On its 74 um die it held 0.56 million for 15,877
cells in revision 1.1, peaked at 7.1 GB and finished. The 64-word trie stage on its 144 um
die held 1.05 million V1 shapes and peaked at 10.4 GB, about what the
256-word stage on its 230 x 206 um die had reached at 20 % of its first pass.
The trie root on its 140 um die held 2.0 million V1 shapes for 42,233 cells
and peaked at 15.9 GB. The resolve on its 200 x 192 um die held 1.9 million
for 53,615 cells and 18 macros and peaked at 18.6 GB, so it needs the
machine alone.

The resolve holds two 2048 x 39 action macros and sixteen 128 x 64 register
files of the counters. The automatic macro placer found no placement for them
on a 180 x 192 um die (``MPL-0040``), so ``syn/macro_resolve.tcl`` places
them. The action macros stand in columns at the left and right sides like
those of the trie units. The register files stand in two back-to-back pairs
of columns of four, 8 um apart, so that every pin edge faces one of three
equal bands of logic.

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

The figures below are from revision 1.1 with the read-back valid rule of
the last READ pushed. Every step ran at ``nice`` 10, the synthesis and the
Icarus steps beside the layout of the register window with eight threads.

.. list-table:: Gate-level netlist of the ``small`` build
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Cells
     - 345,118, of which 35,411 flops, 39 clock gate latches (16 of them
       the field gates of the 16 rules), 60 ``fakeram7_64x256`` macros (four
       per trie stage) and 4 ``fakeram7_2048x39`` macros
     - ``make gate-reset`` (synthesis report)
   * - Synthesis
     - 220 s
     - ``make gate-reset``
   * - Functional netlist (Yosys)
     - 173 s, 53 s CPU, 1.8 GB
     - ``make gate-test``
   * - Verilator
     - 1,126 s, 1,048 s CPU, 5.7 GB
     - ``make gate-test``
   * - C++ compile, two jobs at ``-O0``
     - 217 s, 431 s CPU, 4.3 GB
     - ``make gate-test``
   * - ``small_classify``
     - passed at the seed of ``acl_small_classify`` in 18 s (18 s CPU):
       3,008 results with 1,792 hits and no mismatch, 7 of them checked at
       exactly 44 cycles
     - ``make gate-test``
   * - Icarus build and run
     - 113 s and 180 s, 3.6 GB
     - ``make gate-reset``
   * - Reset from X
     - passed: every control output known in reset and after it, and
       ``key_ready_o`` high 2 cycles after the release
     - ``make gate-reset``

Deliberate test bugs in the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These faults were planted on purpose in a copy of the functional netlist
outside the repository, to show what ``make gate-test`` catches. Each copy was
built with the target's Verilator and compiler options and run at the seed of
``acl_small_classify``. Neither is a switch in the netlist flow or the design.
The copies were made from the netlist of the RTL before the registered AXI
channels, on which ``small_classify`` checked 3,181 results. They have not
been repeated on the current netlist, where the passing ``make gate-test``
checks 3,008.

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
