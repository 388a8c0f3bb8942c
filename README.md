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
| SM4-XTS, 16 queues, 4 KiB sectors, 500 ns reads, 4 MiB | 130.5 Gb/s | 100 Gb/s | `make build/results/tb_measure_xts16_s1.result`, tb_measure_xts16 |
| ECB, 16 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 127.8 Gb/s | none | `make coverage` (CI test run), tb_measure_ecb16 |
| CBC encryption, 32 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 57.6 Gb/s | none | `make coverage` (CI test run), tb_measure_cbc32 |
| Inline port alone, 4 KiB sectors, no output backpressure | 10.69 bytes per cycle (66.8% of pipe 0), 45.6 Gb/s | none | `make coverage` (CI test run), tb_measure_inline |
| Payload read bandwidth, 500 ns reads, 16 reads per pipe | 27.8 bytes per cycle | 23.5 for 100 Gb/s | `make test` (dma_p2_bw_read_s1), before this tree |
| Payload write bandwidth, 500 ns writes, 64 write tags | 0.968 beats per cycle (31.0 bytes per cycle) | 23.5 for 100 Gb/s | `make test-dma` (dma_p2_bw_write_s1) |
| Tenant reset duration, min build | 355 cycles | 3,000 cycles | `make coverage` (CI test run), tb_treset_min |
| Tenant reset duration, default build, 32 queues of all 16 tenants busy, 500 ns reads and writes | 730 cycles, other tenants' output unchanged | 3,000 cycles | `make coverage` (CI test run), tb_measure_treset |
| Bytes per tenant, weights 1:2:4:8, 16-byte jobs at weight 1, 500 ns reads and writes, over the measured span | weight 1 -64.9%, weight 2 +9.5%, weight 4 +7.8%, weight 8 +1.8%, missed | within 5% of the share in every 256 KiB window | `make coverage` (CI test run), tb_measure_fair |
| The same with the 16-byte jobs at weight 8 | weight 8 -98.5%, weight 1 +189.1%, weight 2 +191.2%, weight 4 +54.2%, missed | within 5% in every window | `make coverage` (CI test run), tb_measure_fair_w8 |
| Inline port at weight 4 beside four tenants weighted 1, 2, 4 and 8 | the port 78.4% below its share over the span, missed | within 5% in every window | tb_measure_inline_fair, on the port's branch before the merge |
| 64-byte GCM encryption from an idle queue, 63 queues of ECB and CTR, 500 ns reads and writes | 1,757 cycles, missed | 1,500 cycles | `make coverage` (CI test run), tb_measure_isolation_gcm |
| The same job beside 63 queues of XTS, of GCM and of CBC encryption | 1,757, 1,438 and 1,177 cycles | 1,500 cycles | `make coverage` (CI test run), tb_measure_isolation_gcm_xts, _gcm, _cbc |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of ECB and CTR | 1,830 and 1,763 cycles, missed | 1,500 cycles (for GCM) | `make build/results/tb_measure_isolation_ecb_s1.result`, tb_measure_isolation_ecb |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of CBC encryption | 1,046 and 1,029 cycles | 1,500 cycles (for GCM) | `make coverage` (CI test run), tb_measure_isolation_cbc |
| 64-byte ECB job, then 64-byte CTR job, on an idle engine | 913 and 915 cycles | none | `make coverage` (CI test run), tb_measure_latency_idle |
| Six tenants beside a tenant whose destination SGL tables answer after 5 us, against the same jobs alone | throughput -87.6%, mean completion latency +1,073%, missed | -10% and +20% | `make coverage` (CI test run), tb_measure_slow_sgl |
| Six tenants beside a tenant whose destinations answer writes after 5 us, against the same jobs alone | throughput -11.48%, mean completion latency +10.76%, throughput missed | -10% and +20% | `make build/results/tb_measure_slow_write_s1.result`, tb_measure_slow_write |
| XTS pipe occupancy, 16 streams of 4 KiB sectors on one pipe | 100.0% | none | `make test` (mode_xts_load_16) |
| CBC encryption pipe occupancy, 32 and 48 streams on one pipe | 91.3% and 99.0% | none | `make test` (mode_cbc_load_32, mode_cbc_load_48) |
| GCM encryption pipe occupancy, 32 streams of 2 KiB jobs on one pipe | 97.5% payload blocks | none | `make test` (mode_gcm_load) |
| RTL lines and branch arms hit, 240 of 244 tests (the four order harness runs failed on a harness port, fixed since) | 99.8% of lines, 99.6% of branch arms | 90% each | `make coverage` (CI test run) |
| Covergroup bins hit, same run | 166 of 176, the 10 missed listed as known issues | every bin | `make coverage` (CI test run) |
| `make lint` and `make elab`, quiet machine | 1 min 12 s and 3 min 4 s | lint, elab and test in 10 min | `.ci/run` |
| `make coverage`, all tests with coverage points, 8 cores | 40 min 50 s | lint, elab and test in 10 min, missed | `.ci/run` |
| Round stage, slow corner, 1,875 ps | +518 ps slack, 1,816 cells | met | `make synth UNIT=vb_sm4_round` |
| SM4 pipe, slow corner | +447 ps slack, 46,916 cells | met | `make synth UNIT=vb_sm4_pipe` |
| Round-key cache, 16 entries, two pipes | +129 ps slack, 98,381 cells | met, cells over the 60,000 planned | `make synth UNIT=vb_keycache FILELIST="rtl/common/common.f rtl/sm4/sm4.f rtl/keycache/keycache.f"` |
| GHASH unit | +677 ps slack, 39,395 cells | met | `make synth UNIT=vb_ghash` |
| Write engine take | +570.3 ps slack, 55,260 cells | met | `make synth UNIT=vb_dma_wr_take` |
| Write engine record table, 160 entries | +525.2 ps slack, 53,784 cells | met | `make synth UNIT=vb_dma_records` |
| Default whole build, hierarchy kept, tree before the inline port and the write engine change | 1,396,065 cells, -641.0 ps worst slack in vb_sched, missed | met | `make synth UNIT=vb_top HIERARCHY=1` |
| Small whole build, same tree | 536,074 cells, -348.8 ps in vb_sched, missed | met | `make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small PARAMS="..."` (see Layout) |
| Register block, 64 queues, synthesis step of the flow | 122,439 cells | none | `make pnr UNIT=vb_csr PNR_STAGE=synth VERILOG_TOP_PARAMS="NUM_QUEUES 64"` |
| Small whole build as gates in Icarus, from X through reset | 26 control outputs known in the 64 cycles after reset | every control output known | `make gls` |
| Layouts of vb_sm4_round, vb_sm4_iter and vb_err, both corners | no negative slack, DRC 0, no unrouted net (table under Layout) | no violation | `make pnr UNIT=...`, `make pnr-report` |
| Key store proof, 4 slots: no slot written while a job or a tweak request references it, key material only for the slot's owner | unbounded (abc pdr), passes | | `make formal` |
| Ownership proof, round-key cache and pipe, 2, 4 and 8 entries, with cache fills and tweak key reads for the slot's owner | k-induction at depth 3, passes | | `make formal` |
| Order proof, mode unit, 2 queues, ECB, CBC and CTR: every block leaves once and in order | undecided, listed as a known issue | | `make formal` |
| Scheduler invariants, 3 queues in 2 tenants: grants, pins, credits and holds | k-induction at depth 4, passes | | `make formal` |
| Scheduler service proof, same harness: queue 0 waits at most 24 cycles | bounded, 80 cycles from reset (abc bmc3), passes; not decided unbounded | | `make formal` |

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
| vb_err | 6,956 | +767.2 | +21.7 | +943.4 | +47.7 | 0 | 0 | 43 min | pass |
| vb_csr, 8 queues | 26,667 | | | | | | | | in detailed routing when the figures were taken |

Slacks are in ps and cells are the count after synthesis. The flow time is
the sum of the stage times on a machine shared with other jobs (load average
above 20 on 8 cores), with `NUM_CORES=4`.

Only part of `make pnr` has been run. The units are taken one at a time,
smallest expected first. vb_sm4_round, vb_sm4_iter and vb_err completed and
pass, and vb_csr (8 queues) was in detailed routing when these figures were
taken. vb_keycache (4 cache entries), vb_ghash and vb_keystore are queued
behind it and had not started. The layouts were run on the tree before the
inline port and the key, write engine and register block changes were merged,
except vb_err, which has its reduced ports. vb_dma, vb_sched, vb_desc and the six parts of vb_mode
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
| The isolation latency target is missed at most seeds, and the write engine change may have raised the figures (tb_measure_isolation_ecb, tb_measure_isolation_gcm, tb_measure_isolation_gcm_xts) | After the change to slot matching, the pipelined take and the write tag limit, seeds 1, 8 and 11 give 1,830, 2,037 and 1,104 cycles for the ECB job and 1,763, 1,733 and 2,023 for the CTR job, against 1,700, 1,147 and 1,767 and 1,409, 1,596 and 1,266 on the tree before it. The change adds flops that draw from the shared random stream, so three seeds do not tell a slower write path from a shifted stream. The GCM cases were not run after the change. |
| The isolation latency target is missed at most seeds (before the write engine change) | With 63 queues of ECB and CTR the 64-byte ECB job from an idle queue takes 1,700 cycles and the GCM job 1,757 at seed 1, against 1,500. Before the inline port was merged the same seed gave 1,498 and 1,266. The port does not slow host jobs: at time zero every RAM model draws its random contents from the random stream the testbench also uses for bus delays, memory stalls and read return order, and the RAMs the port adds shift every later draw. The base design with 1,596 extra draws at time zero gives the merged figures to the cycle. Over 14 seeds the ECB job misses 1,500 cycles at 11 seeds with the port and 12 without it (1,142 to 2,691 cycles with the port), so the earlier pass was a low draw. The RAM contents should get their own random source and the target should be judged over several seeds. |
| The fairness target is missed (tb_measure_fair, tb_measure_fair_w8) | The tenant of 16-byte jobs gets 64.9% less than its share over the span at weight 1 and 98.5% less at weight 8. The job table is filled by the rings of 4 KiB jobs, so the 16-byte queues fetch about one descriptor at a time. A change that bounds each queue's fetched work in bytes (8 KiB), gives queues with few entries the next free entry, raises the control read tags to 32 and replaces the early turn by an express grant for an idle queue was designed and reviewed, and passes the scheduler, descriptor and register block unit tests, but had not run at the top level, so it is not in this tree. |
| The inline port's share is missed (tb_measure_inline_fair) | The port at weight 4 beside four backlogged tenants weighted 1, 2, 4 and 8 gets 78.4% less than its share over the span. Every sector and job matches the model. A sector's output waits for all its parts, and consecutive 4 KiB sectors overlap only partly (10.7 bytes per cycle alone). |
| A tenant with slow destination SGL tables slows the others (tb_measure_slow_sgl) | The destination mapper in vb_desc serves one request at a time, so a request waiting 5 us for an SGL read holds the write engine for every queue. The other tenants lost 87.6% of their throughput before the write engine change and this case has not been run since. The write engine side of the non-blocking interface is built (segments matched by output slot, a take that follows `o_dst_queue_ready`, one request per queue), and vb_dma_dst_order fits the present mapper to it. The non-blocking mapper is not built. |
| lint and elab report the output slot of the destination segments in vb_desc | The mapper in vb_desc does not drive the `slot` field that `dst_seg_t` gained with the non-blocking interface. Verilator reports the undriven bits of its segment register and elab finds them tied to X in the vb_desc and vb_top jobs. vb_dma_dst_order replaces the field, so simulation is not affected. |
| A tenant with slow write responses slows the others (tb_measure_slow_write) | A tenant holding 32 of the 64 write tags gets no new record taken, which took the others' loss from 15.6% to 11.48% of throughput and their latency rise from 24.0% to 10.76%, against 10% and 20%. The slow tenant's records already taken still hold tags past the limit. |
| The scheduler and the dispatcher miss the clock in the whole builds | In the whole small build a path from a per-tenant count of vb_sched_count through the cap check and both picks fails by 348.8 ps (641.0 ps in the default build), and a path from the chunk lookup of vb_mode_chunks into vb_mode_dispatch by 74.6 ps. The proposed fixes (registered room flags computed from the next counts, a registered next chunk entry) are not made. These builds predate the inline port and the write engine change. |
| No test resets a tenant while many of its records wait in the write engine's take, and the take's shares are not measured | tb_treset and tb_measure_treset run with the reset discard of the take, but neither queues many records of the tenant behind saturated writes, and no test compares the bytes taken per tenant with the weights. |
| The ownership property does not include the inline port's slots | The formal and SVA ownership checks cover the round-key cache, the pipes, cache fills and tweak key reads. Inline sectors pin and read keys for the tenant latched at their first beat, which the inline unit test and tb_inline_free check, but the ownership harness does not drive inline chunks. |
| The order proof is undecided and the service bound is proved to a depth only | The order proof (vb_mode, 2 queues, ECB, CBC and CTR chunks) fails its induction step at depth 1 and at depth 3, because the harness invariants still admit states that no run from reset reaches. It is listed as `formal:order/order` in `dv/known_issues.txt`, so `make formal` reports it as KNOWN. Even when closed it leaves out GCM, XTS and inline chunks, block data, queue discard and sizes above 2 queues. The service bound of 24 cycles is proved for the first 80 cycles after reset only: k-induction at depth 27 fails its step and abc pdr did not decide within 50 minutes. The order property and the service bound have no concurrent twin in the top-level builds. |
| Ten covergroup bins are missed | No case sends CBC or XTS jobs with lengths the mode rejects, an XTS job of one block or of zero length, a GCM job of exactly one chunk, or jobs of an unknown mode of most length classes. Each bin is listed as `cover:` in `dv/known_issues.txt`, so `make coverage` reports it and does not fail on it. |
| Mutant M032 survives and is waived | It sets `last_write_valid_r` of vb_ghash in the first cycle after reset only, when the beat valid is still low, so the value is never written, compared or sent. No proof was written. |
| The CI time targets are missed | lint and elab take about 4 minutes, the tests with coverage points 41 minutes and all five CI targets about an hour on 8 cores, against 10 and 30 minutes. The three top-level builds dominate, and the fairness and slow-tenant measurements each simulate for many minutes. No test was shortened. |
| make pnr is only partly run | vb_sm4_round, vb_sm4_iter and vb_err pass. vb_csr at 8 queues was in the flow at the time of writing. vb_keycache, vb_ghash, vb_keystore, vb_dma, vb_sched, vb_desc, the parts of vb_mode, the inline unit and the small whole build have not been run. The Verilator gate-level test of the small build did not finish its build. |
| The `measure` throughput figures vary between runs | They are from seed 1 and move with any change of the scheduler or the write engine. |
