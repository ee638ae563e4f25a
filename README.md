# nanchang-vpu

nanchang-vpu is an out-of-order vector unit for the RISC-V V extension 1.0,
written in SystemVerilog. It has VLEN 512, ELEN 64, four 64-bit lanes, 64
renamed physical vector registers, a 32-entry reorder buffer, a 256-bit AXI4
master with 48 read and 16 write IDs, and SECDED on every stored vector bit.
One clock runs the whole unit, and the target is 400 MHz on ASAP7. The host
core dispatches vector instructions speculatively and is modelled in the
testbench only.

## Block diagram

```
            host dispatch, commit, kill, resolve          completion
                          |                                   ^
                          v                                   |
   +-------------+   +-----------+   +---------+   +----------+---------+
   | ncv_dispatch|-->| ncv_rename|-->| ncv_rob |-->| commit / flush bus |
   +-------------+   +-----+-----+   +---------+   +--------------------+
                           |
                           v
                    +-------------+   operand beats   +----------+
                    |  ncv_issue  |------------------>| ncv_ialu |--+
                    | 4 queues,   |------------------>| ncv_fpu  |--+
                    | scoreboard, |--- instruction -->| ncv_perm |--+
                    | sequencers  |                   +----------+  |
                    +------+------+                                 |
                           | reads                 writes           |
                           v                                        v
                    +-----------------------------------------------------+
                    |     ncv_vrf: 4 banks x 4 lanes, SECDED, bypass       |
                    +-----------------------------------------------------+
                           ^ store data, index, mask        ^ load data
                           |                                |
                    +------+------+   requests   +----------+---------+
                    |   ncv_agu   |------------->|      ncv_mem       |<--> AXI4
     MMU <--------->| micro-TLB   |              | 48 read, 16 write  |
                    +-------------+              | IDs, watchdog      |
                                                 +---------+----------+
                                                           | events
                                                 +---------v----------+
                                    APB <------->|      ncv_ras       |--> interrupt
                                                 +--------------------+
```

## Features

The following features are built and run in the top-level or unit tests.

| Area | Built |
|---|---|
| Front end | Decode of every V 1.0 encoding, legality and overlap checks, vl = 0 and vstart >= vl cases, four branch checkpoints, kill by tag, kill-all, resolve, precise traps with restart from vstart |
| Integer | Every integer and fixed-point instruction with vxrm and vxsat, 64x64 multiply-accumulate, radix-4 divider, carry-split sub-word adder |
| Floating point | FP32 and FP64 FMA family with widening forms, compares, min/max, sign injection, class, merge, every conversion, vfrec7, vfrsqrt7, divide and square root, all rounding modes and flags |
| Permutation | Slides, scalar moves, vrgather, vrgatherei16, vcompress, mask-logical and mask-scan instructions, viota, vid, integer reductions, FP reductions (ordered and unordered sums, min and max, widening forms) on the unit's own pipelined FP adder |
| Memory | Every V 1.0 access form: unit-stride, whole-register, mask, strided, indexed (ordered and unordered) and segment loads and stores, fault-only-first loads including segment forms, gathers whose elements in one 32-byte block share a read, ordered scatters with repeated addresses kept in element order, 16-entry micro-TLB with two misses outstanding, 48 read and 16 write IDs, load and store tables as deep as the ROB, store commit and drain, same-AWID ordering of overlapping writes, load hold against older stores, poisoned store data reported as a hardware error, watchdog with quarantine on its own reset |
| RAS | SECDED on the register file and both buffers, poison, APB counters of corrected and uncorrectable words (a buffer word is counted once, a stored register-file error again on every read), first-error log and interrupt |

Every instruction that `doc/interface.rst` section 4 calls legal executes.
`doc/known_issues.rst` lists every missed target, failing test and part of
the flow not yet done.

## Measured results

The following figures were measured on this repository. Each names the make
target that produced it. The five performance figures and the reads
outstanding were measured by their rows of `make test` on commit a5a0f1b.

| Result | Figure | Target | Make target |
|---|---|---|---|
| vle64 at LMUL 8 over 16 KiB, 40-cycle memory | 90.8 % of 32 B per cycle | 90 % | `make test` (`bw_vle64`) |
| vse64 at LMUL 8 over 16 KiB, 40-cycle memory | 94.1 % of 32 B per cycle | 90 % | `make test` (`bw_vse64`) |
| Dependent vfmacc.vv chain at LMUL 8 | 97.6 % of four FP64 FMAs per cycle | 90 % | `make test` (`fma_chain`) |
| Kill to next correct-path issue, 48 reads outstanding | 3 cycles | 6 cycles | `make test` (`kill_latency`) |
| vluxei64 gather, indices uniform over 1 MiB, index register loaded ahead | 0.768 elements per cycle (0.474 with each index load right before its gather) | 0.75 elements per cycle | `make test` (`gather`) |
| Reads outstanding | 48 from one gather or from vle64.v loads that each cross a 128-byte boundary. Not met by a vle64.v stream at LMUL 2, which keeps 16 (`doc/known_issues.rst`) | 48 | `make test` (`reads_outstanding`, `kill_latency`) |
| Full design at 400 MHz before placement, every unit synthesized and the netlists linked and timed as one | meets: worst setup slack 147.5 ps at the slow corner (WC) and 658.8 ps at the fast corner (BC), 1,363,849 cells (RTL of commit 60399a9, `syn/README.rst` section 6.4). The paths of the unbuffered top-level reset are timed only after layout | 0 ps | `make synth-hier` |
| Proofs of register ownership in rename, commit order and AXI ID pools at small sizes, and of the response entries of both memory engines at full size | 19 of 19 passed, every one unbounded except two covers (`bash .ci/run` on commit a5a0f1b) | all pass | `make formal` |
| Deliberate test bugs (mutants) killed | 64 of 65 in `bash .ci/run` on commit a5a0f1b (4,595 s at six jobs on a machine also running synthesis): row 25 waived as equivalent, proved by `make mutant-equiv` on commit e1d5d87 (Yosys and ABC `dsec`, product configuration, 180 s) | 65, at most two waived | `make mutants` |
| Line and branch coverage of the top-level suite | 99.2 % lines, 99.1 % branches (commit 1a69887, per unit in `doc/verification_plan.rst` section 5) | 90 % | `make coverage` |
| Layout of every unit at 400 MHz | Not met. `ncv_ras`, `ncv_dispatch` and `ncv_rename` at full size and `ncv_rob` and `ncv_agu` at reduced sizes routed with 0 DRC and no negative slack, and the lane modules of `ncv_ialu` and `ncv_fpu` listed in `syn/README.rst` section 6.3. `ncv_vrf` has failed three attempts, and `ncv_issue`, `ncv_perm` and `ncv_mem` are past what the flow routes on this machine even at their smallest configurations (`doc/known_issues.rst`) | every unit, no negative slack | `make pnr UNIT=<unit>` |

Spike comes from the PyPI package `spike`, which ships a Spike binary. It is
run with `--isa=rv64gcv_zvl512b`, because this build has no `--varch` option.

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, one module per file. `rtl/ncv.f` lists the shipped build, `rtl/ncv_sim_macros.f` the simulation models of the SRAM macros. |
| `dv/` | Verilator harness, reference model, unit testbenches, test list and inputs (`dv/tests/`), mutation tables, coverage scripts, lint waivers |
| `doc/` | Interface and microarchitecture specifications, RAS registers, verification plan, design review, known issues |
| `model/` | Murphi models of the AXI ID pools and the store ordering |
| `formal/` | SymbiYosys proofs |
| `syn/` | Synthesis and layout set-up for the OpenROAD flow on ASAP7 |
| `sw/` | C register header of the RAS block |

## Build and test

The test command is

```
make -k lint test elab formal mutants FORMAL_JOBS=4 MUTANT_JOBS=6
```

`.ci/run` installs what the checks need and runs this command. `make formal`
runs the SymbiYosys proofs in `formal/`, and `make mutants` applies each
deliberate test bug of `dv/mutants/table.tsv` and `dv/mutants/targeted.tsv` to a copy of the RTL and runs
its test. `make mutant-equiv` proves the waived row 25 equivalent to the
RTL. `make model` runs the Murphi models, `make coverage` measures line
and branch coverage of the top-level suite, and `make synth` and `make pnr`
run the implementation flow (`make synth-hier` synthesizes the units one at
a time and times the linked netlist, and `make gate UNIT=<unit>` runs a
unit testbench and a reset check from unknown state on a unit netlist).
These do not run in CI. The unit testbench and the reset check pass on
every unit netlist that has a testbench (all but `ncv_vrf`, which passes the
reset check), for `ncv_mem` on a netlist of earlier RTL. `make gate-top-sim`
passes a top-level test on the linked netlist, and `make gate-top-xinit`
passes the reset check on it. The linked netlist was built from the RTL of
commit cdbc252, and the memory unit has changed since (`syn/README.rst`
section 6.5, which gives the commit of each run).
