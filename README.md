# Pomfret-STE

Pomfret-STE is a two-dimensional ultrasound speckle-tracking engine for the front-end ASIC of a
cardiac ultrasound system. It tracks 12,288 points per RF frame pair by normalized
cross-correlation of a 24-sample by 5-line kernel over a 31 by 7 search window, with a parabolic
sub-sample fit on both axes, on two 7 by 31 correlator arrays at 575 MHz on ASAP7.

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
make lint test elab
```

`bash .ci/run` installs the Python packages of `dv/requirements.txt` and runs the same targets
plus `make coverage` (line and branch coverage), `make formal` (SymbiYosys proofs at reduced
sizes) and `make mutants` for every unit. `make synth` (full-size synthesis and timing) runs
outside CI. `make help` lists the targets. The tools behind each step and their versions are in
`tools/README.rst`.

| Folder | Contents |
|---|---|
| `rtl/` | Design, one module per file, file list `rtl/pst_top.f` |
| `rtl/gen/` | Generator of the inverse square root table |
| `dv/model/` | Python reference model, speckle generator, case generator and accuracy checks |
| `dv/tb/`, `dv/checkers/` | Top-level testbench and bound checker modules |
| `dv/unit/` | Unit testbenches |
| `dv/tests/cases/` | Top-level test cases |
| `formal/` | Proofs at reduced sizes |
| `syn/` | Timing constraints |
| `sw/` | C register header |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Cycles per full frame pair, four jobs, 200-cycle read latency, 25 % stalls | 742,989 | at most 821,000 | `make test` (case `throughput_full`) |
| Array utilization from the cycle count | 99.2 % | at least 90 % | `make test` (case `throughput_full`) |
| Largest peak NCC error against double precision | 1 LSB of Q1.15 | at most 2 LSB | `make test` (cases `accuracy`, `speckle_shifts`) |
| Largest displacement error against a double-precision fit, peak NCC at least 0.3 | 0.00057 sample | at most 1/256 sample | `make test` (case `accuracy`) |
| RMS axial error on speckle, shifts from -3 to +3 samples | 0.021 sample | at most 0.05 sample | `make test` (case `speckle_shifts`) |
| Worst negative slack at the slow corner, 575 MHz | -314.9 ps (total -226.5 ns) | 0 | `make synth` |
| Cells and area of the full-size design | 966,300 cells, 165,921 um2 | | `make synth` |
| Inferred memory over 4,096 bits outside the RAM wrapper | none | none | `make synth` |
| RTL line and branch coverage, with the exclusions of `dv/coverage_waivers.txt` | lines 3,083 of 3,083, branches 6,264 of 6,264 | at least 90 % | `make coverage` |
| Mutants, 29 drawn lines across the units | 27 killed, 2 waived as equivalent | every one killed or proved equivalent, at most 2 waived | `make mutants` |
| Proofs at reduced sizes | band safety by induction, band progress bounded at depth 128, array sums bounded at depth 56 | pass | `make formal` |

## Layout

`make pnr` lays out three designs on ASAP7 at 575 MHz and checks them at the slow (WC) and fast
(BC) corners: the reduced top (`ARRAY_ROWS=2 ARRAY_COLS=3 KERNEL_SAMPLES=3 KERNEL_LINES=2
SEARCH_RAMS=6 REF_RAMS=4`, with all eight units inside), and `pst_norm` and `pst_peak` alone at
the full size, because the reduced size would shrink neither the NCC lanes nor the lane RAM. All
three close at both corners. The figures below were measured on the RTL of commit 5f6588f and
come from `build/pnr/<design>/figures.txt`.

| Design | Setup slack WC, BC (ps) | Hold slack WC, BC (ps) | Cells | Cell area (um2) | Die area (um2) | DRC violations | Unrouted nets |
|---|---|---|---|---|---|---|---|
| Reduced `pst_top` | 18.1, 602.0 | 43.6, 15.3 | 305,460 and 10 RAM macros | 55,487.7 | 120,743.0 | 0 | 0 |
| `pst_norm` | 394.8, 903.9 | 56.2, 13.2 | 108,088 | 14,110.4 | 30,214.1 | 0 | 0 |
| `pst_peak` | 305.1, 945.6 | 48.3, 17.8 | 4,986 and 4 RAM macros | 927.9 | 2,009.1 | 0 | 0 |

`make pnr-equivalence` proves each routed netlist, and the reduced top's netlist from synthesis,
equal to the RTL at the same size, with the RAM macros compared at their pins and the check
against added pulses on clocks and clears left on. The reduced top is proved whole, in one run
each for the synthesized and the routed netlist (1,019 s and 616 s on three threads, at a peak near
10 GB). The ASAP7 flops store the complement of their D input, so the netlist's reset synchronizer
holds the inverse of the RTL's, and the checker would not take its last flop as the source of the
clears. The reference therefore reads `dv/equivalence/pst_reset_sync.sv`, the same synchronizer
with its chain inverted, and a run of its own proves that copy equal to `rtl/pst_reset_sync.sv`
register by register. `make pnr-gate` runs the case `dv/gate/reduced_small.json` on the reduced
top's RTL and on both of its netlists, and the reset check from X on each netlist. The tools
behind these steps are described in `tools/README.rst`.

## Known issues

Each line gives the issue and its reason. Tests that fail but stay in the suite are listed in
`dv/known_issues.txt`, which is empty at present.

- Timing at 575 MHz is not met. `make synth` reports a worst negative slack of -314.9 ps at the
  slow corner, all of the worst paths inside the NCC lanes of `pst_norm` (partial products of the
  numerator and root, the Newton correction, the energy normalization). Wide adds in those stages
  need more pipeline stages than the lane latency of 16 cycles leaves, so the fix needs a longer
  lane. No timing exception is used.
- The mutant table holds 29 rows, one fewer than the 30 drawn, because the line of one corr
  mutant was rewritten. A later draw adds its replacement.
- Only the reduced top is laid out. At the full size `pst_norm` and `pst_peak` are laid out
  alone, and the other units only at the reduced size inside the reduced top.
- Array utilization is derived from the cycle count of the throughput case. The arrays' busy
  cycles are not visible at the ports and are not counted.
- The band's progress proof is bounded (depth 128), and a formal trace of a whole 16-point job
  was not reached. That the band goes idle only after every point was dispatched is proved as a
  safety property and shown complete in simulation only.
- The array sum proof is bounded (depth 56) and limits the samples to small values, because a
  full 12 by 12 multiplier did not decide. The multiplier is checked exhaustively in the unit test
  instead.
- Line coverage counts procedural lines only, because Verilator does not count continuous
  assignments, so the line figure overstates what was exercised.
- Two cover points are excluded with their reason in `dv/coverage_waivers.txt`: read
  backpressure never occurs because the band always takes fill beats, and write response
  backpressure never occurs because `pst_wdma` holds BREADY high.
- Two mutants are waived as equivalent, each with its reason in `dv/mutants/table.csv` (m19, m23).
  Neither was proved equivalent with a tool.
