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
| Inline AXI4-Stream storage port | not built, held idle |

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
| `syn/` | synthesis and layout scripts for ASAP7 |

## Build and test

The checks run in CI are run from the repository root with:

```
make lint
make elab
make test
```

`make test` builds and runs every unit and top-level testbench with Verilator
and the Python model tests with pytest, in parallel on all cores (set `JOBS=n`
to change this). It ends with a line `test: N passed, N failed`. Tests listed
in `dv/known_issues.txt` are run and reported but do not fail the target.
`.ci/run` installs what is missing on a clean machine and runs the same three
targets.

`make formal` runs the SymbiYosys proofs, `make mutants` the deliberate test
bugs of `dv/mutants.tsv` (`make mutants-prove` only the proofs in `dv/mutants`
for the rows no test can catch), `make synth UNIT=<module>` synthesizes one module at
the ASAP7 slow corner, and `make pnr` runs the OpenROAD flow unit by unit and
on the small whole build (8 queues, 64 key slots, one pipe), as described
under Layout.

## Measured results

Figures at 533 MHz. Each row names the target that measured it.

| Result | Figure | Requirement | Measured by |
|---|---|---|---|
| ECB, 16 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 109.8 to 119.1 Gb/s | none | `make test` (tb_measure_ecb16) |
| CBC encryption, 32 queues of 4 KiB jobs, 500 ns reads, 1 MiB | 47.5 to 48.8 Gb/s | none | `make test` (tb_measure_cbc32) |
| CBC encryption pipe occupancy, 32 and 48 streams on one pipe | 91.3% and 99.0% | none | `make test` (mode_cbc_load_32, mode_cbc_load_48) |
| Payload read bandwidth, 500 ns reads, 16 reads per pipe | 27.8 bytes per cycle | 23.5 for 100 Gb/s | `make test` (dma_p2_bw_read_s1) |
| Tenant reset duration, min build | 437 cycles | 3,000 cycles | `make test` (tb_treset_min) |
| Tenant reset duration, default build, 32 queues of all 16 tenants busy, 500 ns reads and writes | 448 cycles, other tenants' output unchanged | 3,000 cycles | `make test` (tb_measure_treset) |
| SM4-XTS, 16 queues, 4 KiB sectors, 500 ns reads, 4 MiB | 120.8 Gb/s | 100 Gb/s | `make test` (tb_measure_xts16) |
| Bytes per tenant over every 256 KiB window, weights 1:2:4:8, 16-byte jobs at weight 1, 500 ns reads and writes | worst windows: weight 1 -88.2% (2.4% of the bytes against 6.7%), weight 2 +19.4%, weight 4 +15.5%, weight 8 +7.8%, missed | within 5% of the share | `make test` (tb_measure_fair) |
| 64-byte GCM encryption from an idle queue, 63 queues of ECB and CTR, 500 ns reads and writes | 1,554 cycles, missed | 1,500 cycles | `make test` (tb_measure_isolation_gcm) |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of ECB and CTR, 500 ns reads and writes | 1,498 and 1,059 cycles | 1,500 cycles (for GCM) | `make test` (tb_measure_isolation_ecb) |
| 64-byte ECB job, then 64-byte CTR job, from an idle queue, 63 queues of CBC encryption, 500 ns reads and writes | 1,183 and 1,071 cycles | 1,500 cycles (for GCM) | `make test` (tb_measure_isolation_cbc) |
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
| Key store proof, 4 slots: no slot written while a job references it | unbounded (abc pdr), passes | | `make formal` |
| Ownership proof, round-key cache and pipe, 2, 4 and 8 entries | k-induction at depth 3, passes | | `make formal` |
| Order proof, mode unit, 2 queues: every block leaves once and in order | undecided, k-induction at depth 1 fails, counts as a failure | | `make formal` |
| Scheduler invariants, 3 queues in 2 tenants: grants, pins, credits and holds | k-induction at depth 4, passed before the express rule, not rerun since (see Known issues) | | `make formal` |
| Scheduler service proof, same harness: queue 0 waits at most 24 cycles, now 36 | bounded, 80 cycles from reset (abc bmc3), passed at 24 before the express rule, not rerun since | | `make formal` |
| `make formal`, all seven proofs | 6 pass and the order proof fails, 12 min 45 s wall time with JOBS=2 on a shared machine | | `make formal` |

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
94 ps, and every output has the same two output delays. The flow repairs setup at the slow
corner (WC) and hold at both the slow and the fast corner (BC). After routing,
`syn/pnr/corners.tcl` writes the worst setup and hold slack of each corner to
`reports/asap7/<module>/base/6_corners.rpt`.

A unit of up to 40,000 cells is laid out whole at its default size. The larger
units are laid out at a reduced size or by their parts. The default-size counts
of vb_keycache, vb_mode and vb_sm4_pipe are from `make synth`, and the others
from the synthesis step of `make pnr`.

| Unit | Cells at the default size | Laid out as |
|---|---|---|
| vb_csr | 143,515 | NUM_QUEUES 8, 28,929 cells |
| vb_keycache | 98,381 | CACHE_ENTRIES 4, 31,362 cells |
| vb_mode | 138,336 with the GCM stage and before the tweak unit, and 57,301 at 16 queues and 4 cache entries before either was added | its parts vb_mode_pre, vb_mode_dispatch, vb_mode_chunks, vb_mode_post, vb_mode_tweak and vb_mode_gcm |
| vb_sm4_pipe | 46,916 | its round stage vb_sm4_round, of which the pipe holds 32 |
| vb_top, small build | not measured | NUM_QUEUES 8, NUM_KEY_SLOTS 64, NUM_PIPES 1, NUM_JOBS 64, CACHE_ENTRIES 4 |

The parts of vb_mode are not measured. vb_mode_gcm holds a GHASH unit
(39,395 cells) and may itself need a smaller size. vb_sched, vb_desc, vb_dma,
vb_keystore and vb_sm4_iter are not measured either, so whether they fit in
40,000 cells at their default sizes is open.

The per-queue buses give several units far more pins than their logic needs
room for. vb_err has 12,126 pins, of which 734 are connected to logic. These
units have a fixed die in which every pin finds a slot two tracks apart on M4
or M5, and the other units take their die from 40% utilization.

| Unit | Pins | Die |
|---|---|---|
| vb_err | 12,126 | 320 by 320 µm |
| vb_csr at 8 queues | 2,895 | 120 by 120 µm |
| vb_sched | 14,247 | 400 by 400 µm |
| vb_desc | 17,745 | 490 by 490 µm |

Unloaded inputs are left without input delays because they have no path, and
because OpenSTA keeps a separate tag for the delay of every input port and finds
them all in one hash bucket. On the vb_err netlist from
`make pnr UNIT=vb_err PNR_STAGE=synth`, OpenSTA took 349 s for one timing update
with delays on all 11,919 inputs and 4 s with delays on the 526 loaded ones,
with the same worst slack.

No unit has been laid out to the end of the flow yet, so no slack, DRC or
run-time figure is claimed. Layouts of vb_err and of vb_csr at 8 queues have
been started. The other units have only been synthesized, where a count is
given above, and the small whole build has not been run.

## Known issues

| Issue | Reason |
|---|---|
| The inline storage port is not built | `o_in_tready` and `o_out_tvalid` are held low. |
| The fairness target is missed (tb_measure_fair) | Figures of the tree before the fetch limits: the tenant of 16-byte jobs gets 2.4% of the bytes against a share of 6.7%, and between 88.2% and 45.7% below its share in every 256 KiB window. The three tenants of 4 KiB jobs take the rest and reach 19.4%, 15.5% and 7.8% above their shares. A trace showed that the rings of 4 KiB jobs held 90 to 180 job entries, so no shared entry was free and the two queues of 16-byte jobs fetched one descriptor at a time. Work fetched ahead is now bounded at 8 KiB per queue, released entries go first to queues holding fewer than four, there are 24 shared control read tags and the tenant caps reset to three quarters of their pools (`doc/architecture.rst`, Descriptor engine). The case has not been rerun since, and the write path change that the figure also depends on is not in this tree. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| The isolation latency of GCM is missed under ECB and CTR load (tb_measure_isolation_gcm) | Figure of the tree before the express rule: a 64-byte GCM encryption takes 1,554 cycles from doorbell to completion while 63 queues run 4 KiB ECB and CTR jobs, against 1,500. A trace of the GCM job before the control read tags were raised to sixteen showed about 200 cycles from offer to grant in the DWRR round, about 400 cycles from the payload read to the output slot handover, and about 230 cycles behind other queues' output slots in the write engine, against 913 cycles for the whole job on an idle engine. The express rule now serves an idle queue's job ahead of the round, which removes most of the 200 cycles; the 230 cycles in the write engine belong to the write path. The case has not been rerun since. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| tb_queues64_one_pipe fails its progress check | Sixty-four backlogged queues with equal work: when the watched queue has all six completions, queue 18 reads interrupt PENDING as 0. A trace sampled every 64 cycles showed queue 18 backlogged throughout and 1,800 bytes behind its three siblings, which paused between jobs and each time ranked above it as clients turning backlogged. That rank is removed. The case has not been rerun since, and the per-cycle trace of the pick that would confirm the mechanism was not completed. The check's threshold of five completions is the case's own; the bound it should check is given in `doc/interface.rst` (Scheduling), 3,520 bytes at these weights. The test stays in the suite and is listed in `dv/known_issues.txt`. |
| `make coverage` has not run to its end | It was run in parts on the tree before GCM was built and stopped with 132 of 179 tests done. The unit tests of csr, err, desc, dma, keystore and sm4 and the small-build test had not run, so the target fails on tests without data. Sixteen bins are missed: the GCM, XTS and invalid-mode crosses, CBC jobs of 1 to 15 bytes, AUTH_FAIL, reads of 9 or more beats (a read never exceeds 8 beats, so the bin should go) and the drop cover property of vb_err. `doc/verification.rst` lists the behaviour behind each missed line. The figures were not retaken after GCM was built. |
| The order proof is undecided and the service bound is proved to a depth only | `make formal` proves the key store property (abc pdr, unbounded), ownership at 2, 4 and 8 cache entries (k-induction, depth 3) and the scheduler's invariants (k-induction, depth 4), and proves the service bound of 24 cycles for the first 80 cycles after reset. The order proof (vb_mode, 2 queues, k-induction) fails because its induction step still starts from states that no run from reset reaches, so its invariant set is incomplete. The harness offers ECB, CBC and CTR chunks only, besides chunks of a rejected mode, and does not cover GCM and XTS. For the service bound abc pdr did not decide, and k-induction, which needs a depth above the bound, had not finished after 25 minutes. `make formal` is not part of CI yet. |
| `make mutants` is not part of CI | The 30 rows of `dv/mutants.tsv` (M001 to M031 without M019, whose line was rewritten by the GCM change) are drawn. 28 are killed by their tests and 2 are proved equivalent: M015 by eqy on vb_dma_free_list at the five parameter sets the data mover builds, and M006 by an sby miter of vb_keystore from reset (4 key slots, k-induction at depth 3). `make mutants-prove` runs both proofs. Each row rebuilds its target's testbenches in its own copy of the tree, 4 to 15 minutes a row on a shared machine, so the whole table takes about two hours on two cores and has not been run in one go. The rows were run in groups as they were drawn or moved (`make mutants IDS=...`). |
| No layout has completed | `make pnr` of vb_err with input delays on all its inputs was still in global placement after two hours, held up by the timing updates described under Layout, and was stopped. It was restarted with delays on the loaded inputs only. vb_csr at 8 queues was started with the earlier SDC, which differs from the current one in 10 unloaded inputs. The other units have not been run through the flow. |
| A tweak-key read can outlive its job | A tweak request already in flight when its job is dropped by an error or a tenant reset reads the key store a few cycles later. The tweak engines are not part of the free interlock, so if the slot were freed and loaded again inside that window the engine would encrypt with the new owner's tweak key. The result is discarded and never written. |
| Zero-length chunks land twice | The data mover reports a zero-length chunk as landed two cycles after the mode unit has already counted it. The landing slot cannot be reused inside that window today, but the margin is only a few cycles. |
| Destination mapping serves one request at a time | The specification (`doc/architecture.rst`, Destination mapping) parks a request that waits for a destination SGL read so that it holds up only its own queue. The mapper is not built that way yet: it takes one request at a time and answers in request order, so such a request holds up the write engine for every queue. The interface already carries the output slot in requests and segments and a ready bit per queue, which the mapper drives high for every queue but the one in progress. The write engine still matches segments to requests in order, which is correct only while the mapper answers in order. The next element is prefetched, so the wait is rare. |
| No top-level case has run since the fairness and express changes | The control read tags, fetch limits, cap reset values, express rule and destination interface were checked by the unit tests of the scheduler (legal, service, late, isolate), the descriptor engine (desc_smoke seed 1) and the register block (csr_q64, csr_q4), and by Verilator and slang lint and elaboration of the default top. The top-level build did not finish in the time available, so tb_measure_fair, tb_queues64_one_pipe, tb_measure_isolation_gcm, tb_measure_xts16 (which must stay at or above 100 Gb/s with the new cap reset values), tb_sgl, tb_sgl_small, tb_multi_queue, tb_caps, tb_treset, tb_abort and tb_errors are unverified on this tree. |
| The scheduler proofs were not rerun after the express rule | The express rule lets a deficit reach -768 bytes and keeps later chunks of an idle queue's job ahead of the round. The harness in `dv/formal/sched` still asserts a floor of -256 bytes, so its invariants must be updated before `make formal` can pass. The service bound constant was raised from 24 to 36 cycles for the express grants of two tenants, by estimate and not by proof. |
| Tenant caps limit one tenant at reset | CAP_READ_TAGS, CAP_BUF_BYTES, CAP_JOBS and CAP_CACHE reset to three quarters of their pools (48 tags, 43,008 bytes, 144 entries and 12 cache entries in the default build), so a tenant left at the reset values can hold at most those amounts. Software that wants one tenant to use a whole pool must write 0 to the cap. |
| Chunks retire in the order the write engine took them | A chunk with a slow B response delays the retirement of later chunks of other queues. |
| The `measure` throughput figures vary between runs | Both are from seed 1, taken with different revisions of the scheduler. |
