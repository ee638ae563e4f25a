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

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, one module per file. `rtl/ncv.f` lists the shipped build, `rtl/ncv_sim_macros.f` the simulation models of the SRAM macros. |
| `dv/` | Verilator harness, reference model, unit testbenches, test inputs (`dv/tests/cases/`) |
| `doc/` | Interface and microarchitecture specifications, RAS registers, verification plan, design review, known issues |
| `model/` | Murphi models of the AXI ID pools and the store ordering |
| `formal/` | SymbiYosys proofs |
| `syn/` | Synthesis and layout set-up for the OpenROAD flow on ASAP7 |
| `sw/` | C register header of the RAS block |

## Build and test

The test command is

```
make -k lint test elab
```

`.ci/run` installs what the checks need and runs this command. `make model`
runs the Murphi models and `make synth` and `make pnr` run the implementation
flow. Neither runs in CI.
