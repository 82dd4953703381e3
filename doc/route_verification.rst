Route lookup verification
=========================

The route lookup is checked against one transaction-level reference model, a
longest-prefix match over the raw routes of each VRF. The model never sees a
bucket, a pivot or a bucket index, so the host's tree building, the engine's
form check and parity, the slot markers and the four levels are all checked
end to end by the answers they give. Expected values come from the reference
model or from the testbench's own models, never from the design.

The testbenches are plain SystemVerilog under Verilator, with classes, queues
and tasks, run with assertions on and a fixed seed per test. Every test
starts from random initial state. ``dv/run_tests.py`` builds with
``--x-assign unique --x-initial unique`` and runs each test with
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, so every flop and
memory word starts from random bits that change with the seed. You run the
route and level unit tests with ``make test``, or alone with ``python3
dv/run_tests.py route_ level_unit`` (the route and route_macros builds). In
the last ``.ci/run`` on a clean clone all 62 of them passed.

Top-level testbench
-------------------

The top-level testbench ``cay_route_tb`` instantiates ``cay_route`` once. Its
models sit in ``dv/tb/cay_route_tb_pkg.sv`` and its tasks in the
``dv/tb/cay_route_tb_*.svh`` files that the top includes.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Model
     - File
     - Job
   * - Reference model
     - ``cay_route_tb_pkg.sv`` (``cay_route_ref``)
     - Raw routes per VRF and the longest match over them, with the answer
       after the change in flight
   * - Host model
     - ``cay_route_tb_pkg.sv`` (``cay_route_host``)
     - Raw routes, bucket trees, free lists and the write plan of each change
   * - Host sequences
     - ``cay_route_tb_host.svh``
     - Plans a change, sends it inside a change window and commits it to the
       reference
   * - AXI driver and command path
     - ``cay_route_tb_axi.svh``
     - AXI4-Lite master, FIFO room, DATA staging, slot commands and read-back
   * - Key source, result sink, scoreboard
     - ``cay_route_tb_traffic.svh``
     - Keys drawn from the route set, sink backpressure, and the checks below
   * - Shape generator and preload
     - ``cay_route_tb_shapes.svh``, ``cay_route_tb_preload.svh``
     - Capacity shapes from a seed, and their images written into the
       memories

Reference model
~~~~~~~~~~~~~~~

Each VRF's routes are held in one map keyed by the prefix length and the
masked prefix, with a count of routes per length. A lookup tries the lengths
from /128 down, skips the lengths that hold no route, and returns HIT with
the next hop and length of the first route found, or NO_ROUTE. A VRF that
holds no table gives NO_VRF. While a change is in flight the model also gives
the answer of the route set after it. For a change of a whole VRF that set is
a copy of the new table. For route edits on the full public table it applies
the change's announces and withdrawals on the fly, because a copy of a
262,144-route table per change costs more than the change.

Host model and write planner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host model keeps the raw routes of each VRF and builds its bucket tree
as the tree rules of the *Route lookup interface specification* require. It
inserts the routes into a path-compressed binary trie, splits each edge
longer than 64 bits, and places pivots bottom-up so that no bucket holds more
than its 46 or 23 entries and no entry lies more than 64 bits below its
pivot. The pivots then become buckets, each route-level bucket with its
default route and each upper-level bucket with its own default child. A
route set that would need a level above level 1 is rejected. Buckets are
taken from a shuffled free list per level, so trees are scattered over all
rows. The suffix bits past each entry's length, the fields of empty entries
and the parity and reserved bits of each image are filled with random bits,
so a design that compares or stores any of them gives wrong answers or a wrong
read-back.

The planner turns each change into an ordered write list with exactly one
link write. It compares the new tree with the old one and finds the one
bucket to rewrite in place, the lowest bucket of the old tree whose subtree
holds every change. When the start bucket moves, or a whole VRF is
created, replaced or removed, the link is a WRITE_VRF instead. Each changed
bucket below the link is written into a free bucket, children before parents,
and the link comes last. When a change alters the default routes of other
route-level buckets, the planner copies each of those buckets and the buckets
above them into free buckets, so they too go live at the link. The buckets
that the link leaves unreachable return to the front of their free lists and
can be reused by the next change. A change that finds too few free buckets is
rejected before anything is sent, and the host's state is left as it was.

The planner can also plan a single route edit in place, as the *Route lookup
interface specification* allows in Short route above many buckets. It
rewrites the route's own route-level bucket and then every route-level bucket
whose default route the edit changes, one write each, and the tree keeps its
shape. The default rewrites go in ascending or descending order of their
pivot address, or in random order. An edit falls back to the one-link plan
when it needs a split, that is an insert into a full bucket or past P + 64 of
its bucket, or a new default route for a full bucket that held none. A
withdrawal planned in place never merges buckets. The share of route edits
that try the in-place plan first is set by ``+IN_PLACE_PERCENT`` (0 by
default) and the order by ``+IN_PLACE_ORDER`` (``ascending``,
``descending`` or ``random``), and a test can set both fields of the host
model directly. Every later one-link plan starts from the tree that the
in-place edits left.

For churn on the full public table the planner rebuilds only the subtree of
the lowest upper-level bucket above the route that can take the result, and
falls back to a rebuild of the whole VRF when none can. ``check_tree``
checks the form rules of each bucket and the tree invariants in the host
model's self-test and in the capacity and churn tests.

The host also applies its writes to a copy of the memories and can walk
that copy as the pipeline does, as it stands or as it stood before the last
change. The walk serves the host model's self-test, the check of the host
images after churn and the groups of in-place changes (`Change windows`_).
It is not the reference.

AXI driver and command path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI master drives AW, W and AR from queues of their own, so an address
can be taken before, with or after its data. Each valid is held until its
handshake, and a new request waits a random gap (20 % of cycles by default).
BREADY and RREADY are high in 80 % of cycles by default. Responses are
matched to requests in order, and a write posted without a wait for its
response must be answered OKAY unless the test allows errors.

CMD and DATA writes wait for room in the command FIFO. The driver counts
room from its last FIFO_FREE read and each FIFO write whose response has
not arrived, as the specification asks of host software. It keeps a copy of
the staging buffer and leaves out the DATA words that the buffer already
holds, so many bucket writes stage only the words that changed. A change ends
when all its writes have been answered and ENGINE busy reads clear. A read-back
waits for read-back valid before it reads READBACK.

Key source and result sink
~~~~~~~~~~~~~~~~~~~~~~~~~~

The key source sends scripted keys first (edge keys of chosen routes and the
keys of directed tests), then keys drawn from the VRFs that the test names.
Nine keys in ten are placed by a route of the VRF, at its first or last
address, one below or one past it, at random inside it, or anywhere. The
tenth is a random address. VRFs without a table give NO_VRF. A key's valid
is held until it is taken, and a test can set a percentage of gap cycles.
The result sink raises ``result_ready_i`` with a percentage per cycle that
the test sets, and 100 % keeps it always ready.

Three knobs, off by default, widen the traffic. You set them as plusargs in a
test's list line, and a test can also set them itself.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Plusarg
     - Effect
   * - ``+SOURCE_WITHDRAW=N``
     - In N % of the cycles in which a key waits with ``key_ready_o`` low,
       the source either lowers ``key_valid_i`` or puts a new key in its
       place, with equal chance. A scripted key that is dropped this way goes
       back to the head of the script. The test fails if the knob is set and
       no key was both withdrawn and replaced.
   * - ``+SOURCE_SPREAD=N``
     - N % of the random keys go to another VRF, half of them to a VRF that
       holds a table and half to any of the 1,024 VRFs, most of which give
       NO_VRF.
   * - ``+SINK_HOLD=N``
     - Each ready or stall decision of the sink lasts 1 to N cycles, so the
       result queue fills and drains in runs.

A key is withdrawn or replaced only while ``key_ready_o`` is low, that is in
a slot cycle, with the result queue full, or during the VRF clear after
reset, because a key offered while ``key_ready_o`` is high is taken. The
scoreboard stores a key only at its handshake, so a withdrawn key must never
produce a result and a replaced key must return the tag of the key that was
taken.

Result timing
~~~~~~~~~~~~~

Beside the scoreboard, the sink side models the result queue as a FIFO
behind the fixed latency. ``result_valid_o`` must be high in exactly the
cycles in which the oldest key without a result handshake was accepted 32 or
more cycles earlier. A result is therefore shown 32 cycles after its key, or
in the cycle after the previous result was taken if that is later, and it
stays until it is taken. This fixes the cycle of every result under any
backpressure. A bubble in the queue, a result held back or a result shown
early fails the test.

The same model counts credits. A key accepted while 64 keys are outstanding
fails, where a result handshake returns its credit from the next cycle on.
The log of each test gives the number of results timed, how many of them had
waited in the queue, and the cycles with every credit taken.

Scoreboard
~~~~~~~~~~

At each key handshake the scoreboard stores the reference answer for the
route set at that cycle. Each result must carry the tag of the oldest key
outstanding and that key's status, next hop and length. A result with no key
outstanding, a key left without a result after the drain, or a result valid
with nothing outstanding fails the test. ``result_o`` must be held while
``result_valid_o`` waits, and ``result_valid_o`` may not fall without a
handshake.

A result taken earlier than 32 cycles after its key fails. One taken later
fails when the sink was ready in the due cycle and no earlier result was taken
in that cycle or after it, that is when the result queue held nothing ahead of
it. The log gives the number of keys taken at exactly 32 cycles.

Change windows
~~~~~~~~~~~~~~

The host sequence opens a change window before the first write of a change
and closes it after ENGINE busy clears. A key accepted in the window may get
either the old or the new route set's answer and nothing else, and an address
that got the new answer may never get the old one again (switch once).

A change with one link write switches every address at the link, so no key
accepted after the first key that got a new answer may get an old one,
whatever its address. A window opened as exact, with the sink always ready,
also finds its link cycle. The slot cycles are then exactly the cycles in
which ``key_ready_o`` is low, so the last one in the window is the link. Keys
accepted before it must get the old answer and keys after it the new one.
Under sink backpressure a low ``key_ready_o`` can also mean a full result
queue, so the churn windows are not exact and keep only the checks above.

A change planned in place has several live writes, and each one switches only
the addresses whose walks read the word it writes. The host declares these
writes when it opens the window. The scoreboard then gives each key accepted
in the window a group, the last write of the change that writes a word read
by the key's walk in the host's images before or after the change. These
rules apply to such a window in place of the link rules:

* The host's images must give the reference model's old and new answers for
  the key, and a key whose answer changes must have a group.
* Within a group, no key accepted after a key that got the new answer may get
  the old one.
* In an exact window the slot cycles must equal the writes in number, and the
  k-th slot cycle is the k-th write. Keys of a group accepted before its
  write's slot cycle must get the old answer and keys after it the new one.

The group comes from the host's images and never from the design. Without an
exact window only the order of keys within a group is checked, so a key given
the group of a neighbouring write is caught only when keys of both groups are
accepted between the two writes.

Preload
~~~~~~~

Loading the full public table through the window would take 65 AXI writes
for each of its 16,902 route buckets, more than a million cycles, so the
tests of the three largest shapes, and the churn tests on the public table,
take ``+PRELOAD``. The host plans each VRF and the reference commits it,
and nothing is sent. Between two clock edges after init done, with no key
in flight, the testbench then writes each bucket image, parity included, by
hierarchical reference into the memory behind each row of ``cay_sram_array``,
through the address pattern of the model that holds it. It writes the VRF
entries into the front end's VRF table in the same way. In the ``route``
build the memory is the array's flop model. In the ``route_macros`` build it
is the macro models, as described in `Macro build`_.

.. list-table::
   :header-rows: 1

   * - Table
     - Hierarchy written
     - Rows of words
   * - Level 1
     - ``u_dut.u_level1.gen_row[r].u_sram.u_array``
     - 1 row of 64
   * - Level 2
     - ``u_dut.u_level2.gen_row[r].u_sram.u_array``
     - 1 row of 256
   * - Level 3
     - ``u_dut.u_level3.gen_row[r].u_sram.u_array``
     - 4 rows of 256
   * - Route level
     - ``u_dut.u_route.gen_row[r].u_sram.u_array``
     - 80 rows of 256
   * - VRF table
     - ``u_dut.u_frontend.u_vrf_table.u_array``
     - 1,024 entries

The preload then reads back 12 buckets spread over each level with
READ_BUCKET and a spread of VRF entries with READ_VRF, and compares them with
the host's images. Each preloaded shape has a test of the same shape at a
smaller size that loads through the window, so the command path is checked on
each shape.

The parity tests flip one stored bit through the same hierarchy. The flop
model and the macro models keep each word XOR its address pattern, so one
flipped bit of the model flips exactly one stored bit.

Macro build
~~~~~~~~~~~

The ``route_macros`` build is the RTL that goes to silicon. It compiles
``rtl/cay_route.f`` with ``+define+CAY_USE_MACROS`` and the simulation models
of ``dv/macros``, so every route table sits on macros and the wrappers' tiling
(row enables, the word split over the macros of a row, the write data padding
and the read data merge) is in the path of every key and every slot command.
The route tests marked ``_macros`` in the test plan run on this build with the
same testbench and list arguments as their flop twins. Note that a name
pattern such as ``route_`` given to ``dv/run_tests.py`` selects them as well,
and ``'*_macros'`` selects every test on macros.

.. list-table::
   :header-rows: 1

   * - Table
     - Macros per row
     - Bits of the word in macro ``c``
   * - Level 1
     - 16 ``fakeram7_64x256``
     - ``[256c+255:256c]``
   * - Level 2 and level 3
     - 16 ``fakeram7_256x256``
     - ``[256c+255:256c]``
   * - Route level
     - 8 ``fakeram7_256x256``
     - ``[256c+255:256c]``
   * - VRF table
     - 1 ``fakeram7_2048x39``
     - ``[18:0]``, the upper 20 bits written as zero, entry ``n`` at macro
       word ``n``

The preload and the parity flips write the macro models
(``gen_macros.gen_row[0].gen_column[c]`` and the ``u_macro.u_model`` inside it)
with this split, which the testbench states itself rather than taking it from
the wrapper. A fault that tiles the bits or the words differently therefore
fails a preloaded test even when it is consistent between writes and reads,
and so cannot be seen through the window.

In ``make test`` the testbench of this build took 84 s in Verilator and 117 s
in C++, against 44 s and 75 s for the ``route`` build. Before the preload and
the flips wrote the macro models, Verilator took 13 s on it. They add one
preload process and one flip process for each of the 737 macros, and each such
writer slows Verilator's gate optimization. The 13 ``_macros`` route tests
then ran in 115 s on two cores, most of it in ``route_capacity_reject_macros``
(59 s) and ``route_churn_macros`` (26 s).

Level unit testbench
--------------------

``cay_route_level_tb`` holds three instances of ``cay_route_level_bench``,
each around one ``cay_route_level``, with the parameters of level 3, of the
route level and of level 1. Only the instance that the test names is
clocked. Level 2 is checked at the top level only.

The bench keeps a copy of each bucket it writes and computes each
record's expected output with a match rule of its own, written from the
specification. In each cycle it checks:

* ``walk_o`` at the level's latency, where bubbles stay bubbles, records
  that do not read this level pass unchanged, and a key that reads it gets
  the first matching entry, NO_ROUTE or ERROR with this table and bucket,
* the row chip enables, which may select only the addressed row and only
  for a key that reads the level or for the slot access, with its word
  address and write enable,
* ``slot_done_o`` in the cycle after a write access, and ``read_data_o``
  equal to the stored word for a read,
* no record on ``walk_o`` that was not expected.

The slot inputs change at random outside the load cycle, so the level must
work from its own slot register. A marker that reaches the level no more
than AtX cycles after the load was admitted before it and must pass by. The
directed cases cover pivots 0, 48 and 128, an entry at P + 64, a first match
ahead of a longer later entry, no match, an empty bucket, lengths below P,
stored lengths of 200 and 254 (no hang, the formula with at most 64 bits
compared), a payload past the next level's bucket count, wrong parity written
through the slot, and stored bits flipped in entry 0, the pivot, the last
data bit and the first and last parity bits. A reset with a slot pending must
leave no slot for the next marker. The random phase runs 40,000 cycles over
48 buckets spread over all rows, with slot commands (two writes to one read)
as fast as the engine issues them, and marker gaps from the shortest that
takes the slot to 12 cycles past the engine's earliest marker.

In the last ``make test`` each of ``level_unit_upper``, ``level_unit_route``
and ``level_unit_level1`` checked about 22,700 reads and 1,100 to 1,900 slot
commands.

Test plan
---------

Each test below is listed in ``dv/tests/list.txt`` and runs in ``make
test``, apart from ``route_churn_long``, which is listed in
``dv/tests/list_long.txt`` and runs outside CI with ``python3
dv/run_tests.py --test-list dv/tests/list_long.txt route_churn_long``. The
shape, size, VRF count and seed of each capacity test are plusargs in its
list line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``route_host_model``
     - Host model alone, with no design. VRFs that start at each of the four
       levels, 400 random announces, withdrawals and next-hop changes, a
       short route above many route buckets and its withdrawal, and a VRF
       withdrawn route by route until it falls back to one route bucket and
       is removed. Each plan is applied one write at a time. No write but the
       last may reach a live bucket, old answers hold until the link and new
       ones after it, and the tree invariants hold
   * - ``route_first_keys``
     - ``key_ready_o`` rises only after the VRF table clear, no AXI ready
       before it, an ID read and an IRQ_ENABLE write offered from the end of
       reset are answered, and the first keys all get NO_VRF
   * - ``route_basic``
     - VRFs at all four start levels loaded through the window under keys
       with gaps and sink backpressure, a /128 at P + 64 of its bucket, edge
       keys, unused VRFs, and a change with no free route bucket rejected
       with nothing sent and the route set unchanged
   * - ``route_full_buckets``
     - A route-level start bucket of 23 routes split into level 3 by one
       announce, and a level-3 start bucket of 46 entries split into level
       2, in exact windows
   * - ``route_withdraw_merge``
     - A 120-route VRF withdrawn route by route until it merges back into
       one empty route bucket, then removed
   * - ``route_short_route``
     - A /8 and ::/0 above 700 routes announced, their next hops changed and
       withdrawn, each rewriting the default routes of many route buckets
   * - ``route_vrf_replace``
     - An 800-route VRF replaced three times under full-rate keys, in exact
       windows
   * - ``route_churn_small``
     - 300 random changes on a 3,000-route VRF and a 30-route VRF loaded
       through the window, sink ready in 75 % of cycles
   * - ``route_churn_in_place``
     - ``route_churn_small`` with 1,000 changes, half of them tried in place
       in random order, so the one-link plans also start from trees that
       in-place edits left. Its table has few nested routes, so in the last
       run (``python3 dv/run_tests.py route_churn_in_place``) 456 changes were
       planned in place and only one of them rewrote several buckets
   * - ``route_in_place_defaults``
     - 1,500 /48 routes and ::/0 in one VRF, 86 route buckets below the /48s'
       /32. A /8 and a /16 above them announced, the /16's next hop changed
       and both withdrawn, in ascending, descending and random order, then
       ::/0 withdrawn and announced again. Each of the 17 changes rewrites 87
       buckets in place in an exact window, with keys aimed at every route
       bucket
   * - ``route_in_place_churn``
     - 400 random edits of 2,000 routes nested in 24 /32 blocks under one
       /16, half of them tried in place in random order, with the sink always
       ready and 70 % ready in turns of 25 changes. In the last run
       (``python3 dv/run_tests.py route_in_place_churn``) 41 changes rewrote
       several buckets in place, 23 of them in exact windows
   * - ``route_throughput``
     - Keys per cycle with no updates, and with one slot command every 64
       cycles in rotation over bucket writes to all four levels, VRF writes,
       READ_BUCKET and READ_VRF. Each cycle takes a key or is a slot, and
       the slot cycles equal the commands
   * - ``route_sink_stall``
     - The sink held low three times (300, 777 and 413 cycles) against a
       key in every cycle: exactly 64 keys accepted, ``key_ready_o`` low
       after the last credit, a READ_VRF completing during the stall, then
       every result in key order and keys at exactly 32 cycles once the
       queue has drained
   * - ``route_readback``
     - READ_BUCKET of each start bucket and up to six buckets per level
       against the images written, parity included, and READ_VRF of VRFs 0
       to 11 with even parity
   * - ``route_formal_sim``
     - The properties of the three route proofs as SVA under random legal
       stimulus for 20,000 cycles, with resets in mid-traffic
       (*Formal proofs*, Route simulation of the same properties)
   * - ``route_basic_macros``, ``route_readback_macros``,
       ``route_full_buckets_macros``, ``route_vrf_replace_macros``,
       ``route_churn_small_macros``, ``route_throughput_macros``,
       ``route_slot_back_to_back_macros``, ``route_parity_errors_macros``,
       ``route_parity_clear_race_macros``, ``route_write_meets_key_macros``
     - The test of the same name without ``_macros``, on the macro models
       (`Macro build`_). The parity tests flip their bits in the macro that
       holds them
   * - ``route_capacity_public_macros``, ``route_capacity_reject_macros``,
       ``route_churn_macros``
     - ``route_capacity_public``, ``route_capacity_reject`` and
       ``route_churn`` preloaded into the macro models. The rejection test
       ends with all 20,480 route buckets in use, so every word of every
       route-level macro holds a bucket
   * - ``route_capacity_public``
     - Public table of 262,144 routes and 1,023 VRFs of 16, preloaded.
       Keys with the sink always ready, then with 70 % ready and 10 % gaps
   * - ``route_capacity_public_window``
     - Public table of 4,096 routes and 15 small VRFs, loaded through the
       window
   * - ``route_capacity_hosts``
     - 16 data-centre VRFs of 128 subnets with 64 hosts each, preloaded
   * - ``route_capacity_hosts_window``
     - 2 data-centre VRFs of 16 subnets, loaded through the window
   * - ``route_capacity_isolated``
     - 16,384 isolated /128 hosts, preloaded
   * - ``route_capacity_isolated_window``
     - 1,024 isolated hosts, loaded through the window
   * - ``route_capacity_nesting``
     - Every length /0 to /128 on one address with its siblings, loaded
       through the window
   * - ``route_capacity_reject``
     - Isolated hosts added to the preloaded shape in shrinking batches until
       a single host is rejected. The rejected change sends nothing, takes no
       bucket and leaves the route set unchanged, and keys to its hosts get
       the old answers
   * - ``route_vrf_replace_full``
     - A VRF of 16,384 public-mix routes replaced by another and back under
       full-rate keys, in exact windows
   * - ``route_churn``
     - 300 changes on the preloaded full public table, sink readiness
       alternating between always and 60 to 95 %, no change rejected, and
       the host images walked for 20,000 addresses afterwards
   * - ``route_churn_long`` (``list_long.txt``)
     - ``route_churn`` with 20,000 changes
   * - ``level_unit_upper``, ``level_unit_route``, ``level_unit_level1``
     - The level unit testbench at the parameters of level 3, the route level
       and level 1
   * - ``route_parity_errors``
     - A stored bit flipped in the start bucket of a VRF at each level and in
       a VRF entry. The keys of that VRF all end with ERROR, PARITY_COUNT
       counts them, PARITY_WHERE keeps the first location while the bit is
       set and takes each one alone after a clear, ``irq_o`` follows, and
       the restored words answer again
   * - ``route_parity_clear_race``
     - The STATUS parity clear swept over 21 offsets across a second parity
       error. A clear that executes in or before the error's cycle leaves the
       bit set with the new location, a later one clears it
   * - ``route_cmd_errors``
     - Invalid opcodes with the command behind each discarded, range errors
       of each bucket command and WRITE_VRF at each level, the last index
       of each level taken, WRITE_VRF not valid at any index, DATA behind an
       error discarded and the staging buffer emptied by the clear, a command
       right behind the clearing write kept, a clear of clear bits flushing
       nothing, and ``irq_o`` with its enables
   * - ``route_form_errors``
     - Each form rule broken at each level and rejected with nothing
       written, and the edge cases accepted (P = 128 with the largest
       payload, route-level defaults below P, an empty route bucket, any next
       hop)
   * - ``route_overflow_mid_data``
     - FIFO overflow among a bucket's DATA words. Nothing behind the drop is
       written, and the change sent again after the recovery takes effect
   * - ``route_slot_back_to_back``
     - A write and a read of its neighbour back to back, a read of the bucket
       just written, and READ pairs of the route level with the VRF table in
       both orders and with level 3
   * - ``route_slot_marker_target``
     - A VRF write or a bucket read at levels 1 to 3 followed at once by a
       next-hop rewrite of a route bucket, with keys to that bucket between
       the two slots
   * - ``route_rl1_shared_child``
     - The review's tree under full-rate keys to each branch, with the split
       of the shared route bucket and the reuse of the freed bucket
   * - ``route_link_before_child``
     - A deliberately wrong host order, which the scoreboard must flag (see
       `Deliberate test bugs`_)
   * - ``route_write_meets_key``
     - A route bucket rewritten in place six times and the VRF's tree
       replaced four times, with keys to the same bucket in each cycle
   * - ``route_axi_random``
     - 300 rounds of register accesses under random valids and readies
       (IRQ_ENABLE, unmapped, unaligned and read-only addresses, ID,
       VERSION, CMD and DATA reads, FIFO_FREE and STATUS), then 200 writes
       and 200 reads one per cycle, each answered two cycles after its
       acceptance
   * - ``route_reset_traffic``
     - Three resets with keys, commands and reads in flight. No response for
       a transfer taken before reset, ``key_ready_o`` and the AXI readies
       rise together after the VRF clear, an ID read offered from the first
       cycle is answered, the registers hold their reset values, and LOOKUPS
       counts the keys after reset
   * - ``route_basic_withdraw``, ``route_churn_small_withdraw``,
       ``route_vrf_replace_withdraw``
     - ``route_basic`` (sink stalls held up to 16 cycles), 100 changes of
       ``route_churn_small`` and ``route_vrf_replace``, with waiting keys
       withdrawn or replaced (40, 25 and 50 %) and keys spread over every VRF
       (30, 20 and 30 %)
   * - ``route_reset_random_1`` to ``_3``
     - The first reset from the random power-up state of every flop and
       memory word, with seeds 1, 2 and 3. Outputs low in reset, the readies
       rise together at least 1,024 cycles after the release while keys are
       offered, withdrawn and replaced, every register at its reset value
       (ID, VERSION, ENGINE, STATUS, IRQ_ENABLE, FIFO_FREE, CMD, every DATA
       word, PARITY_COUNT, PARITY_WHERE, then LOOKUPS against the keys sent),
       keys to all 1,024 VRFs get NO_VRF and every VRF entry reads 0. A READ
       of an unwritten bucket at each level sets no STATUS bit. Then VRFs at
       all four start levels are loaded and answer under backpressure
   * - ``route_reset_mid_command``
     - Reset among the DATA words of an image (three rounds, cut after 8 to
       120 words) with IRQ_ENABLE, STATUS, PARITY_COUNT, PARITY_WHERE,
       LOOKUPS and read-back valid all set beforehand. After it every
       register is at its reset value, the VRFs that were loaded give NO_VRF,
       and a WRITE_BUCKET of three staged words stores zero in every other
       word at level 3 and the route level. Reset of an engine halted by an
       invalid opcode, of a backlog of READs in the FIFO (no read-back valid
       afterwards), and during the VRF clear. A sweep of 21 resets from the
       cycle in which a WRITE_BUCKET is accepted to 40 cycles after its slot,
       over all four levels, where the bucket then holds the old or the new
       word. It must be the old word when the write never executed and the
       new word when the reset comes 32 or more cycles after the slot. Four
       READs cut by reset leave read-back valid clear
   * - ``route_reset_random_1_macros``, ``route_reset_mid_command_macros``
     - ``route_reset_random_1`` and ``route_reset_mid_command`` on the macro
       models

Requirements and their evidence
-------------------------------

Each target of the route plan is listed with the test or run that shows it
and its figure. A target is met only where that run checks it in full.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Evidence and figure
     - Status
   * - Exactly 1.0 keys per cycle with no updates, sink always ready
     - ``make test``, ``route_throughput``: 10,240 keys in 10,240 cycles
     - Met
   * - At least 0.98 keys per cycle with one slot command every 64 cycles
       (bucket writes to every level, VRF writes and reads)
     - ``make test``, ``route_throughput``: 12,600 keys in 12,800 cycles
       (0.9844), exactly 200 slot cycles for 200 commands
     - Met
   * - Latency fixed at 32 cycles
     - ``make test``: each key checked with the queue empty and the sink
       ready got its result at 32 cycles, in all tests.
       ``route_vrf_replace_full`` checked 204,481 keys. Under backpressure
       every result is checked at its exact cycle (`Result timing`_).
       ``python3 dv/run_tests.py route_churn_small`` timed 60,168 results,
       all of which had waited in the queue
     - Met
   * - Every capacity shape loads and classifies with no key misrouted
     - ``make test``, ``route_capacity_*``. The buckets per level are given
       in the Capacity section of the *Route lookup interface
       specification*. The public table fills 32.6, 66.2, 75.5 and 75.7 % of
       the entries of the buckets it uses at levels 1, 2, 3 and the route
       level
     - Met. The public, data-centre and isolated shapes are preloaded at
       full size and loaded through the window at smaller sizes
   * - A change that cannot be placed is rejected and the tables stay as
       they were
     - ``make test``, ``route_capacity_reject``: a single host rejected at
       19,921 routes with 20,480 of 20,480 route buckets in use, nothing
       sent, no bucket taken, the route set unchanged and keys still
       answered. ``route_basic`` does the same with a capped free list
     - Met
   * - 20,000 route changes on the full public table under full-rate keys
       and random sink backpressure
     - ``route_churn_long`` (outside CI): 5,519 announces, 7,964 withdrawals
       and 6,517 next-hop changes, 335 route-level splits and 603 merges, no
       rejection. Bucket writes per change mean 1.57, maximum 94. 3,599,708
       keys checked, 1,641,783 of them at exactly 32 cycles, in 4.06 M
       cycles and 1,401 s. ``route_churn`` in ``make test`` runs 300 changes
       (mean 1.79, maximum 19, about 30 s)
     - Met for answers, order, count and the switch once. Under
       backpressure a stall is checked only on keys that met an empty queue
       and a ready sink, and the link cycle is not checked (`Change
       windows`_)
   * - A VRF of 16,384 routes replaced under full-rate keys, old answers
       before its VRF write and new after
     - ``make test``, ``route_vrf_replace_full``: replaced and back, each
       key checked against the link slot
     - Met
   * - 450 MHz at the slow corner at full size
     - ``make synth-route``: worst slack +484.9 ps (`Synthesis`_)
     - Met before placement with an ideal clock, with the macro arcs at
       typical (`Synthesis`_). Not laid out
   * - Every unit through ``make pnr`` at reduced size
     - ``make pnr-route``: sizes set and floorplans passed, layout not run
       (`Layout`_)
     - Not met

Design review rows
~~~~~~~~~~~~~~~~~~

The route lookup rows of the *Design review* each have a test, and all of
them pass in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Fault in the plan
     - Test
   * - RL1
     - An upper bucket's default shares a child across the tree, so a split
       or reuse misroutes keys
     - ``route_rl1_shared_child``, and ``route_form_errors`` for an upper
       bucket without its default child
   * - RL2
     - Two slot commands in flight overwrite a slot register under its
       marker, and reads complete out of order
     - ``route_slot_back_to_back``, and the assertions in
       ``cay_route_slot_reg`` and ``cay_route_level`` that a slot register
       never changes under its marker
   * - RL3
     - A dropped DATA word leaves a stale word in the staging buffer that the
       form check cannot see
     - ``route_overflow_mid_data``
   * - RL4
     - A fresh bucket image every 64 cycles cannot pass the command path
     - ``route_throughput``, which counts slot commands
   * - RL5
     - A parity error that meets the clear of the parity bit keeps the old
       location
     - ``route_parity_clear_race``

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make model`` runs the route update model of *Update protocol models*, Route
update model. The two correct runs pass (``route`` with 73,001 states in 12 s,
``route_two_vrfs`` with 96,957 states in 33 s), and each run with a rule
broken ends in a counterexample. The whole ``make model``, classifier models
included, took 4 min 46 s. Each counterexample has a directed test that
sends its case to the design.

.. list-table::
   :header-rows: 1
   :widths: 28 16 24 32

   * - Run
     - States, time
     - Rule broken
     - Test
   * - ``route_rl1_shared_child``
     - 80,919, 13 s
     - One parent per bucket
     - ``route_rl1_shared_child``
   * - ``route_slot_back_to_back``
     - 926, under 1 s
     - One slot command in flight
     - ``route_slot_back_to_back``
   * - ``route_link_before_child``
     - 22,250, 2 s
     - Children before the link
     - ``route_link_before_child``, which sends the wrong order on purpose
   * - ``route_slot_marker_target``
     - 76,501, 18 s
     - Only a marker admitted after the load takes the slot
     - ``route_slot_marker_target``

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs the three route proofs of *Formal proofs*, Route lookup
proofs, with abc pdr, unbounded. In the last run ``cay_route_window`` passed
in 5 s, ``cay_route_engine`` in 12 s and ``cay_route_frontend`` in 1 s. The
engine proof cuts the form check and the front-end proof cuts the VRF table
RAM, so the form rules and the stored entries rest on the route tests.
``route_formal_sim`` runs the same properties in simulation and passes in
``make test``.

Synthesis
~~~~~~~~~

``make synth-route`` synthesizes the whole route lookup at full size for
ASAP7 and times it at the slow corner with a 2,222 ps clock, before placement
and with an ideal clock. The macros are timed with their only Liberty view,
at the typical corner (0.7 V, 25 C), so a path that starts or ends at a macro
is timed with slow-corner cells and a typical macro, and its slack is not a
slow-corner figure (*Known issues*, Memory macros at the slow and fast
corners).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 373,608, of which 78,916 flops and 25 clock gates
   * - Macros
     - 737: 720 ``fakeram7_256x256``, 16 ``fakeram7_64x256`` and one
       ``fakeram7_2048x39``
   * - Area
     - 2.07 mm2, of which 2.01 mm2 macros
   * - Worst slack, register to register
     - +484.9 ps, from the engine's form check result to the route level's
       slot clock gate
   * - Worst slack, input to register
     - +592.4 ps, from ``test_en_i`` to a slot clock gate
   * - Worst slack, register to output
     - +1,573.6 ps
   * - Input to output
     - No path
   * - Level to macro pins
     - +1,552.5, +1,565.8, +1,552.7 and +1,426.9 ps (levels 1, 2, 3 and the
       route level)
   * - Macro data out
     - +1,985.7, +1,985.7, +1,953.5 and +1,868.2 ps
   * - Flop to flop, clock gate latches left out
     - +1,176.5 ps with 1,011.6 ps of logic, from the engine's form check
       result through the pop to the window's command FIFO count
   * - Engine to slot registers, form checks included
     - +484.9 ps (the worst path above)
   * - Window read multiplexer
     - +1,421.1 ps

The rows Level to macro pins and Macro data out are macro arcs, timed at
typical.

No path from ``key_i`` or ``key_valid_i`` ends outside ``u_frontend``. Paths
from ``result_ready_i`` end only inside ``u_result`` (result register
+1,520.8 ps, queue +1,387.2 ps), and no AXI input reaches past the window.
The first run failed at -18,360 ps, because synthesis had merged the route
level's address fan-out copies into one flop per bit that drove 648 macro
pins. The levels now build per-row address copies. Level 3 and the route
level each took one spare cycle for a further fan-out stage (one and two
stages in all), and one spare cycle is left in the result unit.

Layout
~~~~~~

``make pnr-route`` lays out the route units one at a time with the stock ORFS
flow on ASAP7 and then runs ``syn/check_pnr.py`` on them, with the pass
criteria of the classifier's layout (*Verification*, Layout). ``make
pnr-route-<unit>`` lays out one unit in ``$(PNR_DIR)/<unit>``, with the flow
log in ``flow.log`` and the wall time and peak memory in ``run_time.txt``.
Each unit is built from ``syn/route_units_config.mk``, which reads
``syn/route_config.mk`` and the unit's entry in ``syn/units.mk``, with the
constraints of ``syn/cay_route.sdc``. ``PNR_ROUTE_UNITS`` selects the units,
and ``PNR_CORES``, ``PNR_STEP``, ``PNR_FLOW_ARGS`` and ``PNR_DIR`` work as
they do for ``make pnr``. For example, you lay out the route level form on
eight threads with::

   make pnr-route-cay_route_level_route PNR_CORES=8 PNR_DIR=build/pnr-route

The two level forms are unit names of their own for the module
``cay_route_level``. Their entries are keyed by ``DESIGN_NICKNAME``, and
``make pnr-route`` hands every unit to ``syn/check_pnr.py`` as
``<folder>:<module>``, so that the check finds the top module in the
netlist.

Unit sizes
^^^^^^^^^^

The window, the result unit, the front end and the engine have no size
parameter and are laid out at full size. The level is laid out in two of its
four parameter sets, the level 1 form for the upper levels and the route level
form, each with the fan-out and mux stages of its level. Every bit of a level
word is a slot data input and a read-back output, so a full 4,096-bit word
gives 8,596 pins, which would need about 1,890 um of die edge. The forms are
therefore laid out with narrower words and with as many entries as fit.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Unit (``make pnr-route-<unit>``)
     - Size
     - Die and macros
   * - ``cay_route_window``
     - Full
     - 45 % utilization
   * - ``cay_route_result``
     - Full
     - 45 % utilization
   * - ``cay_route_frontend``
     - Full, VRF table of 1,024 x 19 bits on one ``fakeram7_2048x39``
     - 48 x 192 um. The macro is placed at the left side by
       ``syn/macro_side.tcl``, and its height sets the die height
   * - ``cay_route_level_upper``
     - Level 1 form: 64 buckets on one row of four ``fakeram7_64x256``,
       1,024-bit words of 11 entries (``WordBits 1024 Entries 11``)
     - 136 x 136 um, set by the pins. Two columns of two macros
       (``syn/macro_columns.tcl``)
   * - ``cay_route_level_route``
     - Route level form: 512 buckets on two rows of two
       ``fakeram7_256x256``, 512-bit words of 5 entries, two fan-out and two
       mux stages
     - 128 x 204 um, set by the macro columns, one row in each
   * - ``cay_route_engine``
     - Full
     - 460 x 460 um, set by the pins

Pins are placed at least three tracks apart, and a die that its pins set
leaves at least 0.22 um of edge per pin. The macros have 12 um to the die
edge and between them, and no cell rows lie within 8 um of a macro.

Floorplans
^^^^^^^^^^

Each unit was taken through synthesis and the floorplan with ``make
pnr-route-<unit> PNR_STEP=floorplan PNR_CORES=2 PNR_DIR=build/pnr-route``,
and every floorplan passed. Pins are the floorplan's port count, and cells and
area are the standard cells after synthesis. Utilization is that of the
floorplan over the core, with the macros and then for the cells alone. The
pins are not placed until the place step, which has not been run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Cells
     - Cell area (um2)
     - Macros
     - Die (um)
     - Utilization
   * - ``cay_route_window``
     - 288
     - 15,133
     - 2,090
     - 0
     - 70.1 x 70.1
     - 45 %
   * - ``cay_route_result``
     - 321
     - 15,565
     - 2,143
     - 0
     - 70.8 x 70.8
     - 45 %
   * - ``cay_route_frontend``
     - 421
     - 2,674
     - 376
     - 1
     - 48 x 192
     - 43 %, cells 7 %
   * - ``cay_route_level_upper``
     - 2,452
     - 11,922
     - 2,070
     - 4
     - 136 x 136
     - 46 %, cells 18 %
   * - ``cay_route_level_route``
     - 1,428
     - 11,699
     - 1,942
     - 4
     - 128 x 204
     - 52 %, cells 14 %
   * - ``cay_route_engine``
     - 8,320
     - 56,452
     - 7,281
     - 0
     - 460 x 460
     - 3.5 %

Some input bits reach no cell and stay as unconnected pins. The result unit
leaves 130 of its 191 ``walk_i`` bits unused (``addr``, ``done`` and
``slot``), the front end the top five index bits of ``slot_i``, and the
window ``s_axi_awprot_i``, ``s_axi_arprot_i`` and ``s_axi_wstrb_i``. These
were counted in the floorplan database of the runs above.

The engine carries the whole 4,096-bit word out to the levels and in from
their read-back, so its die is 460 um square for 7,281 um2 of cells. That is
about eleven times the area of the classifier's 140 um trie root, whose layout
took 15.3 GB. The engine's layout is therefore not expected to finish within
an hour, and it may not fit in the memory of a shared machine.

Results
^^^^^^^

Each unit was laid out with ``make pnr-route-<unit> PNR_CORES=4
PNR_DIR=build/pnr-route`` and checked with ``python3 syn/check_pnr.py
build/pnr-route/<unit>:<module>``. The runs had four threads at ``nice`` 10
beside a classifier layout, a CI run and each other, so their wall times are
long for their size. Slacks are in ps at WC / BC after routing, and cells are
counted after detailed placement.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup
     - Hold
     - Detailed routing
     - Time, memory
     - Result
   * - ``cay_route_frontend``
     - 5,762 and 1 macro, 48 x 192 um (45 % with the macro)
     - 622.1 / 634.5
     - 37.7 / 3.2
     - 0 violations after four passes (370 after the first), 3,255 nets
       routed
     - 6.3 min, 2.4 GB
     - Passed
   * - ``cay_route_window``
     - 15,213, 70.1 um square (46 %)
     - 992.5 / 1,518.0
     - 58.9 / 44.8
     - 0 violations after five passes (3,527 after the first), 14,507 nets
       routed
     - 38.4 min (detailed routing 10 min), 5.4 GB
     - Passed
   * - ``cay_route_result``
     - 15,548, 70.8 um square (46 %)
     - 821.5 / 1,334.1
     - 36.8 / 37.5
     - 0 violations after five passes (3,639 after the first), 14,712 nets
       routed
     - 36.7 min (detailed routing 28 min), 5.5 GB
     - Passed
   * - ``cay_route_level_upper``
     - 20,669 and 4 macros, 136 um square (50 % with the macros)
     - 608.1 / 626.1
     - -9.5 / -19.8
     - 0 violations after five passes (4,043 after the first), 19,753 nets
       routed
     - 66.3 min (detailed routing 36 min), 8.5 GB
     - Failed on hold, first attempt
   * - ``cay_route_level_route``
     - 19,694 and 4 macros, 128 x 204 um (54 % with the macros)
     - 548.4 / 594.7
     - 22.1 / -11.5
     - 0 violations after five passes (3,303 after the first), 16,936 nets
       routed
     - 47.4 min (detailed routing 35 min), 7.9 GB
     - Failed on hold, first attempt
   * - ``cay_route_engine``
     - 56,452 after synthesis, 460 um square (3.5 %, set by 8,320 pins)
     - Not run
     - Not run
     - Not run
     - Not run
     - Not run, because its pin-bound die would take hours and more memory
       than a shared machine has

Both corners read the same typical views of the macros (0.7 V, 25 C), the
only ones that the PDK has, and differ in the standard cell libraries only.
The rows of ``cay_route_frontend``, ``cay_route_level_upper`` and
``cay_route_level_route`` therefore time every macro arc at typical: the
macro read data to flops, the flops to the macro address, enable and write
data pins, and the hold at the write data pins. Their WC and BC slacks on
those paths miss the requirement of slow- and fast-corner figures (*Known
issues*, Memory macros at the slow and fast corners).

Every routed unit had no global routing overflow, no unrouted net and met
setup, recovery and removal at both corners. Hold is repaired at the flow's
default margin for the route units, and no ``HOLD_SLACK_MARGIN`` is set for
them. Both level forms missed hold at the write data pins of a macro (``wd_in``),
which the slot data reach through wires alone: the level 1 form by 9.5 ps at
WC and 19.8 ps at BC, the route level form by 11.5 ps at BC. The classifier's
trie result table and resolve missed hold on the same kind of path, and both
passed with hold repaired at a 50 ps margin (*Verification*, Layout). The
levels' second attempt, with that margin in ``syn/units.mk``, has not been
run. The front end met hold with +3.2 ps at BC, the smallest positive figure
of any layout of either block. A first run of the route level form was
stopped by the kernel's out-of-memory killer beside a CI run, and it gave no
result.

Deliberate test bugs
--------------------

``route_link_before_child`` is a deliberate wrong host order, and it sits in
the product's test list on purpose. It writes the review's tree and leaves
stale contents (::/0 to next hop 99) in the two free route buckets that the
split will use. Then it sends the split with the link first, so the level-3
rewrite that points at the new buckets goes ahead of the writes that fill
them. Keys that cross the link before the new buckets are written read the
stale ones and get an answer of neither route set. The test counts the
errors that the scoreboard raises during the split, removes them from the
error count, and fails if there were none. In the last ``make test`` the
scoreboard flagged 17 keys. The test shows that the change windows catch a
host order that breaks the rule of the specification, as the model's
counterexample predicts. It does not exercise a fault of the design.

Test bugs planted to check the testbench itself were applied to a copy of the
tree, never as a switch in the testbench or the design. These are deliberate
test bugs, and each was caught:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug, in a copy
     - Outcome of the top-level route tests on that copy
   * - The host model sends a change's link write before the writes of the
       new buckets
     - Failed at once: keys inside the change window got ERROR or answers of
       neither route set
   * - The host model encodes an entry's next hop wrongly
     - Failed: wrong next hop against the reference model
   * - In ``cay_sram_array``, the read data of the first two level-1 macros
       (``fakeram7_64x256``) swapped
     - Six ``_macros`` tests failed (``route_basic_macros``,
       ``route_readback_macros``, ``route_parity_errors_macros`` and the three
       preloaded ones) with ERROR for keys of VRFs that start at level 1 and
       read-back differences. The 13 flop twins passed
   * - In ``cay_sram_array``, address bits 0 and 1 of the route-level macros
       swapped for reads and writes alike
     - The three preloaded ``_macros`` tests failed at the preload read-back
       and with wrong answers. The ten others passed, because a permutation
       that writes and reads agree on cannot be seen through the window. The
       13 flop twins passed
   * - In ``cay_sram_array``, bits 8:0 and 17:9 of the VRF table's write data
       swapped
     - Ten ``_macros`` tests failed with ERROR answers or the assertion
       ``KeyIndexInRange_A`` of level 1. The three preloaded ones passed,
       because the preload writes the VRF entries past the fault. The 13 flop
       twins passed
   * - The in-place planner writes one affected route-level bucket with its
       old default route
     - ``route_in_place_defaults`` failed: the host images disagreed with the
       reference for the keys of that bucket. With the host image check
       removed as well, keys got the old answer after their write's slot
   * - The in-place planner leaves one affected bucket unwritten
     - Failed on the host image check. With that check removed as well, the
       window check failed with keys whose answer changed and whose walk no
       write of the change reaches
   * - Each key's group is taken from the next write of the change
     - ``route_in_place_defaults`` and ``route_in_place_churn`` failed in
       their exact windows (new answer before its slot). With exact windows
       turned off, ``route_in_place_defaults`` still failed on two keys and
       ``route_in_place_churn`` passed, which is the limit of the order check
       named in `Change windows`_
   * - The writes are sent in the reverse of the declared order
     - Failed on the slot cycle check of every exact window
   * - The first affected bucket is rewritten at the end of the change with
       its old image and then its new one
     - Both in-place tests failed, with and without exact windows (old after
       new in a group, answers switched back)
   * - The old window rule (no old answer after any new one) applied to a
       change of several in-place writes
     - A correct run failed on thousands of keys, which shows that rule is
       wrong for such changes
   * - The scoreboard takes a key as it was in its first cycle of valid
       rather than at its handshake
     - ``route_basic`` with the withdraw and spread knobs failed with 272
       errors (result tag one or two past the expected one). ``route_basic``
       without the knobs passed, because no key changes while it waits
   * - The scoreboard also counts a key that the source withdraws
     - ``route_basic`` with the knobs failed from the first withdrawn key
       (every later result tag off by one)
   * - The reset tests leave out the reset between rounds
     - ``route_reset_mid_command`` failed: ENGINE read-back valid, STATUS
       and the other registers off their reset values, and keys of the
       loaded VRFs answered where NO_VRF was expected
   * - IRQ_ENABLE keeps bit 0 through reset (written after init)
     - ``route_reset_mid_command`` failed in each round at the IRQ_ENABLE
       reset value
   * - VRF 700 left valid after the first reset (written after init)
     - ``route_reset_random_1`` failed: keys to VRF 700 got ERROR instead of
       NO_VRF, and READ_VRF 700 was not 0
   * - The result timing model expects a bubble after each result that
       waited in the queue
     - ``route_basic`` and ``route_sink_stall`` failed at the first waiting
       result (``result_valid_o`` high before the result is due)
   * - The result timing model allows 63 outstanding keys instead of 64
     - ``route_sink_stall`` failed once in each stall (key accepted with 63
       results outstanding), which shows that the design does take the 64th
       credit

The mutants of ``dv/mutants/route_mutants.tsv`` are one-line faults in the
RTL, run by ``make mutants``.

What is not yet verified
------------------------

* No gate-level check of the route lookup has been made. ``make gate-reset``
  and ``make gate-test`` cover the classifier's ``small`` build only.
* The route plan's target of every unit laid out at reduced size is not
  met. The front end, the window and the result unit passed ``make
  pnr-route``. Both level forms routed with no violation but missed hold at
  the macro write data pins, and the engine, whose 8,320 pins set a 460 um
  die, has not been laid out (`Layout`_). The full-size timing above is
  before placement.
* The macros are timed with their typical views at both corners, in the
  layouts and in ``make synth-route`` (`Layout`_).
* The ``_macros`` tests were chosen to reach every route table through the
  macros, and two of them repeat reset tests there. The other route tests,
  ``route_formal_sim`` and the level unit
  testbench, whose bit flips need the flop model, run on the flop models
  only. The macro models are the project's own behavioural models of the
  fakeram macros, not views from the PDK.
* ``route_churn_long`` runs outside CI, and its figures are from one run.
  CI runs the 300-change ``route_churn``.
* The protocol model and the proofs leave out what their documents list
  (*Update protocol models*, Route update model, and *Formal proofs*, Route
  lookup proofs). Those parts rest on the simulation tests.

Mutants and coverage
~~~~~~~~~~~~~~~~~~~~

``dv/mutants/route_mutants.tsv`` holds 30 one-line RTL faults drawn over the
five units (front end 5, level 4, result 4, engine 10 and window 7), half of
them on control lines, each with the tests that must catch it. ``make
mutants`` runs them after the classifier's mutants, each on a copy of the
tree. A row names several tests joined by ``+``, and the mutant is killed
when any of them fails. In the first run of the table (``python3
dv/mutants/run.py --table dv/mutants/route_mutants.tsv``, the same run that
``make mutants`` makes), 27 were killed and three survived. R27 (the reset
value of read-back valid) and R28 (the LOOKUPS read) then got
``route_reset_traffic``, which reads ENGINE and LOOKUPS after reset, and both
were killed. R12 (the reset value of the front end's marker flop) is waived
in ``dv/mutants/waivers.tsv``: it makes one slot marker in the first cycle
after reset, when no slot register is pending, so no port can show it.

``make coverage`` judges the route lookup's files apart from the
classifier's, at the same 90 % of lines and branches, from the data of the
``cay_route_tb`` and ``cay_route_formal_sim_tb`` tests. The ``_macros`` tests
count too. Their build has no route line that the ``route`` build lacks, and
its only other points are those of the macro tiling in ``cay_sram_array``,
which ``wrappers_macros`` also reaches. The cover point
``UpperMiss_C`` is excluded in ``dv/coverage/exclusions.txt`` with its
reason. The figures of the last run are in the README's measured results.
