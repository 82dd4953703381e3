Cayuga-ACL interface specification
==================================

Cayuga-ACL classifies one IPv6 key per clock. It looks the source and
destination addresses up in two label tries, builds a 120-bit search key from
the two labels and the other header fields, compares it against 2,048 ternary
rules and returns the lowest-index matching rule with its 64-bit action. Every
result leaves exactly 44 cycles after its key was accepted when the result
queue is empty. You program the tables through an AXI4-Lite register window,
and every change is made in the next epoch and becomes visible for all keys at
once when you flip the epoch.

This document gives everything that can be seen at the ports and registers.
The label encoding follows "Scalable Packet Classification for IPv6 by Using
Limited TCAMs", section 2. Label assignment is software. The block stores and
matches the labels it is given.

Ports
-----

The block has one clock and one reset. ``rst_ni`` is asserted asynchronously
and must be released synchronously to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 450 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``test_en_i``
     - in
     - 1
     - Forces every clock gate open for scan. Tie low in functional use
   * - ``key_valid_i``
     - in
     - 1
     - Key valid
   * - ``key_ready_o``
     - out
     - 1
     - Key ready, driven from a flop
   * - ``key_i``
     - in
     - 336
     - Key (``cay_key_t``)
   * - ``result_valid_o``
     - out
     - 1
     - Result valid
   * - ``result_ready_i``
     - in
     - 1
     - Result ready
   * - ``result_o``
     - out
     - 93
     - Result (``cay_result_t``)
   * - ``s_axi_*``
     - in/out
     -
     - AXI4-Lite slave, 12-bit address, 32-bit data (``awvalid``, ``awready``,
       ``awaddr``, ``awprot``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``,
       ``bvalid``, ``bready``, ``bresp``, ``arvalid``, ``arready``,
       ``araddr``, ``arprot``, ``rvalid``, ``rready``, ``rdata``, ``rresp``)
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

Build parameters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Effect
   * - ``SrcTrieEn``
     - 1
     - At 0 there is no source trie. The source label and length are zero
       for every key. The tables ``SRC_ROOT``, ``SRC_TRIE`` and
       ``SRC_RESULT`` are absent
   * - ``PortRangeEn``
     - 1
     - At 0 there is no range encoder. Both range vectors are zero. The
       tables ``SRC_RANGE`` and ``DST_RANGE`` are absent
   * - ``CountersEn``
     - 1
     - At 0 there are no packet counters. The table ``COUNTER`` is absent and
       the block takes its first key and AXI transfer in cycle 2 after reset
       (see Reset)
   * - ``TrieWords``
     - 1024
     - Words per trie stage. Reduced only for layout runs
   * - ``TrieResults``
     - 16384
     - Result entries per trie. Reduced only for layout runs
   * - ``Banks``
     - 16
     - Rule banks present, 1 to 16. Reduced only for layout runs
   * - ``BankRules``
     - 128
     - Rules present in each bank, 1 to 128. Reduced only for layout runs

A WRITE or READ that names an absent table is an invalid command. The
smallest build sets the first three parameters to 0.

``Banks`` and ``BankRules`` leave every port, register, table index range and
the rule index format (bank * 128 + entry) as they are. Rule i is present when
its bank is below ``Banks`` and its entry below ``BankRules``. An absent rule
never hits. A WRITE of ``RULE`` or ``RULE_VALID`` to an absent rule is a valid
command that takes its slot, sets no STATUS bit and changes nothing, and a
READ of ``RULE_VALID`` returns 0 for it. ``ACTION`` and ``COUNTER`` keep all
2,048 entries. The BANKS register counts only the enabled banks that are
present.

Key and result
--------------

Packed structures list their fields from the most significant bit down.

.. list-table:: Key ``cay_key_t`` (336 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - ``tag``
     - 335:320
     - Opaque, returned with the result
   * - ``vrf``
     - 319:310
     - VRF
   * - ``src_addr``
     - 309:182
     - Source address. Address byte 0 is the most significant byte
   * - ``dst_addr``
     - 181:54
     - Destination address
   * - ``next_hdr``
     - 53:46
     - Next header
   * - ``src_port``
     - 45:30
     - Source port
   * - ``dst_port``
     - 29:14
     - Destination port
   * - ``tcp_flags``
     - 13:6
     - TCP flags
   * - ``dscp``
     - 5:0
     - DSCP

.. list-table:: Result ``cay_result_t`` (93 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - ``tag``
     - 92:77
     - The key's tag
   * - ``hit``
     - 76
     - A rule matched
   * - ``rule``
     - 75:65
     - Index of the matching rule, zero on a miss
   * - ``action``
     - 64:1
     - The rule's action, or the epoch's default action on a miss
   * - ``epoch``
     - 0
     - The epoch the key was classified in

Handshakes and latency
~~~~~~~~~~~~~~~~~~~~~~

Both streams are valid/ready. A key is accepted in a cycle in which
``key_valid_i`` and ``key_ready_o`` are both high. ``key_valid_i`` may fall
without a handshake. ``result_o`` is held stable while ``result_valid_o`` is
high and ``result_ready_i`` is low.

A key accepted in cycle 0 has its result on ``result_o`` with
``result_valid_o`` high in cycle 44 whenever the result queue is empty at that
point and the sink is ready. The pipeline never stalls. A stalled sink fills
the 64-entry result queue, and results then wait in the queue in key order.
A result that waited is shown in the cycle after the handshake of the result
ahead of it. Results always leave in key order, none lost or duplicated.

``key_ready_o`` is low in these cycles:

* in reset, and after reset until the counters have been cleared. The first
  key and the first AXI transfer are taken together, in cycle 2,049 with
  counters and in cycle 2 without (cycles counted as in Reset),
* in an update slot, which is one cycle per table WRITE or READ command,
* when no result-queue credit is left. The block admits a key only if the
  result queue is certain to have room for it. With the sink always ready a
  key is accepted every cycle.

With the sink always ready and no updates, exactly one key is accepted per
cycle. Each WRITE or READ command takes one cycle from the key stream.

Search key
----------

Each trie returns a 20-bit label and a 5-bit length. The label is aligned to
the most significant bit and is zero past its length. A key whose address
matches no referenced prefix gets length 0, which is also the label of ``/0``.
The search key compared against the rules is:

.. list-table:: Search key (120 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Source
   * - Source label
     - 119:100
     - Source trie
   * - Destination label
     - 99:80
     - Destination trie
   * - Source port
     - 79:64
     - Key
   * - Destination port
     - 63:48
     - Key
   * - Source range vector
     - 47:40
     - Range encoder, bit i set when source range i contains the port
   * - Destination range vector
     - 39:32
     - Range encoder
   * - Next header
     - 31:24
     - Key
   * - TCP flags
     - 23:16
     - Key
   * - DSCP
     - 15:10
     - Key
   * - VRF
     - 9:0
     - Key

Bits 79:0 are the rule fields (``cay_rule_fields_t``). The label lengths
travel beside the search key. A rule's cared label bit at position p (counted
from the most significant label bit, starting at 0) matches only when the
key's label length is greater than p and the bits are equal. A key whose label
is shorter than a rule's label therefore never matches that rule on its zero
padding.

Classification
--------------

For a key accepted in epoch e, the block:

#. finds the lowest class entry of epoch e that matches the key's VRF and next
   header, and takes its 16-bit bank mask, or the default bank mask of epoch e
   when none matches,
#. looks both addresses up in the tries of epoch e (longest referenced prefix,
   then its label half for epoch e),
#. computes both range vectors from the ranges of epoch e,
#. compares the search key against every rule that is valid in epoch e in the
   banks enabled by the mask, using the rule's label half of epoch e,
#. returns the lowest matching rule index (bank * 128 + entry) with its
   action, or the default action of epoch e with ``hit`` clear.

A disabled bank reports no match. You must place rules and program the class
table so that every rule that can match a key lies in a bank that the key's
class enables. A rule matches when every cared bit matches. Rules whose index
is lower win.

A port range i of a field matches when ``lo <= port <= hi``. A range with
``lo > hi`` never matches. Bounds 0 and 65535 are ordinary values.

Epochs
------

The current epoch E is one bit, visible in the ENGINE register. A key takes the
epoch that is current in the cycle of its input handshake, and every step of
its lookup uses that epoch's state. Writes through the command FIFO change only
what the next epoch (not E) sees, provided you follow the rules below. The FLIP
command makes the next epoch current in one cycle. Keys accepted from the next
cycle on take the new epoch. The engine then runs no further command until
every key of the old epoch has left the block (from its input handshake to its
result handshake, so a stalled sink delays this drain). It then copies the new
epoch's copy of every flop-held table over the old copy (the retire copy) and
goes on with the commands behind the FLIP.

Tables fall into two groups:

* Double-buffered flop tables (class entries, default masks, ranges, default
  action, roots). A WRITE always goes to the next epoch's copy and a READ
  returns the next epoch's copy. The retire copy makes both copies equal.
* Tables with per-epoch valid bits (trie words, trie results, rules). A WRITE
  replaces the whole entry. You must only write entries that are not valid in
  E, or rewrite a valid entry with the part that E uses unchanged (for a rule,
  the shared fields unchanged and the current label half untouched by the
  hardware). The retire copy also copies each rule's valid bit and label half
  of E over the other epoch's. Trie words and trie results are retired by your
  own writes, queued behind the FLIP.

The action table and the counters are not double-buffered. An action that a
valid rule of E uses must not be changed. Write a new rule at a free index with
a new action instead.

Make-before-break update
~~~~~~~~~~~~~~~~~~~~~~~~

#. Write every new trie word, leaf record, result entry and rule valid in the
   next epoch only, at places that are free in E. Rewrite a rule to be
   deleted with the same content and its next-epoch valid bit clear.
#. For a label re-encode, rewrite the next-epoch label half of each result
   entry (whole entry, the E half unchanged) and each rule in place.
#. Write the double-buffered tables (their next copy is written
   automatically).
#. Clear the counter of each rule index that becomes valid again, with a
   READ of ``COUNTER`` with clear set. The index is valid in neither epoch at
   that point, so the clear is exact.
#. Push FLIP.
#. Push the retire writes for trie words, leaf words and results: set the
   old epoch's valid bit on each new entry, clear it on each deleted entry, and
   copy the new label half over the old one in each re-encoded result entry.
   They run only after the drain. Finish them before the next FLIP.

Changing entries in use
~~~~~~~~~~~~~~~~~~~~~~~

An entry that E uses is never given new content. A change is made as a new
entry and a deleted one, in one update:

* A rule whose fields other than its labels change, or whose action changes,
  is written valid in the next epoch at an index that is free in E, and its
  old index is deleted. The lowest index wins, so the new index must give
  every key the winner of the intended order: no valid rule that some key can
  match together with the changed rule may lie between the new index and the
  rule's intended place. A rule that moves to another priority is written in
  the same way, with its new place as the intended one.
* A prefix added to or deleted from a trie changes the node that holds it or
  points to its leaf record, and every node above it, because a child's index
  is its chunk base plus its rank. Each changed node, each changed chunk's
  whole child block (unchanged siblings copied as they are) and each changed
  64-bit group of results is written into free places. Every child block stays
  in a later stage than the node that points to it. The next epoch's root
  points to the new top node.
* A trie word, leaf record or result entry that the next epoch no longer uses
  is rewritten before the FLIP with its content unchanged and only E's valid
  bit set, and that bit is cleared by a retire write. A leaf word that keeps
  some of its records is rewritten whole, with those records unchanged.

A place freed by an update can be used from the next update on, once its
retire write has run.

Registers
---------

All registers are 32 bits. Writes are whole words: ``WSTRB`` and ``PROT`` are
ignored. Reserved bits read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4341594C
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Version
   * - 0x008
     - BUILD
     - RO
     - build
     - Bit 0 ``SrcTrieEn``, bit 1 ``PortRangeEn``, bit 2 ``CountersEn``
   * - 0x00C
     - ENGINE
     - RO
     - 0x00000008 once ready
     - Bit 0 current epoch, bit 1 busy, bit 2 drain pending, bit 3 init done,
       bit 4 read-back valid
   * - 0x010
     - STATUS
     - RW1C
     - 0
     - Bit 0 overflow, bit 1 invalid command, bit 2 range, bit 3 discarded,
       bit 4 epoch fault
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Bits 4:0 enable the STATUS bits of the same position
   * - 0x018
     - FIFO_FREE
     - RO
     - 64
     - Free places in the command FIFO (0 to 64)
   * - 0x01C
     - CMD
     - WO
     -
     - Push a command (layout below). Reads as zero
   * - 0x020
     - LOOKUPS
     - RO
     - 0
     - Keys classified since reset, including keys whose bank mask is zero,
       wraps at 2^32
   * - 0x024
     - BANKS
     - RO
     - 0
     - Sum over those keys of the banks enabled, wraps at 2^32
   * - 0x100 + 4k
     - DATA k
     - WO
     -
     - Push DATA k, k = 0 to 32. Reads as zero
   * - 0x200 + 4k
     - READBACK k
     - RO
     - 0
     - Word k of the read-back registers, k = 0 to 32

ENGINE bits:

* busy is high while the command FIFO holds an entry, or the engine executes a
  command, holds an update slot or runs a FLIP. With nothing behind it, busy
  clears 44 cycles after the slot of a WRITE or READ.
* drain pending is high while a FLIP waits for the old epoch's keys. It
  clears at most two cycles after the result handshake of the old epoch's
  last key.
* init done rises once the counters have been cleared after reset.
* read-back valid is cleared by every CMD write with the READ opcode, also
  one that is dropped because the FIFO is full, and set when the data of the
  last READ pushed (entered into the FIFO) has been captured into READBACK, at
  most 45 cycles after that READ's slot. When both happen in one cycle, it is
  cleared. A READ that is discarded after a command error, or emptied from
  the FIFO by the clearing STATUS write, never sets it, and neither does the
  capture of an earlier READ, so wait for read-back valid or any command error
  bit.

STATUS bits are sticky and write-one-to-clear. A hardware set wins over a
clear in the same cycle. Bits 3:0 are command errors. While any of them is
set, the engine discards every command it takes from the FIFO. A write to
STATUS that clears a command error bit, that is a write whose bits 3:0 have a
one where STATUS holds a one at the start of its execute cycle, also empties
the command FIFO and clears the DATA staging buffer in that cycle. A write of
ones to command error bits that are clear flushes nothing, so you can clear
every bit with 0x1F while an update is queued. ``irq_o`` is high while
``STATUS & IRQ_ENABLE`` is not zero.

A command error sets its STATUS bit two cycles after the engine takes the
command, which is cycle c + 5 for a command accepted in cycle c with the FIFO
empty, the engine idle and no slot held. LOOKUPS and BANKS count a key, and
STATUS epoch fault is set for it, at most 38 cycles after the key's
acceptance.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

Every AXI output of the block is driven by a flop, and no AXI input reaches
past the register window's own registers. Each of the AW, W and AR channels
has a two-entry input buffer, and each of the B and R channels a two-entry
response buffer. ``awready``, ``wready`` and ``arready`` are high while their
buffer has a free entry. An entry frees its place at the end of the cycle in
which its transfer executes. The channels are independent, so an address may
be taken before, with or after its data.

A write is accepted in the cycle in which the later of its AW and W
handshakes is taken. Writes execute in the order in which they are accepted,
at most one per cycle. A write executes in the first cycle that is later than
its acceptance and than the previous write's execute cycle, and at whose start
fewer than two write responses wait. It takes effect at the end of that cycle,
and its ``bvalid`` rises in the next cycle, or once every earlier response has
been taken.

A read is accepted with its AR handshake and executes by the same rule, with
read responses in place of write responses. A read returns the registers as
they are at the start of its execute cycle, so it does not see a write that
executes in the same cycle. Its ``rvalid``, ``rdata`` and ``rresp`` follow in
the next cycle, or once every earlier response has been taken.

Reads and writes are ordered only by their responses. A read accepted after
you have received a write's response always sees that write, but a read
accepted earlier can execute before a write that waits for a response place.
FIFO_FREE and ENGINE busy count only writes that have executed, so count every
CMD or DATA write whose response you have not yet received as a used FIFO
place and a pending command.

With ``bready`` and ``rready`` high, nothing waits, so:

* one write and one read per cycle are sustained, each answered two cycles
  after it is accepted,
* a read of a register accepted in the same cycle as a write of that register
  returns the value from before the write, and a read accepted in any later
  cycle returns the value after it,
* a read accepted once the write's ``bvalid`` has been seen always returns the
  value after the write, also under backpressure.

Every ready is low in reset and until ENGINE init done is set. They rise in
the cycle after init done, together with ``key_ready_o``. A reset empties the
input and response buffers, and a transfer taken before the reset gets no
response.

.. list-table:: Responses
   :header-rows: 1

   * - Access
     - Response
     - Effect
   * - Read or write of a mapped register as allowed
     - OKAY
     - As described
   * - Read of CMD or DATA k
     - OKAY
     - Data zero
   * - Write to a read-only register
     - SLVERR
     - None
   * - Read or write of an unmapped or unaligned address (including DATA k
       and READBACK k with k over 32)
     - SLVERR
     - None, read data zero
   * - Write to CMD or DATA k that executes while FIFO_FREE is zero
     - SLVERR
     - Dropped, STATUS overflow set

A CMD or DATA write is dropped when the command FIFO is full at the start of
its execute cycle, which is when FIFO_FREE, read in that cycle, is zero. An
entry that the engine takes from the FIFO in the same cycle frees its place
only from the next cycle on. A STATUS write that clears a command error
empties the FIFO at the end of its execute cycle, so a CMD or DATA write
accepted in any later cycle is kept, in order. It is still discarded if a
command error bit was set again in the clear's execute cycle.

Commands
--------

The command FIFO is 64 entries deep and the engine executes its entries
strictly in order. Each DATA k write pushes one entry, and so does each CMD
write. Commands are accepted into the FIFO whatever the STATUS register holds.

.. list-table:: CMD register layout
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 2:0
     - opcode
     - 1 WRITE, 2 READ, 3 FLIP. Every other value is invalid
   * - 3
     - clear
     - With READ of ``COUNTER`` only: clear the counter after reading it. Set
       with any other command, FLIP included, it makes the command invalid
   * - 8:4
     - table
     - Table code (below). Ignored by FLIP
   * - 15:9
     - reserved
     - Ignored
   * - 31:16
     - index
     - Entry index. Ignored by FLIP

.. list-table:: Command effects
   :header-rows: 1

   * - Command
     - Effect
     - Slot
   * - DATA k, value
     - Stage 32 bits at word k of the 1,056-bit staging buffer
     - no
   * - WRITE table, index
     - Write the staging buffer's low bits into the table entry
     - one
   * - READ table, index, clear
     - Copy the entry into READBACK, zero-extended, and set read-back valid
       if no READ was pushed after it
     - one
   * - FLIP
     - Make the next epoch current, wait for the drain, run the retire copy
     - no

A table image occupies DATA words 0 to ceil(bits / 32) - 1, with image bit i
in bit i mod 32 of word i / 32. The staging buffer keeps its contents after a
WRITE, so only the words that change need to be written again. It is cleared
by reset and by a STATUS write that clears a command error.

A WRITE, READ or FLIP stays at the head of the FIFO until it can start, and
a WRITE or READ copies the staging buffer in the cycle it leaves the FIFO. No
command waits anywhere else, so a command error discards every command that
has not started. The copy of a double-buffered table that a WRITE changes is
the next epoch at the time of its slot, which is always the epoch the host
intended, because FLIP waits for every slot.

A slot is one cycle in which no key is accepted. The engine asks for a slot
when it starts a WRITE or READ, and the slot follows one cycle later. A WRITE
or READ accepted in cycle c, with the FIFO empty, the engine idle and no slot
held, has its slot in cycle c + 5. It executes and enters the FIFO in
cycle c + 1, reaches the FIFO's head register in cycle c + 3 and starts in
the engine in that cycle. The slot request is registered, and the front end
plans ``key_ready_o`` one cycle ahead, so the slot falls in cycle c + 5. The
write or read happens as the slot passes the table inside the pipeline, so it
takes effect exactly between the key accepted before the slot and the key
accepted after it. The engine holds the slot's target and data for 44 cycles,
and takes no other WRITE, READ or FLIP before that. DATA entries behind a
WRITE are staged meanwhile, so one 32-word trie write every 64 cycles is
sustained while you push one AXI write per cycle.

Tables
~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Table
     - Index
     - Image bits
     - READ returns
   * - 0
     - CLASS
     - 0 to 15
     - 53
     - Next-epoch copy
   * - 1
     - DEFAULT_MASK
     - 0
     - 16
     - Next-epoch copy
   * - 2
     - SRC_RANGE
     - 0 to 7
     - 32
     - Next-epoch copy
   * - 3
     - DST_RANGE
     - 0 to 7
     - 32
     - Next-epoch copy
   * - 4
     - DEFAULT_ACTION
     - 0
     - 64
     - Next-epoch copy
   * - 5
     - SRC_ROOT
     - 0
     - 1,040
     - Next-epoch copy
   * - 6
     - DST_ROOT
     - 0
     - 1,040
     - Next-epoch copy
   * - 7
     - SRC_TRIE
     - stage * 1024 + word, stage 1 to 15, word below ``TrieWords``
     - 1,024
     - The word
   * - 8
     - DST_TRIE
     - as SRC_TRIE
     - 1,024
     - The word
   * - 9
     - SRC_RESULT
     - below ``TrieResults``
     - 52
     - The entry
   * - 10
     - DST_RESULT
     - below ``TrieResults``
     - 52
     - The entry
   * - 11
     - RULE
     - 0 to 2047
     - 241
     - READ is invalid
   * - 12
     - RULE_VALID
     - 0 to 2047
     - 1
     - Bit 0 valid in epoch 0, bit 1 valid in epoch 1
   * - 13
     - ACTION
     - 0 to 2047
     - 64
     - The action
   * - 14
     - COUNTER
     - 0 to 2047
     - READ only
     - The 64-bit packet count

A trie index has bits 15:14 zero, the stage in bits 13:10 and the word in bits
9:0.

Class entry and default mask
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: CLASS image (53 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - valid
     - 52
     - Entry in use
   * - bank_mask
     - 51:36
     - Banks enabled for keys of this class, bit b for bank b
   * - next_hdr_care
     - 35:28
     - Cared next-header bits
   * - next_hdr_value
     - 27:20
     - Next-header value
   * - vrf_care
     - 19:10
     - Cared VRF bits
   * - vrf_value
     - 9:0
     - VRF value

An entry matches when it is valid and every cared bit equals the key's. The
DEFAULT_MASK image is the 16-bit mask used when no entry matches. Reset clears
every class entry and sets both default masks to all ones.

Ranges and default action
~~~~~~~~~~~~~~~~~~~~~~~~~

A range image holds ``lo`` in bits 15:0 and ``hi`` in bits 31:16. Reset sets
every range to ``lo = hi = 0``, so range i matches only port 0 until you write
it. The DEFAULT_ACTION image is the 64-bit action of a miss, zero after reset.

Rule
~~~~

.. list-table:: RULE image (241 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - valid
     - 240
     - Valid in the next epoch
   * - label care, source
     - 239:220
     - Cared source label bits, next-epoch half
   * - label care, destination
     - 219:200
     - Cared destination label bits, next-epoch half
   * - label value, source
     - 199:180
     - Source label, next-epoch half
   * - label value, destination
     - 179:160
     - Destination label, next-epoch half
   * - care
     - 159:80
     - Cared rule-field bits, laid out as search key bits 79:0
   * - value
     - 79:0
     - Rule-field values, laid out as search key bits 79:0

A RULE write replaces the shared value and care, the next epoch's label half
and the next epoch's valid bit. It leaves the current epoch's label half and
valid bit as they are. A RULE_VALID write replaces only the next epoch's valid
bit with image bit 0. Rule value and care cannot be read back. Reset clears
every valid bit. The other rule fields are not reset.

Trie structure
~~~~~~~~~~~~~~

Each direction has its own trie: a root per epoch in flops (stage 0), 15
stages of ``TrieWords`` words of 1,024 bits, and a result table of
``TrieResults`` entries. A word is a bitmap node or a leaf word of four leaf
records. Positions in an address count from bit 127 (position 0) down, and
address byte d holds positions 8d to 8d+7.

A key's walk starts at the root of its epoch. A root whose valid bit is clear
is an empty table: the key gets length 0 and no fault. A bitmap node of depth d
and skip s first compares address bytes d-s to d-1 with its skip bytes. A
mismatch ends the walk with the best match so far and is not a fault. The root
is a bitmap node too, and its depth and skip are used in the same way. The node
then uses address byte d (value b):

* Internal match. For j = 1 to 8, let v be the top j bits of b. If internal
  bit 2^j - 2 + v is set, the prefix of length 8d + j matches. The largest
  such j is the node's match, and any match replaces the walk's best match so
  far. Its result index is ``result_base[i / 64]`` plus the number of set
  internal bits from 64 * (i / 64) to i - 1, where i is the internal bit.
* External. If external bit b is clear, the walk ends. Otherwise chunk
  c = b / 64 names the stage of the child (greater than the current stage) and
  its kind, and the child's index is ``base`` plus the number of set external
  bits from 64c to b - 1. For a node chunk the index is a word of that stage.
  For a leaf chunk it is a leaf record index r, in word r / 4 as record
  r mod 4.
* A depth-15 node has no children. A chunk's stage must be greater than the
  stage that holds the node, and a result base of a 64-bit group with no set
  internal bit is never used.

A leaf record of length L (9 to 128) matches when address positions 8 to L - 1
equal its ``bits`` field (``bits`` holds address bits 119:0). A match replaces
the best match so far. The walk ends at a leaf record whether or not it
matches.

A prefix of length 8d + j with j from 1 to 8 is stored in the internal bitmap
of the node of depth d on its path. So a /8 is in the root (depth 0), a /64 in
a depth-7 node and a /128 in a depth-15 node. The /0 prefix is the root's
``zero_valid`` flag with its result index ``zero_result``.

When the walk ends, the result entry of the best match is read. Its half for
the key's epoch gives the label and length. With no match the label and length
are zero.

Stages between a node and its children's stage are skipped. A key reads only
the stages its walk reaches, and its latency never changes.

Epoch faults. A node or leaf record whose valid bit for the key's epoch is
clear, or a word of the wrong kind for its chunk, ends the walk and keeps the
best match found before it. A result entry whose valid bit for the key's epoch
is clear gives length 0. Either case sets STATUS epoch fault. An empty root is
not a fault.

The host must not write the following images. The block gives a fixed outcome
for each, but sets no fault bit, so a test must not rely on them:

* A skip byte that lies above address byte 0 (skip greater than depth) is
  compared with zero.
* A skip of 9 to 15 is taken as 8.
* A chunk whose stage is not greater than the node's stage ends the walk with
  the best match so far.
* A leaf record of length 0 to 8 cares for no address bit, so it matches every
  key that reaches it. A length over 128 cares for all 120 bits.

.. list-table:: Bitmap node word (1,024 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - word_kind
     - 1023
     - 0 for a bitmap node
   * - reserved
     - 1022:1020
     - Write zero
   * - valid
     - 1019:1018
     - Bit 1018 valid in epoch 0, bit 1019 valid in epoch 1
   * - depth
     - 1017:1014
     - Address byte the node consumes, 0 to 15
   * - skip
     - 1013:1010
     - Bytes compared before byte ``depth``, 0 to 8
   * - skip_bytes
     - 1009:946
     - Bits 8i+953:8i+946 hold address byte depth-1-i, for i below skip
   * - chunk[3] to chunk[0]
     - 945:878
     - chunk[c] at bits 17c+894:17c+878. In each chunk: stage in bits 16:13,
       kind in bit 12 (0 node, 1 leaf), base in bits 11:0
   * - result_base[7] to result_base[0]
     - 877:766
     - result_base[k] at bits 14k+779:14k+766
   * - external
     - 765:510
     - Bit 510 + b for child byte value b
   * - internal
     - 509:0
     - Bit 2^j - 2 + v for relative length j and value v

.. list-table:: Leaf word (1,024 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - word_kind
     - 1023
     - 1 for a leaf word
   * - reserved
     - 1022:576
     - Write zero
   * - record[i]
     - 144i+143:144i
     - Leaf record i, i = 0 to 3

.. list-table:: Leaf record (144 bits, relative to its base)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - valid
     - 143:142
     - Bit 142 valid in epoch 0, bit 143 valid in epoch 1
   * - length
     - 141:134
     - Prefix length, 9 to 128
   * - result
     - 133:120
     - Result index
   * - bits
     - 119:0
     - Address bits 119:0 of the prefix, zero past its length

.. list-table:: Root image (1,040 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - valid
     - 1039
     - The trie holds at least one prefix in this epoch
   * - zero_valid
     - 1038
     - The /0 prefix is referenced
   * - zero_result
     - 1037:1024
     - Result index of /0
   * - node
     - 1023:0
     - A bitmap node word. Its word_kind and valid fields are ignored

Reset clears both roots of each trie.

.. list-table:: Trie result entry (52 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - valid
     - 51:50
     - Bit 50 valid in epoch 0, bit 51 valid in epoch 1
   * - length, epoch 1
     - 49:45
     - Label length 0 to 20
   * - label, epoch 1
     - 44:25
     - Label, most significant bit aligned
   * - length, epoch 0
     - 24:20
     - Label length
   * - label, epoch 0
     - 19:0
     - Label

Trie words, leaf records and result entries are in SRAM and are not reset.
They cannot be reached until a root is written.

Capacity
~~~~~~~~

Each direction holds 8,192 referenced prefixes in 15 x 1,024 words and 16,384
result entries. A referenced prefix is any prefix stored in the trie, whether
or not a valid rule uses it at the moment, so the figure does not depend on the
number of rules. A prefix set fits when its nodes and leaf words can be placed
with every child in a later stage than its parent and every chunk's children
contiguous in one stage. Leaf records replace single-prefix subtrees, and skip
bytes let one node replace a chain of single-child nodes. The test suite loads
four 8,192-prefix shapes: clustered prefixes, one /128 host in each of 8,192
/64s, 8,192 random hosts in 32 /64s, and the hosts ::1 and ::2 in each of 4,096
/64s. The words each shape needs are printed by ``make test`` (host model
test) and listed in the README.

Counters
--------

Each rule has a 64-bit packet counter that counts the keys the rule wins.
Counters read as zero after reset without any host action. A READ of
``COUNTER`` runs in its slot like a key: it counts every key accepted before
the slot and none accepted after it. With clear set, the counter restarts from
zero for the keys behind the slot. Each READ overwrites the READBACK registers
when its slot passes the table, so READs may follow each other back to back
when you do not need their data (clearing counters, for example). To use the
data, wait for the READ's write response, then for read-back valid, before
you read READBACK 0 (low half) and READBACK 1 (high half). Push the next READ
only after the data of those READBACK reads has returned.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
     - STATUS
   * - CMD or DATA write while the FIFO is full
     - Dropped, SLVERR
     - overflow
   * - Invalid opcode, WRITE or READ with a table code over 14 or a table
       absent from this build, READ of RULE, WRITE of COUNTER, clear on
       anything but READ of COUNTER
     - Discarded, no slot
     - invalid command
   * - Index out of range for the table (invalid is checked first)
     - Discarded, no slot
     - range
   * - Any FIFO entry taken while a command error bit is set (DATA and FLIP
       included)
     - Discarded, no slot
     - discarded
   * - A key's walk reaches an entry not valid in its epoch
     - The walk keeps its best match so far
     - epoch fault
   * - Unmapped AXI address, or write to a read-only register
     - No effect, SLVERR, read data zero
     - none

A command error halts the engine. The writes already executed have changed only
what the next epoch sees, so no key is affected.

Recovery from a command error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

#. Wait for the response of every write you have issued.
#. Wait until ENGINE busy is clear. A FLIP that was taken before the error
   completes its drain and retire copy, and the entries behind it are
   discarded.
#. Read ENGINE epoch. Read it only while the engine is idle.
#. Write STATUS with the set error bits. This empties the FIFO and the
   staging buffer. Clearing earlier is also safe, because of this flush, but
   the epoch must still be read once the engine is idle.
#. Read STATUS again. If a command error bit is still set, because the
   engine discarded an entry in the cycle of the clear, go back to the
   second step.
#. If the epoch is the one you started the update in, send the whole update
   again. If the epoch has moved on, the FLIP ran. Send only the retire
   writes, which must always be safe to repeat.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A key and a slot that writes a node, leaf word, result, rule, class
       entry, range or action the key uses
     - Keys accepted before the slot see the old content, keys after it the
       new content. No key uses the table in the slot's cycle
   * - A counter READ and keys on the same rule
     - The value counts the keys accepted before the slot. With clear, the
       keys after the slot count from zero
   * - Two commands on one entry
     - Executed in FIFO order
   * - FLIP behind WRITE or READ commands whose slots are in the pipeline
     - The FLIP waits until every earlier slot has passed its table
   * - A key accepted in the cycle of the flip
     - Takes the old epoch
   * - Commands behind a command error
     - Discarded until STATUS is cleared, and the clearing write empties the
       FIFO
   * - STATUS write-one-to-clear and a hardware set of the same bit in one
       cycle
     - The bit stays set
   * - AXI read and write of one register executed in one cycle (accepted
       in one cycle while nothing waits)
     - The read returns the value from before the write. A read executed in
       any later cycle returns the value after it
   * - AXI write to CMD or DATA k and the engine taking an entry from a full
       FIFO in one cycle
     - The write is dropped with SLVERR and overflow
   * - STATUS write that clears a command error, and CMD or DATA writes
       executed in the next cycles
     - The FIFO is emptied first, and the later writes are kept, in order
   * - READ pushed and an earlier READ's data captured in one cycle
     - Read-back valid is clear
   * - Result handshake and key handshake in one cycle
     - Both are taken. The returned credit can be used from the next cycle

Drain bound
~~~~~~~~~~~

Once the sink stays ready, a FLIP's drain ends within 44 + 64 + 1 cycles,
counted from the first cycle in which the sink is ready again (or from the
FLIP, when the sink never stalled).
Under a stalled sink the drain waits, and the FLIP completes once the sink
resumes. The pipeline model checks both (Update protocol models, section
Pipeline model).

Reset
-----

The block has one clock domain. While ``rst_ni`` is low, ``key_ready_o``,
``result_valid_o`` and every AXI ready and valid output are low. Reset clears
the epoch to 0, every valid bit, both roots of each trie, the class, mask and
range tables, the default actions, the credits, the in-flight counts, the
command FIFO, the staging buffer, the engine, the read-back registers and the
STATUS, IRQ_ENABLE, LOOKUPS and BANKS registers. Keys, results and commands in
flight are lost. The result fields, ``bresp``, ``rdata`` and ``rresp`` are
undefined while their valid output is low, also after reset.

Cycle 0 is the cycle that ends with the first rising edge of ``clk_i`` at
which ``rst_ni`` is high. After reset the block clears the counters (one entry
per cycle) and then sets ENGINE init done. From the next cycle on it accepts
keys and AXI transfers. The first keys miss with the default action zero and
set no status bit.
