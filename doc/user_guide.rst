Cayuga-ACL user guide
=====================

Cayuga-ACL is an ingress ACL classifier for IPv6. A full five-tuple rule is
close to 300 bits, which makes a ternary array too wide and too power-hungry.
The block therefore looks the source and destination addresses up only against
the prefixes that rules reference, and replaces each address with a short
hierarchical label. An ancestor's label is a prefix of every descendant's
label, as in the level-by-level encoding of "Scalable Packet Classification
for IPv6 by Using Limited TCAMs", section 2. Rules then match a 120-bit search
key of labels and header fields, and the lowest-index matching rule wins.

The exact behaviour at the ports and registers is in the Cayuga-ACL interface
specification. This guide explains how the block is built and how you use it.

Units
-----

.. code-block:: text

   key_i -> [key front end] --addresses--> [source trie]      --label--+
             skid stage,      |            [destination trie] --label--+
             admission,       |                                         v
             class table      +--ports, fields (delay line)--> [range] -> [ternary array]
                                                                          16 x 128 rules
                                                                               |
   result_o <- [result queue] <- [action SRAM, counters] <- [priority encoders]

   AXI4-Lite -> [register window, command FIFO] -> [update engine] -> slot register of every table group

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Key front end
     - ``cay_key_frontend``
     - Registered-ready input stage, epoch stamp, admission by result-queue
       credit and update slot, class table lookup to a 16-bit bank mask, and
       the delay line for the fields that the tries do not use
   * - Label trie (two)
     - ``cay_label_trie``
     - 16-stage tree-bitmap walk with 8-bit strides, leaf records and skip
       bytes, with the root in flops (stage 0) and stages 1 to 15 in
       stage-local SRAM, then the result table
   * - Port range encoder
     - ``cay_port_range``
     - 8 inclusive ranges per port field and epoch, two 8-bit vectors
   * - Ternary match array
     - ``cay_tcam_array``, ``cay_tcam_bank``
     - 16 banks of 128 rules, two clock gates per rule (value and care
       fields, label halves and valid bits), per-bank operand registers
       loaded only for enabled banks
   * - Priority resolve and action
     - ``cay_resolve``
     - In-bank and cross-bank priority encoders, 2,048 x 64 action SRAM,
       64-bit packet counters, 64-entry result queue
   * - Update engine
     - ``cay_update_engine``
     - Executes commands in order, takes update slots, flips the epoch,
       counts the drain and runs the retire copy
   * - Register window
     - ``cay_reg_window``
     - AXI4-Lite slave, 64-deep command FIFO, status, interrupt and read-back

Shared code is the package ``cay_acl_pkg`` (widths, structures, step latencies)
and the wrappers ``cay_sram_sp``, ``cay_sram_1r1w``, ``cay_clock_gate``,
``cay_fifo`` and ``cay_delay_line``. The SRAM wrappers map to ASAP7 fakeram7
and fakeregfile macros for synthesis.

The update engine does not drive the tables from a register of its own. It
sends its staging register, the slot control and a load enable, and each group
of tables (front end, ranges, the near and far half of each trie, array,
resolve) holds its own clock-gated slot register (``cay_slot_reg``) beside its
tables, loaded in the same cycle as every other copy. Each unit takes only the
data bits of its own tables and returns read-back data only as wide as its
widest table image, and the register window holds the read-back register.

.. list-table:: Slot data and read-back widths
   :header-rows: 1

   * - Unit
     - Slot data bits
     - Read-back bits
   * - Key front end
     - 53 (``FrontEndSlotBits``)
     - 53 (``FrontEndReadBits``)
   * - Port range encoder
     - 32 (``RangeSlotBits``)
     - 32 (``RangeReadBits``)
   * - Label trie
     - 1,040 (``TrieSlotBits``), 1,040 near and 1,024 far
     - 1,040 (``TrieReadBits``)
   * - Ternary match array
     - 241 (``ArraySlotBits``)
     - 2 (``ArrayReadBits``)
   * - Priority resolve and action
     - 64 (``ResolveSlotBits``)
     - 64 (``ResolveReadBits``)

Pipeline
--------

The pipeline never stalls, so every key spends exactly 44 cycles between its
input handshake and its result when the result queue is empty. Each step has a
named latency constant in the package, and an assertion checks that the steps
add up to 44.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Result at cycle
   * - Input stage, admission and class table
     - 2
     - 2
   * - Trie stages 0 to 15, two cycles each
     - 32
     - 34
   * - Trie result table read (range encoder alongside)
     - 2
     - 36
   * - Key assembly and per-bank operand registers
     - 1
     - 37
   * - Compare
     - 1
     - 38
   * - In-bank priority encoder
     - 1
     - 39
   * - Cross-bank priority encoder
     - 1
     - 40
   * - Action SRAM read
     - 2
     - 42
   * - Result register and result queue
     - 2
     - 44

The range encoder reads the ports from the front end's delay line at cycle 34
and works while the tries read their result tables. Counter updates run beside
the action read and are not on the result path.

Admission uses credits. The front end holds the number of free result-queue
places minus the keys in flight and admits a key only with a credit. With the
sink always ready the credit loop is about 47 cycles, so 64 places sustain one
key per cycle. ``key_ready_o`` comes from a flop and is planned one cycle ahead,
so an accepted key never waits.

Trie walk
---------

Each stage of a trie takes two cycles: the SRAM access, then the decode that
finds the next stage, word and chip enable and the deepest match so far. A
stage's SRAM is enabled only for a key whose walk continues to that stage, and
a key passes the stages it does not read without touching them. A bitmap node
consumes one address byte. Its internal bitmap holds the prefixes up to 8 bits
below it and its external bitmap its children. Children of a 64-bit chunk are
contiguous, and the host stores one base per chunk, so no rank is taken over
more than 64 bits. Leaf records, four to a word, replace subtrees that hold one
prefix. Skip bytes let one node stand for a chain of single-child nodes. A
child may sit in any later stage than its parent, which lets the host spread
sparse sets over the 15 stages.

Updates
-------

You program the block through the command FIFO. A wide table entry is staged
as DATA words and written by one WRITE command. A WRITE or READ takes one
update slot: the front end holds ``key_ready_o`` low for one cycle and sends a
slot marker down the pipeline instead of a key. Each table performs the write
or read when the marker passes its read point, so no key uses it in that cycle.
One write every 64 cycles leaves 63/64 of the cycles for keys.

Every entry carries valid bits for two epochs, and the double-buffered tables
hold a copy per epoch. You write the next epoch only, then push FLIP. The
engine flips the epoch in one cycle, waits until every key of the old epoch has
left the block, and copies the flop-held tables of the new epoch over the old
ones. You then retire the SRAM entries with writes that you queued behind the
FLIP. The interface specification gives the sequence step by step in section
Make-before-break update.

A typical first load after reset is:

#. Write the class entries, default mask, ranges and default action.
#. Write the trie words and results of each direction, each valid in epoch 1.
#. Write the rules and actions, each rule valid in epoch 1.
#. Write both roots.
#. Push FLIP. Keys accepted after it see the new tables.
#. Push the retire writes, which set the epoch 0 valid bits of the trie
   entries.

Changing a full table
---------------------

Every change is made while the old entries stay in use, so you need free
places for the new entries of one update, but never a second copy of a table.
The rules for changing entries in use are in the interface specification,
section Changing entries in use. The testbench
host follows them as described here, and rejects a change before writing
anything when it cannot.

Adding or deleting a prefix. Only the path from the root to the prefix
changes. For each node on the path whose word changes, you write the node into
a free word, and you write the whole child block that holds it (its siblings
in the same 64-child chunk, copied unchanged) into a run of free words of one
stage. A changed leaf block takes a run of free words of its own. A block may
use any stage after the node that points to it and before the stages of its
own children. The host tries the block's old stage first and then the stages
with the most free words, and takes the smallest free run that fits. A change
is rejected when some changed block finds no run of free words in any of its
stages. The message names the block, the stages it may use, and the free words
and the longest free run of each of them. A rejection therefore means that the
free space of those stages is too fragmented or too small for the block, not
that the trie is full. Results of a changed node take a new run of result
entries for each changed 64-bit group only.

Leave free words in every stage when you load a table, because a change needs
room for its new blocks in the stages around the old ones. The testbench host
leaves 256 words free in each stage of a full load whenever the set still fits.
With that margin, the host model test and the ``acl_churn`` tests
(``make test``) commit every single-prefix change on each of the four
8,192-prefix shapes. Packed full, the clustered shape fills stages 3 to 5 and
most changes are rejected. With a smaller margin some changes are still
rejected, because the free words are split into runs shorter than a block of
about 50 nodes.

Labels stay as they are when prefixes change. An added prefix takes the
shortest free code among its siblings, and only its own subtree is relabeled.
When every code of the siblings is taken, the sibling with the shortest code
gives up one bit, which relabels that sibling's subtree as well. A change is
rejected when the new labels would need more than 20 bits.

Re-encoding. A re-encode changes labels only. You rewrite the next-epoch half
of every result entry and rule whose label changes, and you write no trie word,
so a re-encode never needs free places. You can re-encode the whole table with
another scheme, or only the subtrees below some prefixes, which keeps every
other label.

Modifying a rule. A rule whose fields other than its prefixes change, or
whose action changes, is written at another index that is free in the current
epoch, and the old index is deleted in the same update. The new index must keep
the winner of every key: no valid rule that can match a key together with the
new rule may lie between the new index and the old one. The host takes the
nearest free index that meets this, so rules that cannot match the same keys
never constrain a change. A change of prefixes only is made in place.

Moving a rule. A rule moves to just above another rule in the same way,
with the free index checked against the new place instead of the old one.

A rule change is rejected when no free index meets the order rule. The message
names the nearest free index and a rule that overlaps the changed one and lies
between that index and the intended place. Leaving a few free entries spread
over the table, rather than all at one end, keeps such rejections rare.

Special cases
-------------

Command errors halt the engine until you clear STATUS, and the clearing write
empties the FIFO. Follow the recovery steps in the interface specification
(section Recovery from a command error), which use the ENGINE epoch to decide
whether the FLIP ran.

An entry reached by a key but not valid in the key's epoch is an epoch fault.
The walk keeps its best match so far and STATUS records the fault. It can only
happen when retire writes were missed or SRAM entries were overwritten while
still in use.

Reset in mid-traffic loses the keys and results in flight and the queued
commands. After reset the counters are cleared before any port accepts a
transfer.

Build options
-------------

``SrcTrieEn``, ``PortRangeEn`` and ``CountersEn`` remove the source trie, the
range encoder and the counters. The tests run the default build and the
smallest build, which removes all three. A build that removes one of them alone
is linted and elaborated by ``make lint-no_src_trie``, ``lint-no_port_range``
and ``lint-no_counters`` and the matching ``elab-`` targets, but not
simulated. The smallest build runs the top-level suite
except three of the four capacity shapes. Without the source trie, the host
must reject rules with a source prefix other than ``::/0``. Without ranges it
must express every port condition as one ternary pattern on the port bits. The
parameters ``TrieWords`` and ``TrieResults`` reduce the trie memories for
layout runs only. The block ships at the sizes given in the interface
specification, section Build parameters.
