# Hamlet-BISR

Hamlet-BISR is a built-in self-repair controller for a group of up to 16
embedded SRAM macros with up to five spare rows and five spare columns each.
It runs march tests at speed, reduces the failing cells to a few pivot faults
while the test runs, searches the pivot row and column assignments for a
repair, shifts the repair into the macros through a repair chain and keeps it
in on-chip fuses. The RTL is Verilog-2005 with the prefix `hb_`.

The access network (prefix `hb_tan_`) connects many such controllers to one
host APB4 port and one shared fuse box. It is a tree of registered nodes: a
root with the host port and the fuse server, hubs, and a leaf beside each
controller. The root gives every controller a private window of the fuse
box. The network and the controller are each usable alone.

The scrub and soft-repair engine (prefix `hb_scr_`) sits beside one group of
memories in mission mode. It reads every word of the live memories in the
cycles that the functional logic leaves idle, corrects single-bit errors of a
SEC-DED code by writing the word back, rereads it to tell a soft error from a
hard cell, and turns a hard cell into a spare row or column. It tests the
spare, copies the line into it under functional traffic and applies the
repair through the repair chain, which it shares with a controller through a
chain multiplexer. The engine is usable alone.

Release 1.1: the controller of release 1.0 with the fuse wait input, and the
access network. The scrub engine is built and tested at the top level and in
a system build with a controller. Its closure (coverage, proofs, mutants,
synthesis and layout) is not done yet, so it is not part of a release.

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

### Access network

```
 host APB4 ---> hb_tan_root <---> fuse box (one macro)
                  |  down link: host requests, fuse responses
                  |  up link: fuse requests, register responses (credits)
               hb_tan_hub ---------------------+
                  |                            |
               hb_tan_hub ------+          hb_tan_leaf <-> controller 2
                  |             |
              hb_tan_leaf   hb_tan_leaf
                  |             |
             controller 0  controller 1
```

### Scrub engine

```
 functional port m --> hb_scr_port[m] --> macro m
                          | functional writes (snoop)
                          v
 events --> hb_scr_walk --reads--> hb_scr_ecc --> hb_scr_fix --> hb_scr_log <--> hb_scr_csr <--> APB4
            (hb_scr_issue: mig > fix > walk, guard)      | hard cell
                                                         v
                               hb_scr_mig <-------- hb_scr_alloc --> hb_scr_chain --> repair chain
           (spare test, copy, mirror queue, window)   (policy, bad spares)   (request, grant)

 controller chain port --+
                         +--> hb_scr_chain_mux --> repair chain (system builds)
 engine chain port ------+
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
  factor and bit interleave. Failing words are packed into their failing
  bytes, held in a five-word skid buffer and split two bits per cycle, and
  stall cycles are counted.
- Fault collector with Sr+Sc pivot slots, one row and one column spill per
  slot with pointers, early allocation, must-repair rows and two faults per
  cycle.
- Analyzer that visits the C(Sr+Sc, Sr) assignments one per cycle in a
  four-stage pipeline, counts the lines that the uncovered spills need
  (spills on one line count once) and walks those lines one per cycle.
- Repair chain ring with capture, merge of new lines into free entries,
  update strobe and a fused bit per entry.
- Incremental repair across test insertions: the fused repair loads first and
  the collector is seeded with the spares already in use.
- Fuse controller with a header directory (offset, length, Berger code and
  commit bit), run-length packing, timed pulses, read-back verify and a
  reload of fixed length at every reset.
- APB4 registers with interrupt, per-memory results, a session fail count in
  test-only mode, abort, and a C register header (`sw/hb_bisr_regs.h`).

Access network:

- Links of 8-bit flits, every link output from a flop and every input
  captured in a flop, with two up classes (fuse requests, register responses)
  that each have one packet buffer per port and a credit.
- Root with the host APB4 port and its 20-bit map (8-bit leaf identifier,
  254 broadcast write, 255 root registers), one host access at a time, an
  access held across a network reset completed with PSLVERR and never
  resent, root registers for timing, statistics, interrupt and ready.
- Fuse server with a one-entry buffer whose credit returns when an access
  starts, a window table with refusal (no pulse, zero data, count, last
  refused identifier, interrupt), and timing that resets to the fuse box's
  figures.
- Hubs of 2 to 8 ports with identifier ranges, flit-by-flit down routing and
  broadcast, broadcast response merge, round robin per class with
  alternating classes, OR and AND of the irq and ready sidebands.
- Leaf with an APB4 master to its controller, the controller's reset
  observed, and the fuse port with a wait output. One fuse request in flight,
  the answer of a request made before a controller reset discarded, a
  request still held after a network reset issued again.
- Controller build `hb_bisr_net` with the fuse wait input: every fuse read
  and pulse ends once its own count has expired and the wait is low, and the
  reload, programming and verify stall while a word is late.
- C register header of the root (`sw/hb_tan_regs.h`).

Scrub engine:

- One port per memory with one 2:1 multiplexer level on the functional path.
  The engine uses every cycle in which no functional access is taken (chip
  enable low or `ready` low), and `ready` comes from a flop. `ready` is low
  only in the update window, while the mirror queue is full, during the
  retry of a cancelled read-modify-write, and for the one cycle of the
  starvation guard (STEAL register).
- SEC-DED Hsiao code over each memory's full width with r check bits, the
  smallest r with 2^(r-1) >= W(m), and the encoder module `hb_scr_encode` for
  the functional path.
- Walk over the enabled memories at a programmed rate, one read per free
  cycle at rate 0, with a four-entry event queue for the functional decoders'
  reports served first.
- ECC pipeline shared by every read, with its result six cycles after the
  read is taken, two fix slots with write-back and reread, both cancel rules
  exact to the cycle, and a history of the last eight hard cells.
- Allocation policy with crossing cells, kinds fixed by existing repairs,
  history preference, the fallback kind, bad-spare bits and software repair
  requests with the same checks.
- Spare tests over rows, columns and crossing cells, row and column copies
  under traffic with the copy-write cancel, a two-entry mirror queue,
  read-modify-writes of spare-column cells with a held retry, and a write
  rotation that runs during the copy.
- Capture, write, restore and zero rotations of the repair chain with request
  and grant, INIT_CHAIN, and the chain multiplexer `hb_scr_chain_mux` with its
  shift count and reload-required flag.
- Corrected-error log of eight 32-bit entries, nine saturating counters, APB4
  registers with interrupt, and a C register header (`sw/hb_scr_regs.h`).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `rtl/*.f`, shared codes in `rtl/include/` |
| `rtl/top/` | `hb_bisr` and the build wrappers `hb_bisr_large`, `hb_bisr_small`, `hb_bisr_net`, `hb_bisr_formal` |
| `rtl/tan/` | access network units (`link`, `leaf`, `hub`, `root`), build tops `hb_tan_test`, `hb_tan_stress`, `hb_tan_synth`, `hb_tan_formal` (`rtl/tan/top/`) |
| `dv/` | testbench (`dv/tb/`), reference model (`dv/model/`), bound checkers (`dv/sva/`), tests (`dv/tests/`), collector and analyzer unit bench (`dv/unit/`), formal harnesses (`dv/formal/`), gate-level benches (`dv/gate/`), mutant table, coverage exclusions |
| `dv/tan/` | network reference model, fuse box model, host driver and stress bench (`tb/`, `model/`, `tests/`), test build bench with four controllers (`sys/`), bound checkers (`sva/`) |
| `rtl/scr/` | scrub engine units (`port`, `walk`, `ecc`, `fix`, `alloc`, `mig`, `chain`, `log`, `csr`), build tops `hb_scrub`, `hb_scrub_large`, `hb_scrub_small`, `hb_scrub_formal`, `hb_scrub_system` (`rtl/scr/top/`), file lists `rtl/hb_scr.f` and `rtl/hb_scrub_system.f` |
| `dv/scr/` | engine reference model (`model/`), testbench and tests of the large and small builds (`tb/`, `tests/`), system build bench and chain multiplexer bench (`sys/`), bound checkers (`sva/`) |
| `dv/protocol/` | Murphi models of the network's link protocol and of the scrub engine's data coherence |
| `doc/` | specification, interface, microarchitecture, network specification, scrub engine specification (`doc/scrub.rst`), protocol models, formal proofs, design review |
| `syn/` | flow configuration, constraints and report scripts for `make synth`, `make pnr`, `make gate` and their network targets |
| `sw/` | C register headers of the controller, the network root and the scrub engine |

## Use

The test command is `make lint test coverage mutants formal elab`, which
`.ci/run` runs after it has installed what is missing. Each target prints its
own 'N passed, N failed' lines, and `.ci/run` ends with the waived items, the
listed known failures and one 'N passed, N failed' line. It exits non-zero
exactly when a failure is counted.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the controller's large, small, net and formal builds, on the network's test, stress, synthesis and formal builds, and on the engine's large, small, formal and system builds (large and formal also with the bound checkers) |
| `make test` | the top-level tests of the large and small builds and the fuse wait tests of the net build on fixed seeds from random initial state, the reference model self-test, the collector and analyzer unit bench with the repair-rate measurement, the network stress bench, the network test build with four controllers, the engine bench on its large and small builds with the engine reference model self-test, and the engine's system build bench with the chain multiplexer bench |
| `make coverage` | RTL line and branch coverage of every unit over the runs of `make test`, whose data it reuses while current, against 90 percent each, with the exclusions of `dv/coverage_exclusions.txt`, and the covergroup bins of the test plan |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each applied to a copy and run against its named test or proved equivalent by eqy |
| `make formal` | SymbiYosys proofs on the formal builds: no fault held twice in the collector, the analysis latency split into unit spans, fuse pulses inside the program window, and on a two-leaf network pulses inside the requester's window, one answer per request to its requester, and conserved credits and buffers (`doc/formal.rst`) |
| `make elab` | Yosys `read_slang` of every build (engine builds included), failing on a latch, a combinational loop, an undriven or a multiply driven net, and a test build with a window below its controller's fuse array, which must fail to elaborate |
| `make model` | the two Murphi models of the network's link protocol and the engine's coherence model in 26 runs with Rumur (Debian package rumur; `doc/protocol_models.rst`, outside CI, about 40 minutes on a loaded machine) |
| `make synth` | OpenROAD flow synthesis of the large build on ASAP7, slow-corner timing before placement, cells per unit and the storage check (outside CI, about five minutes) |
| `make pnr` | the stock OpenROAD flow on the large build through routing from `syn/config.mk` and `syn/hb_bisr.sdc` (`CORNERS = WC BC`), then cells, area, utilization, unrouted nets, router DRC violations, setup and hold WNS and TNS and power at both corners (outside CI, about 70 minutes on four cores) |
| `make gate` | the netlist of `make synth` started from X in Icarus, which must leave reset with every control output known, and the top-level test program_later on the same netlist in Verilator (outside CI, after `make synth`) |
| `make synth-tan` | OpenROAD flow synthesis of the network's synthesis build (16 leaves, two levels of four-port hubs, 65,536-bit fuse box), cells per unit against the budgets and slow-corner slack before placement (outside CI) |
| `make pnr-tan` | the stock flow on the network's synthesis build through routing from `syn/tan_config.mk` and `syn/tan.sdc` (`CORNERS = WC BC`) with the same sign-off figures as `make pnr` (outside CI) |
| `make gate-tan` | the netlist of `make synth-tan` started from X in Icarus, which must leave reset with every control output known, and a network test on the same netlist in Verilator: root registers, unicast and broadcast accesses, refused accesses, fuse reads and pulses from five leaves at once and two refusals (outside CI, after `make synth-tan`) |

## Verification

The testbench is class-based SystemVerilog in Verilator with the bound
checkers of `dv/sva/` enabled. The reference model (`dv/model/hb_ref_pkg.sv`)
implements the decoding of the march program, the seeding, collection, search
and walk of the specification and an optimal branch-and-bound solver. Every
top-level test compares each memory's result and repair chain with the model
bit for bit, checks soundness against the solver, and reruns the BIST with the
repair applied. The tests cover single cells, lines, random patterns, spare
and crossing-cell faults, each kind of shared line in the analyzer,
incremental repair over several insertions with resets and reloads, fuse
programming with aborts and resets, every register, abort and reset in every
phase, resets of exactly one cycle at power-up and at random points of a
session with an access in the first cycle after each, a one-cycle reset while
the stall holds an operation, loaded march programs, a program that ends at
its first element, a fuse verify error, and the review cases of
`doc/design_review.rst`. Known failing tests are listed in
`dv/known_failures.txt` and counted on their own line, as neither passed nor
failed. The list is empty at present.

Every test starts from random initial state. The builds use Verilator's
`--x-assign unique` and `--x-initial unique`, each run passes
`+verilator+rand+reset+2` and `+verilator+seed` with its test seed, and the
macro and fuse models draw their contents and bus noise from the same seed.

The covergroups of `dv/tb/hb_coverage.svh` sample the test plan's cover
points from the register port (session options, march elements, result
states and reasons, fuse outcomes, abort and reset in each phase) and from the
reference model's collector (slot kinds, rules, allocations). They are part
of every testbench build, and `make coverage` reports the hits of every bin
with `scripts/cover_report.py`. Bins that the rules of the specification
exclude are listed with their reasons in `dv/coverage_exclusions.txt`.

The controller build `hb_bisr_net` runs in the same testbench with a leaf
model in place of the fuse array, which answers every fuse access after a
latency drawn from the test seed, shorter and longer than the controller's
own count. Its tests program, verify, abort, reset and reload under these
waits, compare every result and chain with the reference model, check one
access per controller request, and hold each reload to the bound of the
specification.

The access network has its own reference model (`dv/tan/model/`), written
from the network specification: the window map, register accesses with the
broadcast merge, fuse reads and pulses in service order, and the root
registers. One fuse box model serves every window. The stress bench drives
the stress build with testbench fuse requesters and APB slaves in place of
the controllers. Its tests cover register accesses to every leaf and to the
root, refused accesses, broadcasts, refusals outside the windows, random fuse
and register traffic with controller and network resets at random points,
of several cycles and of exactly one cycle, and an access in the first cycle
after each, the review cases N1 to N5, one
directed test per counterexample of the protocol models, the worst fuse wait
against the bound of the network specification, and the register and fuse
read latencies. The test build bench runs four real controllers behind the
network: a broadcast START with every result and chain compared with the
controller's reference model, programming from all four at once, a common
reset and reload with every window of the fuse box decoded and compared,
incremental repair over two insertions, and resets of the network and of one
controller during programming, also of exactly one cycle. Known failing network runs are listed in
`dv/tan/known_failures.txt`, which is empty at present.

The scrub engine has one transaction-level reference model
(`dv/scr/model/hb_scr_ref_pkg.sv`), written from the engine specification:
the code, the walk order, classification, the allocation policy with history,
bad spares, fallback kind and software requests, the outcome of the spare
tests and the chain contents. The engine bench drives the large and small
builds with a functional agent on every memory that reads and writes encoded
data under `ready`, an event driver and an APB driver. The macro models inject
soft bit flips and hard cells at run time in main cells, spare cells and
crossing cells. The scoreboard checks that every functional read decodes to
the last data written within one correctable error, that every taken
functional access reaches the macro unchanged, that every write-back carries
the last functional data, and that the log entries, the active repair of
every macro and the bad-spare bits match the model. The tests cover soft,
hard and uncorrectable words from the walk and from events, every allocation
step and outcome, spare test failures in rows, columns and crossing cells,
functional writes racing the write-back, the reread, a read-modify-write and
a copy, a full mirror queue, the update window, saturated traffic with the
guard, the throughput and repair latency against the specification's
formulas, software requests with every result including NO_SPARE, INIT_CHAIN,
aborts with the restore rotation, an engine reset in every phase, of several
cycles and of exactly one cycle, with an access in the first cycle after it,
CTRL.CLEAR, W1C writes and LOG_DATA reads with their setup phase in the
cycle of a counted event and in the cycles on either side, full event queue
and log, random traffic with random errors, the review cases S1
to S7, and one directed test per counterexample of the coherence model. The
system build bench runs a small controller and the engine on four macros
through the chain multiplexer: a repair made by the engine under traffic and
then fused by a controller session and present after a reset and reload, an
unfused repair dropped by a controller reload, controller resets during the
copy, the write rotation and the window, an engine reset in mid-rotation with
the reload-required flag, each reset also of exactly one cycle at random
points, and a controller session started while the engine holds the chain.
After each controller reset every memory has an access in the first cycle
after it. It must be taken, except on the memory under repair, where a hold
still in force may keep it for the rest of its window; the bench checks that
window against its bound in section 11.2 of the engine specification and
that the access is taken when it ends. A bench of the chain multiplexer
alone checks its grant rules and shift count. Known failing engine runs are listed in
`dv/scr/known_failures.txt` and `dv/scr/sys/known_failures.txt`, which
are both empty.

## Results

Every figure below was measured on this repository by the make target named
in its row. The controller's routed figures come from one run of make pnr on
the current RTL, and the network's from one run of make pnr-tan on the
network RTL of release 1.1, which has not changed since. make pnr-tan lays out the network's synthesis
build whole, because it stays below 40,000 cells, and the network's routed
cell count includes the buffers and hold cells that the flow adds.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Normalized repair rate, large build, uniform / clustered, March C- read order | >= 0.95 | 1.0000 / 0.9989 | make test (unit bench, 10,000 patterns each) |
| Normalized repair rate, small build, uniform / clustered, March C- read order | >= 0.95 | 1.0000 / 0.9996 | make test (unit bench, 10,000 patterns each) |
| Normalized repair rate, one read pass, large / small, uniform / clustered | none | 1.0000 / 0.9992, 1.0000 / 0.9998 | make test (unit bench, 10,000 patterns each) |
| Random patterns through the full BIST path, large / small | none | 199 of 200 (0.9950) / 200 of 200 | make test (rate_sample) |
| BIST stall cycles when no word has more than two failing bits | 0 | 0 | make test (stall_count, same_cell_every_element) |
| Analysis latency, worst directed case, large / small | <= 284 / 52 cycles | 282 / 42 cycles | make test (latency_worst) |
| Reload length after reset, default group, large / small | one fixed count | 6,264 / 1,088 cycles for every fuse content tried | make test (reload_cycles) |
| Reload length behind a late fuse (net build), against FUSE_BLOCKS (L + 92) plus R - 14 per read of R > 16 cycles | within the bound | within the bound in every run | make test (net build, wait_reload, wait_latency) |
| Cells after synthesis, large build | < 30,000 | 26,436 | make synth |
| Collector storage flops, large build | 560 (closed form) | 560 | make synth |
| Worst setup slack at 2.222 ns, slow corner, before placement | >= 0 | +716 ps (input to output), +1,065 ps register to register | make synth |
| Routed layout, large build: unrouted nets, router DRC violations | 0, 0 | 0, 0 | make pnr |
| Setup WNS / hold WNS after routing, slow corner (WC) | >= 0 | +483.2 ps / +47.0 ps, TNS 0 / 0 | make pnr |
| Setup WNS / hold WNS after routing, fast corner (BC) | >= 0 | +681.9 ps / +25.7 ps, TNS 0 / 0 | make pnr |
| Cells, area and utilization after routing | none | 26,766 cells, 3,774 um^2, 52 percent | make pnr |
| Power, WC / BC | none | 3.20 mW / 5.17 mW | make pnr |
| Gate level: reset from X in Icarus, program_later on the netlist | pass | pass, pass | make gate |
| Line / branch coverage per unit | >= 90 / 90 percent | 100 / 100 in every unit except hb_fuse branches (99.1) | make coverage |
| Covergroup bins, both builds | every bin hit or excluded | 284 hit, 24 excluded, 0 holes | make coverage |
| Proofs at Sr = Sc = 2 | proved | 7 of 7 proved unbounded, fuse window with the fuse wait free | make formal |
| Mutants, controller and network | 30 or more live rows, at most two waived; 12 or more network rows | 47 live rows (23 control, 24 datapath), 14 of them in the network: 43 killed by their test, 3 proved equivalent by eqy, 1 waived | make mutants |
| .ci/run on a clean clone, 8 cores | about 30 minutes | 52 minutes: 646 passed, 0 failed, 1 waived | .ci/run |

The cells per unit of the large build, from make synth, are listed in this
table next to the planned split of the architecture.

| Unit | Cells | Planned |
|---|---|---|
| hb_bist | 1,134 | 2,500 |
| hb_cmp | 5,898 | 8,000 |
| hb_fc | 6,191 | 4,000 |
| hb_ra | 4,938 | 3,000 |
| hb_rep | 1,791 | 1,500 |
| hb_fuse | 2,741 | 2,000 |
| hb_csr | 3,742 | 3,000 |

### Access network

The network's figures are listed in this table. The latencies and waits come
from the stress build (root, hub A of three ports, hub B of two ports, four
leaves) and the test build with four small controllers. Budgets are the
architecture's design budgets for the synthesis build.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Unicast register round trip, PSEL to PREADY, idle, two hub levels / one | <= 64 cycles | 38 / 28 cycles | make test (stress: registers) |
| Longest host access with four controllers in sessions | none | 48 cycles | make test (test build) |
| Fuse read latency, request to sample, idle, two hub levels, 16-cycle access | <= 64 cycles | 49 cycles | make test (stress: fuse_latency) |
| Worst fuse wait, first request flit to fuse box access, leaves 0 and 1 / 2 and 3, against the bound of the network specification (9.3) | <= 83 / 58 cycles | 57 / 35 cycles | make test (stress: model_worst_wait, fuse_wait) |
| Worst fuse wait seen by a controller, four controllers reloading at once | none | 59 cycles | make test (test build: reload_wait) |
| Reload length of a controller with four reloading at once (alone: 1,088 without the network) | within the controller's bound | 1,375 to 1,541 cycles | make test (test build: reload_wait) |
| Cells after synthesis: leaf / four-port hub / root | <= 1,500 / 2,500 / 3,000 | 746 / 2,278 / 2,094 (largest instance) | make synth-tan |
| Cells after synthesis, synthesis build (16 leaves, 5 hubs, root) | none | 24,993 | make synth-tan |
| Worst setup slack at 2.222 ns, slow corner, before placement | >= 0 | +772 ps (input to output), +1,518 ps register to register | make synth-tan |
| Routed layout: unrouted nets, router DRC violations | 0, 0 | 0, 0 | make pnr-tan |
| Setup WNS / hold WNS after routing, slow corner (WC) | >= 0 | +413.4 ps / +43.5 ps, TNS 0 / 0 | make pnr-tan |
| Setup WNS / hold WNS after routing, fast corner (BC) | >= 0 | +611.7 ps / +22.6 ps, TNS 0 / 0 | make pnr-tan |
| Cells, area and utilization after routing | none | 29,471 cells, 4,426 um^2, 56 percent | make pnr-tan |
| Power, WC / BC | none | 6.59 mW / 10.80 mW | make pnr-tan |
| Gate level: reset from X in Icarus, network test on the netlist | pass | pass, pass | make gate-tan |
| Line / branch coverage of hb_tan_link, hb_tan_leaf, hb_tan_hub, hb_tan_root | >= 90 / 90 percent | 100 / 100 in every unit | make coverage |
| Network covergroup bins | every bin hit or excluded | 73 hit, 4 excluded, 0 holes | make coverage |
| Network proofs on a two-leaf build | proved | 3 of 3: pulse window and credits unbounded (abc pdr), answers unbounded by k-induction at depth 12 (smtbmc yices) | make formal |
| Message model, root, one hub, two leaves | no error | no error, 4,147,293 states, 24,860,493 rules fired, about 3 minutes | make model |
| Hub up path cycle model, T = 2, 3, 4, 12 | no error, worst wait within the bound | no error, worst wait 27, 27, 27, 31 cycles against 27, 27, 27, 31 | make model |

The protocol models, what each leaves out and the counterexamples found while
they were written are described in `doc/protocol_models.rst`. Every
counterexample is a directed test of the stress bench.

### Scrub engine

The engine's figures are listed in this table. The budgets are the
architecture's design budgets. Throughput and windows come from the small
build (four memories) and the large build (the first four memories of the
walk).

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Scrub pass of one memory of N words, idle port, rate 0, no errors | N + 16 cycles | N cycles (256 to 16,384 words) | make test (engine: throughput, small and large) |
| Scrub pass over four memories, idle port, rate 0 | none | 6,428 cycles for 6,400 words (small), 23,580 for 23,552 (large), 7 cycles per change of memory | make test (engine: throughput) |
| Scrub pass at rate R | none | N (R + 1) cycles | make test (engine: throughput) |
| `ready` low in the update window, row copy / column copy | <= 8 cycles | 3 to 5 / 7 to 8 cycles | make test (engine: update_window, small and large) |
| `ready` low while the mirror queue is full, row copy / column copy | bounded (specification 11.2) | at most 3 / 6 cycles | make test (engine: mirror_full) |
| `ready` low for a read-modify-write retry | bounded (specification 11.2) | at most 6 cycles | make test (engine: race_rmw) |
| `ready` low for the guard | one cycle per STEAL + 1 cycles | one cycle | make test (engine: guard) |
| Repair latency, idle port, row repair of memory 2, small / large | 2 (L + 1) plus test and copy (formula of the specification, 11.3) | 401 / 3,005 cycles, equal to the formula | make test (engine: repair_latency) |
| Repair latency, idle port, column repair, small memory 1 / large memory 3 | formula of the specification, 11.3 | 4,557 / 18,909 cycles, equal to the formula | make test (engine: repair_latency) |
| Engine bench runs, small and large builds, with the reference model self-test | all pass | 111 passed, 0 failed | make test (scr-test) |
| System build and chain multiplexer bench runs | all pass | 31 passed, 0 failed | make test (scr-sys-test) |
| Coherence model, row and column repair with the rules of the specification | no error | no error, 87,392 / 131,280 states, 493,017 / 596,982 rules fired, 48 / 63 s | make model (scr_row, scr_column) |
| Coherence model, all 26 runs (18 must pass, 8 must stop on their assertion) | as expected, each under 300 s | as expected, largest run 948,226 states and 4,864,911 rules fired in 227 s (scr_soft_column) | make model |

### Controller details

The collector storage is (Sr+Sc)(2R + 2C + 6 + 2P + 2) bits with
P = clog2(Sr+Sc): 560 bits in the large build and 300 in the small build.
make synth counts the flops of the named slot and spill registers and fails
on a mismatch.

The repair-rate patterns place 1 to 4(Sr+Sc) faulty cells, spread evenly over
the counts, on at most Sr random rows and Sc random columns (uniform: lines
anywhere in the array, clustered: a window of 16 rows by 4 x CM columns), so
every pattern is repairable. The optimal branch-and-bound solver of the
reference model confirms each one. In the March C- order every read element
presents its cells in its own address order, ascending or descending, so
cells are read again and the collector must drop them. Each cell is stuck at
one, stuck at zero or slow to fall, which decides the first element that
sees it. The RTL must match the reference model bit for bit on every pattern,
and the misses are printed as a list. The full-path sample runs 200 random
patterns per build through the BIST on one memory of the default group
(memory 12 of the large build, 64 rows by 16 columns, and memory 1 of the
small build, 256 by 160) with random session options.

make pnr takes the large build whole, because it stays well below 40,000
cells. The layout uses the flow's one set of extracted parasitics for both
corners.
The routed cell count includes the buffers and hold cells that the flow adds.

The formal proofs, their engines, the split of the latency bound into unit
spans and every assumption are described in `doc/formal.rst`.

The mutation table `dv/mutants.tsv` holds the deliberate one-line test bugs
drawn with shuf across the seven units, about half in control logic. Rows
whose line was removed by later rework have left the table, and later draws
added rows for the analyzer's new logic, the fuse sequencers and the compare
log. A draw of its own (`scripts/mutants.py draw --network`) added 14 rows
across the network's link, leaf, hub and root, seven in control logic, each
run against a stress bench test. The three eqy proofs cover a width-only
change, a value that nothing reads and bits that are overwritten at once.

## Known issues

Each entry names a miss, a part not built or a weakness found so far.

- The analyzer completes an assignment greedily in slot order: a row spill
  takes a free column first even when its row also holds an uncovered column
  spill, so a rare repairable memory is reported NO_SOLUTION (design review,
  finding 19). The test walk_loss shows one such pattern in both builds, where
  the design and the model agree and the optimal solver repairs it. The loss
  is part of the measured repair rate.
- Once no column spare is left, a later march element that rereads a cell in
  an uncovered column forces that cell's row (specification 7.3), which can
  spend a spare that one read pass would not. This is why the March C- order
  rate is slightly below the one-pass rate.
- On a dense distribution outside the acceptance set (Sr = Sc = 5, up to 40
  faults in an 8 by 8 window), a throwaway model of the specification gave a
  normalized repair rate of 0.937. The losses come from collection and
  assignment. The acceptance distributions are met.
- The worst directed analysis latency of the large build is 282 of 284 cycles,
  so the bound has two cycles of margin.
- An unused spare column that failed in one row and sits in a low slot takes
  the row assignment first, so a good main row is repaired with a row spare.
  The result is sound but spends a spare.
- A coupling from a main cell into a spare cell is seen only once the spare is
  in use, because the spare phases do not write the main array.
- The proofs of make formal run at the formal size only. For the large and
  small builds the latency bound rests on the simulation checker and on
  latency_worst.
- The FAILS count saturates at 2^24 - 1, which no session can reach (at most
  4,067,328 failing reads), so its saturation is checked by an assertion only.
- The phase of the abort and reset cover bins is taken from a STATUS read at
  most 16 cycles earlier, or from fuse port activity, not from the design.
- The cell count of a unit moves by up to about 300 cells between make synth
  runs on unchanged source. hb_fc, hb_ra, hb_fuse, hb_rep and hb_csr are above
  their planned shares, and the total meets the target.
- Mutant m35 is waived with its reason in the table.
- The controller's reload behind a late fuse read is bounded by FUSE_BLOCKS
  (L + 92) plus R - 14 for every read of R > 16 cycles (specification 10.4).
  The bound is argued and checked by the net build's tests on every reload,
  not proved.
- The net build does not run fuse_abort_reset, fuse_abort_verify and
  reload_cycles, because those tests assume fixed fuse timing. The net build's
  own wait tests cover abort, reset and reload under late answers.
- A network reset after a pulse has ended at the fuse box, but before its
  FUSE_RSP reaches the leaf, makes the leaf send the held request again, so
  the bit gets a second full pulse (network specification 7). A pulse only
  sets a bit, so the contents do not change. A FUSE_REQ already taken by a
  leaf's link is still performed after its controller is reset.
- The network proof of one answer per request leaves out broadcast writes,
  and the three network proofs hold for one hub and two leaves only. That a
  request is answered at all is checked by the message model (every state
  returns to quiet) and by the tests, not proved on the RTL.
- The message model works on whole packets and does not model data, window
  arithmetic, credit timing or reads apart from programs. The hub's cycle
  model leaves out resets, refusals and trees deeper than one hub, so the
  terms of the fuse wait bound for deeper trees are derived, not checked.
  The models' runs of make model are not part of CI.
- make coverage takes the network's coverage from the stress bench only. The
  test build bench with four controllers and the net build's runs are not
  merged. The leaf state and arbiter conflict bins are sampled at the ports,
  so a transfer that starts in the cycle of a reset is counted as idle.
- An eqy proof of a network mutant would compare the whole 16-leaf tree and
  does not finish in CI time. No network row needs one: all 14 are killed, 11
  of them by the bound checkers rather than the scoreboard.
- The stress test fuse_wait checks the controller-visible wait against a
  looser sum of idle transits than the additive terms of the network
  specification (9.3). The wait to the fuse box access is checked against
  the specification's bound by model_worst_wait.
- The ready and irq summaries at the root are checked by the tests with an
  allowance of 16 to 32 cycles after a change, not at the 2 (H + 1) + 2
  cycles that the network specification states.
- The network test on the netlist reaches its two refusals by forcing one
  address bit on two leaves' up links, because no leaf of the synthesis
  build can address outside its 4,096-bit window. It depends on the
  netlist's net names, and it covers no reset during traffic.
- The last .ci/run took 52 minutes, above the half hour it aims at. The
  network benches, the net build and the network mutants added about a
  quarter to the work of a run, and the engine's benches add two builds and
  141 runs. The run has not yet been made cheaper.
- The network's bound checkers and the model counterexample tests read
  internal register and wire names of the units and of the stress top, so a
  rename there breaks the bench build.
- The controller's bound checkers in `dv/sva` are not part of make lint.
  slang rejects two of them (hb_ra_checker declares SLOTS after it uses it
  in a port width, and hb_cmp_checker reads an element of a queue in a
  continuous assignment), and Verilator -Wall reports LATCH and
  IMPLICITSTATIC warnings in hb_cmp_checker's packing model. Verilator
  builds and runs them in every controller test.
- The net build does not run empty_program and stall_reset, because their
  completion bound and reload length assume fixed fuse timing. The
  controller's reference model does not compute LATENCY. empty_program
  checks that it keeps its value, and latency_worst checks it against the
  budget. The completion bound of empty_program allows 64 cycles per memory
  for the hand-overs between steps, which the specification does not time.
- The one-cycle resets that reset_busy_one_cycle and reset_phases_one_cycle
  drive at random points seldom fall on an operation held by the stall.
  stall_reset covers that case on purpose.
- At the network root, REFUSED_ID is updated at the edge of a refusal, and
  the refusal count and IRQ_STATUS.REFUSED one edge later (FUSE_READS and
  FUSE_PULSES also count one edge late). A read in between sees the new
  identifier with the old count. No event is lost.
- The network test build bench leaves two kinds of fuse request out of its
  wait bounds: a request raised during a network reset, and the first
  request after one that a controller reset dropped. The read that
  leaf_reset_states makes after a reset comes 20 cycles after it, not in
  the first cycle (the stress bench's other reset tests make that access).
  The shared fuse box model checks its strobes only from the second reset
  cycle, so the first reset cycle is checked by the two bench tops and not
  in the gate-level bench.
- The scrub engine has no closure yet. make coverage, make formal and make
  mutants do not include its units, and it has no synthesis, layout or
  gate-level target. Its budgets of 15,000 cells and 450 MHz are therefore
  not measured.
- A generic Yosys gate count taken while the engine was designed, outside
  any make target, put the large engine well above its budget of 15,000
  cells. The largest parts are the ECC pipeline, the snoop and port
  multiplexers and the migration unit. An area redesign is expected once
  make synth measures it.
- The migration unit's request valid is decoded from its state rather than
  taken from a flop, so the engine's longest path runs from the migration
  state through the issue grant and back, about 37 generic gate levels. It
  has not been timed.
- An engine reset after a write rotation has ended but before the update
  leaves an enabled entry in the shift registers of the ring. The chain
  multiplexer flags only a release in mid-rotation, so it does not see this
  case. The engine specification requires a ring reload after every engine
  reset, and nothing in the hardware enforces it.
- Nothing stops a controller session started while the engine holds the
  chain. The session's rotations and update are dropped by the multiplexer,
  so its repair is reported but not applied (sys_session_held). In the system
  build an engine access made while the controller drives the same memory is
  lost. Software must turn repair and scrubbing off before a controller
  session, as the engine specification states.
- The coherence model follows the rules of the specification with the
  choices listed in its document, and differs from the RTL in four points:
  the RTL keeps the channel with discarded reads while a hold is raised, a
  mirror read-modify-write writes at t+4, mirror entries can interleave with
  a copy read-modify-write, and the update strobe is gated by reset. Its
  figures for the longest `ready` low run (up to 19 cycles in a column
  repair) therefore do not describe the RTL. In the RTL a full-queue hold can
  run straight into the update window, so a column repair can hold `ready`
  low for up to 6 + 8 cycles in one stretch. The model's largest run,
  scr_soft_column, took 227 s of its 300 s limit on a loaded machine.
- REPAIR_REQ has a 4-bit memory and a 10-bit line field, so a software
  request for a memory or a line outside the group cannot be written in a
  16-memory build or for a 1,024-line memory, and the out-of-range refusal is
  reachable only in smaller groups.
- The engine's reference model decides spare test outcomes for stuck and
  transition cells only. A coupling fault in a spare is seen only by the
  check read after the repair (check_fail).
- The engine bench does not reset the engine during INIT_CHAIN. Grant loss is
  tested on the system build only, because the engine bench ties the grant
  high.
- No port shows PASS_COUNT change, so clear_event takes the cycle of a pass
  from IRQ_STATUS.PASS on irq, which the engine specification sets at the
  same edge as the count. CANCEL_COUNT, FIX_DROP_COUNT and REPAIR_COUNT are
  not tested with CTRL.CLEAR in the cycle of their event.
- REPAIR_REQ.GO falls one cycle after REPAIR_RESULT is written, so a read in
  that cycle shows GO set beside the new result and a REPAIR_REQ write in
  that cycle is ignored. The interface says GO reads 1 while the request
  waits or runs, and does not settle that cycle.
- The engine's reference model has no CHECK_FAIL or ABORT fields of
  REPAIR_RESULT, so the abort tests compare only its RESULT field.
- The engine's bound checkers read internal names of its units, so a rename
  there breaks the bench build.
