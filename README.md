# Marbach-BBP

Marbach-BBP is a programmable complex-SIMD baseband processor subsystem in
SystemVerilog. A single-issue RV32IM controller runs from its own 64 KiB
instruction memory and issues vector instructions to an 8-lane ALU cluster
and a 4-lane MAC cluster. Both clusters work on 128 KiB of banked
single-port sample memory through a statically scheduled crossbar, so the
retire cycle of every vector instruction follows from the program. A
four-antenna decimating front end with fractional resamplers writes samples
into the banks, eight code
contexts feed the ALU cluster's short multipliers, sixteen sample-indexed
triggers start controller jobs, and a descriptor DMA moves bank rows to and
from system memory over AXI4. The reference flow is ASAP7 at 368.64 MHz on
one clock.

```
   AXI4-Lite host          AXI4 128-bit master          antennas 0 to 3
         |                          ^                            |
 +-------v--------+ register +------+---------+         +--------v-------+
 | host slave,    |<-------->| mbp_dma        |         | mbp_dfe        |
 | mailbox        |   bus    | descriptor DMA |         | FIR, resampler |
 +-------+--------+    ^     +------+---------+         +---+--------+---+
         | TCM load    |            | DMA       FE0 to FE3  |        |
 +-------v--------+    |     +------v-----------------------v---+    |
 | mbp_ctl RV32IM |----+     | mbp_xbar 11 ports to 8 banks,    |    |
 | ITCM, DTCM     |          | bank ownership                   |    |
 +--+---------^---+          +---^------------^-------------+---+    |
    | custom  | job start,       | A, B, S    | A, B, S     |        |
    | -0, -1  | interrupts +-----+------+ +---+--------+ +--v------+ |
    |         |            | ALU cluster| | MAC cluster| | mbp_mem | |
    +--------------------->| 8 lanes    | | 4 lanes    | | 8 banks | |
    |         |            +-----^------+ +---^--------+ +---------+ |
    +---------|------------------|------------+                      |
              |            +-----+------+                            |
    +---------+--------+   | mbp_cgen   |                            |
    | mbp_evt triggers |   | 8 contexts |                            |
    | and interrupts   |   +------------+                            |
    +---------^--------+                                             |
              +------------------------------------------------------+
                                stored samples
```

## Release

This is release 1.0 of the block. `GLB_VERSION` reads 0x0000_0100 (major
1, minor 0). Every unit in the diagram is built and runs in `mbp_top`: the
controller, both clusters, the sample memory and crossbar, the DMA with the
host slave and mailbox, the front end, the code generator and the trigger
unit. The front end, the code generator and the butterfly mode of the MAC
cluster can each be left out with a parameter (`HAS_DFE`, `HAS_CGEN`,
`HAS_BUTTERFLY`).

The release is signed off on its own RTL. Synthesis meets 2.713 ns in both
builds. The whole default build is laid out as one block, and each of the
13 units that `mbp_top` instantiates is laid out alone from the same layout
settings and constraints, at full size. Each routed unit is proved equal to
its RTL. The synthesized netlist runs nine top-level tests from unknown
state. What is limited, and the weaknesses that the tests and reviews
found, are listed in [doc/known_issues.rst](doc/known_issues.rst). The
list holds no known data corruption or hang.

## Later work since release 1.0

Three items of later work have been added after the release. Radix-4 and
mixed-radix transforms on the MAC cluster add the BFLY4 operation and the
paired stream mode. The four-antenna front end adds channels 2 and 3, a
fractional resampler in every channel, banks shared between channels, a
group control register and the guard index of the interrupt guard. The
soft-bit demapper adds the DEMAP operation to the MAC cluster, which turns
equalized symbols into 8-bit LLRs packed four to a word. All three are
built to change no behaviour of release 1.0 apart from what the
specification states for the guard index, which differs only while outputs
wait in an output FIFO, and for the encodings that DEMAP and its two
configuration registers take. Every test of the release passes on them.
Their figures are given in the results table. After them the DMA's descriptor start, completions and abort record, the crossbar's grant at a hand-over and the WFI resume with `mstatus.MIE` at 0 were mended, the constraints set the clock at 368.64 MHz, and the front end's store decision and the crossbar's ownership command check were reordered to meet it without a change at the ports. Their figures end the table. The other items
of later work (SECDED on the banks and a third cluster for Doppler search)
are not built.

## Features

- RV32IM with Zicsr in machine mode, five stages with forwarding, fixed
  hazard penalties (a register-page load costs 2 cycles before its use),
  precise traps, two nested zero-overhead hardware loops, WFI job starts
  and held interrupts.
- ALU cluster: 4-entry queue, configuration writes in program order, the
  start and element-rate rules, linear, strided, circular and bit-reversed
  streams, correlate with 8 codes per lane in one-stream, two-stream and
  broadcast modes with chained dumps, descramble, add and subtract with
  rotation, maximum, minimum and threshold, saturating accumulators with
  sticky flags, and codes from the instruction, a context or both.
- MAC cluster: 4 lanes of 16 x 16 complex multipliers with 40-bit
  saturating accumulators and a product shift of 0 to 4, CMAC, CMUL, MAG2,
  SEARCH with an 8-entry result FIFO, COPY, and radix-2 butterflies with a
  twiddle ROM for constant-geometry transforms of up to 1,024 points.
- Radix-4 butterflies (BFLY4), one per cycle with three twiddle reads a
  cycle, fed by paired streams from the address generators, for radix-4
  and mixed-radix transforms of 16 to 1,024 points, forward and inverse.
- Soft-bit demapper (DEMAP) on the MAC cluster: max-log LLRs of BPSK,
  QPSK, 16QAM and 64QAM symbols with the bit mappings of 3GPP TS 38.211,
  exact before a single convergent rounding, weights per symbol from a
  stream or a constant, 4 symbols per cycle (2 at 64QAM), packed into
  bytes across steps.
- Code generator: 8 contexts of two 25-bit LFSRs in Galois or Fibonacci
  form combined as Gold codes with I and Q masks, OVSF codes for SF 4 to
  512, phase loads and phase jumps that land on a known element, 4 chips
  per context per cycle.
- Front end: four channels of a symmetric FIR of up to 64 taps with
  decimation by 1, 2, 4 or 8, 48-bit sample counters, two-segment buffers
  written under bank ownership, and overrun detection with the first lost
  index. Channels may share banks, lowest channel first, and one register
  write resets, releases, enables or disables any set of channels.
- Fractional resampler in every channel: a cubic Lagrange interpolator in
  Farrow form on two multipliers, ratios from 1/2 to 3/2 with 32 fraction
  bits, ratio changes in mid-stream without loss of time, and a readable
  time of the next output.
- Sample memory of 8 banks with one address generator each, and a crossbar
  with the two-cycle ownership hand-over, the drain of old reads and the
  refusal of steps that would meet in one sub-block.
- Descriptor DMA with 8 bursts in flight, 4 KiB splitting, error and abort
  handling and the ownership fault, an AXI4-Lite host slave with the TCM
  windows and the mailbox, and 16 sample-indexed triggers that start jobs
  exactly 9 cycles after their sample is stored.

## Documents

- [doc/interface.rst](doc/interface.rst): the specification at the ports
  and registers, with every latency and rule that verification needs.
- [doc/architecture.rst](doc/architecture.rst): the microarchitecture.
- [doc/design_review.rst](doc/design_review.rst): review findings and the
  tests that cover them.
- [doc/ownership_model.rst](doc/ownership_model.rst): the Murphi models of
  the bank ownership protocol.
- [doc/formal.rst](doc/formal.rst) and [doc/coverage.rst](doc/coverage.rst):
  the formal proofs, the coverage measurement and the test plan's cover
  points.
- [doc/implementation.rst](doc/implementation.rst): synthesis and layout.
- [doc/known_issues.rst](doc/known_issues.rst): what is missing, limited or
  failing.
- [sw/include/mbp_regs.h](sw/include/mbp_regs.h): the register header for
  the host and the controller.

## Running

The test command is

```
make test
```

which runs every test of `dv/tests/list.txt` on fixed seeds in the
simulator, with assertions on, and the self-tests of the reference model.
Every unit and top-level test starts the design's registers random on one
of its seeds. `make lint` and `make elab` check both shipped builds, `make
mutants` runs the mutant table, `make formal` runs the proofs, `make
coverage` measures line, branch and cover point coverage, `make model` runs
the ownership models, `make synth` and `make pnr` run synthesis and the
layout flow, `make lec` checks a routed unit against its RTL by
equivalence, `make gls` runs top-level tests on the synthesized netlist
from unknown state, and `make equiv-base BASE=v1.0` proves the ALU cluster
sequentially equivalent to that of release 1.0. `.ci/run` installs what the flow needs, starts `make
coverage` with the coverage gate on and runs `make lint test elab mutants
formal` in turn beside it, and prints the time of each stage. The tools
that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

The mutant table holds the 30 rows of release 1.0, drawn across the units,
and the rows drawn later for a feature. `make mutants-draw SINCE=<rev>`
draws such rows from the lines of a unit added or changed since that
revision, with at most half of each draw, rounded up, of one kind. Rows are
committed before they are run, and a row leaves the table for
`dv/mutants/dropped.tsv` only if it does not build or its line is gone.

The test runner builds each testbench once for every top, file list,
parameter set and define set, and runs builds, programs and seeds as
separate jobs, `TEST_JOBS` at a time (the number of cores by default). The
hook files of the top-level testbench are all built in and chosen at run
time, so each simulator builds that testbench once for each of its five
parameter sets.

Scalar programs are compared with Spike through a second link of each
program at 0x8000_0000. The random programs take the link base off every
AUIPC result, so their data is the same in both links. Programs that read
the platform's own state are checked against the reference model alone,
for the reasons given in tools/README.rst.

## Measured results

The table below gives the figures of release 1.0, each with the target
that measured it. The tests, mutants, proofs, coverage and CI time come
from one run of `.ci/run` on a clean clone of commit 19d053d, synthesis
and the gate-level runs from commit e33cf69, and the layouts from commit
5ea2c08. The RTL of all three is that of the release, and commit 5ea2c08
also holds its constraints and layout settings.

| Figure | Result | Measured by |
|---|---|---|
| Tests | 236 runs pass (124 of them from random registers), none fail, and the model's 100 self-tests pass | `make test` |
| Retire-cycle and commit-cycle mismatches in the top-level tests | 0 | `make test` |
| Jobs started on time (use case 1) | 1,100 of 1,100 due on time start exactly 9 cycles after their sample (jitter 0), beside a DMA under AXI backpressure. 0 mismatches in 120,634 commits, 2,200 vector retires and 88,745 buffer writes | `make test` (`top_job_chain`) |
| Despread and combining (use case 2) | bit-exact, ALU cluster busy in 99.3% of the despreading phase (target 90%), worst combined-symbol error 6.37 LSB against the stated bound of 40.7 to 52.3 LSB | `make test` (`top_uc2_rake`, `top_uc2_rake_2`) |
| Multipath search (use case 3) | 4.98 bank reads per output in broadcast mode against 256 for a bank-parallel correlation over each lag's window (ratio 0.0195, target at most 0.125), 32.9 with 8 staggered contexts (ratio 0.152). Every peak equals numpy's argmax | `make test` (`top_uc3_search`) |
| 1024-point transform (use case 4) | minimum SQNR 58.5 dB over 16 transforms at -6 dBFS (target 55 dB), 3,669 cycles per transform against 3,584 cycles of stage and reorder work | `make test` (`top_mac_fft`) |
| Front end (use case 5) | bit-exact, at most 0.5 LSB from scipy.signal.lfilter for unsaturated outputs at decimation 1, 2, 4 and 8, every sample stored once at its index | `make test` (`top_dfe_fir`) |
| Mutants | 30 rows: 25 killed, 5 proved equivalent, none waived | `make mutants` |
| Formal proofs (crossbar ownership and commands, queue order, job starts, front-end store path) | all proved unbounded | `make formal` |
| Ownership models | no error, 551,808 and 12,808 states (models unchanged since their run) | `make model` |
| Line and branch coverage of the RTL, test plan cover points | 99.8% of lines, 99.5% of branches (target 90%), 30 of 30 cover points hit | `make coverage` |
| Full CI run | 26.9 minutes with every stage passed, on the 8-core machine while layout runs and other simulations ran beside it | `.ci/run` |
| Worst slack at 2.713 ns, netlist timing | default build +60.0 ps (`mbp_ctl`), minimal build +129.6 ps (`mbp_cmac`), every unit met | `make synth` |
| Layout at the slow and fast corners, 13 units at full size | all routed with no router or slew violation and positive setup and hold slack, each proved equal to its RTL. Worst setup +25.3 ps (`mbp_dma`), worst hold +2.0 ps (`mbp_dma_host`). Figures of each unit in doc/implementation.rst | `make pnr`, `make lec` |
| Layout of the whole block | routed, no DRC violation, setup +31.8 ps, hold +23.3 ps, but 136 pins over the slew limit and no equivalence answer (listed in the known issues) | `make pnr PNR_UNIT=mbp_top`, `make lec PNR_UNIT=mbp_top` |
| Synthesized netlist from unknown state | nine top-level tests pass, every output known after reset | `make gls` |
| DMA throughput without backpressure | 1 row per cycle (1,024 rows in 1,038 cycles) | `make test` (`dma_throughput`) |
| Radix-4 1024-point transform (later work) | minimum SQNR 60.24 dB over 32 transforms at -6 dBFS (target 55 dB), against 58.58 dB for the radix-2 model on the same inputs, 2,353 cycles per transform against 5 x 256 + 1,024 = 2,304 plus fill, bit-exact and retire-exact | `make test` (`top_mac_fft4`), run of `.ci/run` on commit 1a6e08d |
| Radix-4 and mixed-radix transforms of 16 to 512 points (later work) | SQNR 64.1 to 79.6 dB, 0.3 to 3.9 dB above the radix-2 model, and the inverse of each forward result within 0.92 LSB of the input per part | `make test` (`top_mac_fft4_sizes`), same run |
| Tests with BFLY4 (later work) | 275 runs pass (143 of them from random registers), none fail, and the model's 124 self-tests pass | `make test`, run of `.ci/run` on a clean clone of commit 56d05cb |
| Mutants with BFLY4 (later work) | 45 rows, none waived. 29 of the 30 rows of release 1.0: 24 killed, 5 proved equivalent (M011 left the table because the radix-4 change rewrote its line). 14 rows drawn on the lines that BFLY4 added or changed: 13 killed, 1 proved equivalent. 2 rows drawn on the retimed controller and sequencer lines: both killed | `make mutants`, same run |
| Coverage with BFLY4 (later work) | 99.8% of lines, 99.4% of branches (target 90%), 69 of 69 cover points hit | `make coverage`, same run |
| Full CI run with BFLY4 (later work) | 23.9 minutes with every stage passed, while an equivalence check ran beside it | `.ci/run`, same run |
| ALU cluster unchanged by the later work | sequentially equivalent to the ALU cluster of release 1.0 at every output from reset, unbounded, with registers without reset starting at zero | `make equiv-base BASE=v1.0` on commit bea01db |
| Synthesis with BFLY4 (later work) | default build +185.9 ps, minimal build +116.5 ps, every unit met | `make synth` on commit bea01db |
| Synthesized netlist with BFLY4 (later work) | ten top-level tests pass, `top_mac_fft4` among them, every output known after reset | `make gls GLS_TESTS=` on commit bea01db |
| Layout with BFLY4 (later work) | `mbp_ctl`, `mbp_alu_cluster` and `mbp_mac_cluster` on commit bea01db, `mbp_cmac` on 2393a80 and `mbp_mem` and `mbp_xbar` on c171120 (their RTL unchanged since) routed with no violation, positive setup and hold at both corners, each proved equal to its RTL | `make pnr`, `make lec` |
| Layout of the whole block with BFLY4 (later work) | routed with no DRC, slew, capacitance or fan-out violation, setup +65.0 ps, hold +21.4 ps. Its equivalence check ended without an answer (exit 2) in two runs, after 57 and 32 minutes, so it is not proved (listed in the known issues). The same layout flow on commit 1f37636 was proved equal. A run without the repair after detailed route, on commit 90e27a6, missed setup by 8.3 ps (listed in the known issues) | `make pnr PNR_UNIT=mbp_top`, `make lec PNR_UNIT=mbp_top` on commit bea01db |
| Four-channel front end (later work) | bit-exact against the model on four channels with shared banks, every output stored once at its index across wraps, overruns flagged on all four channels, filter outputs within 0.5 LSB of scipy.signal.lfilter | `make test` (`top_fe4_fir`, `top_fe4_shared`, `top_fe4_shared_decim`, `top_fe4_shared_backlog`), run of `.ci/run` on a clean clone of commit f7d1937 |
| Fractional resampler (later work) | SNR 82.9 dB for a -6 dBFS complex tone at 0.05 of the resampler's input rate (target 60 dB), 59.6 dB at 0.1 (reported only). Worst error 1.19 LSB against lfilter followed by the floating-point cubic at the exact tau(k) (stated bound 2.3 LSB). Ratio writes in mid-stream and a group write land on the same index in lockstep channels | `make test` (`top_fe4_resamp`, `top_fe4_step`, `top_fe4_wrap`), same run |
| Jobs on four channels (later work) | 1,109 jobs over the four channels beside a DMA under AXI backpressure, every one due on time starts exactly 9 cycles after its sample (jitter 0). The 9 others are second jobs on a shared sample, late as the specification states. 0 commit, retire and store mismatches. An interrupt swept around triggers on a waiting channel and after a backlog, with the handler at s x `EVT_GUARD` - 10, leaves every job on time | `make test` (`top_fe4_jobs`, `top_fe4_guard`, `top_fe4_guard_backlog`), same run |
| Tests with four channels (later work) | 302 runs pass (157 of them from random registers), none fail, and the model's 154 self-tests pass | `make test`, same run |
| Mutants with four channels (later work) | 62 rows: 55 killed, 6 proved equivalent, 1 waived. 17 rows drawn on the lines that the four-channel front end added or changed: 16 killed, 1 waived with its reason (M050, a delay-line clear value that no output reads). After that run M063, one of the killed rows, left the table because commit 9f97292 removed its line, a select that repeated the resampler's own | `make mutants`, same run |
| Coverage with four channels (later work) | 99.8% of lines, 99.5% of branches (target 90%), 77 of 77 cover points hit | `make coverage`, same run |
| Formal proofs with four channels (later work) | all 8 tasks pass, two front-end channels sharing banks and the guard of the trigger unit among them, unbounded | `make formal`, same run |
| Full CI run with four channels (later work) | 28.5 minutes with every stage passed | `.ci/run`, same run |
| Synthesis with four channels (later work) | default build +145.8 ps, minimal build +82.3 ps, every unit met on commit f72421f. Default build +136.6 ps on commit 9f97292, the final RTL | `make synth` |
| Synthesized netlist with four channels (later work) | `top_fe4_fir` and `top_dfe_fir` pass, every output known after reset | `make gls GLS_TESTS="top_fe4_fir top_dfe_fir"` on commit f72421f |
| Layout with four channels (later work) | `mbp_dfe` whole (193,236 instances), `mbp_dfe_chan`, `mbp_evt` and `mbp_xbar` routed with no violation and positive setup and hold at both corners (worst setup +14.2 ps, `mbp_xbar`), each proved equal to its RTL. `mbp_dfe_chan` laid out again on commit 9f97292, the final RTL, and proved equal (setup +48.0 ps, hold +15.6 ps) | `make pnr`, `make lec` on commit f72421f |
| Layout of the whole block with four channels (later work) | 508,936 instances routed with no DRC, slew, capacitance or fan-out violation, setup +6.8 ps, hold +13.4 ps. Proved equal to its RTL (exit 0) | `make pnr PNR_UNIT=mbp_top`, `make lec PNR_UNIT=mbp_top` on commit f72421f |
| Soft-bit demapper (later work) | every LLR equal to the max-log value of an exhaustive search over every constellation point in exact integers, and the sign of every nonzero LLR equal to NumPy's nearest-point decision: 106 operations over BPSK, QPSK, 16QAM and 64QAM (every breakpoint and quadrant, weights of every sign, a = 1 and 32767 with full-scale x and w, saturation at both ends), 4,096 symbols of BPSK, QPSK and 16QAM and 2,730 of 64QAM, and a receive chain of CMUL, MAG2, DEMAP and a DMA save. Bit-exact and retire-exact against the model | `make test` (`top_demap_arith`, `top_demap_long`, `top_demap_chain`), run of `.ci/run` on a clean clone of commit 6a32e28 |
| Demapper throughput (later work) | 1,200 16QAM symbols in 312 cycles from start to retire, against 300 plus the stated fill of 12. Every constellation at 4 symbols a cycle (64QAM at 2) and A and B strides of 2 and 4 at 2 and 1 symbols a cycle, each equal to the specification's cycle count | `make test` (`top_demap_rate`), same run |
| Demapper ordering and faults (later work) | 12 starts held behind a DEMAP by start rule 5, six hand-overs of the LLR bank to the DMA after a retire poll with every word saved, 14 configuration errors with their PC and no store, refused steps in mid-operation, a constant weight beside a PAIRED B stream, a core reset in mid-operation, CONJ and CLR without effect, illegal modifier bits trapped, and DEMAP in the build without the butterfly | `make test` (`top_demap_order`, `top_demap_fault`, `top_demap_reset`, `top_demap_mods`, `top_demap_nobfly`), same run |
| Tests with the demapper (later work) | 320 runs pass (166 of them from random registers), none fail, and the model's 191 self-tests pass | `make test`, same run |
| Mutants with the demapper (later work) | 75 rows: 64 killed, 10 proved equivalent, 1 waived. 14 rows drawn on the lines that the demapper added or changed: 10 killed, 4 proved equivalent (two loop bounds past an array's end, a compare that rewrites a value with itself, and a branch for a step interval that the MAC cluster never uses). The proof of the older row M027 now reads the new demapper module beside the other MAC parts | `make mutants`, same run |
| Coverage with the demapper (later work) | 99.7% of lines, 99.3% of branches (target 90%), 122 of 122 cover points hit | `make coverage`, same run |
| Formal proofs with the demapper (later work) | all 8 tasks pass, unbounded | `make formal`, same run |
| Full CI run with the demapper (later work) | 27.8 minutes with every stage passed | `.ci/run`, same run |
| Synthesis with the demapper (later work) | default build +87.3 ps, minimal build +61.0 ps, every unit met. Worst demapper path +317.0 ps | `make synth` on commit 29dc82f |
| Synthesized netlist with the demapper (later work) | `top_demap_arith` and `top_demap_chain` pass, every output known after reset | `make gls GLS_TESTS="top_demap_arith top_demap_chain"` on commit 29dc82f |
| Layout with the demapper (later work) | `mbp_mac_cluster`, `mbp_cmac`, `mbp_ctl` and `mbp_alu_cluster` routed with no violation and positive setup and hold at both corners (worst setup +95.5 ps, `mbp_cmac`), each proved equal to its RTL | `make pnr`, `make lec` on commit 29dc82f |
| Layout of the whole block with the demapper (later work) | 528,344 instances routed with no DRC, slew, capacitance or fan-out violation, setup +11.2 ps, hold +21.7 ps. Proved equal to its RTL (exit 0) | `make pnr PNR_UNIT=mbp_top`, `make lec PNR_UNIT=mbp_top` on commit 29dc82f |
| Tests with the DMA, crossbar and WFI mends | 342 runs pass (177 of them from random registers), none fail, and the model's 193 self-tests pass | `make test`, run of `.ci/run` on a clean clone of commit d047320 |
| Mutants with those mends | 75 rows: 64 killed, 10 proved equivalent, 1 waived (M050, as before) | `make mutants`, same run |
| Coverage with those mends | 99.7% of lines, 99.3% of branches (target 90%), 123 of 123 cover points hit | `make coverage`, same run |
| Formal proofs with those mends | all 8 tasks pass, unbounded, with the crossbar grant rule among the proved properties | `make formal`, same run |
| Full CI run with those mends | 50.0 minutes with every stage passed, the coverage stage being the longest, while layouts, equivalence checks and gate-level runs ran beside it on the 8-core machine. This is above the half-hour aim | `.ci/run`, same run |
| Tests on the final RTL | 342 runs pass (177 of them from random registers), none fail, and the model's 193 self-tests pass | `make test`, run of `.ci/run` on a clean clone of commit 5fff1c3 |
| Mutants on the final RTL | 75 rows: 64 killed, 10 proved equivalent, 1 waived (M050, as before) | `make mutants`, same run |
| Coverage on the final RTL | 99.7% of lines, 99.4% of branches (target 90%), 123 of 123 cover points hit | `make coverage`, same run |
| Formal proofs on the final RTL | all 8 tasks pass, unbounded | `make formal`, same run |
| Full CI run on the final RTL | 63.8 minutes with every stage passed, while two whole-block layouts, an equivalence check, a coverage run and gate-level runs ran beside it on the 8-core machine. This is above the half-hour aim | `.ci/run`, same run |
| Synthesis at 368.64 MHz (2712.67 ps, no uncertainty or derate) | default build +116.8 ps, minimal build +114.2 ps, every unit met, on commit 5fff1c3, the final RTL. Earlier runs missed on commit 5c18572: default build -132.0 ps on the front-end yields into the crossbar grant, minimal build -12.3 ps on the ownership command check into the controller's trap value (run on 1e62c3d, same minimal RTL) | `make synth`, `make synth SYNTH_BUILD=min` |
| Unit layouts at 368.64 MHz | `mbp_xbar` and `mbp_dfe_chan` on commit 5fff1c3, `mbp_dma` and `mbp_ctl` on 5c18572 (their RTL unchanged since) routed with no violation and positive setup and hold at both corners (worst setup +13.02 ps and worst hold +1.82 ps, both `mbp_dfe_chan`), each proved equal to its RTL. Figures of each unit in doc/implementation.rst | `make pnr`, `make lec` |
| Layout of the whole block at 368.64 MHz | 529,018 instances and 152 macros routed with no DRC, slew, capacitance or fan-out violation, setup +268.12 ps, hold +14.03 ps on commit 5fff1c3, the final RTL. Proved equal to its RTL (exit 0), where the layout of 5c18572 had ended without an answer in both runs | `make pnr PNR_UNIT=mbp_top`, `make lec PNR_UNIT=mbp_top` |
| Synthesized netlist at 368.64 MHz | the 13 tests of `dv/tests/gls_list.txt` pass, every output known after reset | `make gls GLS_TESTS=` on commit 5fff1c3 |

Synthesis margins move between runs, as listed in the known issues.
