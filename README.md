# Hamlet-BISR

Hamlet-BISR is a built-in self-repair controller for a group of up to 16
embedded SRAM macros with up to five spare rows and five spare columns each.
It runs march tests at speed, reduces the failing cells to a few pivot faults
while the test runs, searches the pivot row and column assignments for a
repair, shifts the repair into the macros through a repair chain and keeps it
in on-chip fuses. The RTL is Verilog-2005 with the prefix `hb_`.

The collection and search follow "Near Optimal Repair Rate Built-in
Redundancy Analysis with Very Small Hardware Overhead" (Lee, Cho, Kim and
Kang), sections 3.1 to 3.3.

## Block diagram

```
                 APB4 ----> hb_csr (registers, irq, group sequencer)
                              |  start / done / status to every unit
                              v
 hb_bist --op--> hb_cmp --memory port--> SRAM 0..15 --read data--> hb_cmp
    ^  stall        | fault words (row, count, up to Sc columns)
    +---------------+
                    v
                  hb_fc  (slots, spill registers, spill pointers)
                    | slot and spill state, read in place
                    v
                  hb_ra  (assignment search, leftover walk)
                    | new row and column lines
                    v
 chain in <---- hb_rep <---- chain out   (ring through every macro)
                    ^ |
                    | v  packed repair stream
                  hb_fuse <--> fuse array
```

## Features

- Microcoded march sequencer: 16 elements of up to six operations, March C-
  at reset, row-fast and column-fast orders, solid, checkerboard, row-stripe
  and column-stripe backgrounds on physical coordinates, one operation per
  cycle across element and phase boundaries.
- Spare rows, spare columns and their crossing cells are tested before the
  array. A spare that failed on one line is kept as a WEAK slot and the search
  decides between the spare and the line.
- Compare stage for every memory with column mapping through the column-mux
  factor and bit interleave, a six-word skid buffer and a stall counter.
- Fault collector with Sr+Sc pivot slots, one row and one column spill per
  slot with pointers, early allocation, must-repair rows and two faults per
  cycle.
- Analyzer that visits the C(Sr+Sc, Sr) assignments one per cycle in a
  four-stage pipeline, counts the lines that the uncovered spills need
  (spills on one line count once) and walks those lines one per cycle.
- Repair chain ring with capture, merge of new lines into free entries,
  update strobe and a fused bit per entry.
- Fuse controller with a header directory (offset, length, Berger code and
  commit bit), run-length packing, timed pulses, read-back verify and a
  reload of fixed length at every reset.
- APB4 registers with interrupt, per-memory results, test-only mode, abort.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `rtl/*.f`, shared codes in `rtl/include/` |
| `rtl/top/` | `hb_bisr` and the build wrappers `hb_bisr_large`, `hb_bisr_small`, `hb_bisr_formal` |
| `dv/` | testbench, reference model, bound checkers (`dv/sva/`), tests, unit bench, mutant table |
| `doc/` | specification, interface, microarchitecture, design review |
| `syn/` | flow configuration, constraints and reports for `make synth` |
| `sw/` | C register header |

## Use

The test command is `make lint test mutants elab`, which `.ci/run` runs after
it has installed what is missing. It ends with one 'N passed, N failed' line.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large, small and formal builds |
| `make test` | the top-level tests of both builds on fixed seeds, the reference model self-test, and the collector and analyzer unit bench with the repair-rate measurement |
| `make coverage` | RTL line and branch coverage of every unit over the runs of `make test`, whose data it reuses while current, against 90 percent each, with the exclusions of `dv/coverage_exclusions.txt` |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each applied to a copy and run against its named test or proved equivalent by eqy |
| `make formal` | SymbiYosys proofs on the formal build: no fault held twice in the collector, the analysis latency split into unit spans, fuse pulses inside the program window (`doc/formal.rst`) |
| `make elab` | Yosys `read_slang` of every build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make synth` | OpenROAD flow synthesis of the large build on ASAP7, slow-corner timing, cells per unit and the storage check (outside CI, about four minutes) |

## Verification

The testbench is class-based SystemVerilog in Verilator with the bound
checkers of `dv/sva/` enabled. The reference model (`dv/model/hb_ref_pkg.sv`)
implements the seeding, collection, search and walk of the specification and
an optimal branch-and-bound solver. Every top-level test compares each
memory's result and repair chain with the model bit for bit, checks soundness
against the solver, and reruns the BIST with the repair applied. The tests
cover single cells, lines, random patterns, spare and crossing-cell faults,
incremental repair over several insertions with resets and reloads, fuse
programming with aborts and resets, every register, abort and reset in every
phase, loaded march programs, a fuse verify error, and the review cases of
`doc/design_review.rst`. Known failing tests are listed in
`dv/known_failures.txt` and counted on their own line, as neither passed nor
failed.

Every test starts from random initial state. The builds use Verilator's
`--x-assign unique` and `--x-initial unique`, each run passes
`+verilator+rand+reset+2` and `+verilator+seed` with its test seed, and the
macro and fuse models draw their contents and bus noise from the same seed.

The covergroups of `dv/tb/hb_coverage.svh` sample the test plan's cover
points from the register port (session options, march elements, result
states and reasons, fuse outcomes, abort and reset in each phase) and from the
reference model's collector (slot kinds, rules, allocations). They are built
by `make tb-test TB_COVER=1`, which writes one data file per run under
`build/cover`, and `scripts/cover_report.py` prints the hits of every bin and
the holes. Holes that no test can reach are listed with their reasons in
`dv/coverage_exclusions.txt`.

## Results

All figures below were measured on this repository by the make target named
in the table. Timing is before placement, without wire load, so it is an
early figure only. No layout has been run.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Normalized repair rate, large build, uniform / clustered | >= 0.95 | 1.0000 / 0.9989 | make test (unit bench, 10,000 patterns each) |
| Normalized repair rate, small build, uniform / clustered | >= 0.95 | 1.0000 / 0.9998 | make test (unit bench, 10,000 patterns each) |
| Analysis latency, worst directed case, large / small | <= 284 / 52 cycles | 277 / 39 cycles | make test (latency_worst) |
| BIST stall cycles when no word has more than two failing bits | 0 | 0 | make test (stall_count, same_cell_every_element) |
| Reload length after reset, default group, large / small | one fixed count | 6,264 / 1,088 cycles for every fuse content tried | make test (reload_cycles) |
| Cells, large build | < 30,000 | 33,762 | make synth |
| Collector storage flops, large build | 560 (closed form) | 560 | make synth |
| Worst setup slack at 2.222 ns, slow corner, before placement | >= 0 | +669 ps (input to output), +1,058 ps register to register | make synth |

The cells per unit of the large build, from make synth, are listed in this
table.

| Unit | Cells |
|---|---|
| hb_bist | 1,229 |
| hb_cmp | 8,935 |
| hb_fc | 5,974 |
| hb_ra | 4,872 |
| hb_rep | 2,754 |
| hb_fuse | 3,299 |
| hb_csr | 6,699 |

The collector storage is (Sr+Sc)(2R + 2C + 6 + 2P + 2) bits with
P = clog2(Sr+Sc): 560 bits in the large build and 300 in the small build.
make synth counts the flops of the named slot and spill registers and fails
on a mismatch.

The repair-rate patterns place 1 to 4(Sr+Sc) faulty cells, spread evenly over
the counts, on at most Sr random rows and Sc random columns (uniform: lines
anywhere in the array, clustered: a window of 16 rows by 4 x CM columns), so
every pattern is repairable. The optimal branch-and-bound solver of the
reference model confirms each one. The cells are fed to hb_fc and hb_ra in
row-fast read order, and the RTL must match the reference model bit for bit
on every pattern.

The mutation table `dv/mutants.tsv` holds 30 deliberate one-line test bugs,
15 in control logic and 15 in datapath, drawn with shuf across the seven
units. make mutants applies each to a copy: 26 are killed by their named test,
3 are proved equivalent by eqy (a width-only change, a value that nothing
reads, and bits that are overwritten at once), and 1 is waived with its reason
in the table.

## Known issues

Each entry names a miss, a part not built or a weakness found so far.

- The large build is 33,762 cells against the target of under 30,000
  (make synth). Two attempts were made: the ABC area script gave 37,994 cells
  and was not kept, and the compare stage was reworked (its skid buffer now
  takes the compare result directly), which took hb_cmp from 10,306 to 8,929
  cells. The analyzer's line count added about 1,000 cells to hb_ra, most of
  them in the pair-compare bank (45 ten-bit comparators and 90 flops in the
  large build). hb_csr (6,699), hb_fc (5,974) and hb_fuse (3,299) are above
  their planned shares of 3,000, 4,000 and 2,000. The count of a unit moves
  by up to about 300 cells between runs on unchanged source (hb_fc gave 5,704
  and 5,974).
- Timing is known only before placement and without wire load (make synth).
  make pnr (routed layout at the slow and fast corners and the gate-level
  check) is not built.
- The analyzer completes an assignment greedily in slot order: a row spill
  takes a free column first even when its row also holds an uncovered column
  spill, so a rare repairable memory is reported NO_SOLUTION (design review,
  finding 19). The loss is part of the measured repair rate, and no directed
  test of that pattern exists yet.
- An unused spare column that failed in one row and sits in a low slot takes
  the row assignment first, so a good main row is repaired with a row spare.
  The result is sound but spends a spare.
- The repair rate is measured on one read pass in row-fast order. Rereads by
  later march elements are not part of the measurement.
- A coupling from a main cell into a spare cell is seen only once the spare is
  in use, because the spare phases do not write the main array.
- The coverage and formal (SymbiYosys) targets are not built, so the three
  proofs at Sr=Sc=2 have not been run.
- hb_fuse.v holds about 840 lines, above the 600-line split guideline.
- The reference model grows by about 70 KB per random session under
  Verilator 5.052 in the model self-test.
