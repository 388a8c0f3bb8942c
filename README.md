# Vaalbara-ICE

Vaalbara-ICE is a multi-tenant SM4 inline crypto engine for a storage and
network DPU. Host software posts descriptors on up to 64 submission rings in
host memory. The engine fetches them over a 256-bit AXI4 master, schedules the
work of 16 tenants by two-level deficit weighted round robin with per-tenant
caps, runs the blocks through two 32-round SM4 pipelines and writes the results
and in-order completions back to host memory. An AXI4-Stream port encrypts
storage sectors inline with SM4-XTS. Keys enter only through a separate key
port and are never readable.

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
                                                          ▲   │ pipe 0 parts
                                                          │   ▼
                                     AXI4-Stream in ══► vb_inline ══► AXI4-Stream out
                                                  (a client of vb_sched)
```

The documents in `doc/` are the reference for the block.

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, completions, errors, resets and ordering, the specification that the model and the tests are written from |
| `doc/architecture.rst` | units, internal interfaces and budgets |
| `doc/design_review.rst` | failing cases found in review, their fixes and the tests that cover them |
| `doc/verification.rst` | reference model, testbenches, test plan, proofs, mutants and coverage |
| `doc/implementation.rst` | synthesis, layout and gate-level checks with their results |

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
| `doc/` | specification, microarchitecture, design review, verification, implementation |
| `syn/` | synthesis, layout and gate-level scripts for ASAP7 |

## Build and test

CI runs these targets from the repository root:

```
make lint
make elab
make coverage
make formal
make mutants
```

| Target | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, each waiver with its reason |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make test` | every unit and top-level testbench in Verilator and the model tests in pytest, in `JOBS` parallel slots (all cores by default) |
| `make coverage` | the tests of `make test` built with coverage points, then the merged line, branch and cover point report |
| `make formal` | the SymbiYosys proofs in the `JOBS` slots, longest first, each with its method and depth |
| `make mutants` | every row of `dv/mutants.tsv` applied to its own copy of the tree and run against its test |
| `make test TESTS="name_s1 ..."` | the named tests only (`make list-tests` lists them) |
| `make sweep` | further seeds, the two longest stress runs and every isolation case at seeds 1 to 8, outside CI (`doc/verification.rst`, Tests outside CI) |
| `make synth UNIT=<module>` | synthesis and slow-corner timing of one module |
| `make pnr`, `make pnr UNIT=<module>` | OpenROAD layout unit by unit and of the small whole build, outside CI |
| `make gls` | gate-level checks of the small whole build, outside CI |

`make test` ends with a line `test: N passed, N failed`, the CPU time of the
builds and runs and the longest chain of one build and one run. The compilers
of all builds and the simulations share the `JOBS` slots, and the tests start
longest first by the times of the last run in the same build folder. Unit
models are compiled at `-O0`, and the top-level models and the unit models
with long runs at `-O1` (`TEST_CXX_OPT`, `TEST_CXX_OPT_LONG` and
`LONG_RUN_BUILDS` in the Makefile, measured in `doc/verification.rst`, Test
builds and schedule). A test
listed in `dv/known_issues.txt` is run and reported but does not fail the
target. `make coverage` fails on a failing test as `make test` does, so CI runs
the tests only in the coverage build. A proof that does not pass fails `make
formal` unless it is listed as `formal:<folder>/<name>` in
`dv/known_issues.txt`, and a listed proof is reported as KNOWN, never as
passed.

`.ci/run` installs what is missing on a clean machine and runs the five CI
targets, each to its end even when one before it failed. The five share a time
budget of 110 minutes (`CI_BUDGET_MINUTES`). A target still running when it
is spent is stopped and fails, and the targets after it fail without running.

## Measured results

Figures at 533 MHz, from seed 1 unless a seed is named. The top-level figures
come from the testbench memory and the events defined in
`doc/verification.rst`, and the synthesis and layout figures are detailed in
`doc/implementation.rst`. Each row names the target that measured it. "CI run"
is the test run of `make coverage` in the last `.ci/run` on the current RTL.

| Result | Figure | Requirement | Measured by |
|---|---|---|---|
| SM4-XTS, 16 queues, 4 KiB sectors, 500 ns reads, 4 MiB | 120.2 Gb/s | 100 Gb/s | CI run, tb_measure_xts16 |
| ECB, 16 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 129.8 Gb/s | none | CI run, tb_measure_ecb16 |
| CBC encryption, 16 tenants of two queues of 4 KiB jobs, 500 ns reads, 1 MiB | 60.5 Gb/s | none | CI run, tb_measure_cbc32 |
| Inline port alone, 4 KiB sectors, no output backpressure | 11.29 bytes per cycle (70.6% of pipe 0), 48.1 Gb/s | none | CI run, tb_measure_inline |
| Payload read bandwidth, 500 ns reads, 16 reads per pipe | 27.8 bytes per cycle | 23.5 bytes per cycle for 100 Gb/s | `make test`, dma_p2_bw_read_s1 |
| Payload write bandwidth, 500 ns writes, 64 write tags | 0.966 beats per cycle (30.9 bytes per cycle) | 23.5 bytes per cycle for 100 Gb/s | `make test`, dma_p2_bw_write_s1 |
| XTS pipe occupancy, 16 streams of 4 KiB sectors on one pipe | 100.0% | none | `make test`, mode_xts_load_16_s1 |
| CBC encryption pipe occupancy, 32 and 48 streams on one pipe | 91.3% and 99.1% | none | `make test`, mode_cbc_load_32_s1, mode_cbc_load_48_s1 |
| GCM encryption pipe occupancy, 32 streams of 2 KiB jobs on one pipe | 97.5% payload blocks | none | `make test`, mode_gcm_load_s1 |
| Tenant reset, min build | 339 cycles | 3,000 cycles | CI run, tb_treset_min |
| Tenant reset, 32 queues of 16 tenants busy, 500 ns reads and writes | 359 cycles, other tenants' output unchanged | 3,000 cycles | CI run, tb_measure_treset |
| Tenant reset, 64 queues of 16 tenants busy, W stalled in 30% of the cycles, writes answered after 250 cycles | 366 cycles, other tenants' output unchanged, the same with the tenant's queue written in the first cycle after the reset | 3,000 cycles | CI run, tb_treset_writes, tb_treset_writes_access |
| The same with 500 ns writes and no W stall | 940 cycles, other tenants' output unchanged | 3,000 cycles | CI run, tb_treset_writes_500ns |
| Tenant reset requested 3,000 to 4,000 cycles into traffic of 16 queues of 8 tenants, W stalled, first host access right after the reset | 488 cycles, other tenants' output unchanged | 3,000 cycles | CI run, tb_treset_stages |
| Tenant reset of a tenant whose 4-entry completion ring is full with five done jobs waiting, beside a tenant of 40 jobs, default and min builds, seeds 1 to 3 | 26 to 31 cycles, the other tenant's output unchanged | 3,000 cycles | CI run, tb_treset_cq_full, _min |
| Bytes per tenant over the span, weights 1:2:4:8, 16-byte jobs at weight 1, two queues per tenant | weight 1 -32.1% (-34.9% to -27.0% in the windows), weight 2 +14.6%, weight 4 +14.6%, weight 8 -6.9%, missed | within 5% of the share in every 256 KiB window | CI run, tb_measure_fair |
| The same with every ring filled to capacity, reads after 267 cycles and writes after 20, seeds 1 to 8 | two queues per tenant: weight 1 -21.5% to -33.8% over the span (-15.0% to -44.8% in the windows), weight 2 +2.1% to +3.2%, weight 4 +1.6% to +3.2%, weight 8 +1.3% to +2.2%, the three up to 8.4% off in a window; one queue per tenant: weight 1 -57.3% to -58.2%, weight 2 +34.2% to +35.8%, weight 4 +32.4% to +33.3%, weight 8 -17.9% to -18.1%; one queue per tenant with one pipe and 4 queues: -29.9% to -34.8%, +26.5% to +30.5%, +26.2% to +30.4%, -16.0% to -18.5%, missed | within 5% in every window | CI run (seed 1) and `make sweep` (seeds 2 to 8), tb_measure_fair_full_two_queues, _one_queue, _one_queue_min |
| The same with the 16-byte jobs at weight 8 | weight 8 -89.5%, weight 1 +197.6%, weight 2 +174.6%, weight 4 +42.2%, missed | within 5% in every window | CI run, tb_measure_fair_w8 |
| The same weights with one queue per tenant, 16-byte jobs at weight 1, reads after 267 cycles | default build: weight 1 -57.6%, weight 2 +39.1%, weight 4 +30.6%, weight 8 -17.9%; one pipe and 4 queues: -28.8%, +26.7%, +25.1%, -15.6%, missed | within 5% in every window | CI run, tb_measure_fair_one_queue, _min |
| Bytes written per tenant, weights 1:2:4:8, 4 KiB jobs, W stalled in 30% of the cycles | 30,374 windows, weight 8 -35.2% over the span (-37.6% to -31.7% in the windows), weight 1 +51.1%, weight 2 +44.2%, weight 4 +35.6%, missed | within 5% in every window | CI run, tb_measure_fair_writes |
| Inline port at weight 4 beside four tenants weighted 1, 2, 4 and 8 | port -38.1% over the span and -46.8% to -33.2% in the windows, weight 1 +58.4%, weight 2 +54.7%, weight 4 +48.8%, weight 8 -26.3%, missed | within 5% in every window | CI run, tb_measure_inline_fair |
| 64-byte GCM encryption from an idle queue, 63 queues of ECB and CTR | 1,017 cycles at seed 1, 1,020 at seed 4 | 1,500 cycles | CI run, tb_measure_isolation_gcm |
| The same beside 63 queues of XTS, of GCM and of CBC encryption | XTS 1,017 and 1,020 (seeds 1 and 4), GCM 1,040 and 1,028 (seeds 1 and 6), CBC 998 and 1,019 (seeds 1 and 2) | 1,500 cycles | CI run, tb_measure_isolation_gcm_xts, _gcm_gcm, _gcm_cbc |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of ECB and CTR | 1,001 and 1,007 cycles at seed 1, 994 and 1,023 at seed 4 | 1,500 cycles (for GCM) | CI run, tb_measure_isolation_ecb |
| The same beside 63 queues of CBC encryption | 1,004 and 1,011 cycles at seed 1, 960 and 1,073 at seed 2 | 1,500 cycles (for GCM) | CI run, tb_measure_isolation_cbc |
| The same beside 63 queues of 16 tenants kept full of 256-byte ECB and CTR jobs, writes answered after 267 cycles, after 100 cycles, and with 4 KiB jobs | 1,036, 1,022 and 1,026 cycles | 1,500 cycles | CI run, tb_measure_isolation_full_256, _full_256_w100, _full_4k |
| 64-byte GCM encryption from an idle queue beside 63 full queues, eight samples a run at seeds 1 and 2: rung 66 to 400 cycles after the queue's last completion (256-byte busy jobs, writes after 267 cycles; 1 KiB jobs, writes after 100), the first of two jobs of one doorbell, a source 14 bytes before a 4 KiB boundary (1 KiB jobs, writes after 100; 4 KiB jobs, writes after 267) | worst 1,081, 947, 1,197, 1,011 and 1,128 cycles | 1,500 cycles | CI run, tb_measure_isolation_gap_256, _gap_1k_w100, _pair_256, _page_1k_w100, _page_4k |
| The gap case with 1 KiB busy jobs and writes after 100 cycles, every tenant at weight 8 and at weight 32, eight samples a run at seeds 1 and 2 | weight 8: worst 984 and 971 cycles, weight 32: worst 966 and 978 cycles | 1,500 cycles | CI run, tb_measure_isolation_gap_1k_w100_weight8, _weight32 |
| 64-byte ECB job, then 64-byte CTR job, idle engine | 926 and 926 cycles | none | CI run, tb_measure_latency_idle |
| Six tenants beside a tenant whose destination SGL tables answer after 5 us | throughput +19.5%, mean completion latency -5.6% | -10% and +20% | CI run, tb_measure_slow_sgl |
| Six tenants beside a tenant whose writes are answered after 5 us | throughput +11.0%, mean completion latency -3.6% | -10% and +20% | CI run, tb_measure_slow_write |
| Jobs a tenant of 1 KiB CTR jobs completes in 6,000 cycles beside a tenant whose writes are answered after 5 us into 16 to 48-byte destination elements, against alone | 122 of 122 (100.0%) | at least 50%, the case's limit for no tenant slowing another past its share | CI run, tb_measure_slow_write_sgl |
| The same beside two, three and five such tenants, and five with CAP_BUF_BYTES of 2,048, seeds 1 and 2 | 63 and 68 jobs (share 40), 58 and 26 (share 30, missed at seed 2), 18 and 18 (share 20, missed), 119 and 76 (share 20) | the tenant's share of its jobs alone | CI run, tb_measure_slow_write_sgl_k2, _k3, _k5, _k5_buf2k |
| RTL lines and branch arms hit, 413 of 417 tests with coverage data | 99.7% of lines, 99.7% of branch arms | 90% each | CI run |
| Covergroup bins hit | 179 of 179 | every bin | CI run |
| Proofs | keystore (abc pdr, unbounded), ownership at 2, 4 and 8 cache entries (k-induction, depth 3), sched_safety (k-induction, depth 4), sched (bmc, 60 cycles), sched_share (bmc, 40 cycles), order_jobs over whole jobs of all five modes (bmc, 20 steps), order_jobs_output (bmc, 23 steps) and order_jobs_cover pass; the induction of order fails in its step and sched_bound is undecided, both listed | every proof passes | `make formal` in `.ci/run` |
| Mutants, 39 rows | 36 killed by their tests, M006, M015 and M032 proved equivalent | every row killed or proved | `make mutants` on the present tree, outside `.ci/run` |
| CI times on 8 cores | lint 47 s, elab 1 min 8 s, coverage 33 min 38 s, formal 3 min 1 s, mutants 4 min 26 s, 43 min 2 s in all, 203 CPU minutes, beside two layout runs; coverage failed on tb_measure_slow_write_sgl_k5, which is listed since | lint, elab and test in 10 min, all six in 30 min | `.ci/run` |
| CI times on 2 cores (`taskset -c 0,1`), on an earlier tree with fewer test runs, not measured on this one | lint 1 min 15 s, elab 1 min 17 s, coverage 43 min 12 s, formal 3 min 36 s, mutants 9 min 38 s, 59 min 1 s in all, 116 CPU minutes | 110 minutes, about 180 CPU minutes | `.ci/run` |
| SM4 pipe, slow corner | +447 ps, 46,916 cells | 1,875 ps | `make synth UNIT=vb_sm4_pipe` |
| Scheduler, dispatcher and descriptor engine alone at the default size, hierarchy kept | vb_sched +147.6 ps (91,958 cells), vb_mode_dispatch +179.3 ps, vb_desc +146.0 ps (fetch +158.7, control reads +543.7, destination mapper +322.0, cutter +554.4, completion writer +89.2) | 1,875 ps | `make synth UNIT=<unit> HIERARCHY=1` |
| Data mover, key cache, register block, inline port, key store and error log alone at the default size, hierarchy kept | vb_dma +188.7 ps (215,752 cells, its take alone +279.3 ps), vb_keycache +288.0 ps, vb_csr +363.8 ps, vb_inline +488.0 ps, vb_keystore +704.7 ps, vb_err +1,043.4 ps | 1,875 ps | `make synth UNIT=<unit> HIERARCHY=1` (vb_csr with `PARAMS="NUM_QUEUES=64"`) |
| Default whole build, hierarchy kept | 1,644,367 cells, -264.2 ps on 2,769 endpoints (vb_mode of pipe 0 -264.2, vb_keycache -193.9, vb_dma -166.6, vb_sched -66.0), missed | 1,875 ps | `make synth UNIT=vb_top HIERARCHY=1` |
| Small whole build, hierarchy kept | 700,266 cells, -16.8 ps on 40 of 110,660 endpoints (all in the dispatcher), missed | 1,875 ps | `make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small PARAMS=...` |
| Layout with the present constraints of vb_sm4_round, vb_dma_axi_wr, vb_dma_wr_data, vb_desc_ctrl_rd, vb_keystore at 64 slots, vb_dma_land_buf, vb_desc_store, vb_desc_admit, vb_dma_rd, vb_err, vb_desc_fetch, vb_desc_offer, vb_mode_post, vb_mode_dispatch and vb_sched at 8 queues and one pipe on their present RTL (assertions aside), and of vb_desc_cmpl on earlier RTL | no negative slack at either corner, no DRC violation, no unrouted net | no violation | `make pnr UNIT=...`, `make pnr-report` |
| Layout of vb_dma_wr_take at one pipe, present RTL | 50,214 cells, -200.5 ps setup at the slow corner on the path from `i_rst_n` through its picks, hold met at both corners, DRC 0, missed | no violation | `make pnr UNIT=vb_dma_wr_take`, `make pnr-report` |
| Small whole build as gates | `smoke_regs_small` passes in Verilator, all 26 control outputs known after reset from X and from random starts (seeds 1 to 8), 1,010 reset bits of the take proved | every control output known | `make gls` |

Not measured on the current RTL: the synthesis of the default whole build,
the gate-level checks, the layout of every unit and part other than the
fifteen named above as on their present RTL and vb_dma_wr_take, and the seeds of `make sweep` other than those of the share cases. The
synthesis rows of vb_sched, vb_csr, vb_err, vb_dma, vb_desc as a whole and
the dispatcher and completion writer, the whole-build rows and the
gate-level row are of earlier trees, and `doc/implementation.rst` says what
has changed since. The layouts made with the former constraints are listed
there apart.

## Known issues

Each line is explained in `dv/known_issues.txt`, `doc/verification.rst` or
`doc/implementation.rst`.

| Issue | Listed as |
|---|---|
| The tenants' bytes miss their weighted shares at weights 1:2:4:8. With two queues per tenant the tenant of 16-byte jobs at weight 1 gets 21.5% to 33.8% less than its share over seeds 1 to 8 (32.1% in tb_measure_fair), held by its job entries (64 per queue) and the payload read tags of its pipe, and with one queue per tenant 57.3% to 58.2% less in the default build and 28.8% to 34.8% less with one pipe, where the first grants bind the weight-8 tenant to the pipe of the weight-1 tenant. At weight 8 the 16-byte tenant gets 89.5% less, where its job cap and the limit of 12 descriptor reads sit below its need. | tb_measure_fair, tb_measure_fair_full_two_queues, tb_measure_fair_full_one_queue, _min, tb_measure_fair_one_queue, _min, tb_measure_fair_w8 |
| Beside five tenants whose writes are answered after 5 us into small destination elements, a tenant of weight 1 completes 18 jobs in 6,000 cycles at seeds 1 and 2 against a share of 20. The express rule of the scheduler causes it. Neither its budget period nor the forgiveness of an idle tenant's debt is the cause, and the other parts of the rule have not been tried apart. | tb_measure_slow_write_sgl_k5 |
| Payload writes are not shared by weight when they are the bottleneck. | tb_measure_fair_writes |
| The inline port gets 38.1% less than its share beside four weighted tenants, because each pipe serves its landed chunks round robin by stream. | tb_measure_inline_fair |
| Beside three tenants whose writes are answered after 5 us into small destination elements, a tenant of weight 1 completes 26 jobs in 6,000 cycles at seed 2 against a share of 30 (58 at seed 1), because the output slots above two per tenant go to whichever tenant claims first. | tb_measure_slow_write_sgl_k3 |
| A queue refused only by its pipe's room does not keep the pipe's next slot. | sched_q64_hold, sched_q8p1_hold |
| The order proof's induction step fails on a state not known to be reachable. The bounded proof of whole jobs in all five modes reaches 20 steps, which holds one whole job per queue but not two. | formal:order/order |
| The scheduler's unbounded wait proof is undecided within its time limit. | formal:sched/sched_bound |
| The default whole build misses the clock by 264.2 ps in two runs, on the path from the inline port through the chunk head lookup into the dispatcher of pipe 0, and by up to 193.9 ps in vb_keycache, vb_dma and vb_sched. Both runs are of an earlier tree. The small build misses it by 16.8 ps on the same path (present tree before the key store's admission lookup was written as one function). | `doc/implementation.rst` |
| One queue whose completion writes are answered slowly can hold seven of the eight completion write IDs, so the completions of other queues outside the express class wait for its responses. No test measures it. | `doc/design_review.rst`, C3 |
| `make pnr` with the present constraints has laid out seventeen units and parts. vb_dma_wr_take misses the clock by 200.5 ps at the slow corner on a path from the reset input, which its picks use as data. vb_desc_cmpl has changed since its run. The other units and parts and the small whole build have not been laid out with these constraints, and vb_keycache, vb_keystore at 1,024 slots and vb_inline on a 140 µm die were stopped under the former constraints. | `doc/implementation.rst` |
| The completion class per express job keeps busy queues out by their job count only. A tenant whose queues each drain between jobs can take an express completion run at every other claim, within the scheduler's express budget of 256 bytes of job starts per tenant and budget period. No test measures it. | `doc/design_review.rst`, E1 |
| The scheduler's proofs run with the room hold of the rounds equal to the round hold (8 cycles), not with its 32 cycles. | `doc/verification.rst` |
| The default build is at 120.2 Gb/s of SM4-XTS with 16 queues, above the 100 Gb/s target, against 133.3 Gb/s before the room hold of the rounds, which keeps rounds open while a pipe's pools are full. | `doc/architecture.rst` |
| Caps left at their reset values keep a quarter of each pool from any one tenant. Software writes 0 to a cap to lift it. | `doc/interface.rst` |