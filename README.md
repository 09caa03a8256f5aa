# Pomfret-STE

Pomfret-STE is a two-dimensional ultrasound speckle-tracking engine for the front-end ASIC of a
cardiac ultrasound system. It tracks 12,288 points per RF frame pair by normalized
cross-correlation of a 24-sample by 5-line kernel over a 31 by 7 search window, with a parabolic
sub-sample fit on both axes, on two 7 by 31 correlator arrays at 575 MHz on ASAP7.

The repository also holds its companion block, a plane-wave receive beamformer with coherent
compounding (`pst_bf_top`) that writes the frames the tracker reads. Each block has its own top,
registers, specification and tests, and they share only the generic FIFO, RAM wrapper and reset
synchronizer. The beamformer is described in its own section below.

```
 APB ──> pst_csr ── job, start, abort ──> pst_rdma, pst_band, pst_wdma       irq <── pst_csr
           ^ done, errors, idle
 AXI AR/R <──> pst_rdma ── fill beats ──> pst_band (13 search + 7 reference line RAMs)
                                              │ segment and kernel loads, 24-cycle beat
                              ┌───────────────┴───────────────┐
                    pst_corr + pst_wstat (0)        pst_corr + pst_wstat (1)
                              │ 217 sums per point              │
                    pst_norm (4 lanes) -> pst_peak   pst_norm (4 lanes) -> pst_peak
                              └──────── records ─────> pst_wdma ──> AXI AW/W/B
```

## Features

- APB4 registers with an 8-entry job queue of shadowed parameters, an 8-entry completion queue,
  status and a level interrupt (`sw/pst_regs.h` for software)
- AXI4 manager with 128-bit data and 40-bit addresses: line reads in 256-byte bursts on one ID
  per stream with up to 8 bursts outstanding, record writes in raster order in aligned bursts
- Band buffer of 20 single-port line RAMs (80 KB) with two-line prefetch and time-slotted reads
- Two 7 by 31 correlator arrays, 120 cycles per point each, with exact integer sums
- NCC lane values in Q2.20 within 2^-19 of the exact NCC, bit-exactly specified
- Argmax with a fixed tie rule, parabolic fit on both axes, edge, zero-energy and out-of-frame
  flags, and a 64-bit record per point
- Read and write error aborts that leave the next job clean

The ports, registers, arithmetic and record format are specified in `doc/interface.rst`. The
design is explained in `doc/architecture.rst`, the review of the plan in `doc/design_review.rst`
and the test plan in `doc/testplan.rst`.

## Build and test

```
python3 -m pip install -r dv/requirements.txt
make -j8 lint test elab
```

`make test` runs every unit test and top-level case of both blocks in Verilator and in the
simulator. The beamformer's functional cases run on a build of `pst_bf_top` with 16 elements, the
other sizes left full, which the case generator and checker are told with `--sizes`. A case that
measures a figure of the full design, such as the throughput and accuracy cases, carries
`"size": "full"` in its file and runs on 128 elements in Verilator only, on one model built for run
time that all of them share. The tracker's `throughput_full` also runs in Verilator alone on a
model of its own. These models start first, because their cases take longest, and `make ci-times`
builds them before anything else so that their cases start first too. The test plans say which
tests run in both simulators and why.

The Verilator runs of `make test` use the coverage build of each model and leave their coverage
data, which `make coverage` merges, so under `make test coverage` no test runs twice
(`TEST_COVERAGE=` gives plain builds). The full beamformer model verilates the lane once as a
hierarchical block (`dv/bf/bf_lane_block.vlt`) and compiles it at -O2, so the 128 lanes share one
library instead of carrying a copy of the lane's logic each. Under `make -j` every Verilator compile
takes its jobs from make's job server, so builds and runs share the cores, and the simulator runs
on one thread per job. A serial make gives each model `VL_JOBS` compile jobs. Each model's build
time is printed with its tests.

`bash .ci/run` installs the Python packages of `dv/requirements.txt` into a virtual environment
under an empty home and runs `make test`, `make coverage`, both mutant tables, `make formal`,
`make elab` and `make lint` in one make with as many jobs as the machine has cores
(`make ci-times`), so no target's jobs wait for a slot that another target holds. It then prints
how long after the start each target was done and the CPU time of the whole run. `make coverage`
reports line and branch coverage and the cover points per block. Both blocks must reach 90 % of
lines and of branches, every cover point that a test plan lists must be in its testbench, and each
exclusion in `dv/coverage_waivers.txt` gives its reason. The beamformer is measured on its
16-element build, so a line that only the full size reaches would be excluded with that reason. On
this RTL none is needed. The mutant runs take only reduced cases, never a full-size one, and each
row runs its tests in the table's order until one kills it. Every task of a proof runs as a make
job of its own with its own time limit, and a task that is stopped by it fails its proof.

A mutant row names its file, line and the exact text of that line, and a row whose line no longer
holds its text stops the run with its id. After an RTL change moves lines, the table is brought up
to date by `python3 scripts/mutants.py refind` (`--block bf` for the beamformer), which moves each
row to the one line that holds its text, and fails for a text that has gone or that its file holds
more than once. `make mutants-draw` adds rows and keeps half of the table in control logic.

Clean clones of main ran `bash .ci/run` with an empty home and `CI=true` on this eight-core
machine. The two-core run was held to two cores by `taskset -c 0,1` (so `nproc` gave 2), on the
commit before the last testbench and README changes, while other work ran on the other six cores.
It passed in 60 minutes (3,614 s for all targets), with 7,203 s of CPU time. The eight-core run, on
this commit, passed in 18 minutes (1,050 s for all targets), with 7,566 s of CPU time. The aims are
30 minutes on eight cores and 90 minutes on two. A mutant run waits for its own job slot and a job
server token at once, so the two mutant tables never hold make's two slots while each waits for a
token that the other holds.

| Target | Done after, two cores | Done after, eight cores | Measured by |
|---|---|---|---|
| `make mutants` | 2,912 s | 759 s | `.ci/run` |
| `make bf-mutants` | 2,911 s | 757 s | `.ci/run` |
| `make formal` | 3,056 s | 757 s | `.ci/run` |
| `make lint` | 2,912 s | 790 s | `.ci/run` |
| `make elab` | 2,913 s | 757 s | `.ci/run` |
| `make test` | 3,611 s | 1,047 s | `.ci/run` |
| `make coverage` | 3,614 s | 1,050 s | `.ci/run` |

Under one job server a target's done time says when its last job ended, not how long its own jobs
took, because the jobs of every target share the slots. The longest single jobs of the two-core run
were the beamformer's `throughput` (704 s), the tracker's `throughput_full` (446 s) and
`full_eight_angles` (294 s).

The CPU times below were measured with `/usr/bin/time` on the same shared eight-core machine,
whose load stood between 5 and 20, so they are upper bounds.

| Step | CPU time | Measured by |
|---|---|---|
| Beamformer model, 128 elements, the lane as a block at -O2 | 378 s (flat at -O1: 1,107 s) | `make test` |
| Full-size case `throughput` on it, 499,865 cycles per frame | 1,548 s (flat at -O1: 4,939 s, at a load near 20) | `make test` |
| Full-size cases `full_eight_angles`, `full_one_angle`, `accuracy_targets`, `geom_far_lateral` and `accuracy_shallow` on it | 662, 88, 24, 10 and 16 s (flat at -O1: 1,593, 287, 96 and 38 s) | `make test` |
| Tracker model for run time, and `throughput_full` on it | 797 s and 933 s | `make test` |
| Tracker top model with coverage, split and at -O1 | 457 s (the plain build at -Os took 583 s) | `make test` |
| Tracker unit models with coverage, split and at -O1: norm and peak, corr with its test | 158 s and 152 s (at -Os: 1,755 s and 210 s) | `make test` |
| Beamformer model, 16 elements, with coverage | 252 s (plain: 214 s) | `make test` |
| One reduced beamformer case in Verilator with coverage, and plain | 1.9 and 1.2 s (`small_one_angle`) | `make test` |
| Beamformer mutant table, 30 rows, the simulator | 622 s (each row running all its tests: 1,260 s) | `make bf-mutants` |
| Proofs, one job per task, at a load near 30: tracker write manager, read manager, peak, band and beamformer walk, and every proof together | 470, 170, 448, 109 and 179 s, 1,828 s in all (the read manager's cover 61 s, which took 268 s before its trace was simulated from the witness) | `make formal` |
| Lint, every build, of which the 128-element beamformer in Verilator | 227 s, 148 s | `make lint` |

`make synth` (full-size synthesis and timing) and `make pnr` (layout, equivalence and gate-level
checks) run outside CI. `make help` lists the targets. The tools behind each step and their
versions are in `tools/README.rst`.

| Folder | Contents |
|---|---|
| `rtl/` | Design, one module per file, file lists `rtl/pst_top.f` and `rtl/pst_bf_top.f` |
| `rtl/gen/` | Generator of the inverse square root table |
| `dv/model/` | Python reference model, speckle generator, case generator and accuracy checks |
| `dv/tb/`, `dv/checkers/` | Top-level testbench and bound checker modules |
| `dv/unit/` | Unit testbenches |
| `dv/tests/cases/` | Top-level test cases, the beamformer's in `dv/tests/cases/bf/` |
| `dv/bf/` | Beamformer testbench, unit testbenches and make rules |
| `dv/gate/` | Netlist testbenches and our simulation models of the RAM macros |
| `dv/mutants/` | Mutant tables of both blocks |
| `formal/` | Proofs at reduced sizes, and the equivalence proofs of mutants |
| `syn/` | Timing constraints, layout settings and hooks |
| `sw/` | C register headers |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Cycles per full frame pair, four jobs, 200-cycle read latency, 25 % stalls | 742,887 | at most 821,000 | `make test` (case `throughput_full`) |
| Array utilization from the cycle count | 99.2 % | at least 90 % | `make test` (case `throughput_full`) |
| Largest peak NCC error against double precision | 1 LSB of Q1.15 | at most 2 LSB | `make test` (cases `accuracy`, `speckle_shifts`) |
| Largest displacement error against a double-precision fit, peak NCC at least 0.3 | 0.00057 sample | at most 1/256 sample | `make test` (case `accuracy`) |
| RMS axial error on speckle, shifts from -3 to +3 samples | 0.021 sample | at most 0.05 sample | `make test` (case `speckle_shifts`) |
| Record latency from dispatch and dispatch gap, every point of every top-level case, without the cycles in which the memory is past its timing bounds | largest 315 and 189 cycles | at most 1,024 and 4,096 cycles | `make test` |
| Worst negative slack at the slow corner, 575 MHz, full size | 0 (total 0), worst endpoint +58.5 ps | 0 | `make synth` |
| Worst slack from an input port and to an output port, full size | +58.5 ps (`apb_paddr`) and +876.2 ps (`axi_wstrb`) | 0 or more | `make synth` |
| Worst slack by synthesis's estimate of the layout, full size | +34 ps | 0 or more | `make synth` |
| Cells and area of the full-size design | 1,140,656 cells, 191,431 um2 | | `make synth` |
| Inferred memory over 4,096 bits outside the RAM wrapper | none | none | `make synth` |
| Setup and hold slack at WC and BC, reduced top, 575 MHz | setup 248.4 and 732.0 ps, hold 44.2 and 13.3 ps, 0 DRC, 0 unrouted | 0 or more, 0, 0 | `make pnr` |
| Setup and hold slack at WC and BC, `pst_norm` and `pst_peak` alone, full size | setup at least 454.9 ps, hold at least 13.8 ps, 0 DRC, 0 unrouted | 0 or more, 0, 0 | `make pnr` |
| Routed and synthesized netlists proved equal to the RTL | reduced top (both), `pst_norm`, `pst_peak` | proved | `make pnr` (`pnr-equivalence`) |
| Bit-exact case and reset from X on the reduced top's netlists | pass, synthesized and routed | pass | `make pnr` (`pnr-gate`) |
| RTL line and branch coverage, with the exclusions of `dv/coverage_waivers.txt` | lines 3,383 of 3,401 (99.5 %), branches 6,893 of 6,971 (98.9 %), 66 cover points, 64 hit and 2 excluded | at least 90 % | `make coverage` |
| Mutants, 30 drawn lines across the units | 29 killed, 1 proved equivalent by eqy (m23), none waived | every one killed or proved equivalent, at most 2 waived | `make mutants` |
| Proofs at reduced sizes | band safety and progress by induction, array operand routing, PE stage enables, accumulation, drain and latencies unbounded for every sample value, read manager and write manager safety by induction, write manager job and take bounds, norm control latency and peak ready and record bounds | pass | `make formal` |

Every row was measured on this RTL. Its last timing changes split the fit's D and F adds into
halves, round the peak NCC when the point is handed to the fit, reduce the NCC lanes' wide
products in two trees with a stage between them (26-cycle lanes), keep the window statistics'
running prefix in carry-save form, and give the read manager's stop flag and burst-info push flops
of their own. The twenty worst endpoints of `make synth` are all `apb_paddr[4]` to the staged job
register (`u_csr.staged_job_q[76]` to `[95]`) at +58.5 ps, so every register-to-register path has
more. `pst_norm` and `pst_peak` were laid out on this RTL before the read manager's change, which
neither of them contains.

## Layout

`make pnr` lays out three designs on ASAP7 at 575 MHz and checks them at the slow (WC) and fast
(BC) corners: the reduced top (`ARRAY_ROWS=2 ARRAY_COLS=3 KERNEL_SAMPLES=3 KERNEL_LINES=2
SEARCH_RAMS=6 REF_RAMS=4`, with all eight units inside), and `pst_norm` and `pst_peak` alone at
the full size, because the reduced size would shrink neither the NCC lanes nor the lane RAM. All
three close at both corners. The figures below come from `build/pnr/<design>/figures.txt`.

| Design | Setup slack WC, BC (ps) | Hold slack WC, BC (ps) | Cells | Cell area (um2) | Die area (um2) | DRC violations | Unrouted nets |
|---|---|---|---|---|---|---|---|
| Reduced `pst_top` | 248.4, 732.0 | 44.2, 13.3 | 350,573 and 10 RAM macros | 62,381.9 | 136,228.2 | 0 | 0 |
| `pst_norm` | 454.9, 949.6 | 61.2, 14.3 | 127,397 | 16,781.5 | 36,125.5 | 0 | 0 |
| `pst_peak` | 711.9, 1,089.4 | 51.1, 13.8 | 5,706 and 4 RAM macros | 1,023.1 | 2,229.4 | 0 | 0 |

`make pnr-equivalence` proves each routed netlist, and the reduced top's netlist from synthesis,
equal to the RTL at the same size, with the RAM macros compared at their pins and the check
against added pulses on clocks and clears left on. The reduced top is proved whole, in one run
each for the synthesized and the routed netlist (380 s and 405 s on this RTL, and an earlier run
peaked near 10 GB). The ASAP7 flops store the complement of their D input, so the netlist's reset
synchronizer holds the inverse of the RTL's, and the checker would not take its last flop as the
source of the clears. The reference therefore reads `dv/equivalence/pst_reset_sync.sv`, the same
synchronizer with its chain inverted, and a run of its own proves that copy equal to
`rtl/pst_reset_sync.sv` register by register. `make pnr-gate` runs the case
`dv/gate/reduced_small.json` on the reduced top's RTL and on both of its netlists, and the reset
check from X on each netlist. The tools behind these steps are described in `tools/README.rst`.

## Release

This is release 1.0 of the tracker. `make synth` meets 575 MHz at the slow corner at the full size
with no negative slack (worst endpoint +58.5 ps), `make pnr` closes every layout at both corners
and proves every netlist equal to its RTL on this RTL, the gate-level checks pass, and `.ci/run`
passes on a clean clone with an empty home. The known issues below hold no data corruption, no hang
and no missing feature.

## Known issues

Each line gives the issue and its reason. Tests that fail but stay in the suite are listed in
`dv/known_issues.txt`.

- The worst paths of `make synth` are the staged job register's writes from `apb_paddr` (+58.5 ps),
  which cannot take a register without a wait state that the specification does not allow. The
  twenty worst endpoints all lie there, so no register-to-register path has less, but the report
  lists no more than twenty, and how close the next paths are to the clock is not known from it.
  Synthesis has moved results by up to 200 ps between runs of nearly the same RTL: two runs of
  nearly this RTL without the read manager's last change read -64.8 ps and +7.6 ps at its
  burst-info push, which now starts from flops of its own. No timing exception is used apart from
  the reset paths.
- The bound on one drain loop of an array (lanes, peak unit and their handshake) is 124 cycles,
  more than the 120 cycles of a point, because the peak unit's ready bound is 96 cycles. In steady
  state the peak unit is ready 65 cycles after a point's first beat and the loop takes 93 cycles,
  so the arrays keep their rate (`unit/normpeak` prints both figures).
- The array sum proofs leave the multiplier's arithmetic out, because every PE's product register
  is a free value in them. The corr unit test runs a free-running PE through all 2^24 operand
  pairs, and a proof ties the array's gated PEs to that PE. A direct proof of the 12 by 12
  multiplier did not finish in ten minutes.
- The band's progress proof closes by induction only with the band's proved properties taken as
  assumptions. Its 100-cycle bound at the proof size comes from a cost argument, and its cover
  reaches three dispatches, not a whole 16-point job, so the band going idle only after every
  point was dispatched is shown complete in simulation only.
- The full-size sum of the record latency bound is not proved. The peak unit's ready loop (96
  cycles) and record latency are proved at the proof size only, because the full-size proof no
  longer finishes since the fit and divider gained pipeline stages. The write manager's bound is
  proved on the 4 by 4 grid, where no record waits for the write channel. The top-level tests
  check the whole bound on every point.
- The mutant m23 is equivalent at the full size only. At the reduced size the search window
  starts 2 lines below the point, so the mutated bit matters there, and the mutant runs only
  against the full-size band test.
- At the reduced size of the gate-level test every point is a lateral edge, so no record is valid
  and the threshold path is not exercised at gate level. The CONFIG register reads the full-size
  geometry there too, as the specification fixes it.
- Line coverage counts procedural lines only, because Verilator does not count continuous
  assignments, so the line figure overstates what was exercised.
- Two cover points are excluded with their reason in `dv/coverage_waivers.txt`: read
  backpressure never occurs because the band always takes fill beats, and write response
  backpressure never occurs because `pst_wdma` holds BREADY high.
- In the tracker's testbench an access started while reset is asserted can overlap the ID read
  that follows the reset. The driver then checks only that its wait states end by the second cycle
  after the release, not the exact cycle in which the specification takes such an access.
- The record and dispatch bounds hold while ARREADY, AWREADY and WREADY stay low for at most 16
  cycles at a time, as the interface specification states, and the cycles past that are not
  counted. That condition is shown in simulation only (`stalls_handshake_bound` holds each channel
  for runs of up to 16 cycles), not derived: the stage bounds of the specification's Timing section
  allow the write manager up to 522 cycles, and their sum is not shown to stay within 1,024. No
  case brings the record latency near its bound (the largest is 315 cycles).
- `make coverage` checks that each cover point is hit by some test, not by the cases that the test
  plan names for it. `err_awready_low` would pass even if its read error never met a stalled write
  address, which only its cover point shows.
- The near-flat peak of the design review's first finding is reproduced by the norm and peak unit
  test only, not by a top-level case. The window statistics unit has no proof and is checked in
  simulation only.
- Array utilization is derived from the cycle count of the throughput case. The arrays' busy
  cycles are not visible at the ports and are not counted.
- Only the reduced top is laid out. At the full size `pst_norm` and `pst_peak` are laid out alone,
  and the other units only at the reduced size inside the reduced top. A unit laid out alone gives
  its neighbours 20 % of the cycle at its ports, and the port delays refer to an ideal clock. The
  unit-to-unit paths are timed only inside the reduced top. One router seed was run, and no DRC deck
  beyond the router's own check exists for ASAP7 here.

## Beamformer

The beamformer delays and sums the channel records of 128 elements into every pixel of a frame of
up to 192 lines by 2,048 samples, for each of up to 8 plane-wave transmit angles, and adds the
angles' images coherently. It reads channel data over its own AXI4 read port and writes the
compounded frame over its own AXI4 write port, in the tracker's frame format.

```
 APB ──> pst_bf_csr ── job, start ──> pst_bf_seq ── band, angle, group ──> rdma, seed, lanes, sum
 AXI AR/R <──> pst_bf_rdma ── window words ──> pst_bf_chbuf (2 halves x 16 RAMs of 256 x 256)
                                                  │ one 16-sample word per lane request
              pst_bf_seed ── next group's seeds ──> pst_bf_lane x 128 (4 lines, one depth a cycle)
                                                  │ 4 x 128 weighted samples per cycle
                                   pst_bf_sum (4 carry-save trees, band accumulator in 24 RAMs)
                                                  │ last angle: rounded, saturated
                                   pst_bf_wdma (4-line transpose) ──> AXI AW/W/B      irq <── csr
```

### Features

- APB4 registers with geometry, an 8-entry angle table and a 32-entry weight table, a 4-entry job
  queue whose entries hold a checked copy of all of them, a 4-entry completion queue with
  overflow and saturation counts, status and a level interrupt (`sw/pst_bf_regs.h`)
- AXI4 read manager with 40-bit addresses, bursts of up to 256 bytes on one ID, 16 outstanding,
  no fetch outside the channel record, and registered AR slice; AXI4 write manager with aligned
  256-byte bursts issued only when their data is held
- Channel buffer of two halves of 16 single-port 256 x 256 RAMs (2 Mbit), loaded under the
  compute of the other half, with time-slotted word reads for 8 lanes per RAM
- Exact integer square roots for the receive distance: eight pipelined root units seed each group,
  and each lane walks the exact rounded root from depth to depth
- Delays rounded to 1/16 sample, linear interpolation, dynamic aperture with a 32-entry weight
  table, four carry-save adder trees and 34-bit compound sums over the angles
- Output rounding and saturation to 12 bits, window-overflow flag and count, read and write error
  aborts and a software abort that leave the next job clean
- A push check that refuses a job whose channel records or output frame would pass 2^40
- Registered distribution to the lanes: each group of 16 lanes gets the token, the next group's
  descriptor, its seeds and its job fields through a register stage of its own, returns one
  registered ready bit, and reduces its products by a first adder-tree stage beside it

The ports, registers and arithmetic are specified bit-exactly in `doc/bf_interface.rst`. The design
is explained in `doc/bf_architecture.rst`, the review of its plan in `doc/bf_design_review.rst` and
the test plan in `doc/bf_testplan.rst`. `make lint test elab` covers the beamformer too. Its
functional cases run on a 16-element build, and the cases that measure a figure of the full design
run at 128 elements in Verilator only (see Build and test). `make bf-synth` synthesizes it at the
full size outside CI, `make pnr` lays out its units, and `make bf-mutants` runs its mutant table
(`dv/mutants/bf_table.csv`) in CI.

### Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Cycles per compounded frame, throughput geometry (192 x 2,048, 128 elements, 5 angles), four frames, 200-cycle read latency, 25 % stalls | 499,865 (1,150 frames per second) | at most 821,000 | `make test` (case `throughput`) |
| Lane utilization over the four frames | 98.3 % | at least 90 % | `make test` (case `throughput`) |
| Output words equal to the model, every case that completes | all | all | `make test` |
| Point target envelope peak against its position, refined by a parabola on both axes | within 4.19 lines and 2.96 samples over the shallow targets of `accuracy_shallow` (z0 of 16 samples, a known issue), within 0.34 line and 0.13 sample over the deeper targets of `full_one_angle` and `accuracy_targets` | within 1 line and 1 sample | `make test` (cases `accuracy_shallow`, `full_one_angle`, `accuracy_targets`) |
| RMS difference from the double-precision delay-and-sum | 0.048 % and 0.063 % of the frame's peak | at most 1 % | `make test` (cases `full_one_angle`, `accuracy_targets`) |
| Worst negative slack at the slow corner, 575 MHz, full size, the top with the lanes as timing models | -241.2 ps (total -24.9 ns), in the seed unit's line-position-by-sine products and offset squares | 0 | `make bf-synth` |
| Worst slack of the lane alone at the slow corner, full size | +19.8 ps (total 0) | 0 or more | `make bf-synth` |
| Worst slack by synthesis's estimate of the layout, the top and the lane | +21 ps and +99 ps | 0 or more | `make bf-synth` |
| Worst slack of the top with the lane models in OpenSTA (pin loads, no wires) | +144.1 ps | 0 or more | `make bf-synth` |
| Cells and area of the full-size design, 128 lanes and the rest | 5,832,682 cells, 917,486 um2 (lane 44,199 cells, 5,620 um2; the rest 175,210 cells, 198,087 um2 with the RAM macros) | | `make bf-synth` |
| Peak memory and wall time of the full-size synthesis, two threads | 1.4 GB, 6 min 20 s with the lane answered from synthesis's own cache (an earlier run without the cache took 11 min 18 s) | at most 12 GB | `make bf-synth` |
| Inferred memory over 4,096 bits outside the RAM wrapper | none | none | `make bf-synth` |
| Setup and hold slack at WC and BC, every unit alone at full size | setup at least 55.6 ps (`pst_bf_wdma`), hold at least 12.1 ps, 0 DRC, 0 unrouted | 0 or more, 0, 0 | `make pnr` |
| Routed unit netlists and the reduced top's netlist proved equal to the RTL | all nine | proved | `make pnr` (`bf-pnr-equivalence`) |
| Bit-exact case and reset from X on the reduced top's netlist | pass | pass | `make pnr` (`bf-pnr-gate`) |
| RTL line and branch coverage on the 16-element build | lines 2,190 of 2,226 (98.4 %), branches 2,116 of 2,148 (98.5 %), 38 cover points all hit | at least 90 % | `make coverage` |
| Mutants, 30 drawn lines across the units | 27 killed, 1 proved equivalent by eqy (b01), 2 waived (b02, b19) | every one killed or proved equivalent, at most 2 waived | `make bf-mutants` |
| Proofs at the small size | write order and once per segment over two groups and two bands with aborts and errors, completion queue never written full and nothing lost, read bursts paired and at most 16 outstanding with no address after an error, compound sums and read after write in the accumulator, walk equal to the rounded root (full width), push range check, half ownership with the token cadence and refill time, no lane word read in flight when a completion is posted, the lane's token-to-product latency, the sum unit's product-to-write latency and the seed unit's delivery window | pass | `make formal` |

The synthesis rows come from one run of `make bf-synth` on this RTL, which synthesizes the lane once
and then the rest of the top with the 128 lanes as instances of the lane's timing model. The
lane's RTL has not changed since its previous synthesis, and synthesis answered it from its own
cache. The sequencer's layout (+122.1 and +752.8 ps setup, +22.8 and +16.8 ps hold at WC and BC,
12,607 cells, 0 DRC, 0 unrouted), the equivalence of its routed netlist and of the reduced top's
synthesized netlist, and the reduced top's case and reset from X were run again on this RTL. The
layouts of `pst_bf_csr`, `pst_bf_rdma` and `pst_bf_wdma` (setup +195.7, +226.7 and +55.6 ps at WC,
hold at least +12.7 ps) and of the lane (+329.2 and +870.1 ps setup, +20.1 and +18.0 ps hold at WC
and BC, 46,537 cells) were run on their present RTL. The channel buffer, seed and sum units, whose
RTL has not changed since their layout, were not run again. The flow's own make runs serially,
because under a parallel make it stopped each layout at the floorplan for want of a rule for its
own constraint file. The method of `make bf-synth` was checked on the
16-element build, where a flat run fits:

| 16 elements, slow corner | Flat | Lane models | Lane alone |
|---|---|---|---|
| Worst slack by synthesis | -518.6 ps | -365.6 ps | +30.4 ps |
| Total negative slack by synthesis | -130.0 ns | -28.0 ns | 0 |
| Worst slack by synthesis's estimate of the layout | +21 ps | +9 ps | +99 ps |
| Worst slack in OpenSTA (pin loads, no wires) | -6,485.4 ps | +81.0 ps | +262.4 ps |

The flat run's worst paths come from one distribution register that synthesis joined across the
groups and that then drove every lane unbuffered. The lane-first run keeps each group's
distribution registers (`make bf-synth-check` runs both).

### Release

Release 1.0 of the beamformer is not made, because its timing sign-off at 575 MHz is not met:
`make bf-synth` reports -241.2 ps at the slow corner in the rest of the top (first item below).
The lane closes alone, every unit closes in layout at full size, and every proof, cover point and
mutant passes, as does every case but `accuracy_shallow`, whose accuracy miss is listed below.
The known issues hold no data corruption, no hang and no missing feature.

### Known issues

- Point targets at shallow depth miss the accuracy target of 1 line and 1 sample. The apodization
  takes its depth from the first sample of each 16-sample segment, as the interface specification
  gives it (Arithmetic, Apodization), so the aperture and the gain step up at every segment
  boundary. Where the aperture is small the step is large, and a target just above a boundary gets
  a second envelope maximum just below it, which can be the larger. The case `accuracy_shallow`
  (z0 of 16 samples, F from 1 to 2, element and line pitch of 1 sample, a pulse of 0.175 cycles
  per sample) measures peaks up to 2.96 samples and 4.19 lines from their targets, with every
  output word equal to the model, and is listed in `dv/known_issues.txt`. Its targets were chosen
  as the worst points of a search of the model over z0 from 16 to 128 samples, target depths,
  lateral positions on and between lines, F from 1 to 2, two weight tables and element pitches of
  1 and 2 samples, which found misses for z0 up to 40 samples. The search is not part of the
  tests. A listed case is reported as known whatever makes it fail, so while `accuracy_shallow` is
  listed a wrong output word in it would not fail the run. On this RTL its words all equal the
  model's.
- Timing at 575 MHz is not met in `make bf-synth`: the rest of the top has -241.2 ps worst slack and
  -24.9 ns in total, with the lanes timed by their model. The ten worst endpoints are the seed
  unit's line-position-by-sine products (`angle_g1` to `line_sin_part_g3`, eight endpoints from
  -241.2 to -205.1 ps) and its offset squares (`offset_line_s2` to `cross_s1`, -222.0 and -211.2
  ps). Its aperture products follow from -180.9 ps. The input port `apb_paddr` has -57.7 ps. The RTL
  before the sequencer's last one-term change read -232.7 ps (total -15.1 ns) with the aperture
  products worst, and an earlier RTL read -242.2 ps (total -62.6 ns) with the window start's
  products worst. The ranking of these paths therefore moves from run to run, while each stays 100
  to 250 ps short. OpenSTA times the same netlist at +144.1 ps, because it sees pin loads only, but
  synthesis's timing is the figure of record. Two rounds of pipelining of these paths (registered
  partial products, carry-save rows with split final adds, a precomputed read address) were
  synthesized outside this RTL: the first reached -165.0 ps (total -10.9 ns), the second -206.4 ps
  (total -6.1 ns, 61 failing endpoints, all in one carry-save chain of the window start). Neither
  closed, and the second made the push range proof undecided and removed the lines of eight mutants,
  so neither is in this RTL. A third round, synthesized by `make bf-synth` outside this RTL, built
  every seed stage from short adds and registered partial sums, split the sequencer's transmit adds
  and the registers' staging writes and push check into halves, and took `apb_paddr` to +45.5 ps. It
  reached -208.2 ps (total -11.9 ns) at best and -256.8 ps (total -7.7 ns) on its last commit, with
  the sequencer's window-start products then worst, so it is not in this RTL either. Synthesis
  builds each path only as fast as its own layout estimate asks and then falls 100 to 250 ps behind
  its timing of record on wide multiplies and carries, so each such stage must be short by
  construction. The APB read path from `apb_paddr` cannot take a register without a wait state that
  the specification does not allow. The lane closes only when synthesized for 0.95 of the period
  (`BF_LANE_AIM`), and its worst paths, the weight unit's operand select and the walk's loop update,
  have +19.8 to +38.6 ps.
- The walk is large. Its three residual forms with their own rises take about twice the adders of
  the compare form, and the lane grew from 23,300 to about 46,000 cells. No area budget has been set
  against it.
- The half-ownership proof bounds a lane's reads of a half by its whole token pipeline (15 cycles
  with the distribution stage and the read), while the lane drops its last prefetch at stage 9. Its
  helpers leave no margin at 15 cycles, so one more lane stage stops the proof at elaboration with
  its window length. It failed on the lane's two added stages only because a helper's slack was a
  fixed number, now derived from the package's latencies. The case `small_one_angle` does not reach
  a load that waits for a release, while `angle_counts` does.
- The job completion bound is derived stage by stage in the architecture document. Its read and
  write manager, lane, sum and seed terms, the token cadence and the half refill time are proved at
  the small size. The write drain is proved for one group only, the write order for 16-sample
  bands only (a line is then one burst), the sum unit's latency at 4 elements (one lane group) and
  the lane's latency for its control and output gating, not its product values, which the lane
  unit test checks.
- The beamformer's proofs fix the lines per group at 4, because the package fixes them.
- Two mutants are waived with their reasons in the table: b02, whose stage valid only gates data
  loads that the seed unit samples at a fixed depth, and b19, whose extra wait never binds because
  the next group's seeds take longer.
- The counts of a job that ends in error or abort depend on when it stopped, so the tests check
  them only against the whole job's counts.
- A unit laid out alone gives its neighbours 20 % of the cycle at its ports, with port delays counted
  from one of its own flops once the clock tree is built. The wires between units, and across the
  128-lane array, are not laid out together. The lane's timing model has fixed setup times and no
  wire load inside, so the top's checks at the lane boundary are a little optimistic, and before
  layout some lane inputs arrive later than the lane's constraints assume (`csr_unit_start` at
  1,100.9 ps against 200 ps), which the top's own timing still checks through the model.
- The traffic check of the cases that list it splits the addresses into jobs at the completions
  that a probe of the sequencer counts, so it is not a check of the ports alone.
- The saturation of the completion counts at 2^24 - 1 is not reached by any case, because on the
  16-element build it takes over 262,000 token cycles. A channel pitch of 0 (records shared between
  elements), which the specification allows, is not tested.
- For a software abort the units stop two cycles after the abort's setup phase. `STATUS.aborting`
  is set from the cycle after it, as specified, by a signal of the sequencer's own.
- The half-ownership proof checks that no group descriptor or group command of a stopped job is
  offered after its completion. That no load of a stopped job is offered then is checked in
  simulation only, by the sequencer's checker.
- The mutant rows b04 and b08 hold a text that their file holds twice, so `mutants.py refind` cannot
  move them, and their lines were set by hand.
