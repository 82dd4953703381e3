Update protocol models
======================

The classifier's update path is checked by two Murphi models before its RTL
is written.
The command model covers the messages between the host, the command FIFO and
the update engine. The pipeline model follows keys, slot markers and the epoch
flip cycle by cycle. You run both with ``make model``, which calls
``dv/model/run_model.sh``. The script needs the ``rumur`` package and a C
compiler. It builds each verifier in ``build/model/``, compiles it with
``-O2 -mcx16``, stops any run after five minutes and reports every result as
it goes.

Each model has a block of protocol switches at the top. The switches are true
as the block implements the protocol, and the script also runs every model once
with one rule switched off. Each of those runs must end in the counterexample
listed under `Counterexamples`_, which shows that the check can fire.

Command model
-------------

``dv/model/cay_update_commands.m`` holds the host, the command FIFO, the
staging buffer, the engine with its write bus, the status bits and two tables.
Every step is one atomic rule, and any enabled rule may fire next, so the host,
the engine and the slot run at arbitrary relative speeds.

=====================  ==========================================================
Part                   Size in the model
=====================  ==========================================================
Command FIFO           3 places, idle places undefined
Staging buffer         2 words
Node table             2 entries, each with a content, 2 words and 2 epoch valid
                       bits (SRAM-held, retired by host writes)
Rule table             1 entry with a copy per epoch (flop-held, retired by the
                       controller)
Errors                 overflow and invalid command, at most 3 per run
=====================  ==========================================================

The host runs one update from epoch 0. It writes a new node 1 valid in epoch 1,
rewrites node 0 valid in epoch 0 only, reads node 1 back, writes the rule's
next-epoch copy and sends FLIP. After the FLIP it writes node 1 valid in both
epochs and node 0 valid in neither, then pushes a READ of node 0 and a READ of
node 1 back to back and takes the data of the second only. Every push may
find the FIFO full, and the host may push a command with a bad table code. Once
the host sees a command error it may clear the status at once or later, then
waits until the engine is idle, reads the epoch, clears the status and resends
the whole update (epoch unchanged) or the retire writes only (epoch changed).

The model reports an error when:

* a table write carries a word that was not staged for it,
* a node write changes what the current epoch sees, or a rule write lands in
  the current copy,
* a FLIP starts while the next epoch does not yet hold the whole update, or a
  second FLIP runs in one update,
* the host takes read-back data of another READ, or a READ is captured while
  none is outstanding,
* the host finishes with the update not in place in both epochs,
* some reachable state cannot lead to a finished update (liveness, which also
  covers deadlock).

The model holds read-back valid by the rule of the interface specification. A
READ that enters the FIFO becomes the last READ pushed, and only the capture
of that READ sets read-back valid. A READ that is discarded or flushed takes
its mark with it, so a capture of an earlier READ never sets the bit.

The command model leaves out the range error (it takes the same path as an
invalid command), counter READ-clear, double-buffered tables other than one
rule, back-to-back updates, and AXI timing. The drain after a FLIP is one step
that may come at any time, and the pipeline model shows that it always comes.

Pipeline model
--------------

``dv/model/cay_update_pipeline.m`` advances the whole block by one clock per
rule. The inputs of each cycle are free: key valid, sink ready, command
available and whether this update writes the first table.

=====================  ==========================================================
Part                   Size in the model
=====================  ==========================================================
Pipeline               5 stages, each a bubble, a key or a slot marker
First table            flop-held, one copy per epoch, read at stage 1, retired by
                       the controller
Second table           one SRAM word with a half per epoch, read at stage 3,
                       retired by a host write
Result queue           3 places, sink with free backpressure
Credits                free result places minus keys in the pipeline
Bus hold               6 cycles after the grant (stages plus one)
=====================  ==========================================================

The engine repeats one update for ever: a next-half write of the second table,
an optional next-copy write of the first table, FLIP, the retire write of the
second table and a READ of it. Table contents are versions counted modulo 3.
In the grant cycle the front end plans the next cycle as the slot cycle, drops
``key_ready`` for it and sends the marker in place of the key.

Each key stores, at its input handshake, the table versions of its epoch and
the number of writes granted to each table so far. The model reports an error
when:

* a key reads a table version or a write count that differs from the ones it
  stored, which covers a key that sees two epochs and a write that does not
  land exactly between the keys around its slot,
* a READ returns data other than the state at its slot,
* a result leaves out of order, lost or duplicated (key numbers modulo 4),
* the credits, the result places or the per-epoch in-flight counts disagree
  with the keys in the model,
* a key and a slot marker meet in one cycle, or a marker finds the bus
  released or reloaded,
* a drain lasts more than 9 cycles (stages plus queue places plus one) while
  the sink stays ready,
* some reachable state cannot return to idle, with no FLIP pending, no key in
  flight and the engine at the start of an update (liveness), or every input
  leaves a state unchanged (deadlock).

The pipeline model leaves out the command FIFO and errors, READs back to back
(its engine issues one READ per update, and the READ lands before the next
grant), key contents and the lookup itself, all but two tables, counters, the input skid buffer, SRAM valid
bits (the second table holds versions only) and reset.

Results
-------

The figures are those that ``make model`` printed in the last run. The runs
that break a rule search on several threads, so their state counts vary a
little from run to run.

=============================  ==============  ==============================
Run                            States          Run time
=============================  ==============  ==============================
``commands``                   56,831          under 1 s
``pipeline``                   490,369         28 s to 105 s, mostly the
                                               liveness proof
``commands_no_flush``          361             counterexample in under 1 s
``commands_no_halt``           1,255           counterexample in under 1 s
``commands_flip_during_slot``  363             counterexample in under 1 s
``commands_held_flip``         22,567          counterexample in under 1 s
``commands_held_write``        2,755           counterexample in under 1 s
``commands_read_early``        500             counterexample in under 1 s
``commands_read_valid_kept``   16,360          counterexample in under 1 s
``commands_read_wait_blind``   52,113          counterexample in under 1 s
``commands_read_valid_any``    4,462           counterexample in under 1 s
``pipeline_slot_unplanned``    7               counterexample in under 1 s
``pipeline_queue_credits``     127             counterexample in under 1 s
``pipeline_flip_during_slot``  63,402          counterexample in 2 s
``pipeline_retire_early``      6,863           counterexample in under 1 s
``pipeline_bus_short``         67              counterexample in under 1 s
=============================  ==============  ==============================

Both models pass as the protocol stands, and every run with one rule removed
ends in its counterexample.

Rules the models fixed
----------------------

The following rules were not settled before the models were written. The
specification must state them, and the RTL must follow them.

* A WRITE, READ or FLIP stays at the head of the command FIFO until it can
  start. The engine holds no command in a register in front of the bus, so a
  command error or a flush still reaches a command that waits for the bus.
* A WRITE or READ copies the staging buffer into the write bus in the cycle it
  leaves the FIFO.
* Pushing a READ clears read-back valid even when the push is dropped as an
  overflow. Without this, the host can take the data of the previous READ.
* Only the capture of the last READ pushed sets read-back valid. A READ
  dropped at a full FIFO is not pushed. Without this rule, a host that pushes
  two READs back to back takes the first READ's data for the second.
* The host waits for read-back valid or for any command error bit. A READ that
  is discarded or flushed never sets read-back valid, and neither does the
  capture of an earlier READ.
* A WRITE takes its target copy (the next epoch) at the grant. This is safe
  only because FLIP waits until no slot is held.
* A flop-held table write changes only the copy of the written epoch, and a
  retire copy after the drain overwrites it, so the write must have landed
  before the FLIP.
* The host may clear a command error before the engine is idle, because the
  flush drops every command behind the error. It must still read the epoch only
  once the engine is idle.
* Once the sink stays ready, the drain ends within the key latency plus the
  result queue depth plus one cycle. An RTL assertion can use this bound.

Counterexamples
---------------

Each counterexample below is a directed case for the testbench. The rule in the
first column is the one whose removal gives the counterexample, and the last
column names the tests that cover the case in ``make test`` or says why the
ports cannot show it.

.. list-table::
   :header-rows: 1
   :widths: 18 28 27 27

   * - Case and rule
     - Stimulus
     - Expected, and seen without the rule
     - Test
   * - Half-staged word after an early clear (flush on clear)
     - DATA 0, DATA 1 and WRITE fill the FIFO, the next DATA overflows. The
       engine discards DATA 0. The host clears the status while DATA 1 and the
       WRITE are still queued. The full-size case is a FLIP at the head of a
       full FIFO, the last DATA word of a retire write dropped, the WRITE
       accepted once the FLIP leaves, and the clear during the drain.
     - The clear flushes the FIFO and no table changes. Without the flush the
       WRITE puts a zero or stale word into the node.
     - ``acl_axi_status_clear`` (an overflow under a drain cleared, the FIFO
       emptied and the pushes behind the clear kept) and ``engine_unit`` (an
       early clear with entries queued behind a drain). No test drops a retire
       DATA word and then accepts its WRITE
   * - Write behind a lost command (halt on error)
     - DATA 0, two bad commands, DATA 1 dropped as overflow, then WRITE.
     - The WRITE is discarded and the discarded bit is set. Without the halt
       the node is written with a zero or stale word 1, and a later FLIP
       runs with the delete mark lost.
     - ``acl_cmd_errors`` (WRITEs and a FLIP behind an invalid table discarded,
       with invalid and discarded set) and ``engine_unit``
   * - FLIP behind a slot (FLIP waits until no slot is held)
     - With no keys, write the first table, send FLIP at once, run a second
       update that leaves that table alone, then FLIP again.
     - Keys after the second FLIP see the written value. Without the wait the
       retire copy runs before the marker lands, and those keys see the old
       value.
     - ``acl_flip_behind_write`` (each double-buffered table, a rule and an
       action) and ``engine_unit``
   * - FLIP that the host cannot see (commands wait at the FIFO head)
     - An overflow is raised while FLIP waits for a held slot. The host reads
       the epoch when it sees the error and again when the engine is idle.
     - The FLIP is discarded, the epoch read at idle is 0, and the update is
       resent once. With a command register in front of the bus the FLIP runs
       after the early read, and a host that trusts that read flips back to an
       epoch without the new node.
     - ``acl_flip_stall`` (a FLIP behind an overflow discarded, the epoch read
       once the engine is idle, the whole update sent again). ``engine_unit``
       checks in every cycle that a WRITE, READ or FLIP stays at the FIFO head
       while a slot is held
   * - Zeroed word under a waiting WRITE (staging copied when the WRITE leaves
       the FIFO)
     - A rule WRITE waits for the bus while an overflow is raised, and the host
       clears the status before the slot frees.
     - The WRITE is flushed or discarded. With a command register it starts
       after the flush and writes a zeroed word.
     - ``engine_unit`` checks in every cycle that a WRITE stays at the FIFO
       head while a slot is held, and compares every slot with the staging data
       of its pop. No test clears STATUS while a WRITE waits for a held slot
   * - Read-back taken too early (host waits for read-back valid)
     - A READ is pushed after commands that overflowed, and the host reads the
       data register at once.
     - The host must wait for read-back valid or an error. Without the wait it
       reads data that no READ captured.
     - ``acl_axi_readback_meet`` (read-back valid clear from the push until the
       capture) and ``acl_spec_cmd_decode`` (a READ dropped at a full FIFO)
   * - Stale read-back valid (a dropped READ clears read-back valid)
     - After a completed READ, the FLIP is discarded, and the next READ is
       dropped as an overflow.
     - Read-back valid is clear and the host recovers. Without the rule it
       stays set, and the host takes the first READ's data.
     - ``acl_spec_cmd_decode`` (read-back valid of a completed READ cleared by
       a READ dropped at a full FIFO under a drain) and the register model of
       ``acl_axi_random``
   * - Two READs back to back (only the last READ pushed sets read-back
       valid)
     - After the retire writes, the host pushes a READ of node 0 and a READ of
       node 1 before either lands, and waits for read-back valid to take the
       second READ's data.
     - Read-back valid rises with the capture of node 1. Set on every capture,
       it rises with the capture of node 0, and the host takes node 0 for
       node 1.
     - ``acl_readback_two_reads`` (the second READ pushed at gaps from back to
       back to past the first capture, on both builds),
       ``acl_readback_counter_clears``, ``acl_readback_lost_reads`` and
       ``ReadbackValidRule_P`` of ``make formal``
   * - Host stuck on a discarded READ (host also watches the error bits)
     - A READ is discarded because an error bit is set.
     - The host sees the error and recovers. A host that waits on read-back
       valid alone waits for ever.
     - ``acl_spec_cmd_decode`` (a READ discarded behind an invalid opcode
       leaves read-back valid clear, and STATUS shows the error)
   * - Key in a slot cycle (slots planned a cycle ahead)
     - A slot is granted while ``key_ready`` is high and a key is valid in the
       next cycle.
     - No key is accepted in the slot cycle. Without planning, the key and the
       marker meet in the first stage.
     - ``acl_spec_slot_timing`` (``key_ready_o`` low in exactly the slot cycle
       with a key offered in every cycle) and ``frontend_unit``
   * - Result queue overflow (credits count keys in the pipeline)
     - Keys on every cycle with the sink stalled.
     - Admission stops after 3 keys. With credits from free queue places only,
       a fourth key is admitted and its result is lost.
     - ``acl_spec_credits`` (exactly 64 keys accepted under a stalled sink)
   * - Retire before the drain (FLIP waits for the drain)
     - A key is accepted in the FLIP cycle, right after a first-table write.
     - The key sees its own epoch's copy. Without the drain the retire copy
       overwrites that copy before the key reads it.
     - Not checkable at the ports for the key accepted in the flip cycle,
       because that cycle cannot be seen there. ``acl_flip_traffic`` and
       ``acl_flip_stall`` check that keys accepted before the FLIP still see
       the old rules, and ``RetireDrained_P`` of ``make formal`` covers the
       retire
   * - Bus released early (bus held until the marker passes every table)
     - A second-table write with the bus held 4 cycles.
     - The marker finds the bus released before it reaches stage 3.
     - Not checkable at the ports, because the hold is internal. The top-level
       assertion ``SlotHeldStable_A`` in every top-level test and
       ``BusStableWhileHeld_P`` of ``make formal`` check it

Route update model
------------------

The route lookup changes its tables by slot commands that ride the key
pipeline. ``dv/model/cay_route_update.m`` follows keys and slot markers
through a walk that reads the VRF table, one upper level and the route level,
one clock per rule, while the engine runs one of the host sequences below. The
inputs of each cycle are free: whether a key arrives, its address and VRF, and
whether the next command is ready. ``make model`` runs it after the classifier
models, in the same way.

A key or marker admitted in cycle *a* reads or writes the VRF table in cycle
*a* + 2, the upper level in *a* + 3 and the route level in *a* + 4. The engine
loads the target's slot register in cycle *n*, requests the slot in *n* + 1,
and the front end sends the marker in place of a key in *n* + 2. The engine
loads the next command at the earliest in the cycle after the marker has
written its table. Every slot register counts the cycles since its load, up to
the offset of its table, so a table can tell whether a marker that passes it
was admitted after the load.

=====================  ==========================================================
Part                   Size in the model
=====================  ==========================================================
Addresses              3 bits, keys to 4 points (000, 100, 110 and 111)
Routes                 prefixes /0 to /3, next hops 1 to 7
VRF table              1 entry (2 for the shared-child runs)
Upper level            2 buckets of 3 entries
Route level            4 buckets of 2 entries
Pipeline               4 places, each a bubble, a key or a slot marker
=====================  ==========================================================

A bucket holds its pivot length and its entries, and the walk matches them by
the rule of the specification, comparing address bits from the pivot to the
entry length. Free buckets hold no entries, so a key that reaches one gets
NO_ROUTE. The expected answers never come from the buckets. The model keeps
the raw route set of every VRF and looks each key's address up in it.

Each run starts from one of these trees and host sequences. A change is one
route set replacing another, and its window runs from its first slot cycle to
its last.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Sequence
     - Writes in order
   * - Insert with room
     - 11/2 is added to the route bucket of 1/1 by one rewrite.
   * - Split
     - 10/2 does not fit. Two new route buckets (pivots 11/2 and 10/2) are
       written into free places, then the upper bucket is rewritten to point
       at them, which frees the old bucket.
   * - Split at the top
     - The VRF starts at a full route bucket. The new route bucket and a new
       upper bucket are written, and the VRF write links them. A later
       rewrite removes the moved route from the old bucket.
   * - Withdraw and merge
     - 11/2 is withdrawn. The merged bucket is written into a free place and
       one upper write unlinks both old buckets. The next change reuses the
       freed default child at once for 0/1 and links it.
   * - Next-hop change
     - 1/1 changes next hop in its own bucket and as the default route of the
       bucket below it.
   * - Short route
     - 1/1 is added above two route buckets. Their defaults are rewritten
       first, then the bucket that holds the route.
   * - VRF life
     - A VRF is created at the route level, replaced by a tree that starts at
       the upper level, and removed.
   * - Two VRFs
     - The withdraw and merge above, with a second VRF that starts at its own
       route bucket.

The model reports an error when:

* a key's answer differs from the answer of the old and of the new route set
  of the change in flight, or from the route set at its admission when it
  arrives outside a change,
* an address answers from the old route set after it has answered from the
  new one within a change,
* a slot register is loaded again before its marker has written it,
* a marker admitted before the load of the VRF table's slot register reaches
  that table while the slot is pending,
* some reachable state cannot lead to the end of the host sequence with the
  engine idle (liveness, which also covers deadlock).

The model leaves out data widths, the suffix window (entries store their whole
prefix), parity and parity errors, command errors and the flush, the command
FIFO and DATA staging, READ commands and read-back, AXI timing, credits and the
result queue, sink backpressure, the skid buffer, reset and the VRF clear, and
every level but one upper level. The real offsets are longer than four cycles.
A pipeline of four places keeps the liveness proof within the time limit, and
it is long enough for keys to sit between every pair of tables when a marker
passes.

Route results
~~~~~~~~~~~~~

The figures are those that ``make model`` prints. The runs that break a rule
search on one thread, so that their traces are the shortest.

============================  ==============  =============================
Run                           States          Run time
============================  ==============  =============================
``route``                     73,001          12 s, mostly the liveness
                                              proof
``route_two_vrfs``            96,957          33 s
``route_rl1_shared_child``    80,919          counterexample in 13 s
``route_slot_back_to_back``   926             counterexample in under 1 s
``route_link_before_child``   22,250          counterexample in 2 s
``route_slot_marker_target``  76,501          counterexample in 18 s
============================  ==============  =============================

The whole ``make model`` run, classifier models included, took 4 min 11 s.

Route rules the model fixed
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification must state the following rules.

* A level takes its pending slot only with a marker admitted after its slot
  register was loaded, that is a marker that reaches the level's ``walk_i``
  at least AtX + 1 cycles after the ``slot_load`` pulse (AtX is the package
  offset of the level, AtLevel1 to AtRoute). Older markers pass by. A marker that has
  written its table moves on through the tables behind it, and the engine
  may have loaded the next slot register by then. A level that took that
  marker would write the next command one slot early, and the engine's own
  marker would then find nothing pending, so the done pulse never comes.
  The marker stays a single bit, and the front end needs nothing beyond
  ``slot_req``.
* The VRF table in the front end takes any marker while its slot is pending.
  Every marker passes the VRF table before any other table, and the next
  load comes only after the marker has written its own table, so no marker
  older than the load can still reach the VRF table.
* The engine loads the next slot register at the earliest in the cycle after
  the previous marker has written its table, and no two slot commands are in
  flight.
* Every bucket below a start level is the payload of exactly one entry in the
  whole table, across VRFs as well as within one tree.
* The host writes every new bucket before the one write that links it. A
  bucket is free once its unlink write has been sent, and the next slot
  command may reuse it.
* A change that rewrites several route buckets writes each of them once, so
  each address switches exactly once whatever the order. A route left behind
  in an old bucket by a split is removed by a separate write after the link.
* For the scoreboard, a change's window runs from its first slot cycle to its
  last. Keys admitted before it get the old answer and keys admitted after it
  get the new answer, both exactly.

Route counterexamples
~~~~~~~~~~~~~~~~~~~~~

Each counterexample is a directed test in the route testbench. Cycles count
from the first command load.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Run and broken rule
     - Trace
     - Test
   * - ``route_rl1_shared_child``, one parent per bucket
     - VRF 1's upper bucket takes VRF 0's default child as its own default.
       VRF 0 withdraws 11/2, writes the merged bucket (written in cycle 6) and
       unlinks the old buckets (cycle 12), then reuses its old default child
       for 0/1 (slot in cycle 15, written in cycle 19). A VRF 1 key to 000,
       admitted in cycle 16, follows the default entry into the reused bucket
       in cycle 20 and gets next hop 5 instead of 1.
     - ``route_rl1_shared_child``, on the tree of the design review with the
       split and the reuse under full-rate keys
   * - ``route_slot_back_to_back``, one slot command in flight
     - The split loads the new 11/2 bucket into the route level's slot
       register in cycle 0 and requests its slot in cycle 1. The engine loads
       the 10/2 bucket into the same register in cycle 2, four cycles before
       the first marker reaches the route level.
     - ``route_slot_back_to_back``, with back-to-back writes to one level and
       READ pairs across levels
   * - ``route_link_before_child``, children before the link
     - The split sends the upper write first (slot in cycle 2). A key to 100
       admitted in cycle 3 reads the new upper bucket in cycle 6 and the still
       free 10/2 bucket in cycle 7, and gets NO_ROUTE where the old answer is
       next hop 2 and the new one 4.
     - ``route_link_before_child``
   * - ``route_slot_marker_target``, only a marker admitted after the load
       takes the slot
     - In the VRF life sequence, the VRF write's marker (slot in cycle 9)
       writes the VRF table in cycle 11. The engine loads the first route
       bucket of the new tree in cycle 12, and that marker, still in the
       pipeline, writes it at the route level in cycle 13. The engine's own
       marker (slot in cycle 14) finds nothing pending, and the engine waits
       for ever.
     - ``route_slot_marker_target``, a VRF write followed at once by a route
       bucket write, with keys between the two slots
