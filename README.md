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
| 1,024 write-only key slots, free interlock and zeroization | built |
| Round-key cache with pins, draining replacement and H = E_K(0) | built |
| Queue abort and tenant reset | built |
| GHASH unit (two-lane Karatsuba multiplier, constant-time tag compare) | built |
| GCM with a 96-bit IV, tags of 4 to 16 bytes, the tag checked before the completion | built |
| XTS with whole-job, 512-byte and 4 KiB data units, ciphertext stealing, two tweak engines per pipe | built |
| Inline AXI4-Stream storage port, XTS with 512-byte and 4 KiB sectors on pipe 0 | built, run by its unit test and one top-level smoke program |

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
to change this). It ends with a line `test: N passed, N failed`. Tests listed
in `dv/known_issues.txt` are run and reported but do not fail the target.
`make coverage` runs the same tests once, built with coverage points, fails
as `make test` does on a failing test, and then merges and reports the
coverage. CI therefore runs the tests only in the coverage build.
`.ci/run` installs what is missing on a clean machine and runs the five
targets above, each to its end even when one before it failed. The five share
a time budget of 100 minutes (`CI_BUDGET_MINUTES`). A target still running
when it is spent is stopped and fails, and the targets after it fail without
running.

`make formal` runs the SymbiYosys proofs and states the method and depth of
each. A proof that does not pass fails the target unless it is listed in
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
| ECB, 16 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 123.8 Gb/s | none | `make build/results/tb_measure_ecb16_s1.result` |
| CBC encryption, 32 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 47.5 to 48.8 Gb/s | none | `make test` (tb_measure_cbc32) |
| CBC encryption pipe occupancy, 32 and 48 streams on one pipe | 91.3% and 99.0% | none | `make test` (mode_cbc_load_32, mode_cbc_load_48) |
| Payload read bandwidth, 500 ns reads, 16 reads per pipe | 27.8 bytes per cycle | 23.5 for 100 Gb/s | `make test` (dma_p2_bw_read_s1) |
| Payload write bandwidth, 500 ns writes, 64 write tags | 0.968 beats per cycle (31.0 bytes per cycle) | 23.5 for 100 Gb/s | `make test-dma` (dma_p2_bw_write_s1) |
| Tenant reset duration, min build | 437 cycles | 3,000 cycles | `make test` (tb_treset_min) |
| Tenant reset duration, default build, 32 queues of all 16 tenants busy, 500 ns reads and writes | 448 cycles, other tenants' output unchanged | 3,000 cycles | `make test` (tb_measure_treset) |
| SM4-XTS, 16 queues, 4 KiB sectors, 500 ns reads, 4 MiB | 128.7 Gb/s | 100 Gb/s | `make build/results/tb_measure_xts16_s1.result` |
| Bytes per tenant over every 256 KiB window, weights 1:2:4:8, 16-byte jobs at weight 1, 500 ns reads and writes | worst windows: weight 1 -86.5% (2.4% of the bytes against 6.7%), weight 2 +15.7%, weight 4 +13.5%, weight 8 +7.1%, missed | within 5% of the share | `make build/results/tb_measure_fair_s1.result` |
| 64-byte GCM encryption from an idle queue, 63 queues of ECB and CTR, 500 ns reads and writes | 1,266 cycles | 1,500 cycles | `make build/results/tb_measure_isolation_gcm_s1.result` |
| 64-byte GCM encryption from an idle queue, 63 queues of CBC encryption, 500 ns reads and writes | 1,368 cycles | 1,500 cycles | `make test` (tb_measure_isolation_gcm_cbc) |
| 64-byte GCM encryption from an idle queue, 63 queues of XTS, 500 ns reads and writes | 1,554 cycles, missed | 1,500 cycles | `make test` (tb_measure_isolation_gcm_xts) |
| 64-byte GCM encryption from an idle queue, 63 queues of GCM, 500 ns reads and writes | 2,400 cycles, missed | 1,500 cycles | `make test` (tb_measure_isolation_gcm_gcm) |
| Six tenants' throughput and mean completion latency beside a tenant whose destination SGL tables answer after 5 us, against the same jobs alone | -87.3% and +1,012%, missed | within -10% and +20% | `make test` (tb_measure_slow_sgl) |
| Six tenants' throughput and mean completion latency beside a tenant whose destinations answer writes after 5 us, against the same jobs alone | -59.3% and +225%, missed | within -10% and +20% | `make test` (tb_measure_slow_write) |
| Bytes per tenant over every 256 KiB window, weights 8:1:2:4, 16-byte jobs at weight 8, 500 ns reads and writes | worst windows: weight 8 -99.3% (0.7% of the bytes against 53.3%), weight 1 +251.6%, weight 2 +215.7%, weight 4 +43.6%, missed | within 5% of the share | `make test` (tb_measure_fair_w8) |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of ECB and CTR, 500 ns reads and writes | 1,202 and 1,228 cycles | 1,500 cycles (for GCM) | `make build/results/tb_measure_isolation_ecb_s1.result` |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of CBC encryption, 500 ns reads and writes | 942 and 1,021 cycles | 1,500 cycles (for GCM) | `make build/results/tb_measure_isolation_cbc_s1.result` |
| 64-byte ECB job, then 64-byte CTR job, on an idle engine, 500 ns reads and writes | 913 and 915 cycles | none | `make test` (tb_measure_latency_idle) |
| XTS pipe occupancy, 16 streams of 4 KiB sectors on one pipe | 100.0% | none | `make test` (mode_xts_load_16) |
| RTL lines and branch arms hit, tree before GCM, 132 of 179 tests | 99.5% of lines, 98.9% of branch arms | 90% each | `make coverage`, stopped early |
| Covergroup bins hit, same run | 165 of 181 | every bin | `make coverage`, stopped early |
| GCM encryption pipe occupancy, 32 streams of 2 KiB jobs on one pipe | 97.5% payload blocks | none | `make test` (mode_gcm_load) |
| Round stage, slow corner, 1,875 ps | +518 ps slack, 1,816 cells | met | `make synth UNIT=vb_sm4_round` |
| SM4 pipe, slow corner | +447 ps slack, 46,916 cells | met | `make synth UNIT=vb_sm4_pipe` |
| Round-key cache, 16 entries, two pipes | +129 ps slack, 98,381 cells | met, cells over the 60,000 planned | `make synth UNIT=vb_keycache FILELIST="rtl/common/common.f rtl/sm4/sm4.f rtl/keycache/keycache.f"` |
| Mode unit with the GCM tag stage and GHASH unit, before the XTS tweak unit | +73.5 ps slack, 138,336 cells | met | `make synth UNIT=vb_mode` |
| GHASH unit | +677 ps slack, 39,395 cells | met | `make synth UNIT=vb_ghash` |
| Register block, 64 queues, synthesis step of the flow | 122,439 cells, 143,515 before the write strobes were merged per register | none | `make pnr UNIT=vb_csr PNR_STAGE=synth VERILOG_TOP_PARAMS="NUM_QUEUES 64"` |
| Small whole build, slow corner, 1,875 ps, hierarchy kept | -348.8 ps slack in vb_sched, 536,074 cells | missed | `make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small PARAMS="..."` (see Layout) |
| Default whole build, hierarchy kept | not finished, see Layout | | `make synth UNIT=vb_top HIERARCHY=1` |
| Small whole build as gates in Icarus, from X through reset | 26 control outputs known in the 64 cycles after reset | every control output known | `make gls` |
| Round stage and iterative SM4 layouts, both corners | worst setup +475.2 ps and hold +5.3 ps (WC), DRC 0, no unrouted net | no violation | `make pnr UNIT=vb_sm4_round`, `make pnr UNIT=vb_sm4_iter`, `make pnr-report` |
| Key store proof, 4 slots: no slot written while a job or a tweak request references it, key material only for the slot's owner | unbounded (abc pdr), passes | | `make formal` |
| Ownership proof, round-key cache and pipe, 2, 4 and 8 entries, with cache fills and tweak key reads for the slot's owner | k-induction at depth 3, passes | | `make formal` |
| Order proof, mode unit, 2 queues, ECB, CBC and CTR: every block leaves once and in order | undecided, k-induction at depth 1 (and 3 by hand) fails its induction step, listed as a known issue | | `make formal` |
| Scheduler invariants, 3 queues in 2 tenants: grants, pins, credits and holds | k-induction at depth 4, passes | | `make formal` |
| Scheduler service proof, same harness: queue 0 waits at most 24 cycles | bounded, 80 cycles from reset (abc bmc3), passes; not decided unbounded | | `make formal` |
| `make formal`, all seven proofs | 6 pass and the listed order proof is reported as KNOWN, so the target passes, 20 min 10 s wall time with JOBS=2 at a load of about 27 on 8 cores | | `make formal` |
| `make lint`, all shipped builds and units | passes, 14 min 54 s wall time with JOBS=3 at a load of about 27 on 8 cores | lint, elab and test in 10 min | `make lint` |
| `make elab`, same builds | passes, 19 min 42 s wall time with JOBS=3 at a load of about 27 on 8 cores | lint, elab and test in 10 min | `make elab` |
| `make coverage` (CI's test run) on the current tree | not measured, stopped after 25 min of compiling the three top-level builds at a load of about 30 on 8 cores | lint, elab and test in 10 min | `make coverage` |
| `make mutants` | not measured over the whole table; 9 rows in 10 min 37 s with JOBS=3 (41 s to 6 min 25 s a row) and M037 alone in 11 min, at a load of about 27 on 8 cores | all six CI targets in 30 min | `make mutants` |

The figures of `make test` come from the top-level testbench with the
behavioral memory described in `doc/verification.rst`, which also defines the
events behind the latency and fairness figures. The synthesis figures
are before placement, from Yosys and OpenSTA with the ASAP7 slow-corner
libraries. Layout results are given under Layout.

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
| vb_err | 6,956 | | | | | | | | in detailed routing when the figures were taken |

Slacks are in ps and cells are the count after synthesis. The flow time is
the sum of the stage times on a machine shared with other jobs (load average
above 20 on 8 cores), with `NUM_CORES=4`.

Only part of `make pnr` has been run. The units are taken one at a time,
smallest expected first. vb_sm4_round and vb_sm4_iter completed and pass, and
vb_err was in detailed routing when these figures were taken. vb_csr (8 queues),
vb_keycache (4 cache entries), vb_ghash and vb_keystore are queued behind it
and had not started. vb_dma, vb_sched, vb_desc and the six parts of vb_mode
have not been run, because their counts at the default sizes are not known
from the flow and in the small whole build below vb_dma, vb_desc and vb_mode
are far past 40,000 cells, so their reduced sizes or parts must be chosen
first. The small whole build (536,074 cells with the hierarchy kept) has not
been run.

A unit of up to 40,000 cells is laid out whole at its default size. The larger
units are laid out at a reduced size or by their parts. The default-size counts
of vb_keycache, vb_mode and vb_sm4_pipe are from `make synth`, and the others
from the synthesis step of `make pnr`.

| Unit | Cells at the default size | Laid out as |
|---|---|---|
| vb_csr | 122,439 | NUM_QUEUES 8 |
| vb_keycache | 98,381 | CACHE_ENTRIES 4, 31,362 cells |
| vb_mode | 138,336 with the GCM stage and before the tweak unit, and 57,301 at 16 queues and 4 cache entries before either was added | its parts vb_mode_pre, vb_mode_dispatch, vb_mode_chunks, vb_mode_post, vb_mode_tweak and vb_mode_gcm |
| vb_sm4_pipe | 46,916 | its round stage vb_sm4_round, of which the pipe holds 32 |
| vb_top, small build | 536,074 with the hierarchy kept (below) | NUM_QUEUES 8, NUM_KEY_SLOTS 64, NUM_PIPES 1, NUM_JOBS 64, CACHE_ENTRIES 4 |

The parts of vb_mode are not measured. vb_mode_gcm holds a GHASH unit
(39,395 cells) and may itself need a smaller size. vb_sched, vb_desc, vb_dma and
vb_keystore have no count at their default sizes from the flow, so whether they
fit in 40,000 cells is open. In the small whole build below, vb_desc and vb_dma
are well past it.

The per-queue buses give several units far more pins than their logic needs
room for. These units have a fixed die in which every pin finds a slot two
tracks apart on M4 or M5, and the other units take their die from 40%
utilization. vb_err now takes only the tenant of each queue, where it took the
whole queue configuration and had 12,126 pins. The ports of vb_desc and
vb_sched are unchanged.

| Unit | Pins | Die |
|---|---|---|
| vb_err | 734 | 60 by 60 µm |
| vb_csr at 8 queues | 2,895 | 120 by 120 µm |
| vb_sched | 14,247 | 400 by 400 µm |
| vb_desc | 17,745 | 490 by 490 µm |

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

The default build (64 queues, 1,024 key slots, two pipes) has not finished.
Under a memory limit of 12 GB it reached the generic technology mapping of
Yosys after 100 minutes and its mapping to ASAP7 cells after 125 minutes,
with 3.1 GB resident, and was still running when these figures were taken.
The small build (8 queues, 64 key slots, one pipe, 64 jobs, 4 cache entries,
as laid out by `make pnr`) completed in 64 minutes with a
peak of 0.96 GB (`make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small
PARAMS="NUM_QUEUES=8 NUM_KEY_SLOTS=64 NUM_PIPES=1 NUM_JOBS=64 CACHE_ENTRIES=4"`,
which `make gls` runs).

| Unit in the small build | Cells | Worst setup slack, ps |
|---|---|---|
| vb_mode | 178,291 | -74.6 (dispatcher), +226.5 (chunks), +748.1 (tweak), +882.2 (GCM) |
| vb_desc | 140,515 | +162.8 |
| vb_dma | 81,265 | +354.4 |
| vb_sm4_pipe | 49,176 | +813.0 |
| vb_csr | 34,594 | above +1,025 |
| vb_keycache | 28,696 | +264.9 |
| vb_sched | 13,540 | -348.8 |
| vb_keystore | 6,900 | above +1,025 |
| vb_err | 3,105 | +1,001.4 |
| whole build | 536,074, of which 79,448 flip-flops | -348.8 |

The slack of each unit is that of its worst endpoint among the 20,000 worst of
the build, so a unit with none among them is above +1,025 ps. 128 endpoints
fail, 63 in vb_sched and 65 in the dispatcher of vb_mode.

The worst setup slack of the small build is -348.8 ps, on a path inside
vb_sched: from a per-tenant count in vb_sched_count through the cap check,
the queue eligibility, the queue pick of one tenant and the tenant pick, into
the candidate register, 2,205 ps in about 50 cells with fanouts of at most 10.
This is logic depth, not a boundary effect. The fix is proposed here and has not been made in vb_sched:
vb_sched_count registers the per-tenant room flags it derives from its counts,
computing them from the next counts so that a grant in the same cycle is still
seen, and the picks then start from a flip-flop.

The second failing path, -74.6 ps, starts at a register of vb_mode_chunks,
selects a chunk entry through a mux whose select fans out through four levels
of buffers (1,172 ps inside vb_mode_chunks), and continues through the
compares and count update of vb_mode_dispatch into a dispatcher register. The
proposed fix is for vb_mode_chunks to present the entry that the dispatcher
takes next from a register, so that the lookup and the dispatch decision fall
in different cycles. It has not been made here either.

### Gate-level checks

`make gls` (outside CI) synthesizes the small whole build as above and runs two
checks on the netlist with the ASAP7 cell models of the flow. Icarus starts the
netlist from X, holds reset for 16 cycles with every input idle and checks
that all 26 control outputs (every valid and ready of the host, key, memory
and stream ports, `o_irq` and `o_err_irq`) are known in each of the 64 cycles
after reset. This check passes. Verilator runs the top-level program
`smoke_regs_small` (registers, key port and interrupts with no job) on the
same netlist. Its build had not finished when these figures were taken, so
this check has not passed yet.

## Known issues

| Issue | Reason |
|---|---|
| The inline port's share is missed (tb_measure_inline_fair) | Run on a tree with the port's RTL, the port at weight 4 beside four backlogged tenants weighted 1, 2, 4 and 8 gets 78.4% less than its share over the measured span and at least 62.9% less in every 256 KiB window, against a limit of 5%. Every sector and job matched the model. The test is listed in `dv/known_issues.txt`. |
| The fairness target is missed (tb_measure_fair) | The tenant of 16-byte jobs gets 2.4% of the bytes against a share of 6.7%, and between 86.5% and 40.8% below its share in every 256 KiB window with 64 write tags and the tenant-weighted take (88.2% and 45.7% before). The three tenants of 4 KiB jobs take the rest and reach 15.7%, 13.5% and 7.1% above their shares. A trace shows that the rings of 4 KiB jobs hold 90 to 180 job entries, so no shared entry is free and the two queues of 16-byte jobs fetch one descriptor at a time as entries are released; their scheduler credit stays at its ceiling. Longer descriptor reads with a per-queue limit on fetched jobs were tried and raised the small-job tenant only to 2.8% while the other shares moved further, so that change was not taken. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| The isolation latency of GCM is missed under XTS and GCM load (tb_measure_isolation_gcm_xts, tb_measure_isolation_gcm_gcm) | The same 64-byte GCM encryption takes 1,554 cycles while the other 63 queues run 4 KiB XTS jobs and 2,400 cycles while they run 4 KiB GCM jobs, against 1,500. Under CBC encryption load it takes 1,368 cycles. The tests stay in the suite and are listed in `dv/known_issues.txt`. |
| A tenant whose destination SGL tables answer late slows the others (tb_measure_slow_sgl) | Twelve queues of six tenants run 384 KiB at 56.6 Gb/s alone and at 7.2 Gb/s beside a seventh tenant whose destination SGL tables answer reads after 5 us, and their mean completion latency rises from 17,686 to 196,593 cycles, against limits of 10% and 20%. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| A tenant whose destinations answer writes late slows the others (tb_measure_slow_write) | The same six tenants run at 95.0 Gb/s alone and at 38.7 Gb/s beside a seventh tenant whose destinations answer writes after 5 us, and their mean completion latency rises from 9,803 to 31,816 cycles, against limits of 10% and 20%. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| The fairness target is missed with the 16-byte jobs at weight 8 (tb_measure_fair_w8) | With weights 8, 1, 2 and 4 the tenant of 16-byte jobs gets 0.7% of the bytes against a share of 53.3%, between 99.3% and 97.9% below its share in every 256 KiB window, and the tenants of 4 KiB jobs reach 251.6%, 215.7% and 43.6% above theirs. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| `make coverage` has not run to its end | Its figures are from a partial run on the tree before GCM was built (132 of 179 tests). A full run on the current tree was started and stopped after 25 minutes, still compiling the three top-level coverage builds on a machine at a load of about 30 on 8 cores. Six line ranges of `dv/coverage_exclusions.txt` had moved with RTL edits, which would have stopped the report, so the exclusions are now two rules that find every `ifndef SYNTHESIS` and `ifdef VB_RAM_RANDOM_INIT` block themselves. The bin of reads of 9 or more beats was removed, because a read is at most 8 beats. The other bins missed then, and the behaviour behind every missed line, are listed in `doc/verification.rst`. |
| The CI time targets are not shown to be met | lint, elab and test should take 10 minutes and all six targets 30. The pieces were timed one at a time on a machine at a load of about 27 on 8 cores, where the tests' coverage run could not finish. A top-level build compiles its generated C++ as one group per job, and under `make -j` those groups share the jobs of the whole test run, so the three top-level builds compile largely one group at a time. No test, build or simulated span was changed to save time, because no full profile of the runs could be taken. `make test` now writes the wall time of each build and run beside its result and prints the longest ones. |
| The order proof is undecided and the service bound is proved to a depth only | The order proof (vb_mode, 2 queues, ECB, CBC and CTR chunks) fails its induction step at depth 1 and at depth 3, because the harness invariants still admit states that no run from reset reaches. It is listed as `formal:order/order` in `dv/known_issues.txt`, so `make formal` reports it as KNOWN and does not fail on it. Even when closed it leaves out GCM and XTS chunks, block data, queue discard and sizes above 2 queues. The service bound of 24 cycles is proved for the first 80 cycles after reset only. k-induction at depth 27 fails its induction step on the bound, abc pdr did not decide in 50 minutes, and abc pdr with the proved scheduler invariants assumed had not decided after 45 minutes. The order property and the service bound have no concurrent twin in the top-level builds; they run as concurrent assertions in the harness tests and the scheduler unit testbench. |
| `make mutants` has not been run over the whole table in one go | Every row was run against its own test, but in groups (`scripts/mutants.py find`, `make mutants IDS=...` and `make mutants-prove`) on a loaded machine, not as one `make mutants`. 33 rows are killed, M006 and M015 are proved equivalent and M032 is waived in `dv/known_issues.txt` with its reason. The rows of the inline port are not drawn yet, because the port is not built. |
| No layout has completed | `make pnr` of vb_err with input delays on all its inputs was still in global placement after two hours, held up by the timing updates described under Layout, and was stopped. It was restarted with delays on the loaded inputs only. vb_csr at 8 queues was started with the earlier SDC, which differs from the current one in 10 unloaded inputs. The other units have not been run through the flow. |
| The stale-tweak top-level test is not written yet | A FREE now waits after its quiet check for the tweak requests taken before it, a tenant reset waits for the tenant's tweak requests, and every key read is checked against the slot's owner. The key store, mode and SM4 unit tests and the key store and ownership proofs cover this. The top-level case tb_key_stale_tweak specified in `doc/verification.rst` is not in the suite yet, and the timing of the owner check in the key store's stage cycle has not been synthesized (`make synth UNIT=vb_keystore`). |
| Zero-length chunks land twice | The data mover reports a zero-length chunk as landed two cycles after the mode unit has already counted it. The landing slot cannot be reused inside that window today, but the margin is only a few cycles. |
| Destination mapping serves one request at a time | A request that waits for a destination SGL read holds up the write engine for every queue. The next element is prefetched, so the wait is rare. |
| Some top-level figures predate the write engine change | Since the write engine moved to 64 write tags, the tenant-weighted take and the per-queue record table, tb_measure_isolation_gcm, tb_measure_isolation_ecb, tb_measure_isolation_cbc, tb_measure_xts16, tb_measure_ecb16, tb_zero_len, tb_treset_s1 and s2, tb_gcm_s1 and s2, tb_multi_queue, tb_sgl, tb_sgl_small, tb_abort_s1, tb_errors and tb_queue_errors have passed, and tb_measure_fair still fails as listed. The figure above for tb_measure_treset was taken before it, and the rest of the top-level suite has not been rerun. |
| The write engine matches destination segments to requests in request order | The write engine sends one destination request per record and pairs every segment with the oldest open request, which is correct for the descriptor engine on this tree because it answers requests in order. The mapper specified in `doc/architecture.rst` parks a queue that waits for an SGL read and lets segments of other queues pass, so it needs the output slot in every request and segment, per-slot offsets and a take that follows `o_dst_queue_ready`. These are not built, so that mapper must not be merged without them. |
| No test resets a tenant while its records wait in the write engine's take | Records of a tenant whose reset is in progress are taken ahead of writing records and discarded in the held register. tb_treset and tb_measure_treset run with this, but neither queues many records of the tenant behind saturated writes, and the dma unit testbench does not drive a tenant reset. |
| The write engine's take misses its clock | `make synth UNIT=vb_dma_wr_take FILELIST='rtl/common/common.f rtl/dma/dma.f'` gives 64,831 cells and -10,380 ps of setup slack at 1,875 ps (ASAP7 RVT SS). The take picks a queue that writes nothing, or else a tenant among 16 and then a queue among 64, and updates the lists in the same cycle, and the first-queue search is written as a priority chain. The pick has to be registered and split over two or three stages, with the picked queue masked for the cycles in flight. The retirement pick over 160 record entries (vb_dma_records) has not been synthesized on its own. |
| The shares of the tenant-weighted take are not measured | The dma unit tests run with tenant weights of 0 to 8 and check data, order and retirement, but no test stalls the writes and compares the bytes taken per tenant with the weights. |
| The `measure` throughput figures vary between runs | Both are from seed 1, taken with different revisions of the scheduler. |
