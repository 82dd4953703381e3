Update protocol models
======================

The update path is checked by two Murphi models before its RTL is written.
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
epochs, node 0 valid in neither, and reads node 1 back again. Every push may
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

The pipeline model leaves out the command FIFO and errors, key contents and the
lookup itself, all but two tables, counters, the input skid buffer, SRAM valid
bits (the second table holds versions only) and reset.

Results
-------

The figures are those that ``make model`` prints.

=================  ==============  ==============================
Model              States          Run time
=================  ==============  ==============================
Commands           45,889          about 1 s
Pipeline           490,369         60 s to 105 s, mostly the
                                   liveness proof
=================  ==============  ==============================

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
* The host waits for read-back valid or for any command error bit. A READ that
  is discarded never sets read-back valid.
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
