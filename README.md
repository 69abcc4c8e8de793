# Marbach-BBP

Marbach-BBP is a programmable complex-SIMD baseband processor subsystem in
SystemVerilog. A single-issue RV32IM controller runs from its own 64 KiB
instruction memory and issues vector instructions to cluster queues. The
vector clusters work on 128 KiB of banked single-port sample memory through
a statically scheduled crossbar, so the retire cycle of every vector
instruction follows from the program. A descriptor DMA moves bank rows to
and from system memory over AXI4, and sixteen sample-indexed triggers start
controller jobs. The reference flow is ASAP7 at 368.64 MHz on one clock.

```
        AXI4-Lite host                               AXI4 128-bit master
              |                                              ^
     +--------v---------+   register bus   +-----------------+--------+
     | host slave, MBX  |<---------------->| mbp_dma  descriptor DMA  |
     +--------+---------+        ^         +-----------------+--------+
              | TCM load         |                           | DMA port
     +--------v---------+        |         +-----------------v--------+
     | mbp_ctl  RV32IM  |--------+         |                          |
     | ITCM 64K DTCM 8K |  custom-0 queue  | mbp_xbar  ownership and  |
     |                  |------------+     | 9 ports to 8 banks       |
     +--------^---------+            |     +------^-----------+-------+
              | job start, irq       |            | A, B, S   |
     +--------+---------+   +--------v------------+--+  +-----v-------+
     | mbp_evt triggers |   | ALU cluster            |  | mbp_mem     |
     | and interrupts   |   | mbp_vseq, mbp_vlsu,    |  | 8 x 16 KiB  |
     +------------------+   | mbp_calu (8 lanes)     |  | banks       |
                            +------------------------+  +-------------+
```

## Status

Every unit in the diagram, the MAC cluster (`mbp_cmac`), the front end
(`mbp_dfe`) and the code generator (`mbp_cgen`) are built and run together
in `mbp_top`. The list of known
issues is in [doc/known_issues.rst](doc/known_issues.rst).

## Features that work

- RV32IM with Zicsr in machine mode, five stages with full forwarding, fixed
  hazard penalties, precise traps, two nested zero-overhead hardware loops,
  WFI job starts and held interrupts.
- ALU cluster: 4-entry queue, configuration writes in program order, the
  start and element-rate rules, linear, strided, circular and bit-reversed
  streams, correlate with 8 codes per lane in one-stream, two-stream and
  broadcast modes with chained dumps (lane sum, convergent rounding,
  saturation), descramble, add and subtract with rotation, maximum,
  minimum and threshold, saturating accumulators with sticky flags, faults
  with the fault interrupt.
- Code generator: 8 contexts of two 25-bit LFSRs in Galois or Fibonacci
  form combined as Gold codes with I and Q masks, OVSF codes for SF 4 to
  512, phase loads and phase jumps, 4 chips per context per cycle.
- Sample memory of 8 banks with one address generator each, and a crossbar
  with the two-cycle ownership hand-over and the drain of old reads.
- Descriptor DMA with 8 bursts in flight, 4 KiB splitting, error and abort
  handling and the ownership fault.
- AXI4-Lite host slave with the TCM windows, the register pages and the
  mailbox, and the trigger unit with the interrupt controller.
- Two-channel front end: a symmetric FIR of up to 64 taps with decimation
  by 1, 2, 4 or 8 per channel, 48-bit sample counters, segment buffers
  written through the FE crossbar ports under bank ownership, and overrun
  detection with the first lost index.

## Documents

- [doc/interface.rst](doc/interface.rst): the specification at the ports
  and registers, with every latency and rule that verification needs.
- [doc/architecture.rst](doc/architecture.rst): the microarchitecture.
- [doc/design_review.rst](doc/design_review.rst): review findings and the
  tests that cover them.
- [doc/ownership_model.rst](doc/ownership_model.rst): the Murphi models of
  the bank ownership protocol.
- [doc/implementation.rst](doc/implementation.rst): synthesis and layout.
- [doc/known_issues.rst](doc/known_issues.rst): what is missing or failing.
- [sw/include/mbp_regs.h](sw/include/mbp_regs.h): the register header for
  the host and the controller.

## Running

The test command is

```
make test
```

which runs every test of `dv/tests/list.txt` on fixed seeds in the
simulator, with assertions on. `make lint` and `make elab` check both
shipped builds, `make mutants` runs the mutant table for the units that
have joined it, `make model` runs the ownership models, and `make synth`
and `make pnr` run synthesis and the layout flow. `.ci/run` installs what
the flow needs and runs `make lint test elab mutants`. The tools that run
each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

Scalar programs are compared with Spike through a second link of each
program at 0x8000_0000, and the random programs, whose data depends on the
PC, with QEMU in user mode, for the reasons given in tools/README.rst.
Every unit and top-level test starts the design's registers random on one
of its seeds.

## Measured results

The table below gives the figures measured so far, each with the target
that measured it.

| Figure | Result | Measured by |
|---|---|---|
| Tests | 129 runs pass (64 of them from random registers), 2 runs of the listed known issue `top_axil_regs` fail | `make test` |
| Retire-cycle and commit-cycle mismatches in the top-level tests | 0 | `make test` |
| Mutants | 23 rows: 20 killed, 3 proved equivalent, none waived | `make mutants` |
| Ownership models | no error, 551,808 and 12,808 states | `make model` |
| Formal proofs (crossbar ownership, queue order, job starts) | all proved unbounded | `make formal` |
| Line and branch coverage of the RTL, and the test plan's cover points | 99.8% and 99.6%, 28 of 28 points hit | `make coverage` |
| Worst slack at 2.713 ns, netlist timing | -60.3 ps in the controller (+23.7 ps in an earlier run of the same RTL), every other unit met (front end +104.6 ps) | `make synth` |
| Layout setup slack, slow corner | crossbar +78.6 ps, controller -91.4 ps | `make pnr` |
| DMA throughput without backpressure | 1 row per cycle (1,024 rows in 1,038 cycles) | `make test` (dma_throughput) |

The timing figures miss the 368.64 MHz target in the controller, as listed
in the known issues.
