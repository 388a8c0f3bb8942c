Design review
=============

The plan was reviewed against the requirements before design, and again by a
second reading of the plan. Rows T1 to T4 come from a later review of the
fairness, isolation and destination mapping changes together with the write
path. Rows R16 and R17 come from a review of the inline port's output
space, the write engine's pipelined take and slot matching and the
scheduler's registered room flags, made after their RTL was written, which
found no fault in the inline port. A review of the rule that cuts no chunk
of a queue whose destination request is parked found no fault. Rows W1 and W2 come from a review of the
write flight budget of the take, made before its RTL. Rows P1 to P3 come from a review of the scheduler's
registered readiness stage, made before its RTL. Row F1 comes from a
counterexample of the scheduler's wait bound proof, traced against the
bound's derivation, and row F2 from a unit test that failed after the fix
of F1. Rows M1 to M3 come from a review of the dispatcher's pipelined
issue pick and of the claim order of discarded chunks, and rows D1 to D7
from a review of the data mover's rework of its pools (the take in
handover order, the write tag limits and the payload read flight bound),
each made before its RTL. Rows G1 and G2 come from a review of the
descriptor engine's registered fetch pick and destination mapper reads,
made before their RTL. Rows Q1 to Q5 come from a
review of the scheduler's request stage and of a waiter per pipe for the
room, made before their RTL, and rows S1 to S4 from a second review of the
waiter, also made before its RTL. Rows C1 to C7 come from a review of the
completion writer's express class and registered pick, and rows H1 to H4 from
a review of the hold of destination requests in the mapper, each made before
its RTL. Rows E1 to E4 and X1 to X3 come from a review of the express class
through every stage and of the shared reserve of payload write IDs, made
before their RTL and folded into it after. Rows O1 to O5 come from a review
of the claim holds of the dispatcher, the share of output slots and the
buffer cap of tenants with slow writes, made after their RTL was written.
Rows B1 to B3 come from a review of the express budget period and the debt
rule of the scheduler, made before its RTL was final, and rows V1 and V2 from
the same review of the waiter per pipe.
Each finding below was worked as
a concrete case and the plan was changed, except C3, which is recorded
without a fix, and the second case of E1. H2 was recorded without a
fix and is mended by the reserve of X1 to X3. The last column
names the test or run that covers the case, or says that none does yet.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A block straddles two chunks (small SGL elements, an unaligned source
       across a page, GCM AAD of 20 bytes). The first chunk keeps its landing
       slot until the next lands, and with a small read-tag cap every slot holds
       a straddler.
     - hang
     - A carry register of up to 15 bytes per stream. A chunk may end on any
       byte and its landing slot is freed when its last byte is used.
     - tb_sgl_small and tb_sgl_small_tags4 (elements of 1 to 15 and 100 bytes, read-tag caps 1 and 4), mode unit tests with chunks of 1 to 256 bytes, mode unit tests gcm and gcm_short (additional data of 1, 15, 17, 20 and more bytes in chunks of 1 to 24 bytes), tb_gcm (20 bytes of additional data over SGL elements of 1 to 15 bytes).
   * - R2
     - A tenant reset clears counters and pins while a read is outstanding,
       and the returning read releases a pin that another tenant now holds.
     - corruption
     - The reset never clears a counter or pin. Work is marked discard-only
       and released once by its owner. Underflow is asserted.
     - tb_treset and tb_treset_keys (reset with reads outstanding and pinned keys), vb_err unit test of every busy source, underflow assertions.
   * - R3
     - GCM with empty AAD and payload has no source bytes, so no chunk and no
       completion, and the queue stalls behind it.
     - hang
     - A job without source bytes gets one zero-length chunk that takes no
       read tag.
     - tb_zero_len for ECB, CBC and CTR, tb_gcm and the mode unit tests gcm and gcm_short for GCM.
   * - R4
     - GCM decryption with the tag in a late chunk writes an OK completion
       before the tag compare.
     - corruption
     - A job is done only when its last chunk has retired after the tag
       compare and every write is acknowledged.
     - tb_gcm (failed tags, expected tags over SGL elements of 1 to 15 bytes), mode unit tests gcm, gcm_short and gcm_mixed (wrong tags, expected tags split over chunks), with an assertion that the tag result is in before the tag slot hands the output slot over.
   * - R5
     - Pooled streams and pins renewed by every grant starve a tenant with two
       queues, the one-pipe 64-queue build, or a 17th key.
     - hang
     - Every queue owns its stream. A cache that cannot give an entry drains
       its least recently used candidate and reserves it for the waiting key.
     - tb_caps and tb_queues64_one_pipe, SM4 unit test draining with 17 keys, scheduler bounded-service proof.
   * - R6
     - Saturated queues take every job entry and an idle queue waits about
       11,000 cycles for one.
     - missed target
     - One reserved job entry per enabled queue and fetch priority for a queue
       with no job in the table.
     - tb_measure_isolation_gcm (1,554 cycles under ECB and CTR load, missed), tb_measure_isolation_ecb and tb_measure_isolation_cbc (met), together with R12.
   * - R7
     - Output slots reserved at grant are held about 340 cycles, capping
       throughput near 94 Gb/s.
     - missed target
     - An output slot is claimed when its chunk starts dispatch.
     - tb_measure_ecb16 (16 queues of 4 KiB, 500 ns reads).
   * - R8
     - A tenant turning backlogged joins the end of the round and the
       isolation job takes about 1,590 cycles.
     - missed target
     - A client turning backlogged is served after the current holder's
       quantum, once per round.
     - scheduler unit test scenarios late and isolate, tb_measure_isolation_ecb at the top level, which misses the target.
   * - R9
     - The 16-byte tenant writes one completion per job and gets 2.8% of the
       bytes against a 6.7% share.
     - missed target
     - Completions are coalesced up to 16 per write, a tenant stays backlogged
       while its ring holds work, two tweak engines per pipe.
     - scheduler unit test scenarios fair, fair4 and fair8, and tb_measure_fair at the top level, which misses the target with 2.4% of the bytes for the 16-byte tenant.
   * - R10
     - The plain SM4 round stage takes 1.7 to 2.1 ns at the slow corner.
     - missed target
     - Retimed round stage, round keys read two stages ahead, compact S-box.
     - make synth UNIT=vb_sm4_round and UNIT=vb_sm4_pipe at the slow corner.
   * - R11
     - Fixed sizes make the small build and the round-key cache too large to
       route.
     - missed target
     - Reduced CACHE_ENTRIES and NUM_JOBS in layout builds, compact S-boxes,
       Karatsuba GHASH, side words in RAM, clock-gated cache words.
     - make synth cell counts. make pnr of the reduced builds is not run yet.
   * - R12
     - Queues rung together all start with no job in the table, so the fetch
       priority of R6 does not separate them from an idle queue. Eight
       control read tags, each held about 430 cycles while payload reads fill
       the read data channel, fetch for one queue every 50 cycles or so. An
       idle queue rung 2,300 cycles after 63 others waited 1,200 to 1,650
       cycles for its first fetch, and the 64-byte GCM job took 3,059 cycles.
     - missed target
     - Sixteen control read tags (read IDs 64 to 79). Tags 1 to 7 stay
       shared, and tag 0 and tags 8 to 15 serve only fetches for queues with
       no job in the table. With all sixteen shared, the weight-8 tenant of
       tb_measure_fair fell to 72% below its share. Control writes keep eight
       tags.
     - tb_measure_isolation_gcm (1,554 cycles, missed) and tb_measure_isolation_ecb (ECB 1,498 and CTR 1,059 cycles, met) and tb_measure_isolation_cbc (ECB 1,183 and CTR 1,071 cycles, met), with ``make test``. tb_measure_fair keeps its figures within half a point.
   * - R13
     - A data write tag is held about 280 cycles from address to response at
       500 ns, so 32 tags carry about 29 bytes per cycle against the 32 bytes
       per cycle of two pipes. Handed-over output slots back up, and the
       64-byte GCM job waits about 230 cycles behind other queues' records.
     - missed target
     - 64 data write tags (write IDs 0 to 63). Every chunk with a read tag is
       reported landed once, at its last beat, and a zero-length chunk is
       never reported.
     - dma_p2_bw_write_s1 (0.968 beats per cycle at 500 ns), the landing
       assertions of vb_dma in every dma unit test, tb_measure_isolation_gcm
       (1,266 cycles before the inline port was added, 1,757 after it and
       1,404 after the fetch limits, the express rule and the slot matching,
       at seed 1).
   * - R14
     - The mapper parks a request whose destination SGL element is still
       being read and serves another queue, so segments of two requests
       interleave. A write engine that matches segments to requests in
       request order writes one tenant's ciphertext to another tenant's
       buffer and retires the wrong chunk. A held record of a parked queue, or
       four parked requests in a four-entry wait queue, would also stop every
       write.
     - isolation breach
     - Requests and segments carry the output slot, and the offset, entry and
       bytes left are kept per slot. Records are listed per queue, and the
       take picks only queues that vb_desc shows ready, so up to NUM_QUEUES
       requests are outstanding. The record table has 160 entries.
     - none yet. The write engine still matches segments in request order
       (README known issues).
   * - R15
     - Records handed over before a tenant reset still write, and they leave
       the take at the tenant's weight share. A weight-1 tenant with 40 records
       queued behind saturated writes and three backlogged weight-8 tenants
       waits about 8,500 cycles for its output slots, against 3,000 cycles for
       the reset.
     - missed target
     - While a tenant's reset is in progress, every record of the tenant counts
       as writing nothing, is taken ahead of writing records and is discarded
       in the held register.
     - none yet. tb_treset runs with the fix, but no test queues many
       records of a resetting tenant behind saturated writes.
   * - R16
     - Only the oldest entry of a queue retires, so the later chunks of a
       queue whose first burst waits for a slow write response keep their
       record entries after their own writes are answered. Neither the tag
       limit nor the byte cap bounds them, so one tenant fills the 160
       entries. The head of the in-order held FIFO then waits for an entry,
       and every other tenant's retirement stops until the slow response.
     - isolation breach
     - The take counts each tenant's entries from its queue stage to
       retirement. Every tenant keeps 4 entries, the other 96 are shared, and
       one tenant holds at most 80. A tenant at its limit is left out of the
       writing and the no-write pick, so the held FIFO never waits for an
       entry.
     - dma unit test slowb (the first write response of tenant 0 answered
       after 4,000 cycles, tenant 1 retires in every 1,000-cycle window),
       assertions on the counts in vb_dma_wr_take and on table space at the
       held FIFO in vb_dma_wr_ctrl.
   * - R17
     - A cap written with the value it already holds. The interface said
       that any write of CAP_READ_TAGS or CAP_BUF_BYTES blocks the tenant's
       next grant, but the counters compare the cap with its value of the
       cycle before, so an unchanged value blocks nothing.
     - documentation
     - The interface states that a change of value blocks the next grant,
       as the architecture already did.
     - None yet: no scheduler unit scenario writes an unchanged and then a
       changed cap while the tenant is backlogged.
   * - S1
     - A queue counts as idle between two chunks of one long job, is rebound
       to the other pipe and continues there with stale stream state.
     - corruption
     - A queue keeps its pipe from a job's first grant until every chunk of
       the job has retired.
     - scheduler unit test scenario bind, tb_queues64 with long jobs on two pipes.
   * - S2
     - A tenant reset ends while the tenant's last write awaits its B
       response, and the write lands after the page is reused. An unpinned
       cached key could also hold the reset forever.
     - isolation breach
     - The reset also waits for data and control writes and every job entry,
       and it waits for pins rather than cached schedules.
     - vb_err unit test of every busy source, tb_treset.
   * - S3
     - Chunks waiting for a key fill take every output slot, and the chunk
       that pins the draining entry cannot get one.
     - hang
     - A chunk claims an output slot only when it has landed and its cache
       entry is ready.
     - tb_caps with more keys than cache entries, mode unit test with slow key fills.
   * - S4
     - A chunk completing 15 carried bytes and 256 new bytes makes 17 blocks,
       18 with a GCM tag, for a 16-block output slot.
     - corruption
     - Output slots hold 18 blocks and the write engine issues several bursts
       per slot.
     - mode unit tests with 15 carried bytes followed by full chunks, tb_sgl_small.
   * - S5
     - A tenant that goes idle between jobs is served early at every doorbell
       and takes several times its share.
     - missed target
     - The early turn is given only to a client that has had no quantum in the
       current round, at both levels. The early turn was later replaced by
       the express rule of T2 and T4, whose budget limits early service per
       round.
     - scheduler unit test scenario late.
   * - S6
     - 32 CBC encryption streams each hold an output slot for about 640 cycles
       and 16 output slots fill only 40% of the pipe.
     - missed target
     - 48 output slots and 64 landing slots per pipe, landing slots separate
       from read tags.
     - mode unit tests cbc_load_32 and cbc_load_48, tb_measure_cbc32.
   * - K1
     - A refused cache fill keeps its tag. The cache matches on the slot
       alone, so the slot's owner hits the refused entry, and every later job
       of the slot fails with KEY_ERROR until the slot is freed.
     - corruption
     - A refused fill clears the entry's valid bit and leaves its owner's
       count. The refused bit stays only for the chunks already pinned, and
       the next pin misses and refills under its own tenant.
     - SM4 unit test, phase refused fill (a fill for a tenant that does not
       own the slot, then the owner's pin of the slot), and the ownership
       proof, which shows that no fill is refused.
   * - K2
     - The pin request of an inline part is not tied to the sector's
       tenant. INLINE_CFG written while a sector is in flight makes its data
       key fill for the new tenant, which is refused.
     - corruption
     - The pin request and the tweak read of an inline part carry the tenant
       latched at sector admission, never the live INLINE_CFG value.
     - the inline sequence of tb_key_stale_tweak (seeds 1 to 3, small
       build).
   * - K3
     - A refused tweak read or cache entry reaches the stream's request
       terms but not the skip of the issue stage. The chunk issues its blocks
       under the zero-key schedule or a stale tweak and completes OK.
     - corruption
     - Both refusals are picked with the stream and take part in the
       issue-time skip, which ranks KEY_ERROR after the earlier statuses.
     - mode unit run mode_key_refused (a refused cache entry and refused
       tweak key reads), which checks that those jobs send no data slot into
       the pipe and write no output block.
   * - K4
     - A dropped job's tweak request reads the key store after TRESET_DONE
       and after its slot was zeroed and loaded again.
     - minor
     - The requests are drained. vb_mode counts the tenants of its held
       tweak request, its tweak front end and its running tweak engines in
       its busy vector, and a FREE waits after its quiet check until every
       tweak request outstanding at that check has been answered. The
       tenant-checked key read stays as the second line.
     - key store unit test of the settle step, mode unit test that the tenant
       of every tweak key read is busy, the keystore proof (no slot written
       while a tweak request names it) and the ownership proof (no tweak read
       of an ended chunk is refused), and tb_key_stale_tweak (seeds 1 to 3,
       small build).
   * - K5
     - A read granted in the last cycle before a FREE's zero step is checked
       against the zero step and refused, while the plan said the old owner
       gets the old key.
     - minor
     - The documents and the key store unit test say that such a read is
       refused. No legitimate reader exists in that cycle.
     - key store unit test, a read granted in the last cycle before the zero
       step.
   * - K6
     - The read-error and same-tenant sequences of the stale-tweak test
       ring a queue that belongs to another tenant and load an occupied
       slot.
     - minor
     - The sequences return the queue to its tenant and free the slot
       before loading it again.
     - tb_key_stale_tweak (seeds 1 to 3, small build).
   * - K7
     - The error flag of a key read is not qualified by the data valid or by
       reset, so it stays high after a refused read.
     - minor
     - The flag is a reset register loaded every cycle with a refusal of a
       staged read.
     - key store unit test and the assertion a_error_with_data of
       vb_keystore_sram.
   * - T1
     - A destination request is parked on a missing SGL element and another
       queue's segments come back first. A write engine that pairs segments
       with requests in request order writes one tenant's data to another
       tenant's addresses and retires the wrong record.
     - isolation breach
     - Every segment carries the output slot of its request, and the write
       engine matches by slot, takes requests only for queues whose ready bit
       is high and sizes its records for one request per queue in the mapper.
     - desc unit test desc_dst (a parked queue passed by another queue's
       requests, aborts and failed table reads, 400 random jobs), dma unit
       test park (a model mapper that parks requests and interleaves
       segments, every byte checked at its address), tb_sgl, tb_sgl_small
       and the random stress cases with destination SGLs of 16 to 64 bytes.
   * - T2
     - Express service covers only the first chunk of a job. A 64-byte GCM
       decryption (payload and tag chunks) or a GCM job with additional data
       waits one or two tenant rounds for its second chunk and misses 1,500
       cycles.
     - missed target
     - An express job keeps its later chunks express, within a budget of 512
       bytes of express grants per tenant and budget period. A queue drops
       its debt as soon as it is idle, so the budget is not spent once and
       then lost. The service bounds grow with the budget.
       An express job also needs its queue to have had no backlog since its
       last grant, so a backlogged queue of low weight does not start every
       job ahead of the round.
     - scheduler unit test scenarios isolate (at most the three grants in
       flight pass an idle tenant) and fair8 (every queue within 5% of its
       share in each window), tb_measure_isolation_gcm for one chunk.
       No top-level case yet for GCM decryption or additional data.
   * - T3
     - The per-queue and per-tenant limits on shared control reads also hold
       back SGL reads. A tenant at its limit stops the head of the mapper's SGL
       request queue, and every tenant's writes stop for a read latency.
     - isolation breach
     - The limits count descriptor reads only. SGL reads are never refused by
       them, and an SGL read still gets the last free shared tag.
     - Assertion that a claim on a shared tag is within both limits. No test
       drives a tenant to its limit with destination SGLs.
   * - T4
     - A client turning backlogged ranks above clients with credit. When
       grants go out one at a time as slots free, queues that pause between
       jobs take each freed slot and a sibling that stays backlogged falls
       1,800 bytes behind, above any DWRR bound.
     - missed target
     - No rank for turning backlogged. An idle queue is served early only by
       the express rule, which needs no chunk in flight and is limited per
       budget period.
     - tb_queues64_one_pipe, scheduler unit test scenarios late and isolate.
   * - W1
     - The flight budget applies only while bursts wait in the burst FIFO.
       With the W channel stalled, one burst leaves, the flag falls, and the
       take sends every ready queue's record in the 14 cycles before the new
       bursts arrive, so 10 to 18 records are in flight again and the tenant
       with four queues gets 22 to 40% of the writes against 53.3%.
     - missed target
     - The budget always applies to writing records. It costs no throughput,
       because two records outside the mapper and the mapper's own stages
       keep the W channel busy at 32 bytes per cycle.
     - tb_measure_fair_writes, tb_measure_xts16.
   * - W2
     - Requests parked on slow SGL table reads hold the whole budget for the
       5 us of the reads, and every other tenant's writing records wait or
       fall back to the per-queue share.
     - isolation breach
     - A record is counted only outside the destination mapper, from its
       take until the mapper accepts its request and from its first segment
       until its last, so a parked request holds no part of the budget.
     - Assertions a_flight_counted and a_flight_no_underflow of
       vb_dma_wr_take in every top-level test. No test measures fairness
       beside slow SGL tables.
   * - P1
     - A tenant's CAP_BUF_BYTES is lowered while its only queue offers a
       chunk with room under both caps. The snapshot taken in the cycle
       before the new value shows room, the select of the first cycle with
       the new value picks the queue, and the commit of the next cycle passes
       with the room flags of the new cap. The interface allows no grant in
       that cycle.
     - minor
     - The commit also needs the tenant's caps unchanged in the cycle before
       (``o_cap_settled`` of vb_sched_count), so no grant falls in the cycle
       of the change or in the two after it. The interface names the three
       cycles.
     - Assertion a_cap_change_quiet of vb_sched in the unit testbench (caps
       scenarios, caps changed in 0.2% of the cycles) and in every top-level
       test.
   * - P2
     - With the round hold of two cycles in the scheduler harnesses, a holder
       granted in cycle ``g`` sits out ``g+1`` to ``g+3`` behind the longer
       offer hazard, its hold runs out in ``g+3`` and every turn ends after
       one grant, so the share proof no longer reaches turns of several
       grants.
     - minor
     - The four scheduler harnesses run with a round hold of three cycles,
       which keeps today's margin over the hazard. The shipped hold of eight
       cycles now covers a next offer back by ``g+8``, as the architecture
       states.
     - sched_share and sched at ``ROUND_HOLD_CYCLES=3``.
   * - P3
     - A queue is disabled once its six descriptors have been read. The plan,
       like the tree before it, takes the queue's enable into the readiness
       and the commit, so the fetched jobs get no further grant, the queue
       never becomes idle and the recovery of a queue stopped by a
       completion write error, which disables it, hangs as well.
     - hang
     - vb_sched takes no enable, because a queue without fetched jobs offers
       nothing and the interface lets fetched jobs run to their end.
     - tb_queue_disable and tb_queue_error_disable at seeds 1 and 2.
   * - F1
     - Queue 1 of the scheduler harness holds an express job whose pins the
       round-key cache refuses. After each refusal and retry period the queue
       is picked again as express, ahead of its sibling queue 0 at level two
       and ahead of tenant 1 at level one. A refused pick spent no express
       budget, so in one tenant round queue 1 took six express picks, four of
       them refused, where the budget allows three of 128 bytes, and queue 0
       waited 37 cycles without a grant (abc bmc3, 46 cycles after reset).
       The number of such picks was limited only by the length of the round,
       so the scheduler was at fault and the bound had no term for it.
     - minor
     - An express candidate is charged to its tenant's express budget whether
       or not its commit succeeds, so a tenant takes at most
       ``256 / L + 1`` express picks per budget period. The wait bound of the
       interface specification counts these picks and the refused picks of
       the other clients.
     - sched proof with the old harness bound of 36 cycles (no longer wait
       within 52 cycles of reset, bmc) and with the derived bound (60 cycles
       from reset, bmc). sched_bound, which would cover every reachable
       state, is undecided.
   * - F2
     - A queue is discarded for exactly the cycle in which the select picks it
       with credit. The discard masks its held backlog, so its credit is
       dropped at the end of that cycle, and in the next cycle the queue is
       live again with its offer and the commit grants it with no credit left
       (a_grant_with_credit of the queue credit unit). The schedule after the
       fix of F1 reached the case in sched_q64_legal_s3.
     - minor
     - The commit also needs the queue live in the select cycle (``live_r``).
     - sched_q64_legal_s3 and the other scheduler unit tests with discards of
       1 to 40 cycles.
   * - M1
     - Tenant T has CAP_PIPE_SLOTS 1 and three streams A, B and C with
       claimed heads, alone on a pipe. After each exit of T's block the
       requests of three cycles hold A, B and C, A issues and the grants of
       B and C are dropped by the issue check. A pointer that moves on every
       grant ends past C each time, so A issues at every exit and B and C
       wait until A's queue runs dry.
     - high
     - The pick's pointer moves only on an issue that passes the check, to
       just past the issued stream, and the stream granted in the cycle
       before is left out of the pick unless it is the only request, so
       the streams of a capped tenant take turns.
     - Assertion a_service_bound of vb_mode_dispatch (a requesting stream
       issues within ``4 * NUM_STREAMS + 16`` cycles) in the mode unit tests
       (profiles caps and capped_tail) and every top-level test.
   * - M2
     - A tenant that reaches its cap still has bits in the two request
       registers made before the cap was seen, so up to two grants per
       freed pipeline slot are dropped, not one, and those cycles are lost
       to the other tenants of the pipe.
     - minor
     - No fix. The architecture gives the cost. It applies only while a
       tenant sits at a nonzero CAP_PIPE_SLOTS.
     - Not measured.
   * - M3
     - A discarded chunk that takes no output slot at all would need a
       hand-over without a slot number, which the write engine's take does
       not have, because it keeps every record at the index of an output
       slot.
     - medium
     - Not built. Discarded chunks keep claiming output slots, ahead of every
       other stream of their pipe, and their slots return without a write.
     - tb_treset_writes and tb_treset_writes_access (reset of tenant 7 done
       in 486 cycles).
   * - D1
     - The take in handover order drops the bound that a tenant becoming
       active is served after one writing record of each other tenant. With
       unaligned destinations the W channel carries at most 28.4 payload bytes
       per cycle, the 96 output slots fill, and the record of a 64-byte job of
       an idle queue waits behind up to 94 older records, about 850 W cycles,
       which puts the isolation job past 1,500 cycles.
     - high
     - The first record of a queue with nothing listed, requested or in the
       take is express and counts as old, so it goes ahead of the young heads.
     - The isolation tests at the seeds listed in the verification plan
       (Isolation over seeds), where W is not the bottleneck. No test has
       unaligned destinations with W as the bottleneck beside an idle queue.
   * - D2
     - The write tag limit acts only after a tenant is found stalled. A
       16-byte tenant holding 35 tags whose responses stop keeps taking half of
       the returned tags until its flag sets, holds 55 to 60, and leaves the
       4 KiB tenants 4 to 9 tags, about 8 bytes per cycle against 28.
     - high
     - A ceiling of 48 tags in every state, and the stalled limit of 16 below
       it, with the stall found 385 to 448 cycles after the data.
     - dma unit test slowt (a tenant's writes answered after 3,000 cycles,
       checks at most 48 and no growth past 16 once a response is late; fails
       on the tree before the change at 24 writes), tb_measure_slow_write.
   * - D3
     - The plan changed rules the interface states (payload writes issued in
       proportion to the weights, the limit of 32 write IDs), so a testbench
       written from the interface fails on both.
     - medium
     - The interface states the payload write order, the limits of 48 and 16
       with the stall window, and the read flight bound.
     - dma unit test slowt checks the write ID limits as the interface states
       them. The write order has no check of its own.
   * - D4
     - A requirement on the scheduler let a tenant behind in the round pass
       CAP_READ_TAGS while its pipe had 8 free tags, so a cap of 4 written by
       software allowed 16 reads, and in a one-pipe build a tenant at the reset
       cap held 56 of 64.
     - medium
     - The requirement was withdrawn. The register caps keep their meaning.
     - none needed
   * - D5
     - Old marks given only to the heads present at a wrap of the stamp let a
       record that becomes head after the wrap compare as young against a head
       more than half the stamp range away.
     - low
     - Every stored record keeps its own age, which steps at every wrap of the
       low stamp bits, and a head loads its record's age.
     - Assertions a_head_age and a_head_stamp of vb_dma_wr_take in every
       top-level and dma unit test.
   * - D6
     - The plan asked the mode unit for dispatch in landing order and the
       descriptor engine for a higher per-tenant read limit, neither of which
       their plans include.
     - medium
     - The dispatch stays round robin and the read limit stays 12. The
       interface states that a pipe may reorder landed chunks, and the budget
       names the read limit as what sets the weight-8 aggregate.
     - tb_measure_inline_fair and tb_measure_fair_w8, both listed as known
       issues.
   * - D7
     - A tag's age was cleared only at its data, so a tag freed at age 7 marked
       its next tenant stalled until that tenant's data left, up to 700 cycles
       when the writes are the bottleneck.
     - medium
     - The age and the data bit are cleared when the tag is taken.
     - Assertion a_age_after_data of vb_dma_wr_ctrl, tb_measure_fair_writes.
   * - G1
     - Two queues hold fewer than ``NUM_JOBS / NUM_QUEUES`` entries and a
       third holds more, all with descriptors on their rings. The first low
       queue is the registered winner of its class and is discarded (or loses
       ``ahead_ok_r``) in the claim cycle. If the claim falls through to the
       next class whenever the low winner fails its check, the third queue
       gets its entries and descriptor read before the second low queue,
       which was eligible throughout.
     - minor
     - A class whose registered winner exists and whose tag is free, but whose
       winner fails the check of the claim cycle, claims nothing and holds
       back the classes below it. The next winners come from flags that
       include the change.
     - desc_fetch at seeds 1 and 2 (discard of the low winner at six offsets
       from the doorbell), assertion a_claim_class_order of vb_desc_fetch.
   * - G2
     - A tenant may hold 12 of the 24 shared control read tags, which sets
       the aggregate of the weight-8 fairness case, where 16 are needed.
       Raising the limit to 20 was proposed.
     - minor
     - None in this change. The limit sizes the shared tags against the
       budget of the architecture and moves the fairness and isolation
       figures, so it is changed only together with a run of those tests.
     - None yet (tb_measure_fair_w8 is a known issue).
   * - Q1
     - A waiter for the room of one pipe masks its whole tenant. Tenant T
       has q0 bound to pipe 0 and q1 bound to pipe 1, tenant U has q2 on
       pipe 1, all backlogged at weight 1. Pipe 0's landing slots stay held
       (write responses withheld for 4,000 cycles), q0 becomes the waiter,
       and q1 gets nothing while q2 is granted on pipe 1 about once in five
       cycles, 10 KiB apart in 200 cycles against the bound of 4,864 bytes.
     - high
     - A waiter masks only its own queue and the queues bound to its pipe,
       and its tenant is picked and charged as usual on the other pipe. The
       waiter is not built yet.
     - None yet. The scenario hold of the unit testbench checks the rule the
       waiter serves and fails on the present scheduler (known issues).
   * - Q2
     - Requests formed before a waiter exists, and the inline client, which
       always uses pipe 0, can take the waiter's room. q0 becomes the
       waiter of pipe 0 in cycle x, the candidate committed in x+1 is q5 of
       pipe 0, selected before, and a slot of pipe 0 that shows in x+1 goes
       to q5.
     - medium
     - The inline client is masked while pipe 0 has a waiter, and every
       commit other than the waiter's is dropped while its pipe has a
       waiter. The waiter is not built yet.
     - None yet, as Q1.
   * - Q3
     - The formal harness replaces the assumption that a free list shrinks
       only by an allocation with one on the next avail flags, which leaves
       those flags free. The solver drops the room of pipe 0 for one cycle
       whenever the watched queue would be committed, the wait counter
       restarts, and the service bound holds without showing service.
     - medium
     - The harness keeps the old assumption and adds that each avail flag
       equals the flag prepared for it a cycle before.
     - sched_safety and sched_share pass with the new harness. sched and
       sched_bound, listed in the known issues, were not run again.
   * - Q4
     - The next avail flags were planned as the free lists' next values.
       If the data mover gates ``o_tag_avail`` with a read bound whose next
       value depends on the R beat of the same cycle, the scheduler's copy
       differs from the flag, and a select sees room that the commit
       refuses.
     - medium
     - The data mover shows, for each flag, its next value without and with
       a pop, formed from registers, and any gate on the flag must gate
       both with its own next value. ``a_room_exact`` in vb_sched and
       ``a_tag_avail_next``, ``a_land_avail_next`` in vb_dma check it.
     - Every unit scenario of the scheduler and every top-level test.
   * - Q5
     - A next avail flag selected by the pop inside the data mover makes a
       path from the scheduler's grant through the free list's pop and back
       into the 64 request bits, which the unit synthesis, with every input
       375 ps into the cycle, does not show.
     - low
     - The data mover's two values come from registers, and the scheduler
       selects with its own allocation just before its registers.
     - ``make synth UNIT=vb_sched HIERARCHY=1``. The whole build was not
       synthesized.
   * - S1
     - The waiter is dropped when its tenant has spent its turn, and the
       hold check of the unit testbench kept a hold until the queue's offer
       went or its queue was discarded. Tenants A to D of weight 1 with two
       queues each, both pipes full: b0 of B becomes the waiter of pipe 0,
       then b1 of B takes two slots of pipe 1 and spends B's turn, and the
       next slot of pipe 0 goes to c0 of C by the round order while b0 still
       offers, which the check counted as a pass.
     - medium
     - The hold check forgets a refused queue when its tenant is cleared or
       over a cap, when it is granted on the other pipe, or when another
       queue of its tenant is granted, because only a grant of its own
       tenant can spend the credit it was picked with. With one pipe no
       sibling can be granted while the waiter holds, so the check stays
       strict there.
     - Scenarios hold and hold_abort of the scheduler unit testbench. They
       fail on the present scheduler, which has no waiter (known issues).
   * - S2
     - A waiter refused for a read tag closes its pipe to the inline client
       and to zero-length chunks, which need only a landing slot. After
       pipe 0 has granted its 32 tags, host queue h is refused for a tag
       and the inline port and queue z find 44 free landing slots but get
       no grant for about 200 cycles, until the first tag returns.
     - medium
     - A waiter that needs a read tag closes its pipe only to the chunks
       that need one. A waiter of a zero-length chunk or of the inline
       client closes it to every client.
     - None yet. The waiter is not in the present scheduler.
   * - S3
     - The plan restated a queue as not ready while another client waits
       for its pipe, which takes cases out of the interface's bounds. Tenant
       A (weight 255) has x on pipe 0 and y1 to y5 on pipe 1, tenant B has
       b0 on pipe 0. b0 becomes the waiter while A is not ready for a cycle;
       A then holds the level-one turn through the y queues, B is never
       picked, and x is kept off a free pipe 0 while the y queues take
       about 3,300 bytes each against a bound of 1,536.
     - medium
     - The readiness is not restated. A waiter whose room is back and whose
       tenant may take a turn is taken ahead of both picks, so its pipe is
       free to the others one grant later. A queue kept out only by a
       waiter holds its tenant's round open while it may still start or
       continue a turn.
     - None yet. The waiter is not in the present scheduler.
   * - S4
     - With chunks under 256 bytes, a holder whose commit is in progress
       sits out the select because its credit is not yet known, and the
       client picked instead becomes the waiter and takes the next slot
       ahead of the holder.
     - low
     - Kept as the intended order. The waiter was the select's pick of its
       cycle, the holder keeps its credit and is served later in the same
       round, so no client gets more than its share of a round.
     - None yet. The waiter is not in the present scheduler.
   * - C1
     - Every busy queue that starts from idle becomes express. With 63 queues
       rung after 2,048 idle cycles, each takes its first job on an aged
       queue, and the job of a queue that is really idle waits behind about
       30 express requests.
     - high
     - The class belongs to the express job of the scheduler, and a queue
       asks in the express class only while it holds at most two jobs, so
       busy queues that started from idle ask in the normal class (row E1).
     - desc_cmpl_express (63 queues with waiting completions started from
       idle beside one idle queue, checked against the express bound).
   * - C2
     - The plan made a completion express after an idle time that the
       interface does not state, so no test could derive what an idle
       queue's completion may expect.
     - medium
     - The interface states, under Completions, what makes a completion
       express and what it waits behind. The cycle bounds are in the
       architecture.
     - desc_cmpl_express.
   * - C3
     - One queue whose completion writes are answered slowly takes a tag per
       run and holds seven of the eight, so the normal requests of every other
       queue wait for its responses, about 3,000 cycles.
     - high
     - No fix in this change: a tag cap per tenant or queue would be a new
       feature. The interface now says that slow completion writes of one
       queue can delay the completions of others. Express requests still
       find a tag, because normal writes hold at most seven.
     - None.
   * - C4
     - The bounds left out the wait for a tag, and express requests could
       take every freed tag while normal requests waited for two free ones.
     - medium
     - Express writes hold at most four tags, so at least three stay in reach
       of normal requests. The bound table gives the tag wait ``W = L + 3``
       with the response latency ``L``.
     - Assertions a_express_tags, a_normal_tags and a_class_tag in
       vb_desc_cmpl, desc_cmpl_express (completion writes answered after 300
       and 20 cycles).
   * - C5
     - The drop flag was fixed in ``CMPL_PREP`` but changes during the walk or
       the address wait, when an earlier completion write of the queue is
       answered with an error or a tenant reset starts. CTRL.ABORT written in
       the claim cycle of a dropping run turns it into a writing run that
       issues its address with no tag free.
     - medium
     - ``CMPL_ADDR`` reads the drop flag again and goes to ``CMPL_FREE`` when
       it is set. The address request is raised only while a tag is free for
       the run's class.
     - desc_cmpl_drop (an abort in the claim cycle of a dropping run while
       the normal class has no tag, and a tenant reset and an error during a
       walk).
   * - C6
     - A claim whose walk found no done job went back to idle and would have
       cleared the queue's express bit, so its job lost the class.
     - medium
     - ``express_r`` is cleared only in ``CMPL_FINISH`` of a run that took
       the express job, which a run reaches after taking at least one entry.
     - desc_cmpl_behind (runs that stop before the express job keep the
       class). No case makes an express claim whose walk finds nothing.
   * - C7
     - The run bound took payload bursts of eight beats and a completion
       burst of nine. Payload bursts to unaligned destinations have nine
       beats and a completion burst has at most eight.
     - minor
     - ``R`` = 9 x 9 + 8 + 21 = 110 cycles, and the bounds use it.
     - None. The bound is derived, and the unit test's W channel keeps within
       it.
   * - H1
     - A queue whose next record waits at the take for its tenant's write IDs
       is still offered chunks, because the cutter holds out only queues
       parked in the mapper. A stalled tenant with one queue, 16-byte
       destination elements, 256-byte chunks and writes answered after 5 us
       waits at the take after each held request ends until it falls below
       16 tags, is granted its full share meanwhile, and its chunks fill the
       64 landing and 48 output slots of its pipe, so every other queue of
       the pipe stops.
     - high
     - The write engine drives a registered wait bit per queue, high while
       the queue has a record listed or a request outstanding and its tenant
       is held or is stalled at its take limit, and the cutter picks no queue
       whose bit is set. A flowing tenant at 48 tags is left out, because
       holding it out would take grants from weighted tenants that are
       entitled to them while its tags return in a normal response time.
     - Assertion a_pick_not_waiting (vb_desc_cut) and dma unit test slowseg,
       which checks the wait bits against the tenant's issued segments. No
       test runs the case itself yet.
   * - H2
     - The ceilings do not keep the 64 write tags from running out. Two slow
       tenants can hold 56 and 8 tags before either is stalled, and three
       stalled tenants may hold 24 each, 72 in all. A segment of a third
       tenant then waits at the head of the segment skid for a free tag, and
       the segments of every tenant wait behind it.
     - medium
     - The shared reserve of 16 write tags (rows X1 to X3): while 48 or
       more are issued, tenants with 8 or more issued, or with a late write,
       are held.
     - dma_p2_reserve3, dma_p2_reserve2, tb_measure_slow_write_sgl_k2, _k3,
       _k5 and _k5_buf2k. Assertion a_reserve_bound.
   * - H3
     - The interface said that a slow tenant leaves at least 48 IDs to the
       others once stalled and 16 before, against ceilings of 56 and 24. It
       leaves 8 before the stall. Once stalled it takes no more IDs until
       those taken before the stall are answered, and leaves 40 after that.
     - low
     - The sentence of the interface gives the figures of the ceilings.
     - Assertions a_issued_ceiling and a_stalled_ceiling (vb_dma_wr_ctrl),
       dma unit tests slowt and slowseg (write IDs per tenant).
   * - H4
     - The stalled ceiling applied a cycle early also set the hold state. A
       tenant answered in 321 to 384 cycles has a tag at age 6 at almost
       every age step, so its hold rose against 24 at each step, and with 52
       to 54 segments issued the hysteresis kept it held although it is
       never stalled.
     - low
     - The early stalled ceiling sets only the hold bits sent to the take.
       The hold state uses the stalled ceiling only while the next stall flag
       is set.
     - Assertion a_stalled_ceiling (vb_dma_wr_ctrl). No test measures the
       hold of a tenant answered in 321 to 384 cycles.
   * - E1
     - With the completion class per express job, 63 busy queues rung
       together after an idle time each start an express job within about
       540 cycles and keep the class while they hold many jobs, so the job
       of a queue that is really idle waits behind about 60 express
       requests (about 13,000 cycles). A tenant with several queues of
       16-byte jobs that each drain between jobs can also keep an express
       run at every other claim.
     - high
     - A queue asks in the express class only while it holds at most two
       jobs (``EXPRESS_JOBS``). The per-tenant limit of express completions
       proposed with it is not built, so the second case stands, bounded by
       the scheduler's express budget of 512 bytes per tenant and tenant
       round.
     - desc_cmpl_express, tb_measure_isolation_pair_256 (two jobs at once).
       No test measures the second case.
   * - E2
     - The isolation budget counted 89 cycles of W channel for the payload
       burst of the express job, but a payload burst also waits behind the
       segment skid, the payload burst queue and the address skid, 120 to
       135 cycles when 63 queues keep them full.
     - medium
     - The budget is recomputed, about 1,315 cycles to the completion
       write's address in the usual case. No express path through the burst
       queues is built.
     - tb_measure_isolation_gap_256, _pair_256, _page_4k, _full_256 and
       the other isolation tests.
   * - E3
     - A queue that is idle is refused the scheduler's express class when
       its tenant's deficit is at or below -256 after a turn that ended near
       -255 and an earlier express charge in the round, although the
       tenant's express budget is not spent. Its job then goes through every
       stage as a normal job.
     - medium
     - A new express job needs its tenant's deficit above ``-512 * W``, a
       quantum rather than a chunk, and the later chunks of a job need
       neither (B1 to B3). The credit registers are sized for the debt this
       leaves (Scheduler).
     - sched_q64_express_debt, where each 256-byte express job leaves the
       tenant at or below -256 until its next turn.
   * - E4
     - The broadcast of a second express job of a queue arrives in the cycle
       in which ``CMPL_FINISH`` of a run that took the first one clears the
       class, so the second job could lose it.
     - medium
     - A run during which the queue's express job number was written again
       keeps the class.
     - desc_cmpl_recent (four express jobs each marked while the run of the
       one before waits for its address). Assertion a_express_ends.
   * - X1
     - With the shared reserve held only by tenants at 8 or more issued, a
       slow tenant held at 49 and two more slow tenants that climb to 8 and
       7 take all 64 payload write IDs, and a tenant whose writes are
       answered in 30 cycles waits for a response of 2,665 cycles.
     - high
     - While the reserve is in use, a tenant below 8 is also held when one
       of its writes is unanswered 320 cycles or more after its data.
     - dma_p2_reserve3, dma_p2_reserve2, tb_measure_slow_write_sgl_k2, _k3,
       _k5 and _k5_buf2k. Assertion a_reserve_small.
   * - X2
     - A tenant reset while the reserve is in use: the resetting tenant's
       requests in the mapper, with many bursts over small destination
       elements, drain eight bursts per round trip, about 2,600 cycles for
       four such requests, against the 3,000 cycles of the reset target.
     - medium
     - The reserve holds a tenant whose reset is in progress only at 16 or
       more issued (row O5).
     - The tb_treset tests. No test resets a tenant with the reserve in use.
   * - X3
     - At the fairness point of the requirements with 500 ns writes the
       write IDs are full, so the reserve is in use all the time and the
       tenants that issue many share 49 IDs, which lowers the aggregate from
       about 29 to about 24 bytes per cycle.
     - low
     - Kept. The late term of X1 leaves tenants answered in 500 ns out of
       the hold below 8. The cost is stated in the architecture.
     - tb_measure_fair, tb_measure_fair_writes (listed, figures in the
       README).
   * - O1
     - The share of output slots per tenant was in no document, which still
       let a normal chunk claim while more than four slots were free.
     - medium
     - The interface (Payload write order) and the architecture (Mode unit)
       state the rule, its exemptions and the lag of its flags.
     - tb_measure_slow_write_sgl_k3 and _k5.
   * - O2
     - Counted from the hand-over, the share let tenants with many streams
       claim every slot of a pipe before any of their chunks was counted:
       three slow tenants of 15 queues each claim 44 slots in 44 cycles, the
       first hand-overs come about 740 cycles later, and a flowing tenant
       then waits about 1,000 cycles at a time for a normal slot.
     - high
     - The slots are counted from the claim, whose tenant the dispatcher
       sends with it.
     - tb_measure_slow_write_sgl_k3 and _k5. No test gives a slow tenant
       15 queues on one pipe.
   * - O3
     - With four slots per tenant, eleven slow tenants at four each hold 44
       slots of a pipe and leave four, so the per-tenant limit never acts.
     - high
     - OUT_TENANT_SLOTS is 2, so sixteen tenants at the limit hold 32 and
       leave the 12 spare and 4 express slots free.
     - tb_measure_slow_write_sgl_k5. No test has more than five slow
       tenants.
   * - O4
     - The lower buffer cap of a slow tenant was kept by a flag that a late
       response did not clear, against the interface's rule, and was taken
       to clear on a fast response while another write of the tenant was
       still late.
     - medium
     - The interface states the flag as built: set while the tenant has a
       tag at age 6 or more, and cleared only once none is late and a
       response arrives within five age periods or the tenant is reset. The
       second case does not occur, because a late tag keeps the flag set.
     - tb_measure_slow_write_sgl_k3 and _k5.
   * - O5
     - With the reset exemption a resetting tenant with many bursts over
       small destination elements rose to its flowing ceiling of 56 and left
       the others 8 write tags until its slow responses returned.
     - medium
     - A tenant in reset is held by the reserve at 16 or more issued.
     - None. No test resets a tenant with the reserve in use.
   * - B1
     - With the tenant's debt raised to ``-(512 * W + 256)`` and the whole
       debt of a tenant without backlog dropped at a round end, the express
       bytes of a light tenant with several queues of short jobs are never
       charged. Eight tenants at weight 1 with three such queues each beside
       eight backlogged tenants at weight 8 leave the weight-8 tenants 10%
       under their share, and one tenant at weight 1 beside 15 at weight 255
       gets 116 times its share.
     - high
     - No raise of the debt. A new express job starts only while its
       tenant's deficit is above ``-512 * W``, read from a registered flag,
       and a tenant without backlog at a round end that had no turn in it is
       forgiven one quantum of debt instead of all of it.
     - sched_q64_express_light_s1 (the first case, every tenant within 0.1%
       of its share, where the raised debt gave the light tenants 1.177
       times theirs). No test has tenants at weight 255.
   * - B2
     - With the raised debt, a backlogged queue of a tenant whose sibling
       queues keep starting express jobs is never granted, because the
       tenant never owes enough to stop them and they take its turn-start
       grants.
     - high
     - The tenant flag of B1 also keeps the request stage from asking for an
       express start, so the tenant's turn-start grant goes to its queues in
       the queue order. The wait bound counts one grant per tenant round in
       which the tenant is ready.
     - None. No test has siblings that start express jobs beside a
       backlogged queue.
   * - B3
     - An express job whose later chunk finds its tenant's budget closed
       falls back to the normal class and waits for the tenant's turn, more
       than 10,000 cycles at weight 32.
     - medium
     - The budget and the tenant flag gate only the start of a job. Its
       later chunks stay express while the queue's deficit is above -512, so
       a job takes at most 768 bytes, and the job ends at a grant outside the
       express class, at a discard or clear, when the queue runs out of work
       or at that queue debt, not at a round or period end.
     - tb_measure_isolation_gap_1k_w100_weight32 and _weight8,
       sched_q64_express_w32.
   * - V1
     - A waiter whose pin is refused sits out until the retry counter wraps,
       up to ``2 * NUM_QUEUES`` cycles, and keeps every landing slot and read
       tag that frees on its pipe meanwhile, up to eight chunks of pipe work
       per refusal.
     - medium
     - The hold of the pipe ends while the waiter's pin retry is set.
     - None. The waiter is not in the present scheduler.
   * - V2
     - The inline port is kept out of pipe 0 by a waiter but is never one
       itself. A queue refused in the two cycles of the port's rest after a
       grant becomes the waiter and takes the next landing slot of pipe 0
       during the port's own turn, after every grant of the port.
     - medium
     - The waiter of pipe 0 is a client index that includes the inline
       client, set by rank, or the port is neither kept out by the waiter nor
       one.
     - None. The waiter is not in the present scheduler.
