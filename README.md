# Vaalbara-ICE

Vaalbara-ICE is a multi-tenant SM4 inline crypto engine for a storage and
network DPU. Host software posts descriptors on up to 64 submission rings in
host memory. The engine fetches them over a 256-bit AXI4 master, schedules the
work of 16 tenants by two-level deficit weighted round robin with per-tenant
caps, runs the blocks through two 32-round SM4 pipelines and writes the results
and in-order completions back to host memory. Keys enter only through a
separate key port and are never readable.

## Block diagram

```
 host AXI4-Lite ──► vb_csr ──────────── queue config, doorbells ───────┐
                      ▲   └─ abort, tenant reset ─► vb_err             ▼
                      │                                 vb_desc ◄─ admission ─ vb_keystore ◄── key AXI4-Lite
                      │                        offers ◄──┘  │  ▲                    │
                      │                          ▼          │  │ descriptors,       │ key reads
                      │                      vb_sched ──────┼──┼── pins ──► vb_keycache
                      │                          │ grants   ▼  │ completions        │ round keys
                      │                          └──────► vb_dma ◄══ AXI4 256-bit   ▼
                      │                                   ▲   │                vb_sm4_pipe x2
                      │                                   │   ▼                     ▲
                      └────── interrupts ◄──────────── vb_mode x2 ◄─────────────────┘
```

`doc/architecture.rst` describes the units and their interfaces and
`doc/interface.rst` specifies every port, register, descriptor and
completion.

## Features

| Feature | State |
|---|---|
| SM4 with the retimed 32-stage pipeline, one block per cycle per pipe | built |
| ECB, CBC (encryption streams interleaved), CTR with 32-bit wrap | built |
| 64 queue pairs, coalesced in-order completions, per-queue interrupts | built |
| Scatter-gather source and destination lists, unaligned buffers | built |
| Two-level DWRR over tenants and queues, five per-tenant caps | built |
| 1,024 write-only key slots, free interlock and zeroization, every key read checked against the slot's owner | built |
| Round-key cache with pins, draining replacement and H = E_K(0) | built |
| Queue abort and tenant reset | built |
| GHASH unit (two-lane Karatsuba multiplier, constant-time tag compare) | built |
| GCM with a 96-bit IV, tags of 4 to 16 bytes, the tag checked before the completion | built |
| XTS with whole-job, 512-byte and 4 KiB data units, ciphertext stealing, two tweak engines per pipe | built |
| Inline AXI4-Stream storage port, XTS with 512-byte and 4 KiB sectors on pipe 0, a level-one client of the scheduler | built |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit with its `.f` list, `rtl/top/vb_top.f` for the whole design |
| `include/vb_regs.h` | register, descriptor and completion definitions for software |
| `dv/model/` | Python reference model and program generator |
| `dv/tb/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | SymbiYosys proofs |
| `dv/tests/cases/` | test cases written for the project |
| `doc/` | specification, microarchitecture, design review, verification |
| `syn/` | synthesis, layout and gate-level scripts for ASAP7 |

## Build and test

The checks run in CI are run from the repository root with:

```
make lint
make elab
make coverage
make formal
make mutants
```

`make test` builds and runs every unit and top-level testbench with Verilator
and the Python model tests with pytest, in parallel on all cores (set `JOBS=n`
to change this). The compilers of all builds and the simulations share the
`JOBS` slots, and the tests start longest first, by the times of the last run
in the same build folder. It ends with the CPU time of the builds and runs,
the longest chain of one build and one run, and a line `test: N passed, N
failed`. Tests listed
in `dv/known_issues.txt` are run and reported but do not fail the target.
`make coverage` runs the same tests once, built with coverage points, fails
as `make test` does on a failing test, and then merges and reports the
coverage. CI therefore runs the tests only in the coverage build.
`.ci/run` installs what is missing on a clean machine and runs the five
targets above, each to its end even when one before it failed. The five share
a time budget of 110 minutes (`CI_BUDGET_MINUTES`). A target still running
when it is spent is stopped and fails, and the targets after it fail without
running.

`make sweep` runs, outside CI, the further seeds and long stress runs listed in `doc/verification.rst` under Tests outside CI, among them every isolation case at seeds 1 to 8.

`make formal` runs the SymbiYosys proofs at once in the `JOBS` slots, longest
first, and states the method and depth of each. A proof that does not pass fails the target unless it is listed in
`dv/known_issues.txt` as `formal:<folder>/<name>` with its reason, and a
listed proof is reported as KNOWN, never as passed. `make mutants` runs the
deliberate test bugs of `dv/mutants.tsv`, each in its own copy of the tree
against the one test named in its row, several rows at once (`make
mutants-prove` runs only the proofs in `dv/mutants` for the rows no test can
catch). `make synth UNIT=<module>` synthesizes one module at the ASAP7 slow
corner, and `make pnr` runs the OpenROAD flow unit by unit and on the small
whole build (8 queues, 64 key slots, one pipe), as described under Layout. `make pnr-report` tabulates the layout runs and `make gls` runs
the gate-level checks of the small whole build.

## Measured results

Figures at 533 MHz. Each row names the target that measured it.

| Result | Figure | Requirement | Measured by |
|---|---|---|---|
| SM4-XTS, 16 queues, 4 KiB sectors, 500 ns reads, 4 MiB | 132.7 Gb/s | 100 Gb/s | `make coverage` (CI test run), tb_measure_xts16 |
| ECB, 16 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 129.0 Gb/s | none | `make coverage` (CI test run), tb_measure_ecb16 |
| CBC encryption, 32 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 49.8 Gb/s | none | `make coverage` (CI test run), tb_measure_cbc32 |
| Inline port alone, 4 KiB sectors, no output backpressure | 12.38 bytes per cycle (77.4% of pipe 0), 52.8 Gb/s | none | `make coverage` (CI test run), tb_measure_inline |
| Payload read bandwidth, 500 ns reads, 16 reads per pipe | 27.8 bytes per cycle | 23.5 for 100 Gb/s | `make test` (dma_p2_bw_read_s1), before this tree |
| Payload write bandwidth, 500 ns writes, 64 write tags | 0.966 beats per cycle (30.9 bytes per cycle) | 23.5 for 100 Gb/s | `make test-dma` (dma_p2_bw_write_s1) |
| Tenant reset duration, min build | 346 cycles | 3,000 cycles | `make coverage` (CI test run), tb_treset_min |
| Tenant reset duration, default build, 32 queues of all 16 tenants busy, 500 ns reads and writes | 704 cycles, other tenants' output unchanged | 3,000 cycles | `make coverage` (CI test run), tb_measure_treset |
| Tenant reset duration, default build, 64 queues of all 16 tenants busy, payload writes the bottleneck through a W channel stalled in 30% of the cycles | above 3,000 cycles, other tenants' output unchanged, missed (on an earlier tree 9,000 cycles from a copy of the program that polls longer, 13,509 before the write flight budget) | 3,000 cycles | `make test` (tb_treset_writes_s1) |
| The same with 500 ns writes and no W stall | 388 cycles, other tenants' output unchanged | 3,000 cycles | `make coverage` (CI test run), tb_treset_writes_500ns |
| Bytes per tenant, weights 1:2:4:8, 16-byte jobs at weight 1, 500 ns reads and writes, over the measured span | weight 1 -44.7%, weight 2 +35.9%, weight 4 +35.2%, weight 8 -21.0%, missed | within 5% of the share in every 256 KiB window | `make coverage` (CI test run), tb_measure_fair |
| The same with the 16-byte jobs at weight 8 | weight 8 -89.5%, weight 1 +98.9%, weight 2 +103.8%, weight 4 +102.4%, missed | within 5% in every window | `make coverage` (CI test run), tb_measure_fair_w8 |
| Bytes written per tenant, weights 1:2:4:8, 4 KiB jobs, payload writes the bottleneck (W stalled in 30% of the cycles) | 22,054 windows, weight 1 +34.8% to +83.1%, weight 2 +35.5% to +63.3%, weight 4 +32.9% to +39.9%, weight 8 -43.2% to -29.9% (over the span -36.3%, against -44.8% before the scheduler's readiness stage), missed | within 5% in every window | `make coverage` (CI test run), tb_measure_fair_writes |
| Inline port at weight 4 beside four tenants weighted 1, 2, 4 and 8 | the port 35.5% below its share over the span and 25.8% to 48.1% below in the windows (21.7% over the span before the scheduler's readiness stage), weight 1 +58.0%, weight 2 +54.8%, weight 4 +48.1%, weight 8 -27.2%, missed | within 5% in every window | `make coverage` (CI test run), tb_measure_inline_fair |
| 64-byte GCM encryption from an idle queue, 63 queues of ECB and CTR, 500 ns reads and writes | 1,079 cycles at seed 1 and 1,418 at seed 4 (1,404 and 2,634 before the scheduler's readiness stage); other seeds not run on this tree | 1,500 cycles | `make coverage` (CI test run), tb_measure_isolation_gcm |
| The same job beside 63 queues of XTS, of GCM and of CBC encryption | beside XTS 1,079 and 1,418 cycles at seeds 1 and 4, beside GCM 1,295 and 1,268 at seeds 1 and 6, beside CBC 1,023 at seed 1; other seeds not run on this tree | 1,500 cycles | `make coverage` (CI test run), tb_measure_isolation_gcm_xts, _gcm, _cbc |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of ECB and CTR | 1,063 and 1,101 cycles at seed 1, 1,321 and 1,711 at seed 4, missed at seed 4 | 1,500 cycles (for GCM) | `make coverage` (CI test run), tb_measure_isolation_ecb |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of CBC encryption | 957 and 946 cycles at seed 1 | 1,500 cycles (for GCM) | `make coverage` (CI test run), tb_measure_isolation_cbc |
| 64-byte ECB job, then 64-byte CTR job, on an idle engine | 921 and 921 cycles | none | `make coverage` (CI test run), tb_measure_latency_idle |
| Six tenants beside a tenant whose destination SGL tables answer after 5 us, against the same jobs alone | throughput -15.7% (90.0 to 75.9 Gb/s), mean completion latency +26.4%, missed | -10% and +20% | `make coverage` (CI test run), tb_measure_slow_sgl |
| Six tenants beside a tenant whose destinations answer writes after 5 us, against the same jobs alone | throughput +4.6%, mean completion latency +5.2% | -10% and +20% | `make coverage` (CI test run), tb_measure_slow_write |
| XTS pipe occupancy, 16 streams of 4 KiB sectors on one pipe | 100.0% | none | `make test` (mode_xts_load_16) |
| CBC encryption pipe occupancy, 32 and 48 streams on one pipe | 91.3% and 99.0% | none | `make test` (mode_cbc_load_32, mode_cbc_load_48) |
| GCM encryption pipe occupancy, 32 streams of 2 KiB jobs on one pipe | 97.5% payload blocks | none | `make test` (mode_gcm_load) |
| RTL lines and branch arms hit, all 280 tests | 99.8% of lines, 99.7% of branch arms | 90% each | `make coverage` (CI test run) |
| Covergroup bins hit, same run | 176 of 176 | every bin | `make coverage` (CI test run) |
| `make lint` and `make elab` | 48 s and 1 min 7 s | lint, elab and test in 10 min | `.ci/run` |
| `make coverage`, all tests with coverage points, 8 cores | 33 min 4 s | lint, elab and test in 10 min, missed | `.ci/run` |
| `make formal`, 9 proofs, 8 slots | 10 min 2 s, the time of its longest proof (sched_bound, stopped at its timeout of 10 minutes); 6 pass, sched_share in 66 s, and order, sched and sched_bound are listed | the six CI targets in 30 min, missed | `.ci/run` |
| `make mutants`, 39 rows, 8 slots | 7 min 9 s in the CI run, in which four rows whose lines had moved failed as gone; with the table moved to their lines, `make mutants` on a clean clone of the final tree killed 36 rows by their tests and proved M006, M015 and M032 equivalent | every row killed or proved, the six CI targets in 30 min, missed | `.ci/run`, `make mutants` |
| Round stage, slow corner, 1,875 ps | +518 ps slack, 1,816 cells | met | `make synth UNIT=vb_sm4_round` |
| SM4 pipe, slow corner | +447 ps slack, 46,916 cells | met | `make synth UNIT=vb_sm4_pipe` |
| Round-key cache, 16 entries, two pipes | +129 ps slack, 98,381 cells | met, cells over the 60,000 planned | `make synth UNIT=vb_keycache FILELIST="rtl/common/common.f rtl/sm4/sm4.f rtl/keycache/keycache.f"` |
| GHASH unit | +677 ps slack, 39,395 cells | met | `make synth UNIT=vb_ghash` |
| Scheduler alone, hierarchy kept, 8 queues, one pipe, readiness stage | -65.7 ps worst slack (-336.5 ps before the stage), 22,692 cells, worst path from the landing slot input through both picks and the tenant round end into the queue credit, missed | 1,875 ps | `make synth UNIT=vb_sched HIERARCHY=1 PARAMS="NUM_QUEUES=8 NUM_PIPES=1"` |
| Scheduler alone, hierarchy kept, 64 queues, two pipes, readiness stage | -434.8 ps worst slack (-714.0 ps before the stage), 87,379 cells (62,786 before), worst path from the landing slot input through both picks and the chunk mux into `cand_slot_r`, missed | 1,875 ps | `make synth UNIT=vb_sched HIERARCHY=1` |
| Write engine take, with the per-tenant record limit, two pipes | +416.3 ps slack flat (59,648 cells), +362.8 ps with the hierarchy kept (61,020 cells) | met | `make synth UNIT=vb_dma_wr_take`, and with `HIERARCHY=1` |
| Write engine take, one pipe as in the small whole build, hierarchy kept | +252.5 ps slack, 41,517 cells | met | `make synth UNIT=vb_dma_wr_take HIERARCHY=1 PARAMS="NUM_PIPES=1"` |
| Write engine record table, 160 entries | +525.2 ps slack, 53,784 cells | met | `make synth UNIT=vb_dma_records` |
| Default whole build, hierarchy kept, tree before the take, dispatcher and scheduler changes | 1,646,490 cells, -608.6 ps worst slack in the mode dispatchers, vb_desc, vb_sched and the take, missed | 1,875 ps | `make synth UNIT=vb_top HIERARCHY=1` |
| Small whole build, hierarchy kept | 682,922 cells, -61.4 ps worst slack in vb_desc and the dispatcher (-304.2 ps before the take, dispatcher and scheduler changes), missed | 1,875 ps | `make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small PARAMS="..."` (see Layout) |
| Register block, 64 queues, flat | 66,510 cells, +449.3 ps slack | met | `make synth UNIT=vb_csr PARAMS="NUM_QUEUES=64"` |
| Register block, 64 queues, hierarchy kept | 79,214 cells, +466.2 ps slack | met | `make synth UNIT=vb_csr HIERARCHY=1 PARAMS="NUM_QUEUES=64"` |
| Small whole build as gates, top-level program `smoke_regs_small` in Verilator | passes | one top-level test passes | `make gls-sim` |
| Small whole build as gates in Icarus, from X through reset | all 26 control outputs known in each of the 64 cycles after reset, met | every control output known | `make gls-reset` |
| Small whole build as gates in Icarus, from random starts, seeds 1 to 8 | all 26 control outputs known, and the same outputs at every seed | | `make gls-random` |
| Write engine take of the small build, mapped cells: registers its RTL resets | 1,010 bits 0 one cycle after reset from any state, not all known from X | every reset register cleared | `make gls-proof` |
| Layouts of vb_sm4_round, vb_sm4_iter and vb_err, both corners | no negative slack, DRC 0, no unrouted net (table under Layout) | no violation | `make pnr UNIT=...`, `make pnr-report` |
| Key store proof, 4 slots: no slot written while a job or a tweak request references it, key material only for the slot's owner | unbounded (abc pdr), passes | | `make formal` |
| Ownership proof, round-key cache and pipe, 2, 4 and 8 entries, with cache fills and tweak key reads for the slot's owner, host chunks and the parts of two inline sector records | k-induction at depth 3, passes | | `make formal` |
| Order proof, mode unit, 2 queues, ECB, CBC and CTR: every block leaves once and in order | k-induction at depth 1, the step fails on a_lemma_queue, listed as a known issue | | `make formal` |
| Scheduler invariants with the express rule, 3 queues in 2 tenants: grants, pins, deficits above -768 bytes, express bytes and holds | k-induction at depth 4, passes | | `make formal` |
| Scheduler service proof with the express rule, same harness, chunks of 128 to 256 bytes: queue 0 waits at most 36 cycles | bounded, 80 cycles from reset (abc bmc3), fails: a wait of 37 cycles ends 51 cycles after reset, listed as a known issue | | `make formal` |
| Scheduler share proof with the express rule, same harness, chunks of 128 to 256 bytes: queues 0 and 1 of one tenant, ready over an interval, are granted bytes within 1,536 of each other | bounded, 40 cycles from reset (abc bmc3), passes with the backlog held for two cycles after each grant, in 4,557 s on a loaded machine, so above the default time-out of 3,600 s, which stopped it after 36 cycles | | `make formal FORMAL_TIMEOUT=6000` |
| Scheduler service proof with the express rule, same harness, chunks of 256 bytes: queue 0 waits at most 36 cycles | unbounded (abc pdr), undecided after 32 minutes, listed as a known issue | | `make formal` |

The figures of `make test` come from the top-level testbench with the
behavioral memory described in `doc/verification.rst`, which also defines the
events behind the latency and fairness figures. The synthesis figures
are before placement, from Yosys and OpenSTA with the ASAP7 slow-corner
libraries. Layout results are given under Layout. The top-level figures are
from seed 1.

## Layout

`make pnr UNIT=<module>` runs the stock OpenROAD flow on one unit in
`$(BUILD)/pnr/<module>`, and `make pnr` runs every unit in turn and then the
small whole build. Every unit is built from `syn/pnr/unit/config.mk` and
`syn/pnr/constraint.sdc`. The clock period is 1,875 ps. Every input with a load,
other than the clock, has a maximum input delay of 375 ps and a minimum of
94 ps, and every output has the same two output delays. The flow repairs setup
at the slow corner (WC) and hold at both the slow and the fast corner (BC).
After routing, `syn/pnr/corners.tcl` writes the worst setup and hold slack of
each corner and the number of signal nets without a wire to
`reports/asap7/<module>/base/6_corners.rpt`. `make pnr-report` reads these
reports and the router's DRC count (`scripts/pnr_report.py`) and passes a run
that reached the end of the flow with no DRC violation, no unrouted net and no
negative slack.

| Run | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted nets | Flow time | Result |
|---|---|---|---|---|---|---|---|---|---|
| vb_sm4_round | 1,784 | +475.2 | +5.3 | +1,045.2 | +46.9 | 0 | 0 | 23 min | pass |
| vb_sm4_iter | 4,997 | +584.9 | +8.6 | +1,242.8 | +47.9 | 0 | 0 | 97 min | pass |
| vb_err | 6,956 | +767.2 | +21.7 | +943.4 | +47.7 | 0 | 0 | 43 min | pass |
| vb_csr, 8 queues, 120 by 120 µm | 26,667 | | | | | | | 81 min | stopped in detailed routing, fail |
| vb_desc_admit | 1,225 | +811.7 | +22.5 | +1,026.9 | +33.6 | 0 | 0 | 8 min | pass |
| vb_desc_store, 64 jobs | 3,093 | +725.7 | +14.6 | +961.8 | +16.4 | 0 | 0 | 129 min | pass |
| vb_dma_axi_wr | 4,748 | +751.2 | +33.8 | +956.1 | +48.8 | 0 | 0 | 33 min | pass |
| vb_dma_land_buf | 6,300 | +671.7 | +77.8 | +1,107.0 | +51.5 | 0 | 0 | 73 min | pass |
| vb_dma_wr_data, one pipe | 8,307 | +478.0 | +31.9 | +984.9 | +48.3 | 0 | 0 | 31 min | pass |
| vb_mode_post | 2,391 | +929.7 | +12.9 | +1,076.3 | +41.8 | 0 | 0 | 15 min | pass |
| vb_dma_out_buf, first run | 4,192 | | | | | | | 10 min | stopped in clock tree synthesis at the hold buffer limit, fail |
| vb_dma_out_buf, hold buffer limit lifted | 4,192 | +425.3 | +85.6 | +927.7 | +41.1 | 0 | 0 | 25 min | pass |
| vb_dma_rd, one pipe, first run | 10,380 | +406.5 | +32.0 | +971.4 | -8.0 | 0 | 0 | 29 min | fast-corner hold missed after routing, fail |
| vb_dma_rd, one pipe, hold repaired to a 20 ps margin | 10,380 | +404.0 | +49.2 | +967.7 | +11.8 | 0 | 0 | 11 min | pass |
| vb_keystore, default size | 67,569 | | | | | | | 30 min | stopped in detailed routing, fail |

Each row is from `make pnr-report` after `make pnr UNIT=<unit>`. Slacks are in
ps and cells are the count after synthesis. The flow time is
the sum of the stage times on a machine shared with other jobs (load average
above 20 on 8 cores), with `NUM_CORES=4`. The first three passing runs are of
the tree before the inline port and the key, write engine and register block
changes were merged, except vb_err, which has its reduced ports. vb_desc_admit
and vb_desc_store are of the tree before the write engine take, port and
scheduler changes of this release. vb_dma_axi_wr is of that tree as well,
vb_mode_post and vb_dma_land_buf of that tree with the hold buffer limit
lifted (below), and vb_dma_wr_data of the tree with the take, port and
scheduler changes, none of which touch these four parts' logic.

The first run of vb_dma_out_buf stopped in clock tree synthesis when its hold
repair reached the flow's limit of 20% of the instances (1,489 buffers, worst
hold slack still -128.5 ps at the fast corner). Its inputs drive the data pins
of its RAM macros directly, and the minimum input delay is taken from the
ideal clock while the macros' clock comes through the tree, so every such bit
needs a hold buffer. `syn/pnr/hold.tcl` lifts the limit in the repairs after
the clock tree. With it the same stage inserted 1,907 buffers and left no hold
violation, and the run passed on the tree with the take, port, scheduler and
register block changes, with `NUM_CORES=2` beside a CI run. The first run of vb_dma_rd
ended with -8.0 ps of hold slack at the fast corner after detailed routing,
although the repairs before routing had cleared it, so `syn/pnr/common.mk` now
repairs hold to a margin of 20 ps (`HOLD_SLACK_MARGIN`). The second run, with
2,488 hold buffers after the clock tree and `NUM_CORES=6` on an otherwise idle
machine, passed. The runs before it were made without the margin. vb_keystore was run at its default size (1,024 key slots), at which
the flow's synthesis gives 67,569 cells, past the 40,000 at which a unit is to
be laid out at a reduced size, and `syn/pnr/unit/config.mk` sets no reduced
size for it. The run was stopped in detailed routing, at half of its first
pass with 4,992 violations and 17.9 GB resident.

The first run of vb_csr was stopped after 60 minutes of detailed routing,
70% through the first pass with 3,335 violations and 9.6 GB resident. Global
routing had no overflow and the cells took 27% of the core, but the 2,895 pins
filled every second M4 or M5 track along most of each edge (104 pins in every
10 µm). Routing took 39 minutes from 40% to 50% of the first pass. The run was
stopped before the router wrote its DRC report, so where the violations lie is
not known, and the pin density is the likely cause. vb_csr is now laid out on a
180 by 180 µm die with its pins four tracks apart and a placement density of
0.45.

Only part of `make pnr` has been run. The units are taken one at a time,
smallest expected first. vb_keycache (4 cache entries) ran for 3 hours 13
minutes, 62 of them in global routing, and was stopped in detailed routing
at 30% of a later pass with 9,736 violations and 14 GB of memory in use, to
leave the memory to a test run. vb_desc_admit and vb_desc_store passed,
vb_desc_store after 393 and 219 violations in the first two passes of
detailed routing, and vb_dma_land_buf after 3,658 violations at half of its
first pass, with 7.7 GB resident. The other parts of vb_desc and vb_mode, vb_keystore,
vb_sched and vb_inline have not been run, and vb_ghash, vb_csr and the larger
parts have not been run again on this tree. The small whole build has not been
laid out. With about 690,000 cells it was not started beside the synthesis,
test and gate-level runs of this release, which held the machine's memory.

A unit of up to 40,000 cells is laid out whole at its default size. The larger
units are laid out at the sizes of the small whole build or by their parts at
those sizes. The counts in the small build are from `make synth` with the
hierarchy kept (below), which are above those of a flat synthesis. The
default-size counts of vb_keycache, vb_mode, vb_sm4_pipe and vb_csr are from
`make synth`. The small-build count of vb_csr is of the tree before its clock
gates and read select change.

| Unit | Cells at the default size | Laid out as | Cells in the small build |
|---|---|---|---|
| vb_csr | 66,510 | NUM_QUEUES 8 | 33,041 |
| vb_keycache | 98,381 | CACHE_ENTRIES 4 | 28,765 |
| vb_sched | not measured | NUM_QUEUES 8, NUM_PIPES 1 | 13,921 |
| vb_inline | 22,793 (no size parameter) | whole | 22,793 |
| vb_desc | not measured | its parts at NUM_QUEUES 8 and NUM_JOBS 64 | 140,678 |
| vb_dma | not measured | its parts at NUM_PIPES 1 | 156,365 |
| vb_mode | 138,336 with the GCM stage and before the tweak unit | its parts at 9 streams and 4 cache entries | 187,364 |
| vb_sm4_pipe | 46,916 | its round stage vb_sm4_round, of which the pipe holds 32 | 49,175 |
| vb_top, small build | 682,922 with the hierarchy kept | not run | 682,922 |

| Part | Cells in the small build |
|---|---|
| vb_desc_admit, vb_desc_store, vb_desc_fetch | 216, 3,032, 6,688 |
| vb_desc_ctrl_rd, vb_desc_offer, vb_desc_cmpl | 12,733, 14,620, 18,643 |
| vb_desc_dst, vb_desc_cut, vb_desc_jobs | 22,853, 29,495, 31,834 |
| vb_dma_out_buf, vb_dma_axi_wr, vb_dma_land_buf | 3,885, 5,022, 6,701 |
| vb_dma_wr_data, vb_dma_rd | 9,590, 10,043 |
| vb_dma_wr_take, vb_dma_records | 33,546, 49,310 |
| vb_mode_post, vb_mode_dispatch, vb_mode_chunks | 3,115, 13,485, 19,942 |
| vb_mode_tweak, vb_mode_pre, vb_mode_gcm | 24,679, 40,599, 83,231 |

vb_dma_records, vb_mode_pre and vb_mode_gcm stay above 40,000 cells and are
queued last. Most of vb_mode_gcm is its GHASH unit (65,834 cells), which is
also laid out alone at its default size. The write control vb_dma_wr_ctrl
(116,644 cells) is laid out only through its take and its records. Its
remaining 33,788 cells, with its free lists and FIFOs, are not laid out.

The per-queue buses give several units and parts far more pins than their
logic needs room for. These have a fixed square die in which the pins sit four
tracks apart on M4 or M5 with at most about 80% of the slots taken, and the
core leaves room for the cells and RAM macros at about 35% utilization. vb_err
passed with its pins two tracks apart and keeps that spacing. The other units
take their die from 40% utilization. The dies of every part are in
`syn/pnr/unit/config.mk`, and the largest are listed here.

| Unit | Pins | Die |
|---|---|---|
| vb_err | 734 | 60 by 60 µm |
| vb_csr at 8 queues | 2,895 | 180 by 180 µm |
| vb_sched at 8 queues | 2,723 | 170 by 170 µm |
| vb_inline | 1,523 | 140 by 140 µm |
| vb_desc_cmpl | 2,602 | 160 by 160 µm |
| vb_desc_fetch | 1,396 | 90 by 90 µm |
| vb_desc_jobs | 2,710 | 170 by 170 µm |
| vb_desc_cut | 2,474 | 150 by 150 µm |

The pins of vb_inline, vb_desc_cmpl and vb_desc_fetch are those after each
unit was given only the configuration fields it reads, counted at the sizes
they are laid out at by the Yosys elaboration given under "Configuration
fields" in `doc/architecture.rst`. vb_inline now keeps its die for its cells
and RAM macros.

Unloaded inputs are left without input delays because they have no path, and
because OpenSTA keeps a separate tag for the delay of every input port and finds
them all in one hash bucket. On the earlier vb_err netlist from
`make pnr UNIT=vb_err PNR_STAGE=synth`, OpenSTA took 349 s for one timing update
with delays on all 11,919 inputs and 4 s with delays on the 526 loaded ones,
with the same worst slack.

### Synthesis of a whole build

`make synth UNIT=vb_top HIERARCHY=1` synthesizes a whole build with Yosys
through read_slang, keeping the hierarchy so that every unit can be counted,
and times it with OpenSTA at the ASAP7 slow corner (RVT SS) at 1,875 ps.
Without flattening, nothing is optimized across a unit boundary and the
netlist is not buffered between units, so the counts are above those of
`make synth` on each unit and a net that fans out to many units can look
slower than it will be after placement.

The default build (64 queues, 1,024 key slots, two pipes) was synthesized
whole for the first time on the tree before the changes to the take, the
dispatcher's cap check and the scheduler's readiness stage described here
(`make synth UNIT=vb_top HIERARCHY=1`, 1 hour 43 minutes with a peak of
5.0 GB on a machine shared with other jobs). It has 1,646,490 cells and a
worst setup slack of -608.6 ps, and 13,135 of its 190,148 endpoints fail. The
pipes, the GHASH units, the key store, the key cache, the register block,
vb_err, vb_inline and the other parts of vb_mode, vb_desc and vb_dma meet the
clock. The failing units are those whose picks span 64 queues or streams.

| Unit in the default build | Worst setup slack, ps | Failing endpoints |
|---|---|---|
| vb_mode dispatcher, pipe 1 and pipe 0 | -608.6, -502.7 | 2,245 of 9,357 and 3,847 of 9,529 |
| vb_mode chunks, pipe 1 and pipe 0 | -460.4, -315.6 | 1 of 4,999 and 1 of 5,025 |
| vb_desc control reads | -597.5 | 3,248 of 5,150 |
| vb_desc fetch | -586.6 | 1,632 of 4,715 |
| vb_desc destination mapper | -569.6 | 30 of 4,617 |
| vb_desc cutter | -382.0 | 9 of 2,746 |
| vb_sched (queue credit -262.4, tenant credit -223.1, count -200.6) | -493.0 | 1,964 of 4,252 |
| vb_dma take | -349.5 | 154 of 8,294 |
| vb_dma read engine | -6.6 | 4 of 2,022 |

The paths of the dispatcher start at its own registers, run through the
compare of a tenant's slot count with its cap, the 64-way issue arbiter and
the picked stream's plan into the slot counts and the wheel, and on into
vb_mode_chunks and vb_desc through the pop of the picked head. Those of the
descriptor fetch start at the job counts of vb_desc_jobs and run through the
compare with the job cap and the 64-way fetch arbiter into the ring pointers
and the control read counts. The dispatcher's cap check has since been
registered (+108.6 ps on its own at 9 streams); the pick itself still spans
every stream in one cycle.

`make synth` also writes, for every instance of a netlist, the worst setup
slack among the endpoints inside it, the number of those endpoints and of the
failing ones, and the register of the worst endpoint (`units.txt` in the
synthesis folder), and the worst path into each unit and part
(`unit_paths.txt`). The report lists the units and parts.

The small build (8 queues, 64 key slots, one pipe, 64 jobs, 4 cache entries,
as laid out by `make pnr`; `make synth UNIT=vb_top HIERARCHY=1
SYNTH_NAME=vb_top_small PARAMS="NUM_QUEUES=8 NUM_KEY_SLOTS=64 NUM_PIPES=1
NUM_JOBS=64 CACHE_ENTRIES=4"`, which `make gls` runs) was synthesized on the
tree with the take, dispatcher, scheduler, register block and port changes,
before the fetch claim change, in 30 minutes with a peak of 2.1 GB. It has
682,922 cells and a worst setup slack of -61.4 ps, and 278 of its 108,523
endpoints fail. The same build of the tree before these changes had 686,253
cells and -304.2 ps, with 286 failing endpoints in the take (-304.2), vb_sched
(-242.1) and the dispatcher (-28.4).

| Unit in the small build | Worst setup slack, ps | Failing endpoints |
|---|---|---|
| vb_desc destination mapper (its fetch FIFO) | -61.4 | 6 of 5,724 |
| vb_desc control reads | -32.7 | 262 of 4,918 |
| vb_mode dispatcher | -5.4 | 10 of 1,669 |
| vb_desc fetch, cutter, jobs, completions | +61.4, +156.4, +337.7, +700.2 | 0 |
| vb_sched | +63.5 | 0 |
| vb_dma (take +391.1) | +146.4 | 0 |
| vb_keycache | +331.8 | 0 |
| vb_inline | +372.9 | 0 |
| vb_mode chunks | +482.2 | 0 |
| vb_sm4_pipe | +736.8 | 0 |
| vb_err | +887.9 | 0 |
| vb_csr | +896.5 | 0 |
| vb_keystore | +1,079.2 | 0 |

The path into the destination mapper and the dispatcher starts at a register
of vb_inline and runs through the head chunk lookup of vb_mode_chunks and the
dispatcher's issue pick, then out through the pop of the picked head into the
fetch FIFO of vb_desc_dst, so it crosses four units in one cycle. The path
into the control reads starts at a queue register of vb_csr (the SQ tail) and
runs through the ring compare and the priority fetch pick of vb_desc_fetch into
the prediction registers of vb_desc_ctrl_rd. Both need a register on a unit
boundary, which moves when a pop or a doorbell is seen, and were not changed.

### Gate-level checks

`make gls` (outside CI) synthesizes the small whole build as above and runs
four checks on its netlist, one after another. Verilator runs the top-level
program `smoke_regs_small` (registers, key port and interrupts with no job) on
the netlist (`make gls-sim`). Icarus starts the netlist from X with the ASAP7
cell models of the flow, holds reset for 16 cycles with every input idle and
checks that all 26 control outputs (every valid and ready of the host, key,
memory and stream ports, `o_irq` and `o_err_irq`) are known in each of the 64
cycles after reset (`make gls-reset`). `make gls-random` runs the same
testbench with every flip-flop and clock gate latch started from a random 0 or
1 instead of X, for seeds 1 to 8, and checks that the control outputs are known
and that every seed gives the same outputs after reset. A register that reset
leaves unset fails the second check, while X pessimism fails only the first.
`make gls-proof` proves with Yosys, on the mapped cells of the write engine
take and their liberty functions, that every register the take's RTL resets
is 0 one cycle after reset from any state and with any inputs, and reports
whether the same goal holds from X. The proof passes on the deficits of the
two credit units of a vb_sched netlist and fails when reset is left high in
its first cycle.

Both simulators read the netlist with its combinational cells written as
assignments of the gates of the flow's cell models, and Verilator with its
flip-flops written as clocked assignments as well, after Yosys has proved
every replaced cell type equal to its liberty function (`make gls-inline`).
As instances the cells took Verilator about 20 kB each and Icarus about
11 kB, too much for the small build. `doc/verification.rst` describes the
form and its measurements.

The figures are from one run of `make gls` with `GLS_NETLIST` set to the
netlist of the current tree (682,922 cells, of which 102,325 flip-flops, 460
clock gates and 58 RAM macros) and `JOBS=2`, which took 17 minutes on a
machine shared with other synthesis and layout runs. Peak memory is that of
the largest process of each step, and `times.txt` in the gate-level build
folder lists every step. The netlist of the tree before the take, dispatcher
and scheduler changes (686,253 cells) passed the same five targets in a run
of the same length, with 875 register bits in the proof.

| Check | Result | Time | Peak memory | Measured by |
|---|---|---|---|---|
| Cells written as assignments, replaced cell types proved equal to their liberty functions | 580,001 cells replaced for Icarus and 682,326 for Verilator, all 70 cell types proved | 5 s for each netlist, 2 s for the proof | 15 MB, 93 MB for the proof | `make gls-inline` |
| Top-level program `smoke_regs_small` in Verilator | passes, 686 cycles | verilating 393 s, C++ 195 s (327 s of CPU time), run 3 s | 5.3 GB verilating, 1.3 GB C++, 47 MB run | `make gls-sim` |
| Control outputs after a reset from X, Icarus | all 26 known in each of the 64 cycles after reset | compile 43 s, run 27 s | 4.7 GB compile, 1.5 GB run | `make gls-reset` |
| Control outputs after a reset from random starts, seeds 1 to 8, Icarus | all 26 known, every seed the same outputs as seed 1 and as the run from X | compile 32 s, 26 to 28 s per seed | 4.4 GB compile, 1.6 GB run | `make gls-random` |
| Registers that the RTL of the write engine take resets, mapped cells | all 1,010 bits 0 one cycle after reset from any state and with any inputs, not every bit known from X | 106 s | 6.1 GB | `make gls-proof` |

On an earlier netlist of the small build the X check failed. `o_m_awvalid`,
`o_m_wvalid` and `o_m_arvalid` were unknown from the ninth cycle after reset,
starting from bits of the per-tenant deficits of the take (`deficit_r`), whose
mapped reset logic fed an AO32 cell with both a register's output and its
inverse. `make gls-proof` showed those registers 0 after reset from any state,
so that failure was X pessimism. In the current netlist the proof still finds
bits of the take that are not known from X, but no unknown value reaches a
control output in the Icarus run.

Each simulation check failed as expected on a copy of the earlier netlist
with one fault put in by hand (an inverted read data bit for `make gls-sim`, a
register of the host port that reset leaves unset for the Icarus checks), as
described in `doc/verification.rst`.

## Known issues

| Issue | Reason |
|---|---|
| The isolation latency target is missed at seed 4 beside ECB and CTR load (tb_measure_isolation_ecb) | With the scheduler's readiness stage every isolation case of the suite meets 1,500 cycles except the 64-byte CTR job beside 63 queues of ECB and CTR jobs at seed 4, 1,711 cycles (`make coverage`, CI test run). On the tree before that stage the GCM job took 1,113 to 2,634 cycles over seeds 1 to 6 beside ECB and CTR, XTS and GCM load and missed at several seeds; the seeds outside the suite were not run again on this tree. The spread comes from the waits of the job's descriptor and payload reads among up to 64 outstanding reads, which the testbench memory answers in random order. |
| The fairness target is missed (tb_measure_fair, tb_measure_fair_w8) | With the 8 KiB fetch bound per queue, the job entry rules, 32 control read tags, the cap reset values and the express rule, the tenant of 16-byte jobs gets 44.7% less than its share over the span at weight 1 and 89.5% less at weight 8 (`make coverage`, CI test run; 40.8% and 89.0% before the scheduler's readiness stage, which spaces a queue's grants five cycles apart instead of four). The scheduler now keeps a client's credit in the two cycles after each of its grants, which `sched_share` had shown to be lost, and the unit runs `sched_q64_fair_gap` and `sched_q64_fair8_gap` pass with it. The top-level figures did not change (`make test TESTS=tb_measure_fair_s1`: weight 1 -40.78% over the span), because there a queue's backlog stays up while its ring holds unfetched descriptors, so the credit was not being dropped. The remaining cause lies in the supply of offers of the 16-byte queues and was not traced to a signal. Reading the write path gives a likely limit, not yet confirmed by a simulation: every 16-byte job holds one data write tag for about 275 cycles with 500 ns writes, and a tenant may hold 32 of the 64 tags (`TENANT_WRITE_TAGS`), so its jobs end at most once every 8.6 cycles, about 1.87 bytes per cycle. This matches the 1.81 and 1.87 bytes per cycle measured with the 16-byte tenant alone on two and four queues. At weight 8 its share needs about one job per cycle, or about 274 writes in flight, far more than the 64 data write tags. |
| The inline port's share is missed (tb_measure_inline_fair) | The port at weight 4 beside four backlogged tenants weighted 1, 2, 4 and 8 gets 35.5% less than its share over the span in the CI test run (21.7% less before the scheduler's readiness stage, which was not traced further, 25.3% less before the scheduler kept a client's credit in the two cycles after its grants, 78.4% less before the port kept its offer up through the scheduler's rest and returned output slot numbers at hand-over), and the tenants weighted 1, 2 and 4 get 58.0%, 54.8% and 48.1% more than theirs. Every sector and job matches the model. On the port's own tree, before the scheduler changes, pipe 0 had no free landing slot in 82% of the cycles in which the port offered a part. A reserve of eight landing slots of pipe 0 for the port (`make test`, tb_measure_inline_fair) left the port 25.9% below its share, with the weight-8 tenant 82.5% below and the weight-1 tenant 340.5% above, over a span of 236,288 bytes that holds no whole window, so it was taken out. The limit behind the landing slots is not traced. |
| A tenant with slow destination SGL tables slows the others (tb_measure_slow_sgl) | The cutter now offers no new chunk of a queue whose destination request is parked on a table read. On the tree with that rule alone the six other tenants lost 1.5% of their throughput and their latency rose by 2.5% (`make test`), against 10% and 20%, where they lost 78.1% and rose by 300% before. On the current tree, which also has the write flight budget of the take, the backlog held after grants and the scheduler's readiness stage, they lose 15.7% (90.0 to 75.9 Gb/s) and their latency rises by 26.4% (`make coverage`, CI test run; 20.1% and 20.3% before the readiness stage). Which change undoes part of the gain was not traced. |
| The whole builds miss the clock | The small build (`make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small PARAMS="..."`) fails by 61.4 ps on 278 endpoints, after two rounds of fixes that took it from -307.9 and then -304.2 ps. The remaining paths cross unit boundaries in one cycle: from vb_inline through the head lookup of vb_mode_chunks and the dispatcher's issue pick into the fetch FIFO of vb_desc_dst (-61.4 ps), and from the SQ tail of vb_csr through the ring compare and the priority fetch pick of vb_desc_fetch into vb_desc_ctrl_rd (-32.7 ps). Each needs a register on a unit boundary, which changes when a pop or a doorbell is seen and so needs a review first. The default build (`make synth UNIT=vb_top HIERARCHY=1`), synthesized whole for the first time on the tree before the take, dispatcher and scheduler changes, fails by 608.6 ps on 13,135 endpoints, in the units whose picks span 64 queues or streams: the dispatchers (-608.6 ps), vb_desc (control reads -597.5, fetch -586.6, destination mapper -569.6, cutter -382.0), vb_sched (-493.0) and the take (-349.5). Since then the take meets +362.8 ps alone with its hierarchy kept, vb_sched is at -434.8 ps alone, and vb_desc_fetch at -673.5 ps alone with 375 ps on every input (from -909.4), the rest of it behind the job cap compare, which comes straight from the register block. The dispatcher's pick and vb_desc_fetch's 64-way arbiters still span every queue or stream in one cycle. The default build was not synthesized again on the current tree. |
| A tenant reset behind a stalled W channel takes longer than 3,000 cycles (tb_treset_writes) | With all 64 queues of 16 tenants busy and the W channel stalled in 30% of the cycles, so that payload writes are the bottleneck, the reset of tenant 7 does not end within 3,000 cycles. A copy of the program that polls longer measured 9,000 cycles at seed 1 with write responses 250 cycles after the data, against 13,509 before the write flight budget of the take. In a trace that sampled the busy inputs of the reset every 250 cycles, the write engine held no chunk of the tenant in 34 of 36 samples, while the descriptor engine, the scheduler, the key cache and the pipes still held work of it. Those units were not traced further. A likely reason is that every chunk of the tenant granted before the reset still passes a pipe as a discard and needs a free output slot, and output slots are freed at the rate of the stalled W channel. With 500 ns writes and no W stall the reset takes 371 cycles (tb_treset_writes_500ns). Every other tenant's output matches the model in each run. |
| Payload writes are not shared by weight when they are the bottleneck (tb_measure_fair_writes) | Four backlogged tenants weighted 1, 2, 4 and 8 with 4 KiB jobs and a W channel stalled in 30% of the cycles: in the 13,291 windows of the span the weight-1 tenant gets 65.5% to 109.5% more than its share, the weight-2 tenant 71.4% to 108.7% more, the weight-4 tenant 15.7% to 23.4% more and the weight-8 tenant 37.6% to 49.1% less, against 5%. The write flight budget of the take moved the weight-8 tenant from -52.3% to -44.8% over the span. A monitor of the take (with a budget of four) found the weight-8 tenant at full credit with a listed record on 0.89 of its four queues on average, against 1.57 to 2.65 for the others, so the rest of the deviation comes from the chunks the pipes hand over, not from the take. The jobs of the case were doubled so that its span holds whole windows. |
| The order proof does not close | The order proof (vb_mode, 2 queues, ECB, CBC and CTR chunks) does not close its induction step at depth 1. On this tree the step fails on `a_lemma_queue` after about 80 s of solving, and whether that state can be reached from reset was not traced. The proof stops at a timeout of 10 minutes. It is listed as `formal:order/order` in `dv/known_issues.txt`, so `make formal` reports it as KNOWN. Even when closed it leaves out GCM, XTS and inline chunks, block data, queue discard and sizes above 2 queues. The top-level service checker uses a starvation bound of 4,096 cycles, not the harness's wait bound, and the top-level key store checker does not follow tweak requests. |
| The scheduler's wait proof fails with the express rule and its unbounded wait proof is undecided | With the express rule `sched` (3 queues in 2 tenants, chunks of 128 to 256 bytes, abc bmc3) finds a wait of 37 cycles against the harness's bound of 36 cycles, ending 51 cycles after reset. Queue 1 holds an express job whose pins the cache refuses, and after every retry period it is picked again ahead of queue 0, because a refused pin spends no express budget. The specification states its service bound in bytes, so it is open whether this is a fault or a low estimate. It is listed as `formal:sched/sched`. With the scheduler's readiness stage it fails after 90 s in the CI run of `make formal`, and SymbiYosys ends in ERROR because yosys-witness cannot convert the trace. `sched_share` (two queues of one tenant, abc bmc3 to depth 40) now passes in 66 s and is no longer listed. `sched_bound` (abc pdr, 256-byte chunks, wait of 36 cycles) did not decide within 32 minutes on an earlier tree, stops at its timeout of 10 minutes and is listed as `formal:sched/sched_bound`. |
| The CI time targets are missed | The last full `.ci/run` on a clean clone took 52 minutes on 8 cores, against 10 minutes for lint, elab and test and 30 minutes for all six targets: lint 48 s, elab 1 min 7 s, coverage with the tests 33 min 4 s, formal 10 min 2 s and mutants 7 min 9 s. In the coverage run the builds took 64.0 CPU minutes and the runs 83.6, and the longest chain was the build of tb_default (441 s) followed by tb_stress_mix_s1 (493 s). No test was shortened. |
| make pnr is only partly run | vb_sm4_round, vb_sm4_iter, vb_err, vb_desc_admit, vb_desc_store, vb_mode_post and the vb_dma parts vb_dma_axi_wr, vb_dma_land_buf, vb_dma_wr_data, vb_dma_out_buf and vb_dma_rd pass at both corners with no DRC violation and no unrouted net. vb_csr at 8 queues stalled in detailed routing on a 120 by 120 µm die and has not been run on its 180 by 180 µm die with its pins four tracks apart, nor since its clock gate change. vb_keycache was stopped in detailed routing after 3 hours with 9,736 violations. vb_keystore was stopped in detailed routing at its default size of 67,569 cells, for which no reduced size is set yet. vb_ghash, vb_sched, vb_inline and the other parts of vb_desc, vb_dma and vb_mode have not completed, and the parts whose ports narrowed in this release were not laid out with them. The rest of vb_dma_wr_ctrl (33,788 cells) is not laid out. The small whole build (682,922 cells) has not been started: it was not run beside this release's synthesis, test and gate-level runs, which held the machine's memory, so neither of its two attempts has been made. |
| The `measure` throughput figures vary between runs | They are from seed 1 and move with any change of the scheduler or the write engine. |
| Tenant caps limit one tenant at reset | CAP_READ_TAGS, CAP_BUF_BYTES, CAP_JOBS and CAP_CACHE reset to three quarters of their pools (48 tags, 43,008 bytes, 144 entries and 12 cache entries in the default build), so a tenant left at the reset values can hold at most those amounts. Software that wants one tenant to use a whole pool must write 0 to the cap. |
