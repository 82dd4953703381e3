Route lookup interface specification
====================================

The route lookup finds the longest route of a key's VRF that matches its IPv6
destination address and returns the route's next hop. It takes one key per
clock at 450 MHz, and each result leaves exactly 32 cycles after its key was
accepted when the result queue is empty. The routes are held in a tree of
buckets over four levels of one-port SRAM, large enough for full Internet
tables beside many small VRFs. You change routes through an AXI4-Lite register
window while keys flow. Each table write or read takes one cycle from the key
stream, and every key sees the tables as they stood when it was accepted.

A bucket is one wide SRAM word that holds a pivot length and a short sorted
list of entries. Each entry is a prefix, stored as at most 64 bits below the
bucket's pivot, with a payload. A key reads at most one bucket at each level,
compares its address with every entry of the bucket and follows the first
match. At levels 1 to 3 the match names a bucket of the next level, and at the
route level it gives the next hop. Host software builds and changes the tree.
The block stores and matches what it is given, and it checks the form of every
bucket that it is asked to write.

The block stands alone. It shares no port, register or state with the ACL
classifier.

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
     - 154
     - Key (``cay_route_key_t``)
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
     - 42
     - Result (``cay_route_result_t``)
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

Key and result
--------------

Packed structures list their fields from the most significant bit down.
Address bit j counts from the most significant bit of the address, so address
bit 0 is ``addr[127]`` and address bit j is ``addr[127-j]``. A prefix of length
L covers the addresses whose bits 0 to L-1 equal its own.

.. list-table:: Key ``cay_route_key_t`` (154 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - ``tag``
     - 153:138
     - Opaque, returned with the result
   * - ``vrf``
     - 137:128
     - VRF, 0 to 1023
   * - ``addr``
     - 127:0
     - Destination address

.. list-table:: Result ``cay_route_result_t`` (42 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - ``tag``
     - 41:26
     - The key's tag
   * - ``status``
     - 25:24
     - Outcome of the lookup (below)
   * - ``next_hop``
     - 23:8
     - Payload of the matching route entry, zero unless HIT
   * - ``length``
     - 7:0
     - Length of the matching route, 0 to 128, zero unless HIT

.. list-table:: Result status
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - HIT
     - A route matched
   * - 1
     - NO_ROUTE
     - The key's VRF is valid but no route matches its address
   * - 2
     - NO_VRF
     - The key's VRF table entry is not valid
   * - 3
     - ERROR
     - A parity error in the VRF entry or a bucket that the walk read

Handshakes and latency
~~~~~~~~~~~~~~~~~~~~~~

Both streams are valid/ready. A key is accepted in a cycle in which
``key_valid_i`` and ``key_ready_o`` are both high. ``key_valid_i`` may fall
without a handshake. ``result_o`` is held stable while ``result_valid_o`` is
high and ``result_ready_i`` is low, and it is undefined while
``result_valid_o`` is low.

A key accepted in cycle 0 has its result on ``result_o``, with
``result_valid_o`` high, in cycle 32 when the result queue holds no earlier
result. With ``result_ready_i`` high in every cycle this holds for every key.
The pipeline never stalls. A stalled sink fills the 64-place result queue, and
results then wait in the queue. A result that waited is shown in the cycle
after the handshake of the result ahead of it, so ``result_valid_o`` is high
in exactly the cycles in which the oldest key not yet answered was accepted
32 or more cycles earlier. Results always leave in key order, none lost or
duplicated.

``key_ready_o`` is low in these cycles:

* in reset and after it, until the VRF table has been cleared (see Reset),
* in a slot, which is exactly one cycle for each WRITE_BUCKET, WRITE_VRF,
  READ_BUCKET and READ_VRF command that the engine executes,
* when no place in the result queue is left for another key.

The block holds one credit for each of the 64 result queue places. It takes a
credit for every key it accepts (slot markers need none) and gets it back in
the cycle after a result handshake, so no more than 64 keys are ever accepted
and not yet taken at the result port.
The cycle in which ``key_ready_o`` falls for lack of a place is left to the
design, and a test must not depend on it. With the sink always ready,
``key_ready_o`` never falls for this reason, so after init done it is high in
every cycle that is not a slot. With keys offered in every cycle and one slot
command every 64 cycles, the block then accepts 63 keys in 64 cycles.

Lookup
------

VRF table
~~~~~~~~~

The VRF table has 1,024 entries, one for each VRF. An entry names the level
and the bucket where the walks of its VRF start.

.. list-table:: VRF entry (19 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - parity
     - 18
     - Even parity over the entry, so the XOR of all 19 bits is 0
   * - index
     - 17:3
     - Bucket index of the start bucket
   * - level
     - 2:1
     - Level code of the start bucket
   * - valid
     - 0
     - The VRF is in use

.. list-table:: Level codes
   :header-rows: 1

   * - Code
     - Level
     - Buckets
     - Word bits
     - Entries per bucket
   * - 0
     - Level 1
     - 64
     - 4,096
     - 46
   * - 1
     - Level 2
     - 256
     - 4,096
     - 46
   * - 2
     - Level 3
     - 1,024
     - 4,096
     - 46
   * - 3
     - Route level
     - 20,480
     - 2,048
     - 23

Levels 1 to 3 are the upper levels. A bucket index at a level runs from 0 to
the level's bucket count minus one.

Bucket words
~~~~~~~~~~~~

A bucket word of W bits holds N entries, the pivot length P and G = W / 128
parity bits. Entry 0 is the first in the search order.

.. list-table:: Bucket word
   :header-rows: 1

   * - Field
     - Upper level (W = 4,096, N = 46)
     - Route level (W = 2,048, N = 23)
   * - entry e
     - 88e+87:88e, e = 0 to 45
     - 88e+87:88e, e = 0 to 22
   * - pivot length P
     - 4055:4048
     - 2031:2024
   * - reserved, stored as 0
     - 4063:4056
     - none
   * - parity bit g
     - 4064+g, g = 0 to 31
     - 2032+g, g = 0 to 15

.. list-table:: Entry (88 bits, relative to its base)
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - length
     - 87:80
     - Prefix length L, 0 to 128. 255 marks an empty entry
   * - suffix
     - 79:16
     - Address bits P to P+63 of the prefix. Bit 79 holds address bit P
   * - payload
     - 15:0
     - Bucket index at the next level (upper levels) or next hop (route
       level)

Parity bit g covers word bits 128g+127 to 128g, and the last group stops below
the parity bits. At an upper level group 31 covers bits 4063 to 3968, and at
the route level group 15 covers bits 2031 to 1920. Parity is even, so the XOR
of the covered bits and parity bit g is 0. The engine computes the parity bits
and writes the reserved bits as 0, whatever you staged in those places.

As an example, the route 2001:db8:1::/48 in a bucket with P = 32 has L = 48
and suffix 0x0001_0000_0000_0000. Address bits 32 to 47 of the prefix are
0x0001, and the suffix bits past L are ignored (zero here).

Match rule and walk
~~~~~~~~~~~~~~~~~~~

An entry of length L in a bucket of pivot P matches a key as follows:

* L = 255 never matches.
* L <= P matches every key that reads the bucket.
* P < L matches when address bits P to L-1 of the key equal the first L-P
  suffix bits, that is ``addr[127-P-i] == suffix[63-i]`` for i = 0 to L-P-1.

The first matching entry, the one with the lowest e, wins. Entries are kept in
order of non-increasing length (see Form check), so the first match is the
longest.

A key's walk runs as follows:

#. The key reads the VRF table entry of its VRF. A parity error ends the walk
   with ERROR. An entry that is not valid ends it with NO_VRF.
#. The walk starts at the entry's level and bucket. Levels above the start
   level are passed over, and the key reads nothing in them.
#. At each level from the start level down, the key reads one bucket. A parity
   error in any group of the word ends the walk with ERROR. Otherwise the key
   takes the first matching entry.
#. At an upper level, the matching entry's payload bits 14:0 give the bucket
   that the key reads at the next level. A bucket with no matching entry ends
   the walk with NO_ROUTE, which a bucket that passed the form check cannot
   give.
#. At the route level, the first match gives HIT, with the entry's payload
   as ``next_hop`` and its L as ``length``. No match gives NO_ROUTE.

An entry with L <= P at the route level is a default route. It keeps its own
length, so a key that matches it returns that length, which may be shorter
than P.

Stored lengths of 129 to 254 cannot be written through the engine. If a bucket
memory is corrupted to hold one, the outcome is undefined, but the block does
not hang and every key still gets a result.

Tree rules
~~~~~~~~~~

The hardware checks the form of each bucket (see Form check) but not the
shape of the tree. A VRF's tree returns the longest matching route for every
address only when you keep these rules in every bucket that a VRF entry can
reach:

* The start bucket of every VRF has P = 0, because every key of the VRF reads
  it and the bits of a pivot are never compared.
* Every upper-level bucket holds, as its last valid entry, an entry with
  L = P whose payload is a bucket of the next level with the same pivot, its
  own default child.
* Every bucket below its VRF's start level is the payload of exactly one entry
  in the whole table. No two entries share a child, in one VRF or across VRFs.
* The pivot of every bucket below the start level is an entry of the VRF's
  bucket one level up whose pivot is the longest at that level that covers
  it. The entry's length is the child's pivot length, and its bits are the
  child's pivot bits.
* Every route sits in the route-level bucket whose pivot is the longest
  route-level pivot of the VRF that covers it.
* Every route-level bucket holds its default route when one exists. That is
  the longest route of the VRF of length P or less that covers the pivot,
  with the route's own length and next hop.
* No entry can be longer than P + 64 (see Form check), so a route longer than
  P + 64 needs a route-level pivot of its own, of length L - 64 or longer.
* A VRF that starts at the route level has a start bucket with P = 0, so it
  can hold only routes of /64 or shorter, and at most 23 entries. A VRF that
  needs longer routes or more entries must start at an upper level.

With these rules, the first match at each level leads to the next level's
bucket with the longest pivot that covers the key, and that route-level bucket
holds the key's longest matching route, as an entry or as its default route.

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
     - 0x43415952
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00000100
     - Version
   * - 0x008
     - ENGINE
     - RO
     - 0x00000002 once ready
     - Bit 0 busy, bit 1 init done, bit 2 read-back valid
   * - 0x00C
     - STATUS
     - RW1C
     - 0
     - Bit 0 overflow, bit 1 invalid command, bit 2 range, bit 3 invalid
       bucket, bit 4 discarded, bit 5 parity
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - Bits 5:0 enable the STATUS bits of the same position
   * - 0x014
     - FIFO_FREE
     - RO
     - 64
     - Free places in the command FIFO (0 to 64)
   * - 0x018
     - CMD
     - WO
     -
     - Push a command (layout below). Reads as zero
   * - 0x01C
     - LOOKUPS
     - RO
     - 0
     - Keys looked up since reset, every status included, wraps at 2^32
   * - 0x020
     - PARITY_COUNT
     - RO
     - 0
     - Keys whose walk ended with ERROR since reset, wraps at 2^32
   * - 0x024
     - PARITY_WHERE
     - RO
     - 0
     - Location of the first parity error since the parity bit was last
       clear, with the bucket index (or VRF) in bits 14:0 and the table in
       bits 18:16
   * - 0x200 + 4k
     - DATA k
     - WO
     -
     - Push DATA k, k = 0 to 127. Reads as zero
   * - 0x400 + 4k
     - READBACK k
     - RO
     - undefined
     - Word k of the read-back register, k = 0 to 127

ENGINE bits:

* busy is high while the command FIFO holds an entry, or the engine executes a
  command or has a slot command in flight. A read of ENGINE accepted after you
  have received a command's write response returns busy clear only once that
  command has taken effect.
* init done rises once the VRF table has been cleared after reset and stays
  high.
* read-back valid is cleared by every CMD write with the READ_BUCKET or
  READ_VRF opcode, also one that is dropped because the FIFO is full, and set
  when a READ's data has been captured into READBACK. When both happen in one
  cycle, it is cleared. A READ that is discarded after a command error never
  sets it, so wait for read-back valid or any command error bit.

STATUS bits are sticky and write-one-to-clear. A hardware set wins over a
clear in the same cycle. Bits 4:0 are command errors. While any of them is
set, the engine discards every entry it takes from the FIFO. A write to STATUS
that clears a command error, that is a write whose bits 4:0 have a one where
STATUS holds a one at the start of its execute cycle, also empties the command
FIFO and the DATA staging buffer in that cycle. A write of ones to command
error bits that are clear flushes nothing, so you can clear every bit with
0x3F while an update is queued. ``irq_o`` is high while ``STATUS &
IRQ_ENABLE`` is nonzero, and it may follow a change of either register one
cycle late.

The PARITY_WHERE table field uses the codes 0 to 3 for levels 1, 2, 3 and the
route level (as the level codes) and 4 for the VRF table. For a VRF table
error the index field holds the VRF.

LOOKUPS counts a key, and PARITY_COUNT a key with status ERROR, when the key's
result enters the result queue. Compare them with your own count once the last
result has been taken.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

Every AXI output of the block is driven by a flop, and no AXI input reaches
past the register window's own registers. Each of the AW, W and AR channels
has a two-entry input buffer, and each of the B and R channels a two-entry
response buffer. ``awready``, ``wready`` and ``arready`` are high while their
buffer has a free entry. An entry frees its place at the end of the cycle in
which its transfer executes. The channels are independent, so an address may
be taken before, with or after its data.

A write is accepted in the cycle in which the later of its AW and W handshakes
is taken. Writes execute in the order in which they are accepted, at most one
per cycle. A write executes in the first cycle that is later than its
acceptance and than the previous write's execute cycle, and at whose start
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

With ``bready`` and ``rready`` high, nothing waits, so one write and one read
per cycle are sustained, each answered two cycles after it is accepted.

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
   * - Read or write of an unmapped or unaligned address
     - SLVERR
     - None, read data zero
   * - Write to CMD or DATA k that executes while FIFO_FREE is zero
     - SLVERR
     - Dropped, STATUS overflow set

A CMD or DATA write is dropped when the command FIFO is full at the start of
its execute cycle. An entry that the engine takes from the FIFO in the same
cycle frees its place only from the next cycle on.

Commands
--------

The command FIFO is 64 entries deep, and the engine executes its entries
strictly in order. Each DATA k write pushes one entry, and so does each CMD
write. Commands are accepted into the FIFO whatever the STATUS register holds.

.. list-table:: CMD register layout
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - opcode
     - 1 WRITE_BUCKET, 2 WRITE_VRF, 3 READ_BUCKET, 4 READ_VRF. Every other
       value is invalid
   * - 4
     - valid
     - WRITE_VRF: the valid bit of the entry
   * - 6:5
     - level
     - Level code. Bucket commands: the level written or read. WRITE_VRF:
       the start level
   * - 16:7
     - vrf
     - VRF commands: the VRF
   * - 31:17
     - index
     - Bucket commands: the bucket index. WRITE_VRF: the start bucket index

Fields that a command does not use are ignored.

.. list-table:: Command effects
   :header-rows: 1

   * - Command
     - Effect
     - Slot
   * - DATA k, value
     - Stage 32 bits at word k of the 4,096-bit staging buffer
     - no
   * - WRITE_BUCKET level, index
     - Check the staged image in the level's format, compute the parity bits
       and write it to the bucket
     - one
   * - WRITE_VRF vrf, valid, level, index
     - Write the entry {parity, index, level, 1} when valid is set, and the
       entry 0 (not valid, parity 0) when it is clear
     - one
   * - READ_BUCKET level, index
     - Copy the stored word, parity bits included, to READBACK and set
       read-back valid
     - one
   * - READ_VRF vrf
     - Copy the stored entry, parity included, to READBACK 0 bits 18:0 and
       set read-back valid
     - one

A bucket image occupies DATA words 0 to 127 at an upper level and 0 to 63 at
the route level, with image bit i in bit i mod 32 of word i / 32. For example
the pivot length of an upper-level image is in DATA 126 bits 23:16, and that
of a route-level image in DATA 63 bits 15:8. The engine ignores the staged
parity and reserved bits. The staging buffer keeps its contents after a
WRITE_BUCKET, so the same image can be written to another bucket by one
command, and only the words that change need to be written again. It is
cleared by reset and by a STATUS write that clears a command error.

After a READ_BUCKET of the route level, READBACK 64 to 127 read zero. After a
READ_VRF, READBACK 0 bits 31:19 and READBACK 1 to 127 read zero. The engine
does not check parity for a READ, so you get the word as stored.

Form check
~~~~~~~~~~

A WRITE_BUCKET writes its image only when all of these hold:

* P <= 128,
* every entry's L is 255 or at most 128,
* the valid entries (L other than 255) come first, then only empty ones,
* the valid entries are in order of non-increasing L,
* every valid L is at most P + 64.

At an upper level, in addition:

* every valid L is at least P,
* there is at least one valid entry, and the last valid one has L = P,
* every valid payload is below the next level's bucket count (256 for level 1,
  1,024 for level 2, 20,480 for level 3).

At the route level, the payload is any next hop, and L < P is allowed for the
default route. A route-level bucket may hold no valid entry. The suffix and
payload of an empty entry are not checked.

Slots
~~~~~

A slot is one cycle in which the block accepts no key and sends a slot marker
down the pipeline in place of a key. The marker carries the command's write or
read through the tables in key order, so it takes effect exactly between the
key accepted before the slot cycle and the key accepted after it, at every
table. The engine has one slot command in flight at a time. It starts the next
WRITE_BUCKET, WRITE_VRF, READ_BUCKET or READ_VRF only after the previous
marker has passed its table. DATA entries behind a slot command are staged
meanwhile, and they never change the image that the slot command writes.

The number of cycles from a command's CMD write to its slot cycle is left to
the design. With the sink always ready, the slot cycles are exactly the cycles
after init done in which ``key_ready_o`` is low.

The command path sets the rate of fresh bucket writes. A route-level bucket
takes 64 DATA writes and a WRITE_BUCKET, and an upper-level bucket 128 and one,
so at one AXI write per cycle a new route-level image can be written at most
every 65 cycles and a new upper-level image every 129 cycles. A staged image
written again, a VRF write and a read take one CMD write each.

Updates
-------

Every key walks the tables as they stood at its acceptance. It sees every
write whose slot cycle came before its acceptance, at every table that it
reads, and no write whose slot cycle came after it. A write replaces one whole
bucket word or VRF entry, so a key never sees part of a write. This is the
whole hitless rule. The block has no epochs, drain counts or fences.

A change that takes several writes is safe when the tables after every prefix
of its write sequence give each address the answer of either the old or the new
route set, and each address changes from the old answer to the new one at
exactly one write. The orders below keep that. A bucket that no VRF entry can
reach is free. Its contents do not matter, and the tree rules do not apply to
it until it is linked.

A bucket is free again once the write that removes its only reference has been
sent, and you can reuse it in the very next command. A key accepted before the
unlink reads the old bucket in an earlier cycle than any later write can reach
it, because every write travels behind it through the same pipeline.

Route insert into a bucket with room
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

#. Stage the new image of the route's bucket, with the route in its place in
   the length order, and rewrite the bucket in place with one WRITE_BUCKET.
   The bucket is live, but the write is one word and so atomic for keys. Keys
   accepted before its slot see the old bucket, and keys after it the new one.
#. If the new route is now the default route of route-level buckets below it,
   rewrite those as in `Short route above many buckets`_.

Split of a full bucket
~~~~~~~~~~~~~~~~~~~~~~

#. Choose the new pivot and build two new buckets. One has the new pivot, the
   routes that move to it and its default route. The other is a copy of the old
   bucket without those routes, with the new route where it belongs. Write both
   into free buckets. No key can reach them yet.
#. If the parent bucket, one level up, has room for the new pivot's entry,
   rewrite the parent in place with one write. It adds the entry for the new
   pivot and points the old bucket's entry to the copy. Keys accepted before
   this link walk the old buckets, which are unchanged, and keys after it walk
   the new ones.
#. If the parent is full, it splits too. Build its new buckets in free places
   in the same way, each upper-level bucket with its own default child, and go
   on up until a bucket has room. Write all new buckets bottom-up, then link
   them with one in-place write of the highest changed bucket. When the VRF's
   start bucket itself splits, build a new start bucket (P = 0) one level up
   and link with one WRITE_VRF that moves the start level up. A VRF that
   already starts at level 1 cannot grow this way, and you must reject the
   change.
#. Free the replaced buckets after the link write.

Because every write but the link goes to a free bucket, each address changes
its answer at the link write only.

Withdraw and merge
~~~~~~~~~~~~~~~~~~

#. Rewrite the route's bucket in place without the route, with one write. As
   for an insert, the write is atomic for keys.
#. If the route was the default route of route-level buckets below it, rewrite
   those with their new default route as in
   `Short route above many buckets`_.
#. To merge a bucket into the one that would take its addresses, write the
   merged bucket into a free bucket, then unlink with one in-place write of
   the parent (or the highest changed bucket), which drops the merged-away
   entry and points to the merged copy. No key reaches the copy before the
   unlink, and after it every key that reached either old bucket reaches the
   copy and gets the same answer.
#. Free the old buckets only after the unlink write. You can reuse them at
   once.

Next-hop change
~~~~~~~~~~~~~~~

Rewrite the route's bucket in place with one write. A route that is also the
default route of other route-level buckets is copied there with its next hop,
so rewrite each of those too, as in `Short route above many buckets`_.

Short route above many buckets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A short route can be the default route of many route-level buckets, all those
whose pivot it covers with no longer covering route. Inserting, withdrawing
or changing it changes each of their defaults.

#. Rewrite the route's own bucket with one write.
#. Rewrite each affected route-level bucket with its new default route, one
   write each, in any order.

Every key's walk ends in exactly one route-level bucket, so the addresses that
reach one route-level bucket are disjoint from those that reach any other.
Each write therefore changes the answer of its own set of addresses, once, and
the order only decides which addresses change first. Each bucket write takes
its full DATA image, so a short route over many buckets takes many command path
cycles (see Slots).

VRF created, replaced and removed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

#. Create: write the VRF's whole tree bottom-up into free buckets, then write
   its VRF entry valid. Keys accepted before that write get NO_VRF, and keys
   after it the new table.
#. Replace: write the new tree into free buckets, write the VRF entry once
   with the new start level and bucket, then free the old tree. Keys accepted
   before the VRF write get the old table's answers, and keys after it the new
   table's.
#. Remove: write the VRF entry with valid clear, then free the VRF's buckets.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A key and a slot that writes a bucket or VRF entry that the key reads,
       in the same or adjacent cycles at any table
     - Keys accepted before the slot cycle see the old word, keys accepted
       after it the new word. No key is accepted in the slot cycle, and no key
       sees part of a word
   * - A key and a slot write of a bucket that the key reads at a later level
     - The same. The marker runs ahead of every key accepted after it
   * - Two commands on one bucket or VRF entry
     - Executed in FIFO order. A READ behind a WRITE of the same place
       returns the new word
   * - DATA writes behind a WRITE_BUCKET
     - Staged for the next image. The WRITE_BUCKET writes the image staged
       before it
   * - A freed bucket rewritten by the next command
     - Keys accepted before the unlink see the old contents
   * - Commands behind a command error
     - Discarded until STATUS is cleared, and the clearing write empties the
       FIFO
   * - STATUS write-one-to-clear and a hardware set of the same bit in one
       cycle
     - The bit stays set
   * - Clear of STATUS parity and a key's parity error in one cycle
     - The bit stays set, and PARITY_WHERE holds the location of the new
       error
   * - AXI read and write of one register executed in one cycle
     - The read returns the value from before the write
   * - AXI write to CMD or DATA k and the engine taking an entry from a full
       FIFO in one cycle
     - The write is dropped with SLVERR and overflow
   * - STATUS write that clears a command error, and CMD or DATA writes
       executed in the next cycles
     - The FIFO is emptied first, and the later writes are kept, in order
   * - READ pushed and an earlier READ's data captured in one cycle
     - Read-back valid is clear
   * - Result handshake and key handshake in one cycle
     - Both are taken

Reading back
~~~~~~~~~~~~

Each READ overwrites the read-back register when its marker passes the table,
and READs complete in command order whatever tables they read. To use the data,
wait for the READ's write response, then for read-back valid, before you read
READBACK. Push a READ only after the previous READ's data has returned or a
command error bit is set, also when you do not use its data, and then wait
for its read-back valid.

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
   * - Opcode 0 or 5 to 15
     - Discarded, no slot
     - invalid command
   * - Bucket index at or above the level's bucket count, for a bucket
       command or a WRITE_VRF with valid set
     - Discarded, no slot
     - range
   * - WRITE_BUCKET whose staged image fails the form check
     - Discarded, no slot, nothing written
     - invalid bucket
   * - Any FIFO entry taken while a command error bit is set, DATA included
     - Discarded, no slot
     - discarded
   * - Parity error in the VRF entry or a bucket that a key reads
     - The key's walk ends with ERROR
     - parity
   * - Parity error in a word that a READ copies
     - Data returned as stored
     - none
   * - Unmapped or unaligned AXI address, or write to a read-only register
     - No effect, SLVERR, read data zero
     - none

While a command error bit is set, a command sets only the discarded bit.
Otherwise the engine checks the opcode, then the index range, then the form, so
a command sets one bit at most. A command error halts the engine, so that no
link write can follow a build write or a DATA word that was lost. A command
that the engine took from the FIFO before the error bit was set can still
complete.

The parity bit is set by a key whose walk ends with ERROR. PARITY_WHERE takes
the table and index of the failing read of the first such key while the bit is
clear, and of a key whose error meets the clear in one cycle. The parity bit
and PARITY_WHERE are set when the key's result enters the result queue, so the
first such key is the first in key order. To recover, find the bucket or VRF
entry from PARITY_WHERE, write it again, then clear the parity bit.

Recovery from a command error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

You cannot tell which commands of a change ran before the engine halted. Every
write of the orders above writes a fixed image, so sending the change again is
safe, and every prefix of it leaves each address with its old or new answer.

#. Wait for the response of every write you have issued.
#. Wait until ENGINE busy is clear.
#. Write STATUS with the set error bits. This empties the FIFO and the staging
   buffer.
#. Read STATUS again. If a command error bit is still set, because the engine
   discarded an entry in the cycle of the clear, go back to the second step.
#. Send again, in order and with all their DATA words, every change from the
   first one that you have not seen complete. A change is complete when you
   have its last write response and then read ENGINE busy clear with no
   command error bit set.

A resent change rewrites buckets with the images it wrote the first time. If a
later change that was cut off had already rewritten one of them in place, the
resend restores the older image until the later change is sent again. Confirm
each change before you push a later one that rewrites the same bucket in
place when every address must switch exactly once through a recovery.

Reset
-----

The block has one clock domain. While ``rst_ni`` is low, ``key_ready_o``,
``result_valid_o`` and every AXI ready and valid output are low. Reset clears
every control register, which includes the credits, the slot state, the command
FIFO, the staging buffer, the engine and the STATUS, IRQ_ENABLE, LOOKUPS,
PARITY_COUNT and PARITY_WHERE registers. Keys, results and commands in flight
are lost, and an AXI transfer taken before the reset gets no response.
``result_o``, ``bresp``, ``rdata`` and ``rresp`` are undefined while their
valid output is low.

After reset is released, the engine writes every VRF table entry to 0 (not
valid, even parity), one per cycle for 1,024 cycles, and then sets ENGINE init
done. ``key_ready_o`` and the AXI readies rise in the next cycle, about 1,030
cycles after the release. The first keys get NO_VRF.

The bucket memories are not cleared, and READBACK is undefined until a READ
has completed. No bucket can be reached until you write a VRF entry that links
it, so the contents and parity of unwritten buckets are harmless. Write every
bucket of a tree before you link it.

Capacity
--------

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
   * - VRF table
     - 1,024 VRFs
   * - Level 1
     - 64 buckets of 46 entries
   * - Level 2
     - 256 buckets of 46 entries
   * - Level 3
     - 1,024 buckets of 46 entries
   * - Route level
     - 20,480 buckets of 23 entries

The host places every bucket and rejects a change that it cannot place,
leaving the tables as they were. The default build loads each of these table
shapes, and every key's result then equals the reference model's answer:

.. list-table::
   :header-rows: 1

   * - Shape
     - Routes
   * - Public table: one VRF with the length mix below, routes clustered
       under allocations as in the public Internet table, and 1,023 VRFs of
       16 routes (random lengths /16 to /64), each in one route-level bucket
     - 262,144 + 16,368
   * - Data-centre hosts: 16 VRFs, each with 128 /64 subnets of 64 /128 hosts,
       and the subnet routes
     - 133,120
   * - Isolated hosts: 16,384 /128 routes, each in its own /64, one VRF
     - 16,384
   * - Nesting: one route of every length /0 to /128 on one address, with
       siblings at each length
     - 257

.. list-table:: Length mix of the public table
   :header-rows: 1

   * - Lengths
     - Share of routes (%)
   * - /48
     - 45
   * - /32
     - 11
   * - /40, /44
     - 8 each
   * - /36
     - 4
   * - /29, /46, /47
     - 3 each
   * - /42, /45
     - 2 each
   * - /28, /30 and /31 together
     - 2
   * - /33 to /35, /37 to /39, /41 and /43, /49 to /64 (each group together)
     - 2 each
   * - /65 to /128
     - 0.5
   * - Shorter than /28, ::/0 included
     - 0.5

The testbench's shape generator builds each shape from a seed, and its host
model places the buckets. With the seeds of the test list, the shapes use
these buckets (``make test``, tests ``route_capacity_public``,
``route_capacity_hosts``, ``route_capacity_isolated`` and
``route_capacity_nesting``). The counts move a little with the seed.

.. list-table::
   :header-rows: 1

   * - Shape
     - Level 1
     - Level 2
     - Level 3
     - Route level
   * - Public table
     - 1
     - 15
     - 457
     - 16,902
   * - Data-centre hosts
     - 0
     - 16
     - 255
     - 8,465
   * - Isolated hosts
     - 1
     - 16
     - 506
     - 16,890
   * - Nesting
     - 0
     - 1
     - 2
     - 12

In the public table the large VRF starts at level 1 and each small VRF at the
route level. Each data-centre VRF starts at level 2. Isolated hosts added one
at a time to the isolated-hosts shape are rejected at 19,921 routes, when all
20,480 route-level buckets are in use (``route_capacity_reject``).

Update protocol model
---------------------

The update protocol is model-checked in Murphi, at the smallest size at which a
key and a change collide. The model holds a walk that reads two levels, writes
that ride slot markers through it with one slot command in flight, and host
sequences for insert, split, withdraw, merge and bucket reuse. The model checks
that every key gets the old or the new route set's answer, that each address
switches once, that no slot register changes under its marker, and that nothing
deadlocks. Its sizes, what it leaves out and its counterexamples are given in
the route lookup section of Update protocol models.
