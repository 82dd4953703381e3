# Cayuga-ACL

Cayuga-ACL is a repository of IPv6 forwarding IP blocks in SystemVerilog: the
ACL classifier `cay_acl`, described first, and the route lookup `cay_route`
(section Route lookup). The classifier is an IPv6 ingress ACL classifier. It holds
2,048 ternary rules over a 120-bit label-compressed search key and two label
tries (source and destination) of 8,192 referenced prefixes each. It classifies
one key per clock with a fixed latency of 44 cycles and takes hitless
make-before-break updates through two epochs. The label encoding follows
"Scalable Packet Classification for IPv6 by Using Limited TCAMs", section 2.

```text
               +---------------+  src, dst address  +----------------------+
 key_i ------->| key front end |------------------->| source trie          |--label--+
 (valid/ready) | input stage,  |                    | destination trie     |--label--+
               | credits,      |                    | 16 stages, SRAM      |         |
               | class table   |                    +----------------------+         v
               +---------------+  ports, fields (delay line)  +-------------+   +-----------+
                       |---------------------------------------->| port range |-->| ternary   |
                       |                                          +-------------+   | array     |
                       | bank mask                                                   | 16 x 128  |
                       +------------------------------------------------------------>|           |
                                                                                     +-----------+
                                                                                           |
 result_o <---- [result queue 64] <---- [action SRAM, counters] <---- [priority encoders] <-+
 (valid/ready)

 AXI4-Lite ---> [register window, command FIFO 64] ---> [update engine, epochs] ---> slot register of every table group
```

## Features

- One key per clock at 450 MHz (target), 44 cycles from key to result.
- Source and destination label tries: tree bitmap with 8-bit strides, leaf
  records and skip bytes over 15 stages of 1,024 x 1,024-bit SRAM, with a
  16,384-entry result table holding a label per epoch.
- 16 banks of 128 ternary rules, per-bank operand registers loaded only for
  the banks that a 16-entry class table enables. Each rule has two clock
  gates. The value and care flops are clocked only by a write of the rule's
  fields, and the label halves and valid bits also by the retire copy.
- Label bits qualified by the key's label lengths, so a short label never
  matches a longer one on its zero padding.
- 8 programmable port ranges per field and epoch.
- Lowest-index rule wins, 2,048 x 64-bit action SRAM, 64-bit packet counters
  with read-modify-write bypass and exact READ-clear.
- Updates through a 64-deep command FIFO, one key slot per table write, epoch
  flip with drain of the old epoch's keys and retire copy. Command errors halt
  the engine until cleared, and clearing flushes the queue.
- AXI4-Lite register window with status, interrupt and read-back. Every AXI
  channel has a two-entry buffer with a registered ready, so no AXI input
  reaches an output or goes past the window, and one write and one read per
  cycle are sustained. The C
  register header is `sw/include/cay_acl_regs.h`.
- Build options: `SrcTrieEn`, `PortRangeEn` and `CountersEn` remove the source
  trie, the range encoder and the counters. The smallest build removes all
  three and runs the same suite.
- Size parameters for layout runs only: `Banks`, `BankRules`, `TrieWords` and
  `TrieResults` build fewer banks, fewer rules per bank and smaller trie
  memories with the same ports and register map.

## Route lookup

The repository also holds `cay_route`, an IPv6 longest-prefix-match route
lookup for full tables (262,144 routes in one VRF beside 1,023 small VRFs). It
stands alone, with its own top `rtl/cay_route.sv`, file list
`rtl/cay_route.f`, package, testbench, documents and synthesis setup, and
shares only the generic wrappers with the classifier. It looks up one key per
clock with a fixed latency of 32 cycles and takes route changes without
stopping lookups. It is under development and has no release yet. Its
specification is `doc/route_interface.rst`, its verification guide
`doc/route_verification.rst`, and its C register header
`sw/include/cay_route_regs.h`.

```text
             +----------------+  walk   +---------+   +---------+   +---------+   +-------------+
 key_i ----->| key front end  |-------->| level 1 |-->| level 2 |-->| level 3 |-->| route level |--+
 (valid/     | input register,|         |   64    |   |   256   |   |  1,024  |   |   20,480    |  |
  ready)     | credits, slots,|         | buckets |   | buckets |   | buckets |   |   buckets   |  |
             | VRF table 1,024|         | 4,096 b |   | 4,096 b |   | 4,096 b |   |   2,048 b   |  |
             +----------------+         +---------+   +---------+   +---------+   +-------------+  |
                     ^                       ^             ^             ^               ^          |
                     |   slot registers, loaded once per command (bucket word or VRF entry)         |
 AXI4-Lite --> [register window, command FIFO 64] --> [update engine: staging, form check,          |
                     ^                                  parity, one slot command in flight]         |
                     |                                                                               |
 result_o <--------- | ------------------------- [result queue 64, credits, counters] <-------------+
 (valid/ready)       +---- credit return
```

- Tree of wide SRAM buckets: a bucket holds a pivot length and up to 46
  (upper levels) or 23 (route level) sorted entries of a length, 64 suffix
  bits below the pivot and a payload. Each level compares the key with every
  entry of one bucket in parallel and takes the first match. A VRF table
  entry names the level and bucket where a VRF's walk starts.
- One even-parity bit per 128-bit group of every bucket word and one per VRF
  entry, computed by the engine. A parity error on a lookup ends the key with
  status ERROR and records the table and index of the first error.
- Hitless updates: every write rides a slot marker through the same pipeline
  as the keys, so each key walks the tables as they stood at its acceptance.
  The host writes new buckets into free places and links them with one write.
- The engine checks the form of every bucket it writes (lengths, order,
  default child of every upper bucket, payload range) and halts on any
  command error or FIFO overflow until the host clears it, which flushes the
  queue and the staging buffer.
- Memories on ASAP7: 737 macros (720 `fakeram7_256x256`, 16
  `fakeram7_64x256`, one `fakeram7_2048x39`), with only the addressed row of
  macros enabled.

Measured results of the route lookup. Tests are listed in `dv/tests/list.txt`
(and the long churn in `dv/tests/list_long.txt`), and each prints its figures
in its log under `build/test/logs/`. Targets are the route plan's:

| Figure | Target | Measured | Measured by |
|--------|--------|----------|-------------|
| Keys accepted per cycle, no updates, sink always ready | exactly 1.0 | 1.0000 (10,240 keys in 10,240 cycles) | `make test`, `route_throughput` |
| Keys accepted per cycle, one slot command every 64 cycles (bucket writes to every level, VRF writes and reads) | at least 0.98 | 0.9844 (12,600 keys in 12,800 cycles, 200 slots for 200 commands) | `make test`, `route_throughput` |
| Latency from key to result | exactly 32 cycles | 32 for every key checked with the queue empty and the sink ready, in every test (204,481 keys in `route_vrf_replace_full`) | `make test` |
| Capacity shapes, full size | every shape loads and classifies | public table 262,144 + 16,368 routes, data-centre hosts 133,120, isolated hosts 16,384, nesting 257: all classify with no key misrouted (the three large shapes preloaded through the memory hierarchy, each beside a window-loaded test of the same shape at a smaller size) | `make test`, `route_capacity_*` |
| Route churn, 20,000 changes on the full public table, full-rate keys, random sink backpressure | no key misrouted, lost, duplicated, reordered or stalled beyond its slot, each address switches once | met: 3,599,708 keys checked; bucket writes per change mean 1.57, maximum 94 (335 splits, 603 merges) | `python3 dv/run_tests.py --test-list dv/tests/list_long.txt route_churn_long` (outside CI; `route_churn` runs 300 changes in CI) |
| VRF of 16,384 routes replaced under full-rate keys | old answers before the VRF write, new after, exactly | met, twice, checked against the link slot | `make test`, `route_vrf_replace_full` |
| Full-size timing, before placement | 450 MHz at the slow corner | met with the macro arcs at typical: +484.9 ps worst slack (engine to a slot register's clock gate), +1,176.5 ps worst flop to flop (1,011.6 ps of logic); 373,608 cells, 78,916 flops, 737 macros | `make synth-route` |
| Update protocol model | correct runs pass, faulty variants give counterexamples | 2 correct runs pass (up to 96,957 states), 4 faulty variants each give a counterexample | `make model` |
| Formal proofs | all pass | 3 of 3 unbounded proofs pass (window, engine, front end) | `make formal` |
| Coverage of the route lookup's files | 90 % of lines and branches, every cover point | 94.4 % lines (272 of 288), 100.0 % branches (190 of 190), every cover point hit but `UpperMiss_C`, excluded because the form check makes it unreachable | `make coverage` after `make test`, in `.ci/run` |
| Mutants of the route lookup | every one killed, at most two waived | 29 of 30 killed, R12 waived (a marker flop's reset value that no port can show) | `make mutants`, in `.ci/run` |

Layout of the route units (`make pnr-route-<unit> PNR_CORES=4
PNR_DIR=build/pnr-route`, first attempts, four threads at `nice` 10 beside
other jobs):

| Unit | Size and die | Result |
|------|--------------|--------|
| `cay_route_frontend` | full, one `fakeram7_2048x39`, 48 x 192 um, 5,762 cells | passed: 0 DRC, setup +622.1 ps (WC) and +634.5 ps (BC), hold +37.7 ps (WC) and +3.2 ps (BC), 6.3 minutes, 2.4 GB |
| `cay_route_window` | full, 70.1 um square, 15,213 cells at 46 % | passed: 0 DRC, setup +992.5 / +1,518.0 ps, hold +58.9 / +44.8 ps, 38.4 minutes, 5.4 GB |
| `cay_route_result` | full, 70.8 um square, 15,548 cells at 46 % | passed: 0 DRC, setup +821.5 / +1,334.1 ps, hold +36.8 / +37.5 ps, 36.7 minutes, 5.5 GB |
| `cay_route_level_upper` | level 1 form, 1,024-bit words, four `fakeram7_64x256`, 136 um square, 20,669 cells | failed on hold: 0 DRC, setup +608.1 / +626.1 ps, hold -9.5 / -19.8 ps at the macro write data pins, 66.3 minutes, 8.5 GB |
| `cay_route_level_route` | route level form, 512-bit words, four `fakeram7_256x256`, 128 x 204 um, 19,694 cells | failed on hold: 0 DRC, setup +548.4 / +594.7 ps, hold +22.1 / -11.5 ps at the macro write data pins, 47.4 minutes, 7.9 GB |
| `cay_route_engine` | full, 8,320 pins on a 460 um die | not run |

The PDK has only a typical Liberty view of each macro (0.7 V, 25 C), and both
corners use it. The WC and BC slacks of `cay_route_frontend`,
`cay_route_level_upper` and `cay_route_level_route` therefore time every path
that starts or ends at a macro (read data out, address, enable and write data
in, the hold at the write data pins) at typical, which misses the requirement
of slow- and fast-corner slacks on those paths (known issues).

Not yet run for the route lookup: the levels' second layout attempt (hold
repaired with a margin), the engine's layout and the gate-level checks. The
known issues list the rest.

## Layout

| Folder | Contents |
|--------|----------|
| `rtl/` | The designs, file lists `cay_acl.f`, `cay_acl_min.f`, `cay_acl_small.f` and `cay_route.f`, lint waivers of each block |
| `dv/tb/` | Testbenches, reference model, host model |
| `dv/tests/` | Test list, test inputs in `cases/` |
| `dv/formal/` | SymbiYosys proofs |
| `dv/model/` | Murphi models of the update protocol |
| `dv/mutants/` | Mutant table, its draw and run scripts |
| `dv/macros/` | Simulation models of the ASAP7 memory macros |
| `dv/gate/` | Gate-level reset check and netlist wrapper for the top-level testbench |
| `doc/` | Interface specification, user guide, verification, design review, known issues |
| `syn/` | ORFS configuration, unit sizes for layout, constraints, timing and layout checks |
| `sw/include/` | C register headers of both blocks |

## Running

The test command is `bash .ci/run`. It installs what is missing from Debian
(ccache among them), checks the tools, then runs `make test` and `make
coverage` on every core, with `make lint`, `make elab`, `make formal` and `make
mutants` beside them at a lower priority, and prints each step's time. Every
Verilator build compiles through ccache, with the cache in `build/ccache`, so a
rebuild after a small RTL change recompiles only the C++ files that changed.
A hang is found by each testbench's cycle watchdog. The wall-clock limit of a
test is four times its `timeout=` field in `dv/tests/list.txt`, and at least
1,200 s, and a test stopped by it is reported as stopped by the wall-clock
limit. Each target can also be run alone:

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the classifier's default, smallest, `small` and macro builds and the route lookup's builds with and without macros, and both register headers |
| `make test` | Every test of `dv/tests/list.txt` under Verilator, assertions on, with coverage counters in the top-level and wrappers testbenches |
| `make elab` | Yosys elaboration of the classifier's builds and the route lookup, checks for latches, loops and drivers |
| `make coverage` | Line, branch and cover-point coverage of the top-level and wrappers tests, from the data of `make test` when run after it |
| `make formal` | SymbiYosys proofs |
| `make mutants` | The mutant table against its tests: the reference tests run on the unmutated builds of `make test`, each mutant is built from the compiler cache, and eqy proves the two equivalent mutants |
| `make model` | Murphi protocol models (needs the `rumur` package), outside CI |
| `make synth` | ORFS synthesis of the full default build for ASAP7 and timing at the slow corner, outside CI |
| `make synth-route` | ORFS synthesis of the route lookup at full size for ASAP7 and timing at the slow corner, outside CI |
| `make synth-unit UNIT=<module>` | The same for one classifier unit at full size |
| `make pnr` | ORFS layout of the units of `syn/units.mk`, one at a time, and the pass check `syn/check_pnr.py`, outside CI |
| `make gate-reset`, `make gate-test` | Gate-level checks of the `small` build (`rtl/cay_acl_small.f`): reset from X in Icarus with the ASAP7 cell models, and one top-level test under Verilator on the netlist with each cell replaced by its Liberty function, outside CI |

The long variants of the change tests, with 200 changes per shape, run with
`python3 dv/run_tests.py --test-list dv/tests/list_long.txt`, outside CI.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Icarus Verilog, OpenROAD flow scripts in `$FLOW_HOME`, Python 3 and GCC.

## Measured results

Figures from `make test` are printed by the named test in its log under
`build/test/logs/`. Targets are the requirement's.

| Figure | Target | Measured | Measured by |
|--------|--------|----------|-------------|
| Keys accepted per cycle, no updates, sink always ready | exactly 1.0 | 1.0000 (20,000 keys in 20,000 cycles) | `make test`, `acl_throughput` |
| Keys accepted per cycle, one table write every 64 cycles | at least 0.98 | 0.9844 (18,900 keys in 19,200 cycles) | `make test`, `acl_throughput` |
| Latency from key to result | exactly 44 cycles | 44 for all 39,106 results checked | `make test`, `acl_throughput` |
| Banks compared per lookup, 8 classes over 16 banks | at most 3.0 | 1.910 (34,408 banks for 18,010 keys, equal to the count from the reference model's class table) | `make test`, `acl_banks` |
| Re-encode of 1,000 referenced prefixes, 2,048 rules, full-rate keys | no key lost, stalled or misclassified | 179,438 keys in 183,424 cycles with 3,986 slots, none misclassified | `make test`, `acl_reencode` |
| Single-prefix deletes and adds near 8,192 prefixes, four shapes, full-rate keys, sink backpressure | every change commits, no key misclassified | 30 of 30 committed per shape in each build, none misclassified | `make test`, `acl_churn_*` |
| Re-encode of 1,000 prefixes on a trie filled to 8,192 | no key lost, stalled or misclassified | 103,883 keys in 106,190 cycles with 2,307 slots, none misclassified | `make test`, `acl_reencode_full` |
| Rule modifications and moves at 2,040 of 2,048 rules | no key misclassified | 72 modified, 110 moved, 18 rejected before writing (no free index keeps the order) | `make test`, `acl_rule_churn` |
| Encoder example, maximum label length (basic, exclusive, adaptive) | 7, 6, 4 | 7, 6, 4 | `make test`, `host_model` |
| Tests, both blocks | all pass | 171 passed, 0 failed: the classifier's 109 and the route lookup's 62 (861 s on 8 cores in `.ci/run`, revision 1.1) | `make test` |
| Formal proofs, both blocks | all pass | 9 of 9 unbounded proofs pass: the classifier's 6 and the route lookup's 3 (100 s in `.ci/run`, revision 1.1) | `make formal` |
| Coverage of the top-level, wrappers and formal simulation tests | 90 % of lines and branches per block, every cover point | classifier 100.0 % lines and 98.9 % branches, route lookup 94.4 % lines and 100.0 % branches, every cover point hit but one excluded with its reason (`.ci/run`, revision 1.1) | `make coverage` after `make test` |
| Mutants, classifier | every one killed, at most two waived | 27 killed, 3 proved equivalent by eqy (M04, M21, M32), none waived (`.ci/run`, revision 1.1) | `make mutants` |
| AXI writes and reads per cycle, BREADY and RREADY high | one of each per cycle | 1.000 writes and 1.000 reads per cycle (64 of each in 64 cycles), each answered 2 cycles after acceptance | `make test`, `acl_axi_throughput` |
| Synthesis, full size | 450 MHz at the slow corner | +487.4 ps worst slack before placement, met (revision 1.1), with the macro arcs at typical | `make synth` |
| CI run time, 8 cores, both blocks | about half an hour | 1,825 s in the last run with 171 tests beside no other job, 25 s over the half hour, every step passed (lint 194 s, test 861 s, elab 183 s, coverage 1 s, formal 100 s, mutants 1,348 s, run side by side) | `.ci/run` on a clean clone with an empty HOME |
| CI run time, 2 cores | about half an hour | missed: stopped after 96 minutes in `make test` with 19 of 89 tests passed and none failed, beside layouts on the other cores; 5,645 s in the last complete run, before the shared builds | `.ci/run` under `taskset -c 0,1` |

Trie words used per stage (stages 1 to 15) by the four 8,192-prefix capacity
shapes, from `make test` (`host_model`), each also classified end to end by an
`acl_capacity_*` test. The host leaves 256 words free in each stage for later
changes while the set still fits:

| Shape | Words per stage 1 to 15 |
|-------|-------------------------|
| Clustered prefixes | 1 16 762 768 768 768 768 125 0 0 0 0 0 0 0 |
| One /128 host in each of 8,192 /64s | 1 32 768 768 512 0 0 0 0 0 0 0 0 0 0 |
| 8,192 random hosts in 32 /64s | 1 32 766 768 768 768 768 768 768 768 363 0 0 0 0 |
| Hosts ::1 and ::2 in each of 4,096 /64s | 1 16 768 768 768 768 768 256 0 0 0 0 0 0 0 |

Full-size synthesis (`make synth`, ORFS Yosys and OpenSTA for ASAP7 at the
slow corner, before placement, ideal clock, 2,222 ps). Each group of tables
holds its own clock-gated slot register, loaded by the update engine, so that
no net of the top level other than the reset has more than 64 loads. The
figures are from revision 1.1, which adds a field clock gate to each of the
2,048 rule entries and sets read-back valid only for the last READ pushed.
`make synth NPROC=4` took 15 minutes at nice 5 beside test builds:

| Figure | Value |
|--------|-------|
| Cells | 4,287,399 |
| Flops | 711,582 |
| Clock gates | 4,136 |
| Macros | 480 `fakeram7_256x256`, 34 `fakeram7_2048x39`, 16 `fakeregfile_128x64` |
| Area | 2.06 mm2, of which 1.44 mm2 in macros |
| Worst slack, register to register | +487.4 ps (a bank's retire copy strobe `retire_q` to an entry's clock gate) |
| Worst slack, input to register | +611.1 ps (`test_en_i` to a bank's clock gates) |
| Worst slack, register to output | +1,317.0 ps (result queue read pointer to `result_o`) |
| Worst slack, input to output | no path |
| Window buffer to the farthest slot register gate | +573.3 ps (write address buffer valid, through the engine's load enable) |
| AXI inputs past the register window | no path |

The macros are timed with their only Liberty view, at the typical corner
(0.7 V, 25 C), so the figures above are slow-corner figures for the cells but
typical ones for the paths that start or end at a macro (known issues). The
named paths and the logic delay of each bank stage (every one under 1.1 ns)
are in the timing section of `doc/verification.rst`.

Layout (`make pnr`). The block is far past what one layout run can take, so
`make pnr` lays out units one at a time at the sizes of `syn/units.mk`, from
one `syn/config.mk` and one `syn/cay_acl.sdc`, and checks each with
`syn/check_pnr.py`. Units without a size parameter are laid out at full size.
A trie stage is laid out with 64 words (four 64 x 256 macros instead of
sixteen 256 x 256 macros) and the trie result table with 2,048 of its 16,384
entries (one row of two 2048 x 39 macros instead of eight), because only the
row select differs. A rule bank is laid out with 8 of its 128 entries, which
are all alike. Each unit's ports carry only what it uses, and each die is
sized for its cells at about 40 % to 50 % utilization unless its pins need
more edge (layout section of `doc/verification.rst`). The logic that the rule
array and the label tries hold around their child units (slot register
copies, key assembly, rule valid read select, read-back merge) and the top
level are in no layout run and are timed only by `make synth`. All nine
units passed. Eight were laid out on revision 1.1 with `make pnr-<unit>
PNR_CORES=8 PNR_DIR=build/pnr`, one layout at a time with 8 threads, and
`python3 syn/check_pnr.py build/pnr/<unit>` printed PASS for each.
Synthesis, gate-level builds and test builds ran beside the trie root, trie
stage, key front end, resolve and register window at nice 10. The update
engine keeps its release 1.0 layout, because revision 1.1 synthesizes it to
the same netlist (Revision 1.1 below):

| Unit | Size | Result | Measured by |
|------|------|--------|-------------|
| `cay_tcam_bank` | 8 of 128 entries, 553 pins, 74 um square die, 15,877 cells, 2,496 um2 at 48 % | passed on revision 1.1: 15,346 nets routed, none unrouted, no overflow, 0 DRC after seven passes (6,871 after the first); setup +530.7 ps (WC), +587.9 ps (BC); hold +39.1 ps (WC), +39.7 ps (BC); recovery +1,631.0 ps and removal +36.3 ps (WC); 88.5 minutes with 8 threads (detailed routing 65 minutes) on a machine shared with tests, synthesis and other jobs, 7.1 GB | `make pnr-cay_tcam_bank PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_trie_stage` | 64 words, 2,601 pins, 4 macros, 144 um square die, 17,034 cells, 7,844 um2 at 39 % | passed on revision 1.1: 16,203 nets routed, none unrouted, no overflow, 0 DRC after five passes (4,586 after the first); setup +283.0 ps (WC), +1,092.2 ps (BC); hold +36.2 ps (WC), +21.0 ps (BC); recovery +1,621.0 ps and removal +41.2 ps (WC); 23.1 minutes (detailed routing 14 minutes), 10.4 GB | `make pnr-cay_trie_stage PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_reg_window` | full size with the registered AXI channels, 1,213 pins, 22,758 cells, 3,047 um2 at 48 % | passed on revision 1.1: 22,655 nets routed, none unrouted, no overflow, 0 DRC; setup +964.4 ps (WC), +1,342.8 ps (BC); hold +49.6 ps (WC), +41.5 ps (BC); recovery +1,181.7 ps and removal +58.3 ps (WC); 17.3 minutes with 8 threads beside the gate-level synthesis, 8.2 GB | `make pnr-cay_reg_window PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_port_range` | full size, 147 pins, 11,686 cells, 1,364 um2 at 48 % | passed on revision 1.1: 11,115 nets routed, none unrouted, no overflow, 0 DRC; setup +618.3 ps (WC), +637.9 ps (BC); hold +32.8 ps (WC), +30.4 ps (BC); recovery +1,185.3 ps and removal +60.5 ps (WC); 14.8 minutes with 8 threads beside tests and mutants, 7.4 GB | `make pnr-cay_port_range PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_key_frontend` | full size, 875 pins, 8,586 um2 die, 30,172 cells, 4,140 um2 at 51 % | passed on revision 1.1: 29,125 nets routed, none unrouted, no overflow, 0 DRC after four passes (7,252 after the first); setup +630.8 ps (WC), +644.7 ps (BC); hold +25.9 ps (WC), +19.4 ps (BC); recovery +1,100.6 ps and removal +25.0 ps (WC); 22.6 minutes (detailed routing 12 minutes), 10.1 GB | `make pnr-cay_key_frontend PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_update_engine` | full size, 1,125 pins, 68 um die (set by the pins), 8,481 cells, 956 um2 at 22 % | passed on release 1.0, whose netlist 1.1 keeps: 7,745 nets routed, none unrouted, no overflow, 0 DRC; setup +853.5 ps (WC), +1,125.2 ps (BC); hold +50.1 ps (WC), +46.9 ps (BC); recovery +1,241.9 ps and removal +39.4 ps (WC); 25 minutes, 5.0 GB | `make pnr-cay_update_engine PNR_CORES=8` |
| `cay_trie_root` | full size, 2,504 pins, 140 um square die (set by the pins), 42,233 cells, 4,701 um2 at 25 % | passed on revision 1.1: 40,911 nets routed, none unrouted, no overflow, 0 DRC after seven passes (10,185 after the first); setup +398.1 ps (WC), +910.9 ps (BC); hold +29.2 ps (WC), +21.4 ps (BC); recovery +1,143.9 ps and removal +32.4 ps (WC); 57.1 minutes (detailed routing 41 minutes), 15.9 GB | `make pnr-cay_trie_root PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_trie_result` | 2,048 of 16,384 entries, 236 pins, 2 macros, 92 x 192 um die, 5,123 cells, 6,999 um2 at 41 % | passed on revision 1.1, with hold repaired at the 50 ps margin of `syn/units.mk`: 1,268 nets routed, none unrouted, no overflow, 0 DRC after five passes (77 after the first); setup +897.7 ps (WC), +1,341.1 ps (BC); hold +35.1 ps (WC), +23.7 ps (BC); recovery +1,619.7 ps and removal +74.7 ps (WC); 5.5 minutes beside tests and mutants, 4.1 GB. Without the margin, the first layout of release 1.0 missed hold by 28.9 ps (WC) from the slot data inputs to the macro write data pins | `make pnr-cay_trie_result PNR_CORES=8 PNR_DIR=build/pnr` |
| `cay_resolve` | full size, 2,323 pins, 18 macros placed by `syn/macro_resolve.tcl`, 200 x 192 um die, 53,615 cells, 17,594 um2 at 47 % with the macros | passed on revision 1.1, with hold repaired at the 50 ps margin of `syn/units.mk`: 49,908 nets routed, none unrouted, no overflow, 0 DRC after seven passes (12,469 after the first); setup +470.9 ps (WC), +624.7 ps (BC); hold +63.3 ps (WC), +22.9 ps (BC); recovery +1,313.1 ps and removal +149.2 ps (WC); 47.4 minutes (detailed routing 24 minutes), 18.6 GB. Without the margin, the first layout of release 1.0 routed with 0 DRC but missed hold at BC by 5.4 ps from the counter flops to a register file's write data pins | `make pnr-cay_resolve PNR_CORES=8 PNR_DIR=build/pnr` |

Both corners read the macros' typical Liberty views (0.7 V, 25 C), the only
ones the PDK has. The WC and BC slacks of `cay_trie_stage`, `cay_trie_result`
and `cay_resolve` therefore time every macro arc at typical. This covers the
macro read data to flops (the trie stage's +283.0 ps at WC starts there), the
flops to the macro address, enable and write data pins, and the hold repairs
at the write data pins of the trie result table and the resolve. It misses
the requirement of slow- and fast-corner slacks on those paths (known issues).

Gate level, on the netlist of the `small` build (one bank of 16 rules, 64 trie
words per stage, 256 results, no source trie, ranges or counters), from
revision 1.1. The method is in the gate-level section of
`doc/verification.rst`:

| Check | Result | Measured by |
|-------|--------|-------------|
| Synthesis | 345,118 cells, of which 35,411 flops, 39 clock gate latches, 60 `fakeram7_64x256` and 4 `fakeram7_2048x39` macros, 220 s at nice 10 beside a layout run | `make gate-reset` |
| Reset from X in Icarus with the ASAP7 cell models | passed: every control output known in reset and in the 400 cycles after it, `key_ready_o` rising 2 cycles after reset | `make gate-reset` |
| `small_classify` under Verilator, each cell replaced by its Liberty function | passed: 3,008 results with 1,792 hits and no mismatch, 7 of them checked at exactly 44 cycles, in 18 s after a build of 22 minutes (19 minutes of Verilator, 4 minutes of C++) at nice 10 | `make gate-test` |

## Revision 1.1

Revision 1.1 revises release 1.0 with the same ports, registers, slot timing
and 44-cycle latency. Every unit's layout matches its 1.1 netlist, and 1.1
has passed `make synth`, `make gate-reset` and `make gate-test` (figures
above).

It is called a revision and not a release because the VERSION register still
reads 0x00010000. A release 1.1 that sets VERSION to 0x00010001 changes the
register window's netlist by the constant, so it needs one more layout of
`cay_reg_window` and the gate-level checks again. The revision makes these
changes:

- ENGINE read-back valid is set only when the data of the last READ pushed
  has been captured. The register window follows the READs in the command
  FIFO, the READ that the engine took in the last cycle and the READs
  started and not yet captured, and marks the last READ lost when it is
  discarded or flushed. Before, the capture of an earlier READ set the bit,
  so the documented read steps could return another READ's data.

- The value and care flops of each rule entry have a clock gate of their
  own, opened only by a write of the rule's fields, so the retire copy after
  a FLIP no longer clocks them. The label halves and valid bits stay on the
  entry's gate, which the retire copy opens.
- The widths of the AXI ports, the register fields, the epoch pairs, the
  package fields, the trie decode and the SRAM macro geometry are named
  constants of `rtl/cay_acl_pkg.sv` or local parameters. The fillers of both
  trie word types follow from `TrieWordWidth`, and the trie stage checks
  both widths.
- The seven units that decode the update slot call one package function,
  `slot_decode`.
- `HaltFollowsStatus_A` tests the same `CommandErrorMask` as the flush.
- `CommandErrorMask` is built by the package function
  `command_error_mask()`, because Icarus cannot parse a struct pattern with
  member names, and `make gate-reset` failed on it.
- The host model times its staging less the cost of one clock read, and
  counts the root prefix among the staged ones.

Each check of the revision, with the command that measured it:

| Check | Figure | Measured by |
|-------|--------|-------------|
| Value and care flops clocked only on field writes | 135 clock edges in `match_unit`, each for a field write to its entry, none on a RULE_VALID write or a retire copy; a copy of the tree with the 1.0 gating failed all three match tests | `make test` (`match_unit`, `match_unit_min`, `match_unit_counter_carry`) |
| Layouts on 1.1 | `cay_tcam_bank`, `cay_port_range`, `cay_trie_result`, `cay_trie_root`, `cay_trie_stage`, `cay_key_frontend`, `cay_resolve` and `cay_reg_window` passed, every net routed, 0 DRC, tightest setup +283.0 ps (trie stage, WC, macro arcs at typical) and tightest hold +19.4 ps (key front end, BC) (layout table above) | `make pnr-<unit> PNR_CORES=8 PNR_DIR=build/pnr`, then `python3 syn/check_pnr.py build/pnr/<unit>` |
| Read-back valid only for the last READ pushed | `acl_readback_two_reads`, `acl_readback_lost_reads` (both builds) and `acl_readback_counter_clears` pass, and each failed on the design before the rule; the window proof's `ReadbackValidRule_P` passes unbounded and fails on a copy with the old set rule; the command model passes and its variant with the old rule gives its counterexample | `make test`, `make formal`, `make model` |
| Units with the same netlist as their 1.0 layout | `cay_update_engine`: equal cells, flops, clock gates, area and worst slack per path group | `make synth-unit UNIT=<unit> NPROC=2` on both trees |
| Units mapped differently | `cay_key_frontend`, `cay_port_range`, `cay_resolve`, `cay_trie_root`, `cay_trie_stage` and `cay_trie_result`: logic equivalent to 1.0, but synthesis maps the shared slot decode to a different netlist, so each was laid out again on 1.1 (row above) | `make synth-unit UNIT=<unit> NPROC=2` on both trees, and a Yosys equivalence check run by hand (layout section of `doc/verification.rst`) |
| Full-size synthesis | met before placement, worst slack +487.4 ps, 4,136 clock gates (table above) | `make synth NPROC=4` |
| Gate level, `small` build | reset from X passed; `small_classify` passed with 3,008 results and no mismatch (table above) | `make gate-reset`, `make gate-test` |
| Top level and rule array | equivalent to 1.0 at full size, children as boxes | eqy, run by hand (no make target) |
| Tests | all 109 classifier tests passed, beside the route lookup's 62 | `make test` in `.ci/run` on a clean clone |
| Lint and elaboration | passed, 4,136 latches, all in `cay_clock_gate` | `make -j2 lint`, `make -j2 elab` |
| Formal proofs | 6 of 6 classifier proofs pass, beside the route lookup's 3 | `make formal` in `.ci/run` |
| Known issues hold no data corruption, hang or missing feature | none listed; the deviations and missed targets that remain are listed in `doc/known_issues.rst` | `doc/known_issues.rst` |
| Mutants | M06, M09, M10 and M25 left the table because the slot decode removed their lines, and M32 to M35 were drawn in their place from the control lines of the same units. M33, M34 and M35 were killed and M32 (`- 2'b1` for `- 1'b1`, the same value) was proved equivalent by eqy. M11 and M31, whose window lines moved with the read-back rule, were killed again. The other 24 rows follow their moved lines and were not run again | `make mutants MUTANT_ARGS="--ids M32 M33 M34 M35"`, `python3 dv/mutants/run.py --ids M11 M31` |

The revision passed `.ci/run` on a clean clone (lint, test, elab, coverage,
formal and mutants, figures in Measured results above). `make synth`, `make
gate-reset`, `make gate-test` and the layout of the register window ran on
the RTL as it stands. The layouts of the trie root, trie stage, key front end
and resolve ran on the tree just before the command error mask became a
package function, which only the register window uses.

The revision carries deviations and misses, each with its reason in
`doc/known_issues.rst`. Among them: the trie root is held in flops rather
than SRAM, the memory macros are timed with their typical views at the slow
and fast corners, the builds that leave out one option alone are linted and
elaborated but not simulated, the smallest build runs 45 of the 49 default
top-level tests, the gate-level checks run on the `small` build only, the
logic around the array's banks and the tries' stages and the top level are
in no layout run, and CI on two cores misses its half-hour aim.

Open points, failed targets and checks that were not run are listed in
`doc/known_issues.rst`.
