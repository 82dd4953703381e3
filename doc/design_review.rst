Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the latency and capacity budgets. Each finding
below has a failing case, its severity, the fix that the design carries and the
test or run that covers it. Test names are those of ``dv/tests/list.txt``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With one referenced destination prefix (2001:db8::/32), an ID group of
       one member gets zero bits, so its label is empty like "no match" and a
       deny rule on it matches a key to 2600::1. An only child inherits its
       parent's label in the same way.
     - serious
     - Every ID has at least one bit, so a label is strictly longer than its
       nearest referenced ancestor's. The host rejects two prefixes with the
       same label and length.
     - ``host_model`` (single prefix, only child, encoder example),
       ``acl_corners``
   * - R2
     - A key under an ancestor only, padded with zeros, equals the first bits
       of a descendant's label (basic scheme: 0000000 against 00000) and
       matches rules of a prefix that does not contain its address.
     - serious
     - Both label lengths travel with the key. A cared label bit matches only
       where the key's length covers it.
     - ``match_unit``, ``acl_corners``
   * - R3
     - A delete-mark WRITE with a bad table code is discarded and the FLIP
       behind it still runs. Under a long sink stall, DATA word k of a retire
       rewrite is dropped at a full FIFO while the later words and the WRITE
       get in.
     - serious
     - A command error halts the engine. Every later entry, FLIP included, is
       discarded until STATUS is cleared. FIFO_FREE shows the free places.
     - ``engine_unit``, ``acl_cmd_errors``, ``acl_flip_stall``
   * - R4
     - Keys hit rules 5, 9, 5 back to back and the third reads the counter
       before the first writes it. A READ-clear between two keys on one rule
       loses a count or has its clear overwritten.
     - serious
     - The counter bypass forwards the youngest of every update between read
       and write. A counter READ runs through the counter pipeline as a
       pseudo-key and forwards zero when clearing.
     - ``match_unit``, ``acl_counters``
   * - R5
     - A full re-encode changes every label. With one label per result entry
       every result block, and so every node up to the root, must be copied,
       which needs twice the words at one stage.
     - serious
     - Each result entry holds a label and length per epoch. A re-encode
       rewrites the next-epoch half in place.
     - ``acl_reencode``
   * - R6
     - 1,600 rules reference re-encoded prefixes and each needs a new entry of
       the same priority, with 448 entries free.
     - serious
     - Each rule holds its label value and care per epoch. A re-encode
       rewrites the next-epoch half in place and the retire copy makes both
       halves equal.
     - ``acl_reencode``
   * - R7
     - Host routes in 8,192 /64s need a node per /64 at every depth from 8 to
       15, and 8,192 random hosts in 32 /64s need about 5,200 nodes at one
       depth, against 1,024 words per stage.
     - serious
     - Leaf records, four to a word, replace single-prefix subtrees. Each
       entry states its depth, so the host places it in any stage after its
       parent's.
     - ``host_model`` (capacity shapes), ``acl_capacity_*``
   * - R8
     - With keys every cycle, a slot granted in the cycle it is asked for
       meets a key already accepted through the registered ready, and that key
       leaves at cycle 45.
     - minor
     - Slots are planned one cycle ahead and ``key_ready_o`` is low in the
       slot cycle.
     - ``frontend_unit``, ``acl_throughput`` (latency check under updates)
   * - R9
     - A FLIP right behind a write, with no traffic, drains at once and the
       retire copy runs before the write lands, so the write is lost after
       the next FLIP.
     - minor
     - A FLIP waits until every earlier slot has passed its table.
     - ``engine_unit``, ``acl_flip_behind_write``
   * - R10
     - The default bank mask was both all ones and cleared after reset, and
       every key after reset found an invalid root and set epoch fault.
     - minor
     - Default masks reset to all ones. An empty root is an empty table, not a
       fault.
     - ``acl_first_keys``
   * - R11
     - A rule written at a reused index starts from the deleted rule's count.
     - minor
     - The host clears the counter with READ-clear before the FLIP that makes
       the index valid.
     - ``acl_counters``
   * - R12
     - With one buffer for staging and the write bus, a stage-15 node write
       every 64 cycles leaves no margin.
     - minor
     - The slot bus is a register separate from the staging buffer.
     - ``engine_unit``, ``acl_throughput``
   * - R13
     - The result-pointer path (SRAM output, bit selects, longest match,
       rank, 14-bit add) is about 2.3 ns over a two-cycle stage of 2.2 ns.
     - minor
     - The result-base add may finish in the next step.
     - ``make synth``
   * - R14
     - Hosts ::1 and ::2 in each of 4,096 /64s differ only in byte 15, so no
       leaf record can be used and each /64 needs nodes at depths 8 to 15.
       Stage 15 fills at the 1,025th /64.
     - serious
     - A bitmap node compares up to eight skipped address bytes, so a chain
       of single-child nodes takes one word.
     - ``host_model`` (capacity shapes), ``acl_capacity_*``
   * - R15
     - The FIFO is full with FLIP at its head. A retire DATA word is dropped,
       the WRITE behind it gets in, and the host clears overflow during the
       drain. The WRITE then runs with a stale word and rewrites a live node.
     - serious
     - A STATUS write that clears a command error also empties the command
       FIFO and the staging buffer.
     - ``acl_flip_stall``, ``engine_unit``, ``make model``
   * - R16
     - After a command error the host cannot tell whether the FLIP ran, and
       resending the update can flip back to an epoch with broken trie
       entries.
     - serious
     - ENGINE shows the current epoch and a busy bit. Recovery resends the
       whole update when the epoch is unchanged and only the retire writes
       otherwise.
     - ``acl_flip_stall``, ``make model``
   * - R17
     - A host that polls FIFO_FREE for READ completion reads READBACK before
       the slot reaches the counter, books the previous value and loses a
       cleared count.
     - serious
     - ENGINE read-back valid is cleared when a READ is pushed and set when
       the data of the last READ pushed is captured.
     - ``acl_counters``, ``acl_readback_two_reads``,
       ``acl_readback_counter_clears``, ``acl_readback_lost_reads``

One finding was checked and is not a fault. The counter memory was read as one
port, but the ASAP7 register-file macro has separate read and write clocks,
addresses and enables in its Liberty and LEF views. The project's own
simulation model follows those views.

The plan reviewed here already held the root of each trie in flops as stage 0,
ahead of 15 SRAM stages, where the requirements place all 16 stages in
stage-local SRAM. The root is a single word that every key reads. This is a
deviation from the requirements rather than a finding of the review, so it has
no row in the table, and Known issues lists it under Trie stages.

Rule write path
---------------

The rule write path was changed after the first full-size synthesis, whose
worst path ran from one slot bus flop into all 2,048 rule entries. Each bank
now registers a rule slot one step ahead, at the assembly step, and writes its
entry at the compare step as before. The retire strobe is registered in each
bank too, so the rule entries take the retire copy one cycle after the other
tables. Key latency and the latency split are unchanged. The change was
reviewed in the same way, from the requirements and the changed plan only.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R18
     - A rule WRITE that starts during a drain (an engine fault) is written
       about 38 cycles later and then overwritten by the retire copy a cycle
       after the strobe. The write and the strobe never meet in one cycle,
       so a check on that cycle alone stays silent.
     - minor
     - No fix in the bank. The engine pops no command during a drain and
       starts a FLIP only with no slot held, and each bank checks that an
       entry write and the retire copy never meet.
     - Assertions ``NoPopInDrain_A`` and ``FlipWhenIdle_A`` (update engine),
       ``WriteNotRetire_A`` (bank), in every test
   * - R19
     - A valid-bit READ of a rule is still served at the compare step from
       the slot bus index, which fans out to all 2,048 entries' valid bits
       and back through a 2,048-to-1 select in one cycle, the broadcast that
       the change removed for writes.
     - none
     - Not a fault of the design, only of the plan as written for review.
       The bank registers the index of a READ with its update request at the
       assembly step and selects its own 128-to-1 at the compare step. The
       array registers the 16 bank results and selects one a cycle later.
     - ``match_unit`` (valid-bit reads at random indices)

Slot registers in the units
---------------------------

The slot bus register was moved from the update engine into the units that
own the tables. Each table group (key front end, port ranges, the near and far
half of each trie, array, resolve) holds its own clock-gated copy, loaded from
the engine's staging register by the engine's load enable in the cycle that a
command is popped. Each unit takes the slot control and only the data bits of
its own tables, and returns read-back data only as wide as its widest table
image. The register window, not the engine, now holds the read-back register.
Key latency, slot timing and the register map are unchanged. The change was
reviewed in the same way, from the requirements and the changed plan only.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R20
     - A WRITE to stage 3 is popped while one copy loads a cycle later than
       the others (for example through a pipeline register added to shorten
       the wire). For that cycle the copy still holds the previous target,
       so one table sees the old slot while the others see the new one.
     - serious
     - Every copy is loaded by the same enable from the same engine signals
       in the same cycle, with no register between. The top checks that every
       copy equals the destination trie's near copy in every cycle.
     - Assertions ``Slot*Agrees_A``, ``SlotHeldStable_A`` and
       ``SlotEpochNext_A`` (top), in every top-level test
   * - R21
     - The two copies of one trie have the same inputs. Synthesis flattens a
       small module into its owner and merges flops with equal inputs, so
       the near and far copies become one register again and each data bit
       drives both halves, the fan-out that the copies removed.
     - minor
     - The copy registers carry the ``keep`` attribute.
     - ``make synth``, nets over 64 loads
   * - R22
     - A READ returns its data in cycle t while the host reads READBACK in
       cycle t+1. With the read-back register moved to the window, a capture
       one cycle later would return stale data, and an earlier valid bit
       would let software read a word before it is written.
     - minor
     - The window captures the data in cycle t and sets read-back valid from
       a register of the return, exactly as the engine did.
     - ``engine_unit`` (window read-back model), ``acl_axi_readback_meet``
   * - R23
     - The load enable and the next operation now leave the engine as
       combinational signals that reach clock gates and op registers in eight
       places, from the AXI write inputs through the STATUS clear (flush) and
       the command decode. On the die this path is longer than the old one,
       which ended in the engine.
     - minor
     - Revised by R25. The path now starts at the register window's channel
       buffer flops, so no block input reaches the slot registers. It must
       still be checked in a layout of the whole block.
     - ``make synth`` input to register slack and the named paths from the
       engine to each unit's slot register gates
   * - R24
     - ``test_en_i`` is high while a WRITE is held and a DATA command is at
       the FIFO head. Every copy's gate is open, so the held target and data
       follow the engine's inputs in every cycle.
     - none
     - Not a fault. ``test_en_i`` opens every clock gate for scan and must
       be low in operation, as before the change.
     - ``match_unit`` (clock gates forced open)

Registered AXI channels
-----------------------

The register window was rebuilt so that no AXI input reaches past its own
registers. Each of the five channels has a two-entry buffer with a registered
ready, and a write or read executes in the cycle after it is accepted, unless
two responses wait. Decode, the FIFO push, SLVERR, the STATUS clear and its
flush act on the executing write, so every output of the window to the engine
comes from the window's flops. Key latency and the register map are
unchanged. The change was reviewed from the requirements and the changed
specification only.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R25
     - ``awready`` and ``wready`` were ``awvalid && wvalid && (!bvalid ||
       bready)``, a combinational path from AXI inputs to AXI outputs that
       an integrator cannot place behind a standard interconnect. The AXI
       write address also reached the slot register gates of six units
       through the STATUS flush and the engine's load enable (R23).
     - minor
     - Two-entry buffers on every channel with registered readies, and
       execution from the buffer heads. A write is answered two cycles
       after acceptance, and one write and one read per cycle are still
       sustained.
     - ``acl_axi_throughput``, ``acl_axi_random``, ``acl_axi_reset``,
       ``make synth`` (no input-to-output path, no AXI input past the window)
   * - R26
     - No command error is set and only the epoch fault bit is. DATA 0 to
       8 of a 32-word trie write are queued, then an interrupt handler
       writes STATUS = 0x1F, then DATA 9 to 31 and the WRITE. A flush on any
       one in bits 3:0 empties the FIFO and the staging buffer, so the node
       is written valid with words 0 to 8 zero and no error is reported.
       This held before the change as well.
     - serious
     - A STATUS write flushes only when one of its bits 3:0 meets a command
       error bit that is set at the start of its execute cycle. The engine
       is then already halted, so no update can be cut.
     - ``acl_axi_status_no_flush``, window proof in ``make formal``
   * - R27
     - Writes of a failed update still wait in the AW and W buffers under a
       held BREADY while the host reads ENGINE idle and clears STATUS. A
       waiting write then executes, the engine discards it in the cycle of
       the clear, the discard bit is set again, and the resent update is
       discarded whole.
     - minor
     - The recovery steps now wait for every write response first and read
       STATUS again after the clear, repeating while a command error is set.
     - ``acl_axi_recovery_held``
   * - R28
     - READ A's data is valid. READ B waits in the buffers behind two write
       responses while the host polls read-back valid and takes A's data
       for B.
     - minor
     - The host polls read-back valid only after the READ's write response.
       Reads and writes are stated to be ordered only by responses.
     - ``acl_axi_readback_poll_held``
   * - R29
     - READBACK 0 and 1 wait in the AR buffer under a held RREADY while the
       next READ is pushed and captured, so the pair returns B's data or a
       torn A and B pair.
     - minor
     - The next READ is pushed only after the data of the READBACK reads has
       returned.
     - ``acl_axi_readback_pair_held``
   * - R30
     - The Commands section of the interface specification placed the slot
       of a WRITE or READ accepted in cycle c, from an idle engine, in cycle
       c + 3. The count left out the FIFO's head register and the front
       end's planned ready, and ``acl_spec_slot_timing`` found the slot in
       cycle c + 5 in both builds.
     - minor
     - The specification was corrected to c + 5, with each cycle named. No
       requirement sets the slot's distance from the AXI write, and each
       register on the way has its own reason (the registered AXI channels,
       the head register that keeps the FIFO's read mux out of the engine's
       decode, the planned key ready).
     - ``acl_spec_slot_timing``, ``acl_spec_slot_timing_min``

Route lookup
------------

The route lookup plan was reviewed in the same way, from the requirements and
the plan only. RL1 was found in the first draft, and RL2 to RL5 in the plan
after RL1's fix. The latency steps, the word formats, the macro count, the
credit loop against the result queue, the key rate with one slot in 64 cycles
and the capacity shapes were recomputed and found sound.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RL1
     - A VRF starts at level 2. Its root V (P = 0) holds 2001:db8:1::/48 to
       U1 and ::/0 to U0. U0 (P = 0) holds 2001:db8::/32 to route bucket H.
       U1 (P = 48) holds 2001:db8:1:5::/64 to B5, and its default, the
       longest covering pivot of the next level, is 2001:db8::/32, so it also
       points to H. When the host splits H, or unlinks it from U0 and reuses
       it, keys under 2001:db8:1::/48 outside the /64 reach the rewritten
       bucket through U1's default and are misrouted.
     - serious
     - Every upper-level bucket holds an entry with L = P to its own default
       child, so every bucket is the payload of exactly one entry and no
       default points across the tree. Route-level defaults are routes, not
       pointers. The form check rejects an upper-level bucket whose last
       valid entry does not have L = P.
     - ``route_rl1_shared_child`` (split of the route bucket and reuse of a
       freed bucket under full-rate keys), ``route_form_errors`` (upper
       bucket without its default child rejected)
   * - RL2
     - The engine sends WRITE_BUCKET level 3 index 40 (a link) in cycle t and
       READ_BUCKET level 3 index 41 in cycle t + 1. The write's marker
       reaches the level-3 macros about 16 cycles later, when the level's
       slot register already holds the read, so the link is lost or its data
       lands in the live bucket 41. A READ_BUCKET of the route level followed
       by a READ_VRF completes in reverse order, and the host takes the wrong
       word.
     - serious
     - One slot command in flight. The engine loads a slot register and asks
       for the next slot only after the previous marker has passed its
       table, so read-back data arrives in command order, with a read-back
       valid bit.
     - ``route_slot_back_to_back`` (back-to-back slot commands to one level,
       READ pairs across levels), and the assertions that a slot register
       never changes while its command is pending (``cay_route_slot_reg``,
       in the front end and every level) or under its marker
       (``cay_route_level``)
   * - RL3
     - The host streams a new route-level bucket (64 DATA and a
       WRITE_BUCKET) and then its link. The FIFO fills and DATA 5 is dropped
       with SLVERR, while the pushes behind it are taken. The staging buffer
       still holds word 5 of the previous bucket, suffix bits that the form
       check does not see, so the bucket is written with a wrong prefix and
       the link makes it live. A dropped unlink lets the reuse write behind
       it overwrite a live bucket.
     - serious
     - FIFO overflow is a command error. The engine halts and discards every
       later command until the host clears the bit, and the clear empties the
       FIFO and the staging buffer.
     - ``route_overflow_mid_data`` (overflow among a bucket's DATA words,
       nothing behind the drop written, then recovery)
   * - RL4
     - One WRITE_BUCKET with a fresh image every 64 cycles cannot be
       sustained, because a route-level bucket takes 65 AXI writes and an
       upper-level bucket 129, at one per cycle.
     - minor
     - The throughput target counts slot commands, one every 64 cycles. The
       specification gives the command path's rate, and a staged image can
       be written again by one command.
     - ``route_throughput`` (one slot command every 64 cycles, bucket writes
       to every level, VRF writes and reads)
   * - RL5
     - The host rewrites bad bucket X and clears the parity bit in the cycle
       in which a key hits bad bucket Y. The set wins, but the captured
       location stays X, so Y is not reported until another key reaches it.
     - minor
     - When a set meets a clear, the new error's table and index are
       captured.
     - ``route_parity_clear_race`` (parity error in the cycle of the clear)
