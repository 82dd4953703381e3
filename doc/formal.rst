Formal proofs
=============

The formal proofs cover the properties that random simulation reaches least
often: order through the FIFOs, ownership of the update slot, keys and credits
that must be neither lost nor counted twice, and progress within a bound. Each
proof is a property wrapper in ``dv/formal/`` that instantiates one unit and
leaves its inputs free, apart from the assumptions listed for it. Helper
registers in the wrapper hold whatever a property needs from earlier cycles,
so every property that SymbiYosys proves is a single expression. The window
and channel buffer wrappers write each property once, as a concurrent
assertion of that expression, and Verilator runs the same line. The FIFO and
front-end wrappers also write once each property that has the same
single-cycle form in the proof and in simulation, and the engine wrapper does
this for its three assumptions on the result stream. The other properties of
these three wrappers have a second copy for Verilator under ``ifndef FORMAL``,
written as SVA implications. The engine's assertions all keep both copies,
because the proof splits them into two runs by parameter. In the proof, the
input assumptions of the FIFO wrapper also hold in reset. Simulation checks
them only out of reset, so they keep two copies as well.

Every proof starts with reset asserted in its first cycle. After that, reset
is a free input and may assert in any cycle, so the properties also hold across
a reset in mid-traffic. Every wrapper takes this setup from
``dv/formal/cay_formal_reset.svh``, which applies it only under ``FORMAL``
because the testbench drives reset in simulation. A wrapper can read the
include's first-cycle flag (``first_q``). The FIFO wrapper uses it to leave the
first cycle out of its constant-mark assumption, because the register that
holds the previous mark value has no reset.

The FIFO, front-end and engine wrappers build their reference counts from two
small models in ``dv/formal/``. The ``cay_formal_count`` model counts up and
down with a clear (FIFO entries, keys out, keys in flight per epoch), and the
``cay_formal_streak`` model counts cycles in a row that a condition holds and
stops at its all-ones value (credit gaps, low ready, drain cycles and FLIP
waits). The same wrappers take the previous cycle's flush, slot request and
epoch through the RTL's ``cay_delay_line`` at a depth of 1. The window and buffer wrappers step their model queues through the
two-entry queue function in ``dv/formal/cay_queue_step.svh``.

Running the proofs
------------------

You run every proof with ``make formal``, which calls
``dv/formal/run_formal.sh``. The script runs each ``.sby`` file in
``dv/formal/`` into its own folder under ``build/formal/``, prints one line per
proof with its verdict and run time, and ends with a count of passed and failed
proofs. A proof passes only when SymbiYosys reports PASS. A counterexample, an
undecided induction step, a crash or a time-out (30 minutes, or
``FORMAL_TIMEOUT`` seconds) is a failure, and the script then exits non-zero.
The proofs run side by side, one per core (``FORMAL_JOBS`` sets the count).
In a ``make formal`` in ``.ci/run`` on six cores at ``nice`` 10 beside
``make test``, before the route proofs were added, all six classifier proofs
passed in 512 s. Wall time depends mostly on the
load, so the table also gives the process time that SymbiYosys reported for
each proof in an earlier run of the same proofs on a loaded machine.

Every wrapper reads the RTL with ``SYNTHESIS`` defined, which removes the
units' own assertions, because Yosys does not read SVA implications. Those
assertions still run in every simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Engine
     - Depth
     - Sizes
     - ``make formal`` in ``.ci/run``, wall time (process time)
   * - ``cay_fifo``
     - ``cay_fifo``
     - abc pdr
     - Unbounded
     - ``Depth`` 4, ``Width`` 3
     - PASS, 16 s (4 s)
   * - ``cay_frontend``
     - ``cay_key_frontend``
     - abc pdr
     - Unbounded
     - Full size, 64 credits
     - PASS, 487 s (74 s)
   * - ``cay_engine_epoch``
     - ``cay_update_engine``
     - abc pdr
     - Unbounded
     - ``TrieWords`` 4, ``TrieResults`` 8, results within 8 cycles
     - PASS, 512 s (60 s)
   * - ``cay_engine_slot``
     - ``cay_update_engine``
     - smtbmc yices, k-induction
     - Unbounded (induction at k = 4)
     - As ``cay_engine_epoch``, one slot register of 1,040 data bits
     - PASS, 45 s (8 s)
   * - ``cay_axi_buffer``
     - ``cay_axi_buffer``
     - abc pdr
     - Unbounded
     - ``Width`` 34
     - PASS, 6 s (under 1 s)
   * - ``cay_window``
     - ``cay_reg_window``
     - abc pdr
     - Unbounded
     - Full size, 64-entry command FIFO
     - PASS, 9 s (9 s), run alone

The ``cay_window`` figure comes from a run of that proof alone, with ``sby``
into its own folder on a lightly loaded machine.

Command FIFO
------------

The wrapper ``cay_fifo_props`` follows one marked entry. The environment pushes
the mark value exactly once, at a time it chooses freely, and never pushes it
at any other time. The wrapper counts how many entries are ahead of the mark
and checks the pop that takes it.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``CountMatches_P``
     - ``count_o`` equals pushes minus pops since reset or the last flush
   * - ``FullMatches_P``, ``EmptyMatches_P``
     - ``full_o`` and ``empty_o`` agree with ``count_o``
   * - ``MarkInside_P``
     - The marked entry stays inside the FIFO until it is popped
   * - ``MarkInOrder_P``
     - The pop that takes the marked entry returns the mark value, after
       exactly the entries pushed before it
   * - ``NoOtherCopy_P``
     - No other pop returns the mark value
   * - ``FlushEmpties_P``
     - The FIFO is empty in the cycle after a flush, and a push in the flush
       cycle is dropped

Because the time of the marked push is free, these properties cover every
entry, so no entry is lost, duplicated or reordered. The environment never pops
an empty FIFO and pushes into a full one only while it pops. Depths other than
4 are not proved. The command FIFO of the register window uses depth 64, and
its full flag and count are covered by the window proof and by simulation.
The FIFO derives ``full_o`` from the same count register that ``count_o``
shows, so Yosys finds ``FullMatches_P`` true by construction and removes it
from the proof model. It is checked only in simulation (``formal_sim``).

Key admission
-------------

The wrapper ``cay_frontend_props`` counts keys accepted and not yet returned.
It assumes that a credit comes back only for such a key, and that while any
key is out a credit comes back at least once every 4 cycles (``ReturnGap``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``OutstandingBounded_P``
     - Keys accepted minus credits returned never exceeds 64
   * - ``ReadyLowInSlot_P``
     - ``key_ready_o`` is low in the cycle after every ``slot_req_i``
   * - ``GrantAfterRequest_P``
     - ``slot_grant_o`` equals ``slot_req_i`` of the cycle before
   * - ``ReadyLowInReset_P``
     - ``key_ready_o`` is low while ``rst_ni`` is low
   * - ``ReadyInTime_P``
     - With ``enable_i`` high and no slot request, ``key_ready_o`` is low for
       at most 4 cycles in a row

The bound of 4 cycles is tight. A run with a bound of 3 ends in a
counterexample after 64 accepted keys. The proof leaves out the class table,
the skid register contents and the delay lines, which carry no admission state
and are checked by the front-end and top-level tests.

Epoch controller and update slots
---------------------------------

The wrapper ``cay_engine_props`` leaves the command stream free, so the head
entry may change without a pop, as no FIFO would allow. It grants every slot in
the cycle after its request, as the key admission proof shows the front end
does, and ties the key epoch to ``epoch_o``. The result stream is assumed to
return only keys that are in flight, in key order, and each within 8 cycles of
its accept (``ReturnBound``). The engine's own in-flight counters are not read.
The wrapper keeps its own per epoch.

The engine drives the slot control, the staging data and a load enable once,
and each group of tables holds the slot in its own ``cay_slot_reg``. The
wrapper places one such register (``u_slot``) on the engine's outputs, as a
unit does, with the 1,040 data bits of the widest group, and the slot
properties read it. Its held fields sit behind ``cay_clock_gate``. The proofs
run on one global clock, so the two engine proofs hold ``clk_i`` low, which
keeps the gate latch open, and ``formalff -declockgate`` turns the gated
register into one that loads with its gate enable. That every unit's register
holds the same value as the destination trie's near register is checked by the
top-level assertions (``SlotDstFarAgrees_A`` and the others) in every
top-level simulation.

The epoch properties are proved by ``cay_engine_epoch``.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``RetireDrained_P``
     - ``retire_o`` is high only while no key of the old epoch is in flight
   * - ``RetireAfterFlip_P``
     - Every retire follows an epoch change, with at most one retire per flip
   * - ``RetireEndsDrain_P``
     - ``retire_o`` is high in exactly the cycle after drain pending falls
   * - ``EpochOnlyOnFlip_P``
     - ``epoch_o`` changes only in the cycle after a FLIP is taken with no
       error pending
   * - ``FlipChangesEpoch_P``
     - Every FLIP taken with no error pending changes ``epoch_o``
   * - ``FlipAfterRetire_P``
     - A FLIP is taken only once the previous flip has retired, possibly in
       the same cycle as that retire
   * - ``DrainInTime_P``
     - Drain pending stays high for at most 9 cycles (``ReturnBound`` + 1)

The slot properties are proved by ``cay_engine_slot``. Induction needs helper
invariants that tie the wrapper's hold timer and wait counter to the engine's
grant flag and hold counter, and these are proved in the same run. This proof
assumes the drain bound that ``cay_engine_epoch`` proves.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``NoRequestWhileHeld_P``
     - No slot request from the request cycle until 44 cycles after its grant
   * - ``RequestCarriesOp_P``
     - Every request finds a WRITE or READ in the slot register
   * - ``BusStableWhileHeld_P``
     - The whole slot register, data included, keeps its request-cycle value
       until 44 cycles after the grant
   * - ``BusEpochNext_P``
     - The epoch in the slot register is the next epoch while the slot is
       held
   * - ``FlipWaitsForSlot_P``
     - No FLIP is taken while a slot is held
   * - ``FlipStartsInTime_P``
     - A FLIP at the head, with no flush or error pending, waits at most 45
       cycles (``SlotHoldCycles`` + 1)

A FLIP therefore retires at most 45 + 1 + 9 cycles after it reaches the head
when every result returns within 8 cycles. The bounds
of 9 and 45 are tight, because a run with a drain bound of 8 ends in a
counterexample and the simulation reaches both values. The drain bound of the
full block, 44 + 64 + 1 cycles from the interface specification, depends on
the pipeline and the result queue. It is checked by the protocol models and the
top-level tests, not here. The proofs leave out the contents of the staging
buffer, the read-back path, and which commands are classed as invalid or out of
range.

AXI channel buffer
------------------

Every AXI channel of the register window passes through a ``cay_axi_buffer``
of two entries. The wrapper ``cay_axi_buffer_props`` leaves ``enable_i``,
``valid_i``, ``data_i`` and ``ready_i`` free and keeps the entries that the
buffer has taken in a two-entry model queue, in the order of the handshakes.
An entry leaves the model when ``valid_o`` and ``ready_i`` are both high.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``ReadyFromRoom_P``
     - ``ready_o`` is high exactly when ``enable_i`` was high in the cycle
       before and the model holds fewer than two entries
   * - ``ValidFromModel_P``
     - ``valid_o`` is high exactly while the model holds an entry
   * - ``DataInOrder_P``
     - While ``valid_o`` is high, ``data_o`` equals the oldest entry in the
       model
   * - ``DataHeld_P``
     - An entry that was offered and not taken is offered again, with the
       same data, in the next cycle
   * - ``NoReadyInReset_P``, ``NoValidInReset_P``
     - ``ready_o`` and ``valid_o`` are low while ``rst_ni`` is low

Together these show that every entry taken leaves once, in order, and that
``ready_o`` never depends on ``ready_i`` in the same cycle. The proof runs at
a width of 34 bits, the widest instance in the window (the read response, 32
data bits and RRESP). Narrower instances are not proved on their own, but
every data bit has the same logic. Before the proof, the same SymbiYosys run
elaborates ``cay_axi_buffer`` on its own and fails if any gate lies between
one of its outputs and the flops that drive it.

Register window
---------------

The wrapper ``cay_window_props`` holds a model of the AXI4-Lite timing that
the interface specification gives, driven by the handshakes alone. It keeps
the AW, W and AR requests that have been taken and have not yet executed, and
the write and read responses that wait, each in a two-entry queue in the order
of the handshakes. These five queues are stepped in one loop through the
shared queue function. A write executes when its address and its data are
both in and fewer than two write responses wait, and a read executes when
fewer than two read responses wait. The model also counts the command FIFO
entries from the CMD and DATA writes it executes, the entries the engine takes
and the flushes, and it drops a CMD or DATA write that executes while the
count is 64. The wrapper reads ``status_q``, ``irq_enable_q`` and
``fifo_count`` inside the window.

The wrapper also holds the read-back valid rule of the interface
specification. It follows every READ that a CMD write pushes into the FIFO
until the READ is resolved, in three places: the READs in the FIFO (zero after
a flush), the READ that the engine took in the last cycle, and the READs
started and not yet captured. A READ that the engine takes starts in the next
cycle unless an error input is high in that cycle. The last READ pushed is
lost when a flush empties a FIFO that holds a READ, or when the engine rejects
a READ with no READ behind it in the FIFO. A capture (the cycle after
``rd_valid_i``) is the last READ's when no READ is open and the last READ was
not lost. The model's read-back valid is cleared by every executing CMD write
of READ, dropped ones included, and otherwise set by such a capture. The
wrapper compares it with ``readback_valid_q`` and with bit 4 of every ENGINE
read. It reads the window's own READ counters (``reads_queued_q``,
``read_popped_q``, ``reads_issued_q``) and lost flag (``read_lost_q``) only in
helper properties.

The wrapper assumes that ``init_done_i`` is low while ``rst_ni`` is low and,
once high, stays high until the next reset. Both hold at the top level because
init done comes from a reset flop that is only ever set. The window opens one
cycle after init done, together with the registered key ready, so the second
assumption is needed for the window to stay closed whenever init done is low.
Two more assumptions state what the update engine does:

* A READ that the engine takes while ``halt_o`` or any error input is high
  starts nothing, so an error input is high in the next cycle. The engine
  counts its own errors of the last cycle as a halt, because STATUS shows them
  a cycle later (``HaltedReadRejected_M``).
* ``rd_valid_i`` is high only while a READ is started and not yet captured
  (``ReturnNeedsRead_M``).

Without the first, the proof fails on ``LostEarlyUnderHalt_P``, because the
window marks the last READ lost as soon as any READ is rejected and relies on
the halt to lose every READ behind it. The AXI inputs, the engine's pops and
the status sets are otherwise free, and the master is not assumed to hold a
request until it is taken. The engine never pops in a flush cycle and reports
an error only in the cycle after a pop, but the proof needs neither rule, so
the pops and errors stay free of them.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``AddressReady_P``, ``ValueReady_P``, ``ReadReady_P``
     - ``awready``, ``wready`` and ``arready`` are high exactly while the
       window is open and fewer than two requests of their channel wait
   * - ``QueueRoom_P`` (one per model queue)
     - No request or response arrives at a full model queue unless an entry
       leaves it in the same cycle, so the model never drops an entry
   * - ``WriteAnswered_P``, ``ReadAnswered_P``
     - ``bvalid`` and ``rvalid`` are high exactly while a response waits in
       the model, so no response is lost, duplicated or given early
   * - ``WriteResponse_P``, ``ReadResponse_P``
     - ``bresp`` and ``rresp`` belong to the oldest waiting response, which
       is SLVERR for an address that cannot be written (or read) and for a
       dropped CMD or DATA write
   * - ``WriteResponseHeld_P``
     - A write response that was offered and not taken is offered again in
       the next cycle with the same ``bresp``
   * - ``ReadResponseHeld_P``
     - A read response that was offered and not taken is offered again in
       the next cycle with the same ``rresp`` and checked read bits
   * - ``ReadStatusValue_P``
     - A read of STATUS returns STATUS as it was at the start of the read's
       execute cycle, in the checked read bits
   * - ``ReadEngineValue_P``
     - A read of ENGINE returns the epoch, busy (an entry in the FIFO or the
       engine busy), drain pending, init done and the model's read-back valid
       as they were at the start of the read's execute cycle
   * - ``ReadbackValidRule_P``
     - Read-back valid equals the model's in every cycle, so it rises exactly
       for the capture of the last READ pushed, never for a lost READ or an
       earlier READ, and a READ write in the capture cycle leaves it clear
   * - ``ReadsQueuedMatch_P``, ``ReadPoppedMatch_P``, ``ReadsIssuedMatch_P``
     - The window's counts of READs in the FIFO, taken in the last cycle and
       started equal the model's
   * - ``LostEarlyUnderHalt_P``
     - The window's lost flag is set while the model's is clear only under
       halt with a READ still in the FIFO or taken in the last cycle
   * - ``FifoCountMatches_P``
     - The command FIFO count that FIFO_FREE reports equals the model's count
   * - ``FlushOnErrorClear_P``
     - ``flush_o`` is high in exactly the cycles in which a write to STATUS
       executes whose bits 3:0 have a one where STATUS holds a command error
       (one equality, in the proof and in simulation)
   * - ``SetWinsOverClear_P``
     - A hardware set of a STATUS bit in the execute cycle of a
       write-one-to-clear of that bit leaves it set
   * - ``ClearTakesEffect_P``
     - A STATUS bit that an executing write clears, and that no hardware
       sets in that cycle, is clear in the next cycle
   * - ``OverflowOnDrop_P``
     - A dropped CMD or DATA write sets STATUS overflow
   * - ``IrqEnableWritten_P``
     - An executing IRQ_ENABLE write loads its data in that cycle
   * - ``IrqMatchesStatus_P``
     - ``irq_o`` equals ``(STATUS & IRQ_ENABLE) != 0`` in every cycle
   * - ``NoReadyInReset_P``, ``NoValidInReset_P``
     - No AXI ready or valid output is high while ``rst_ni`` is low
   * - ``NoReadyBeforeInit_P``
     - No AXI ready is high before init done

Because the model's queues keep the order of the handshakes, these properties
also show that writes and reads execute in the order in which they are
accepted, one of each per cycle at most. The overflow bit is set only by a
dropped CMD or DATA write, and only one write executes per cycle, so the set
can never meet a clear of that bit.

The checked read bits are bits 4:0 in the proof and the whole 32-bit word in
simulation, set by ``CheckedReadBits``. The whole word would pull the
read-back register and both 32-bit counters into the cone of the property and
make the proof much longer. That the read response buffer holds the other
bits of a stalled response is shown by the channel buffer proof at 34 bits.
The proof leaves out the read data of the other registers and the FIFO
contents, which the top-level tests check.

``FifoCountMatches_P`` is kept in the proof as well as in simulation, because
with it pdr closes the drop properties in seconds instead of minutes. The
three READ count matches and ``LostEarlyUnderHalt_P`` serve the same purpose
for ``ReadbackValidRule_P``.

The proof fails on a copy of the window that sets read-back valid on every
capture. pdr returns a counterexample of 10 steps: two READs are pushed in
consecutive cycles, the engine starts the first and takes the second, and the
first READ's data returns while the second is still open. The second READ is
then rejected, so read-back valid must stay clear, and the copy sets it.

Before the proof, the same SymbiYosys run elaborates ``cay_reg_window`` on its
own and makes two structural checks. The first fails if any AXI input reaches
an output of the window without passing through a flop. This covers every AXI
output, every output to the engine (``cmd_valid_o``, ``cmd_o``, ``halt_o``,
``flush_o``) and ``irq_o``. The second fails if any gate lies between an AXI
output (``s_axi_*``) and the flops that drive it, so such a gate is caught
even when no AXI input feeds it.

Simulation of the same properties
---------------------------------

The test ``formal_sim`` (testbench ``dv/formal/cay_formal_sim_tb.sv``) drives
all five wrappers for 5,000 cycles with random legal stimulus. The two
engine proofs share one wrapper. The test pulses reset in mid-traffic, and it
turns each assumption into an assertion on the stimulus. It fails if any SVA
fires, or if any of these never happens: a marked pop, a flush of a non-empty
FIFO, credits exhausted, a slot, a flip, a retire, a FLIP held behind a slot
for 44 cycles, a set meeting a clear, an interrupt, AW and W taken in
different cycles, a write and a read held back by two waiting responses, a
full channel buffer, and a stalled buffer entry. The window's stimulus holds
each AXI request until it is taken. One write value in three carries the READ
opcode, and command errors are rare in every other phase of 500 cycles, so
that READs start and return their data. A READ taken under halt or in an
error cycle gets an error in the next cycle, and read-back data returns only
for a READ started. The test also fails if read-back valid is never set by the
last READ's capture, if no capture comes while a READ is open, or if the last
READ is never lost. The channel buffer runs at a width of 8
bits with random enable, valid and ready, and its requests are not held,
because the buffer does not need it.

In the last run (``python3 dv/run_tests.py --jobs 3 formal_sim``, the
runner of ``make test``, at the test's fixed seed), ``formal_sim`` passed in
0.1 s after a build of 13 s. It printed these counts:

.. list-table::
   :header-rows: 1

   * - Event
     - Count
   * - Marked pops
     - 458
   * - Flushes of a non-empty FIFO
     - 120
   * - Cycles with all 64 credits out
     - 2,347
   * - Slot requests
     - 95
   * - Flips taken
     - 38
   * - Retires
     - 38
   * - FLIPs held behind a slot for 44 cycles
     - 6
   * - Cycles with a set meeting a clear
     - 155
   * - Cycles with ``irq_o`` high
     - 3,230
   * - Cycles with AW and W taken apart
     - 2,306
   * - Cycles with a write held back
     - 375
   * - Cycles with a read held back
     - 517
   * - Cycles with the channel buffer full
     - 1,161
   * - Cycles with a buffer entry stalled
     - 1,790
   * - Read-back valid set by the last READ's capture
     - 22
   * - Captures while a READ is open
     - 7
   * - Last READs lost
     - 108

Note that Verilator 5.052 does not report a failure of a property whose
antecedent spans several cycles and whose consequent is an ``||`` (for example
``a [*2] |=> (!a || b)``). The SVA in these wrappers therefore write such
consequents as ``!(x && y)``.

Route lookup proofs
-------------------

Three more proofs cover the route lookup's register window, update engine and
key front end. They follow the setup above: reset is asserted in the first
cycle and free after it (``cay_formal_reset.svh``), the RTL is read with
``SYNTHESIS`` defined, and helper registers in each wrapper make every property
a single expression. Every route property is written once, as a concurrent
assertion of that expression, and the test ``route_formal_sim`` runs the same
lines in Verilator. Only the command FIFO order checks of the window wrapper
run in simulation alone (see `Route register window`_).

In the last ``make formal`` (``FORMAL_JOBS=2``, on the shared machine beside
other builds), all nine proofs passed. These are the route proofs, with the
wall time that the script printed and the process time that SymbiYosys
reported:

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Engine
     - Depth
     - Sizes
     - ``make formal``, wall time (process time)
   * - ``cay_route_window``
     - ``cay_route_window``
     - abc pdr
     - Unbounded
     - Full size, 64-entry command FIFO
     - PASS, 5 s (2 s)
   * - ``cay_route_engine``
     - ``cay_route_engine``
     - abc pdr
     - Unbounded
     - Full size, form check cut, slot done within 4 cycles
     - PASS, 12 s (9 s)
   * - ``cay_route_frontend``
     - ``cay_route_frontend``
     - abc pdr
     - Unbounded
     - Full size, 64 credits, VRF table RAM cut
     - PASS, 1 s (under 1 s)

A cut replaces the outputs of a submodule with free inputs (Yosys
``cutpoint``), so the proof holds for every value that the submodule could
return. ``read_slang`` flattens the design into one module, so each cut names
the submodule's output wires (the two ``ok_o`` of the form checks, the read
data of the VRF table array), not the module. ``make formal`` fails a proof
whose script selects nothing, so a cut that no longer names a wire cannot
pass unnoticed.

Route register window
~~~~~~~~~~~~~~~~~~~~~

The wrapper ``cay_route_window_props`` holds the same AXI4-Lite timing model
as the classifier's window wrapper, with the route register map: five
two-entry queues stepped through ``cay_queue_step.svh``, a count of command
FIFO entries from the CMD and DATA writes that execute, the entries that the
engine pops and the flushes, and a dropped CMD or DATA write while the count is
64. It also models the read-back valid flag and PARITY_WHERE from the rules of
the interface specification. It reads ``status_q``, ``irq_enable_q``,
``where_q``, ``readback_valid_q``, ``fifo_count`` and ``head_valid_q`` inside
the window.

The AXI inputs, the engine errors, the parity errors and their locations and
the read-back done pulse are free. The wrapper assumes that ``init_done_i`` is
low in reset and stays high once it has risen, as for the classifier, and
that the engine pops only while ``cmd_valid_o`` is high and ``flush_o`` is low,
which the engine proof shows (``PopNeedsEntry_P``, ``NoPopInFlush_P``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``AddressReady_P``, ``ValueReady_P``, ``ReadReady_P``
     - ``awready``, ``wready`` and ``arready`` are high exactly while the
       window is open and fewer than two requests of their channel wait
   * - ``QueueRoom_P`` (one per model queue)
     - No request or response arrives at a full model queue unless an entry
       leaves it in the same cycle
   * - ``WriteAnswered_P``, ``ReadAnswered_P``
     - ``bvalid`` and ``rvalid`` are high exactly while a response waits in
       the model, so every accepted request gets one response, in order
   * - ``WriteResponse_P``, ``ReadResponse_P``
     - ``bresp`` and ``rresp`` are SLVERR exactly for an unmapped, unaligned
       or read-only address and for a dropped CMD or DATA write
   * - ``WriteResponseHeld_P``, ``ReadResponseHeld_P``
     - A response that was offered and not taken is offered again in the
       next cycle with the same response and checked read bits
   * - ``ReadStatusValue_P``
     - A read of STATUS returns STATUS as it was at the start of the read's
       execute cycle
   * - ``FifoCountMatches_P``
     - The count that FIFO_FREE reports equals the model's count
   * - ``HeadOnlyWhenCounted_P``, ``HeadRefilled_P``
     - ``cmd_valid_o`` is high only while the count is nonzero, and it is
       high in every cycle after one that ended with an entry left in the FIFO
   * - ``OverflowOnDrop_P``
     - A dropped CMD or DATA write sets STATUS overflow
   * - ``FlushOnErrorClear_P``
     - ``flush_o`` is high exactly when a STATUS write executes with a one in
       bits 4:0 where STATUS holds a command error
   * - ``HaltOnError_P``
     - ``halt_o`` is high exactly while a command error bit is set
   * - ``SetWinsOverClear_P``, ``ClearTakesEffect_P``
     - A hardware set of a STATUS bit in the execute cycle of its clear leaves
       it set, and a cleared bit that no hardware sets is clear
   * - ``WhereCaptured_P``
     - PARITY_WHERE takes the location of a parity error while the parity bit
       is clear and of one that meets the bit's clear, and holds otherwise
   * - ``ReadbackValid_P``
     - Read-back valid is cleared by every executing CMD write of READ_BUCKET
       or READ_VRF, dropped ones included, and otherwise set by a read-back
       done
   * - ``IrqEnableWritten_P``, ``IrqMatchesStatus_P``
     - An IRQ_ENABLE write loads its data, and ``irq_o`` equals
       ``(STATUS & IRQ_ENABLE) != 0`` in every cycle
   * - ``NoReadyInReset_P``, ``NoValidInReset_P``, ``NoReadyBeforeInit_P``
     - No AXI ready or valid output is high in reset, and no ready before init
       done

``cmd_valid_o`` rises one cycle after a push into an empty FIFO, because the
window refills its head register from the queue behind it. The count, and so
FIFO_FREE and ENGINE busy, includes the entry from the cycle after the push.
The checked read bits are bits 5:0 in the proof and the whole word in
simulation, as for the classifier.

Before the proof, the same run elaborates ``cay_route_window`` alone and makes
the classifier's two structural checks: no AXI input reaches any output of the
window without passing a flop, and no gate lies between an AXI output and its
flop.

The wrapper also follows one command FIFO entry, the one pushed with bit 0 of
its value set, through the 63-entry queue and the head register, and checks
that it leaves at its place in push order and that no other entry leaves with
that bit (``MarkInside_P``, ``MarkInOrder_P``, ``MarkAtHead_P``,
``MarkInQueue_P``, ``QueuePointers_P``). These run in simulation only. In the
proof, pdr did not converge on them at the full depth in 12 minutes, even with
the place of the mark in every queue entry asserted as a helper. The order of
``cay_fifo`` itself is proved at depth 4 by the FIFO proof.

Route update engine
~~~~~~~~~~~~~~~~~~~

The wrapper ``cay_route_engine_props`` leaves the FIFO head, ``halt_i`` and
``flush_i`` free, so the head may change without a pop and a flush may come
without a halt. ``slot_done_i`` is free, with two assumptions: it is high only
while a request is outstanding, that is from the cycle after ``slot_req_o``
until the done, and it comes at the latest 4 cycles after the request
(``DoneBound``). The wrapper decodes each popped entry by the command table of
the interface specification, independently of the engine's decode, and checks
its outcome in the next cycle. A pop counts as taken under halt when
``halt_i`` is high, when the engine reported an error in the cycle before, or
when a form failure is found in the pop cycle, because STATUS and ``halt_o``
rise only after the error reaches the window. The form check is cut, so every
WRITE_BUCKET can pass or fail it. The form rules themselves are checked by the
route tests. The staging buffer is read at one word (``CheckedWord`` 5), and
the other words have the same logic.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``PopNeedsEntry_P``, ``NoPopInFlush_P``
     - The engine pops only a valid head and never in a flush cycle
   * - ``DiscardCounted_P``
     - An entry popped under halt, DATA included, sets the discarded error
       and loads nothing
   * - ``DataStaged_P``
     - A DATA entry popped without halt writes its staging word and sets no
       error
   * - ``InvalidCounted_P``, ``RangeCounted_P``
     - An invalid opcode sets the invalid command error alone, and an index
       at or above the level's bucket count (bucket commands, and WRITE_VRF
       with valid set) the range error alone, without a load
   * - ``StartLoadsOrFails_P``
     - Any other command sets no error and in the next cycle loads its
       target, meets a flush or is a WRITE_BUCKET whose form failed
   * - ``FormFailCounted_P``
     - The invalid bucket error is set exactly for a WRITE_BUCKET that
       neither loaded nor met a flush
   * - ``ErrorsFromPops_P``
     - The discarded, invalid command and range errors come only from a pop
   * - ``LoadFromStart_P``
     - A load comes only from a command started in the cycle before and
       never in a flush, so nothing popped under halt or before a flush is
       loaded
   * - ``LoadOneTarget_P``, ``LoadCarriesCommand_P``
     - A load pulses exactly the target table's ``slot_load_o`` bit, with the
       command's operation and bucket index or VRF on ``slot_o``
   * - ``OneInFlight_P``
     - No load while a slot command is in flight, from its load to its done
   * - ``SlotCommandWaits_P``
     - A slot command that would start is not popped while a slot command is
       in flight or in its load cycle
   * - ``RequestAfterLoad_P``
     - ``slot_req_o`` is high exactly in the cycle after each load
   * - ``HeadPoppedInTime_P``
     - The head waits at most 6 cycles (``DoneBound`` + 2) for its pop, with
       no flush

Together these show that every popped entry is executed or counted as
discarded, apart from a started command that a flush drops, as the interface
specification allows. The bound of 6 cycles is tight. A run with a bound of 5
ends in a counterexample in which the head waits behind a load, its request
and a done 4 cycles later. The proof leaves out the read-back register, the
parity and data of the slot word, the busy flag and the VRF clear after reset,
which the route tests check.

Route key admission
~~~~~~~~~~~~~~~~~~~

The wrapper ``cay_route_frontend_props`` counts keys accepted and not yet
returned, and it cuts the VRF table RAM, because no property reads a stored
entry. It holds ``clk_i`` low and declocks the slot register's gate, as the
engine proofs do. The assumptions are these:

* Init done is low in reset, stays high once it has risen, and the VRF clear
  is never high together with it.
* A credit comes back only for a key that is out.
* A VRF table load comes only while no VRF slot command is in flight and with
  no slot request in its cycle or the one before, its request follows in the
  next cycle, and no other request comes until its done. The engine proof
  shows the request timing and the one command in flight.

Requests for the other tables are free apart from these rules.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``OutstandingBounded_P``, ``AcceptHasCredit_P``
     - No more than 64 keys are out, and no key is accepted while 64 are out
   * - ``CreditsMatch_P``
     - The credit register plus the keys out equals 64, so the credits never
       exceed 64 nor go negative
   * - ``ReadyLowInSlot_P``
     - ``key_ready_o`` is low in the cycle after every ``slot_req_i``
   * - ``ReadyWhenPlaceLeft_P``
     - ``key_ready_o`` is high in every cycle after init done that is not a
       slot and in which fewer than 64 keys are out
   * - ``ReadyLowInReset_P``, ``NoReadyBeforeInit_P``
     - ``key_ready_o`` is low in reset and rises only in the cycle after init
       done
   * - ``KeyAtWalk_P``
     - ``walk_o`` carries a key exactly 4 cycles (``AtLevel1``) after each
       accept
   * - ``MarkerAtWalk_P``
     - ``walk_o`` carries a slot marker exactly 5 cycles after each
       ``slot_req_i``, as a key accepted in the slot cycle would be
   * - ``KeyOrMarker_P``
     - No walk record is both a key and a marker
   * - ``SlotDoneInTime_P``
     - ``slot_done_o`` pulses exactly 4 cycles after the request of each VRF
       table slot command, in the cycle after its access at ``AtVrf``

The proof leaves out the walk record fields other than the key and marker
flags, the VRF table contents and the read data, which the route tests check.

Route simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test ``route_formal_sim`` (testbench
``dv/formal/cay_route_formal_sim_tb.sv``, route build) drives the three route
wrappers for 20,000 cycles with random legal stimulus and turns each
assumption into an assertion on the stimulus. The window's stimulus holds each
AXI request until it is taken and fills the command FIFO in every third phase
of 700 cycles. The engine's head stays until it is popped or flushed, and its
flushes come only under halt, as at the top level. The front end's stimulus
clears the VRF table after each reset and follows the engine's slot rules,
and it starves the front end of credits in another phase. Reset is pulsed in
mid-traffic for one cycle. The front end's own walk start assertions
(``KeyReachesWalk_A`` and ``MarkerReachesWalk_A``) look back 4 cycles and
hold only once 4 cycles have passed since the last reset. The proofs take
reset in any single cycle. The test fails if any SVA fires or if any of its
counted events never happens.

In the last run (``python3 dv/run_tests.py --jobs 2 formal_sim``, which also
runs ``formal_sim``), ``route_formal_sim`` passed in 0.1 s after a build of
22 s, with these counts:

.. list-table::
   :header-rows: 1

   * - Event
     - Count
   * - Marked FIFO entries popped
     - 323
   * - Flushes of a non-empty command FIFO
     - 257
   * - CMD or DATA writes dropped
     - 2,071
   * - Cycles with a STATUS set meeting its clear
     - 244
   * - Cycles with a parity error meeting the parity clear
     - 104
   * - Cycles with a write held back
     - 1,471
   * - Cycles with a read held back
     - 2,305
   * - Slot loads
     - 1,899
   * - Form failures
     - 505
   * - Entries discarded under halt
     - 1,417
   * - Started commands dropped by a flush
     - 2
   * - DATA entries staged at the checked word
     - 981
   * - Cycles with the head waiting 6 cycles
     - 49
   * - Cycles with 64 keys out
     - 5,330
   * - Slot markers on ``walk_o``
     - 867
   * - VRF table slot commands done
     - 433
