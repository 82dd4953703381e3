# Cayuga-ACL

Cayuga-ACL is an IPv6 ingress ACL classifier IP block in SystemVerilog. It holds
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

 AXI4-Lite ---> [register window, command FIFO 64] ---> [update engine, epochs] ---> slot bus to every table
```

## Features

- One key per clock at 450 MHz (target), 44 cycles from key to result.
- Source and destination label tries: tree bitmap with 8-bit strides, leaf
  records and skip bytes over 15 stages of 1,024 x 1,024-bit SRAM, with a
  16,384-entry result table holding a label per epoch.
- 16 banks of 128 ternary rules, one clock gate per rule, per-bank operand
  registers loaded only for the banks that a 16-entry class table enables.
- Label bits qualified by the key's label lengths, so a short label never
  matches a longer one on its zero padding.
- 8 programmable port ranges per field and epoch.
- Lowest-index rule wins, 2,048 x 64-bit action SRAM, 64-bit packet counters
  with read-modify-write bypass and exact READ-clear.
- Updates through a 64-deep command FIFO, one key slot per table write, epoch
  flip with drain of the old epoch's keys and retire copy. Command errors halt
  the engine until cleared, and clearing flushes the queue.
- AXI4-Lite register window with status, interrupt and read-back. The C
  register header is `sw/include/cay_acl_regs.h`.
- Build options: `SrcTrieEn`, `PortRangeEn` and `CountersEn` remove the source
  trie, the range encoder and the counters. The smallest build removes all
  three and runs the same suite.

## Layout

| Folder | Contents |
|--------|----------|
| `rtl/` | The design, file lists `cay_acl.f` and `cay_acl_min.f`, lint waivers |
| `dv/tb/` | Testbenches, reference model, host model |
| `dv/tests/` | Test list, test inputs in `cases/` |
| `dv/formal/` | SymbiYosys proofs |
| `dv/model/` | Murphi models of the update protocol |
| `dv/mutants/` | Mutant table, its draw and run scripts |
| `dv/macros/` | Simulation models of the ASAP7 memory macros |
| `doc/` | Interface specification, user guide, verification, design review, known issues |
| `syn/` | ORFS configuration and constraints |
| `sw/include/` | C register header |

## Running

The test command is `bash .ci/run`. It checks the tools and runs `make lint`,
`make test`, `make elab`, `make formal` and `make mutants`. Each target can also
be run alone:

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the default, smallest and macro builds |
| `make test` | Every test of `dv/tests/list.txt` under Verilator, assertions on |
| `make elab` | Yosys elaboration, checks for latches, loops and drivers |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests (outside CI) |
| `make formal` | SymbiYosys proofs |
| `make mutants` | The mutant table against its tests |
| `make model` | Murphi protocol models (needs the `rumur` package) |
| `make synth` | ORFS synthesis for ASAP7 and timing at the slow corner |
| `make synth-unit UNIT=<module>` | The same for one unit at full size |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
OpenROAD flow scripts in `$FLOW_HOME`, Python 3 and GCC.

## Measured results

Figures from `make test` are printed by the named test in its log under
`build/test/logs/`. Targets are the requirement's.

| Figure | Target | Measured | Measured by |
|--------|--------|----------|-------------|
| Keys accepted per cycle, no updates, sink always ready | exactly 1.0 | 1.0000 (20,000 keys in 20,000 cycles) | `make test`, `acl_throughput` |
| Keys accepted per cycle, one table write every 64 cycles | at least 0.98 | 0.9844 (18,900 keys in 19,200 cycles) | `make test`, `acl_throughput` |
| Latency from key to result | exactly 44 cycles | 44 for all 39,104 results checked | `make test`, `acl_throughput` |
| Banks compared per lookup, 8 classes over 16 banks | at most 3.0 | 1.907 | `make test`, `acl_banks` |
| Re-encode of 1,000 referenced prefixes, 2,048 rules, full-rate keys | no key lost, stalled or misclassified | 179,434 keys in 183,420 cycles with 3,986 slots, none misclassified | `make test`, `acl_reencode` |
| Encoder example, maximum label length (basic, exclusive, adaptive) | 7, 6, 4 | 7, 6, 4 | `make test`, `host_model` |
| Tests | all pass | 46 passed, 0 failed | `make test` |
| Formal proofs | all pass | 5 of 5 unbounded proofs pass | `make formal` |
| Coverage of the top-level tests | 90 % of lines and branches, every cover point | 100.0 % lines, 98.8 % branches, 13 of 15 cover points | `make coverage` (outside CI) |
| Mutants | every one killed, at most two waived | 28 killed, 2 waived as equivalent (M04, M21) | `make mutants` |
| Synthesis, full size | 450 MHz at the slow corner | not reached, see `doc/known_issues.rst` | `make synth` |

Trie words used per stage (stages 1 to 15) by the four 8,192-prefix capacity
shapes, from `make test` (`host_model`), each also classified end to end by an
`acl_capacity_*` test:

| Shape | Words per stage 1 to 15 |
|-------|-------------------------|
| Clustered prefixes | 1 16 1018 1024 1024 843 51 0 0 0 0 0 0 0 0 |
| One /128 host in each of 8,192 /64s | 1 32 1024 1024 0 0 0 0 0 0 0 0 0 0 0 |
| 8,192 random hosts in 32 /64s | 1 32 1021 1024 1024 1024 1024 1024 322 0 0 0 0 0 0 |
| Hosts ::1 and ::2 in each of 4,096 /64s | 1 16 1024 1024 1024 1024 0 0 0 0 0 0 0 0 0 |

Unit synthesis (`make synth-unit`, ORFS Yosys and OpenSTA for ASAP7 at the
slow corner, before placement, 2,222 ps):

| Unit | Cells | Macros | Worst register-to-register slack |
|------|-------|--------|----------------------------------|
| `cay_trie_stage` (stage 1) | 16,639 | 16 | +803.8 ps |
| `cay_tcam_bank` (one of 16) | 217,195 | 0 | +544.5 ps |
| `cay_resolve` | 43,900 | 18 | +920.1 ps |

The SRAM address of a trie stage is computed from the previous stage's
registers (rank and chunk base add), so in a unit run it is an input path,
timed against an assumed input delay of 444 ps: +166.6 ps for
`cay_trie_stage`. It is timed register to register only in the whole-trie or
whole-block run.

Open points, failed targets and checks that were not run are listed in
`doc/known_issues.rst`.
