Microarchitecture
=================

Vaalbara-ICE runs on one clock (``i_clk``) with one synchronous active-low
reset (``i_rst_n``). Host software posts 64-byte descriptors on submission
rings in host memory and writes a doorbell. The descriptor engine fetches
descriptors into a job table, cuts every job into chunks of at most 256 source
bytes and offers one chunk per queue to the scheduler. The scheduler grants
one chunk per cycle. A grant binds the queue to a pipe, takes a read tag and a
landing slot from the data mover and pins a round-key cache entry. The data
mover reads the chunk into its landing slot, the mode unit of the pipe feeds
its blocks through the SM4 pipeline and writes the results into an output
slot, and the data mover writes the output slot to the destination. When all
writes of a chunk are acknowledged the chunk retires, and the descriptor
engine writes completions in submission order per queue.

Block diagram
-------------

::

   host AXI4-Lite ──► vb_csr ──── config, doorbells ──────────┐
                        ▲  │                                   ▼
                        │  └── abort, tenant reset ─► vb_err   vb_desc ◄─► key admission ─► vb_keystore ◄── key AXI4-Lite
                        │                                  │   │  ▲                            │   ▲
                        │                         offers ◄─┘   │  │ control reads/writes       │   │ key reads
                        │                            ▼         │  │ dst segments, retires      ▼   │
                        │                        vb_sched ─────┼──┼──── pins ───────────► vb_keycache
                        │                            │ grant   ▼  │                            │ round keys
                        │                            └──────► vb_dma ◄══ AXI4 256-bit master   ▼
                        │                                     ▲  │ landed, landing reads   vb_sm4_pipe x NUM_PIPES
                        │                                     │  ▼                            ▲
                        └──────── irq ◄─────────────────   vb_mode x NUM_PIPES ◄──────────────┘
                                                              ▲ pipe 0: inline chunks, landing
                                                              │ reads, output slots 48 to 63
   AXI4-Stream in, out ◄══════════════════════════════════► vb_inline ── offers ──► vb_sched
                                                                       └─ key checks ──► vb_keystore

Units
-----

=====================  ==============  ==========================================================
Unit                   Top module      Contents
=====================  ==============  ==========================================================
Register block         vb_csr          host AXI4-Lite slave, global, queue and tenant registers,
                                       error log, interrupt status and coalescing
Error and reset        vb_err          log merge, queue discard vector, tenant reset sequencing
Descriptor engine      vb_desc         descriptor fetch, admission, job table, SGL cursors,
                                       chunk cutting, destination mapping, completions
Scheduler              vb_sched        two-level DWRR, caps, pipe binding, resource allocation
Key store              vb_keystore     key-port AXI4-Lite slave, key SRAM, owner and state,
                                       admission lookup, free interlock and zeroization
Round-key cache        vb_keycache     key expansion, schedules, H, pins and replacement
SM4 pipeline           vb_sm4_pipe     32 round stages, slot tags, side-word delay RAM
Mode unit              vb_mode         stream contexts, dispatcher, carry, CTR, CBC, ECB, XTS
                                       tweak engines and ciphertext stealing,
                                       post-processing, end markers
Data mover             vb_dma          AXI4 master, read engine, landing and output buffers,
                                       write engine, control transfers
Inline port            vb_inline       AXI4-Stream sector ports, sector framing and key check,
                                       input parts and output slots of pipe 0, output order
=====================  ==============  ==========================================================

Each unit is a folder under ``rtl/`` with its own file list. Types shared
between units are in ``rtl/common/vb_pkg.sv``. Widths are fixed at the largest
build (6-bit queue, 10-bit key slot, 8-bit job, 4-bit cache entry) and the
parameters ``NUM_QUEUES``, ``NUM_KEY_SLOTS``, ``NUM_PIPES``, ``NUM_JOBS`` and
``CACHE_ENTRIES`` limit the values in use. Blocks inside the engine are
big-endian (byte 0 of a block in memory is bits [127:120]). Memory beats and
in-memory structures are little-endian (byte ``i`` of a beat is bits
``[8i+7:8i]``).

Resources
---------

==============================  ============================  =====================================
Resource                        Size                          Held from, to
==============================  ============================  =====================================
Job entry                       NUM_JOBS (256)                descriptor fetch, completion beat sent
Data read tag                   64, split evenly over pipes   grant, last R beat
Landing slot                    64 x 256 bytes per pipe       grant, last byte used by the dispatcher
Output slot                     48 x 288 bytes per pipe       claim at dispatch start, last W beat
Data write tag                  64                            AW, B
Write record                    160                           take by the write engine, retirement
Control read tag                32                            AR, last R beat
Control write tag               8                             AW, B
Cache entry pin                 one per granted chunk         grant, the chunk's last slot leaves the pipe
Pipeline slot                   one per block in a pipe       dispatch, pipe exit
Inline input part               8 x 256 bytes                 first beat of the part, landing release
Inline output slot number       16                            grant, hand-over of the part
Inline output part              32 x 256 bytes                grant, last output beat of the part
Inline sector record            16                            first input beat, last output beat
==============================  ============================  =====================================

Landing slots are separate from read tags, so 64 reads can be outstanding while
landed chunks wait for dispatch. A zero-length chunk takes a landing slot but
no read tag and counts as landed at grant, so the data mover never reports it.
An output slot holds 18 blocks because a chunk completes at most 17 blocks (15
carried bytes and 256 new bytes) and GCM encryption adds the tag block.
``OUT_EXPRESS_SLOTS`` (4) of the 48 output slots of a pipe are kept for
express chunks: a normal chunk claims a slot only while more than 4 are free,
and an express chunk claims any free slot. The inline port's output slots 48
to 63 of pipe 0 are outside this rule.

Every queue owns one reserved job entry. The other entries are shared under
the per-tenant job cap. Control read tags 0 to 7 serve only the descriptor
fetches of queues with no job in the table, so queues rung together fetch
their first descriptors in parallel. Tags 8 to 31 are shared by descriptor and
SGL reads. A queue may have at most 8 descriptor reads outstanding on shared
tags and a tenant at most 12. SGL reads are not counted against these limits
and are never refused by them, because a queue has at most one SGL read
outstanding for its source and one for its destination. An SGL read waiting
for a tag gets the last free one ahead of descriptor reads.

Budget at the fair point
~~~~~~~~~~~~~~~~~~~~~~~~

The pools are sized by Little's law for all tenants together at the fair
point of the fairness cases, with reads and writes of 500 ns (267 cycles).
At 500 ns a 16-byte read or write holds its tag as long as a 256-byte one, so
a tenant of 16-byte jobs needs sixteen times as many tags per byte as a tenant
of 256-byte chunks. Every pool is held per chunk for about the following
cycles.

================  ===================================  ======
Pool              Held from, to                        Cycles
================  ===================================  ======
Payload read tag  grant, last R beat                   270
Landing slot      grant, last byte used by the pipe    300
Output slot       dispatch start, last W beat          130
Data write tag    AW, B                                280
Write record      take, retirement                     300
Job entry         descriptor arrival, completion beat  700
Descriptor read   request, last R beat (4 jobs)        300
Cache pin         grant, last slot leaves the pipe     350
================  ===================================  ======

With 16-byte jobs at weight 1 beside 4 KiB jobs at weights 2, 4 and 8 and
an aggregate of 30 bytes per cycle, the small tenant moves 2 bytes (0.125
jobs) per cycle and the others 28 bytes (0.109 chunks) per cycle. The need in
entries is then:

===================================  =====  =============  =====  =====
Pool (size)                          Small  4 KiB tenants  Total  State
===================================  =====  =============  =====  =====
Payload read tags (64, 32 per pipe)  34     30             64     full
Landing slots (2 x 64)               38     33             71
Output slots (2 x 48)                16     14             30
Data write tags (64)                 35     31             66     full
Write records (160)                  38     33             71
Job entries (256)                    88     24             112
Descriptor reads, shared tags (24)   9.4    3              13
===================================  =====  =============  =====  =====

The data write tags set the fair point at 64 / (280 x (1/15/16 + 14/15/256))
= 29.3 bytes per cycle, and the read tags are full there as well, so both are
bottleneck pools.

With 16-byte jobs at weight 8 beside 4 KiB jobs at weights 1, 2 and 4, the
small tenant needs 8/15/16 jobs per cycle for every byte per cycle of the
aggregate A, and each pool held per job limits A:

=================================  =======================  ====  =========
Pool or limit                      Need per byte per cycle  Size  Largest A
=================================  =======================  ====  =========
Payload read tags                  9.5                      64    6.7
Data write tags                    9.8                      64    6.5
CAP_READ_TAGS reset, small tenant  9.0                      48    5.3
Descriptor reads of one tenant     2.5                      12    4.8
Job entries, CAP_JOBS reset        23.3                     145   6.2
=================================  =======================  ====  =========

The aggregate at weight 8 therefore falls from about 30 to about 5 bytes per
cycle, with the small tenant at 8/15 of it. The per-tenant limit of 12
descriptor reads and the CAP_READ_TAGS reset of 48 are below the small
tenant's need at that point and set it.

The inline port at weight 4 beside tenants of weights 1, 2, 4 and 8 with
4 KiB jobs needs 6.3 bytes per cycle, all on pipe 0, and takes no read tag.
Its landing slots are held only until pipe 0 has read them, a few slots at
its share. The dispatcher of pipe 0 serves its streams round robin by block,
so with ``n`` host streams ready on pipe 0 the port gets ``16 / (n + 1)``
bytes per cycle, 3.2 at ``n = 4``. The issue slots of pipe 0 are the port's
bottleneck pool.

Internal interfaces
-------------------

Every handshake is valid/ready unless the table says "pulse" (no
backpressure, the receiver always accepts). Signals are named from the driver's
side in the driver and from the receiver's side in the receiver (``o_`` and
``i_``). Per-queue and per-tenant bit vectors are packed (``logic
[NUM_QUEUES-1:0]``). Per-queue and per-tenant structures and per-pipe ports
are unpacked arrays.

Register block to the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========================  =========  ==========================================================
Signal (vb_csr)              Type       Meaning
===========================  =========  ==========================================================
o_queue_cfg[NUM_QUEUES]      struct     queue_cfg_t: enable, irq enable, ring bases and sizes,
                                        tenant, weight, SQ tail and CQ head doorbell values
o_tenant_cfg[NUM_TENANTS]    struct     tenant_cfg_t: weight and the five caps
o_engine_enable              level      global enable
o_abort_req                  vector     per queue, high from the abort write until abort done
o_treset_start               vector     per tenant, pulse when software starts a tenant reset
o_inline_weight              8 bits     weight of the inline client
i_sq_head, i_cq_tail         arrays     ring_idx_t per queue, owned by vb_desc
i_queue_idle                 vector     no job in the table and nothing outstanding
i_queue_error                vector     queue stopped by a descriptor or completion error
i_abort_done                 vector     pulse per queue, from vb_desc
i_cq_post_valid              pulse      completions written, with i_cq_post_queue and
                                        i_cq_post_count
i_treset_active              vector     per tenant, from vb_err
i_treset_done                vector     per tenant pulse, from vb_err
i_queue_clear                vector     per queue pulse, from vb_err (SQ tail and CQ head to zero,
                                        enable cleared)
i_log_valid, i_log           pulse      log_event_t into the error log
i_log_drop_queues            vector     with a LOG_NONE event, the queues whose error events it
                                        counts as lost
===========================  =========  ==========================================================

A queue is enabled by writing its enable bit while it is disabled and idle.
The rising edge of ``o_queue_cfg[q].enable`` tells vb_desc to zero its SQ head,
CQ tail and error state and set the phase to one.

The registers show a queue's error state (QUEUE_ERROR_LO, QUEUE_ERROR_HI and
STATUS.ERROR) through a per-queue bit that is set when the queue's
``DESC_READ`` or ``CMPL_WRITE`` event reaches the log, or a LOG_NONE event names
the queue in ``i_log_drop_queues``, and cleared when ``i_queue_error`` falls.
A queue's event can wait behind those of other queues in vb_desc and in the
merge of vb_err, so the register view can follow ``i_queue_error`` by several
cycles. The engine's own use of the error state (fetch stop, dropped
completions) is not delayed.

Configuration fields
~~~~~~~~~~~~~~~~~~~~

vb_top splits ``o_queue_cfg`` and ``o_tenant_cfg`` into one array per field,
and every unit except vb_sched takes only the fields its logic reads, so that
its pin count follows its logic. The field arrays are packed (for example
``ring_idx_t [NUM_QUEUES-1:0] i_queue_sq_tail``), except ``i_queue_tenant``
of vb_err, which is unpacked. The ring bases travel without
their low 8 bits (``ring_base_t``), which vb_csr holds at zero because the
rings are 256-byte aligned. vb_desc appends the zeros, and vb_top asserts
that the dropped bits are zero (``a_ring_base_aligned``).

===========  ==============================================================  ==================================
Unit         Per-queue fields                                                Per-tenant fields
===========  ==============================================================  ==================================
vb_err       ``i_queue_tenant``                                              none
vb_desc      ``i_queue_enable``, ``i_queue_sq_base``, ``i_queue_cq_base``,   ``i_tenant_cap_jobs``
             ``i_queue_sq_log2``, ``i_queue_cq_log2``, ``i_queue_sq_tail``,
             ``i_queue_cq_head``, ``i_queue_tenant``
vb_keycache  none                                                            ``i_tenant_cap_cache``
vb_mode      none                                                            ``i_tenant_cap_pipe_slots``
vb_dma       none                                                            none
vb_inline    none                                                            ``i_inline_cap_jobs``
===========  ==============================================================  ==================================

Inside vb_desc, vb_desc_fetch takes the enable, SQ base, SQ size, SQ tail and
tenant of each queue and the job caps, and vb_desc_cmpl takes the CQ base,
both ring sizes and the CQ head. vb_desc reads the tenants for its busy
vector. vb_inline reads the job cap of the inline tenant only, so vb_top
selects that cap (``i_inline_cap_jobs``) instead of passing the array.
vb_dma takes no tenant field, because its take follows the handover order.

The pins below are the port bits of each module elaborated alone, before and
after the split. The default columns use the sizes of the default whole
build (64 queues, 256 jobs, two pipes, 16 cache entries and 65 streams in the
dispatcher of pipe 0), and the small columns those of the small whole build
(NUM_QUEUES 8, NUM_JOBS 64, NUM_PIPES 1, CACHE_ENTRIES 4 and 9 streams), each
module with the parameters it has. vb_mode is the pipe 0 instance
(``INLINE=1``).

================  ==================  ==================  ================  ================
Module            Default, before     Default, after      Small, before     Small, after
================  ==================  ==================  ================  ================
vb_desc           17,831              15,463              4,167             3,199
vb_desc_fetch     15,006              7,774               2,972             1,396
vb_desc_cmpl      18,722              12,194              3,418             2,602
vb_keycache       3,923               3,091               2,578             1,746
vb_mode           2,657               1,873               2,577             1,793
vb_mode_dispatch  1,609               825                 1,234             450
vb_dma            3,517               2,620               3,095             2,194
vb_dma_wr_ctrl    1,413               515                 1,372             474
vb_inline         2,291               1,388               no size           no size
================  ==================  ==================  ================  ================

Each figure is the ``port bits`` line of the Yosys ``stat`` of the module,
read through read_slang with the macro models as black boxes, as
``make elab`` reads them. For vb_desc_fetch at the small size:

.. code-block:: sh

   yosys -p "read_slang $(for m in syn/asap7/*.sv; do echo -n "--blackboxed-module $(basename $m .sv) "; done) \
     $(ls syn/asap7/*.sv | tr '\n' ' ') -f rtl/common/common.f -f rtl/desc/desc.f \
     --top vb_desc_fetch -G NUM_QUEUES=8 -G NUM_JOBS=64; \
     hierarchy -top vb_desc_fetch; stat -top vb_desc_fetch" | grep "port bits"

The other modules take the file lists of their unit (``rtl/mode/mode.f`` after
``rtl/ghash/ghash.f`` and ``rtl/sm4/sm4.f``, ``rtl/keycache/keycache.f`` after
``rtl/sm4/sm4.f``).

Register block size
~~~~~~~~~~~~~~~~~~~

Nearly all of vb_csr is per queue. Each queue holds 218 bits: both ring bases
(56 bits each, as their low 8 bits are zero), both ring sizes, the tenant, the
weight, the control bits, the SQ tail and CQ head doorbells, and the
coalescing threshold, timeout, count, timer and pending state.

The registers that only software writes sit behind one clock gate
(vb_clkgate) per written byte. These are the ring bases, ring sizes, tenant,
weight, coalescing threshold and timeout of a queue, and the weight and caps
of a tenant. Such a flip-flop loads the write data directly, so it needs no
hold mux, byte strobe merge or reset gate. In reset every gate is open and
the load data is zero, which gives the reset values. The few bits that reset
to one are set by an OR with the reset. A queue has 21 gates and a tenant 9.
The error log gates each of its 16 entries, and an entry loads one of two
lanes, because the two events of a cycle always land in consecutive entries.
Every gated byte and log entry is one vb_csr_gated_reg, which holds the clock
gate and the flip-flops. Its owner drives the enable and the load data, reset
values included, so the module itself has no reset.
The doorbells, the control bits and the coalescing count and timer keep their
own reset and next-state logic, since hardware changes them too.

A read is selected in two steps. Each queue and tenant picks the addressed
word from the word offset, an AND-OR over only the bits its registers hold,
and the top picks one queue, one tenant or the global word. The read data
still reaches the slave in the cycle of the request, so the AXI4-Lite timing
is unchanged. The top also steers each completion count to its queue and
looks up the reset state of each queue's tenant, and each queue decodes the
word offset itself. The only nets that enter all 64 queues are then the
write data, strobes and offsets from the registers of the slave. With the
hierarchy kept the mapper cannot buffer a net across the module boundary,
and before this change the unbuffered ``i_cq_post_count`` made the worst path
of the hierarchical build.

==========================  ============  ===========  ===============  ==============
Build at 64 queues          Cells before  Cells after  Slack before     Slack after
==========================  ============  ===========  ===============  ==============
Hierarchy kept              129,860       79,214       -181.1 ps        +466.2 ps
Flat                        106,516       67,225       +821.1 ps        +558.0 ps
==========================  ============  ===========  ===============  ==============

The flat figure after the change is of the tree in which every gated
register is a vb_csr_gated_reg, and the hierarchical one of the tree before
that module. The hierarchical figures are from
``make synth UNIT=vb_csr HIERARCHY=1 PARAMS="NUM_QUEUES=64"`` and the flat ones
from ``make synth UNIT=vb_csr PARAMS="NUM_QUEUES=64"``, at the slow corner and
1,875 ps. With the hierarchy kept, a queue is now 1,029 to 1,062 cells (1,312
to 1,400 before), of them 218 flip-flops, and it has 21 clock gates besides.
The rest holds the next-state logic of the doorbells and of the coalescing
count and timer, the read select and the write decode. The top is 6,003 cells
(33,725 before), mostly the selection of one of 64 queue words and the
steering of the completion counts and tenant reset states. A tenant is 203
cells (397) with 9 clock gates, the error log 1,791 (2,747) with 16, and the
AXI4-Lite slave 429. The unit holds 15,532 flip-flops and 1,504 clock gates,
and 15,528 flip-flops flat (15,400 before).
The synthesis step of ``make pnr`` (122,439 cells before the change) has not
been run again.

The rest is state that the interface needs. The ring bases are the largest
part, 7,168 flip-flops at 64 queues. vb_desc reads one base at a time, by
queue number, so the bases could move into a register file, but that changes
the ports of vb_desc and has not been done.

Error and reset controller
~~~~~~~~~~~~~~~~~~~~~~~~~~

vb_err takes ``i_abort_req``, ``i_treset_start``, the tenant of each queue
(``i_queue_tenant``) and one per-tenant busy vector from each of vb_desc,
vb_sched, vb_keycache, vb_dma, vb_inline and every vb_mode (``o_tenant_busy``,
packed ``[NUM_TENANTS]``). It drives:

========================  ==========================================================================
Signal (vb_err)           Meaning
========================  ==========================================================================
o_queue_discard           per queue, high while the queue is aborting or its tenant is resetting
o_treset_active           per tenant, high from start to done
o_treset_done             per tenant pulse, when every busy vector bit of the tenant has been low
                          for 4 consecutive cycles after the start
o_queue_clear             per queue pulse with o_treset_done, for every queue of the tenant
o_tenant_clear            per tenant pulse with o_treset_done (scheduler deficits)
o_log_valid, o_log        merged log events of vb_desc, vb_dma and vb_keystore
o_log_drop_queues         with a drop count event (LOG_NONE), the queues whose DESC_READ or
                          CMPL_WRITE events it counts
========================  ==========================================================================

A unit's busy bit for tenant ``t`` is high while it holds anything of ``t``.
vb_desc counts job entries (reserved ones too), control reads and control
writes of the tenant's queues. vb_sched counts read tags, buffer bytes and
granted chunks not yet retired. vb_mode counts pipeline slots and its tweak
requests (the request held by the dispatcher, the request in the tweak front
end and every running tweak engine). vb_keycache counts pins. vb_dma counts
data writes awaiting B. vb_inline counts the input parts it holds. The reset
waits for pins,
not for cached schedules, so a cached key never holds a reset.

Descriptor engine and scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

vb_desc presents ``o_offer[NUM_QUEUES]`` (offer_t: valid, first chunk of a job,
zero length, length, key slot) and ``o_backlog`` (the queue has a chunk to
offer or unfetched descriptors on its ring). vb_sched drives ``o_grant``
(grant_t: queue, pipe, whether a read tag is taken, tag, landing slot, cache
entry) for one cycle per grant. After a grant to queue ``q`` in cycle ``t``,
``o_offer[q].valid`` is low in cycles ``t+1`` and ``t+2`` at least, and the
scheduler never grants ``q`` from an offer it sampled before ``t+3``. The
scheduler selects from offers it registered in the cycle before, so an offer
first valid in cycle ``v`` is granted in ``v+2`` at the earliest, and a queue
is granted at most once in five cycles.

In cycle ``t+1`` vb_desc broadcasts the chunk (``o_chunk_valid``, ``o_chunk``
as chunk_t, and ``o_chunk_params`` as job_params_t, valid when
``o_chunk.first``) to vb_dma and every vb_mode. A chunk never crosses a 4 KiB
page, an SGL element or a section boundary (AAD, payload, expected tag), and
its beats fit one landing slot. ``section_last`` marks the last chunk of a
section. A job with no source bytes gets one chunk of length zero with
``first`` and ``last`` set.

Scheduler and data mover
~~~~~~~~~~~~~~~~~~~~~~~~

vb_dma keeps a free list of read tags and of landing slots per pipe and shows
their heads (``o_tag_avail[p]``, ``o_tag_id[p]``, ``o_land_avail[p]``,
``o_land_id[p]``). A grant on pipe ``p`` pulses ``i_alloc[p]`` with
``i_alloc_has_tag[p]``, which pops the landing slot and, when set, the tag.
Read tag IDs are global (0 to 63); pipe ``p`` owns tags
``[p*64/NUM_PIPES, (p+1)*64/NUM_PIPES)``. ``o_tag_avail[p]`` is also low while
the payload beats in flight leave no room for another burst. vb_dma_rd
counts the beats of every payload burst from its entry into the burst queue
until each beat arrives, and registers whether the count plus one burst of 8
beats stays within READ_BEATS_MAX (288). At 500 ns the R channel carries 267
beats per latency, so the engine keeps the R channel busy while a new read,
such as the descriptor or payload read of a queue that was idle, waits behind
about 21 beats of other reads instead of up to 245 with 64 bursts in
flight. The throughput target needs about 195 beats in flight. For each
pipe it also shows the value that ``o_tag_avail[p]`` will have in the next cycle if this cycle pops
no tag of the pipe (``o_tag_avail_keep[p]``) and if it pops one
(``o_tag_avail_pop[p]``), and the same for the landing slots
(``o_land_avail_keep[p]``, ``o_land_avail_pop[p]``). The four are formed
from registers only. A free list shows a released entry one cycle after the
release, so they are the free count plus the release of the cycle before,
at least one and at least two. Whatever else comes to gate ``o_tag_avail``
or ``o_land_avail`` must gate these values with its own next value, formed
from registers. The tag offer therefore takes the read room a cycle
late, and the keep and pop values of the read tags include the read room
of their own cycle. The data mover reports
``o_tag_free_valid`` with the tenant when a read tag is released (pulse, one
per cycle) and ``o_retire_valid`` with ``o_retire`` (retire_t) when every write
of a chunk is acknowledged, or at once for a chunk without writes, and every
earlier chunk of its queue has retired (pulse, one per cycle). Chunks of one
queue retire in output order. Chunks of different queues retire independently.

Scheduler and round-key cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler drives ``o_pin_req_valid`` with the key slot and tenant of the
chunk it is about to grant. vb_keycache answers in the same cycle with
``o_pin_ack`` and ``o_pin_entry`` from the registered request. The scheduler
drives ``o_pin_commit`` in the same cycle when the grant is made, and only with
an acknowledged request. A committed pin takes a hit entry, or an unpinned
victim whose fill starts at once. When no entry can be taken the cache marks
its least recently used candidate as draining and reserves it for the key,
and acknowledges that key once the entry is free.

vb_keycache holds the entry state, the pin decision and the invalidation.
vb_keycache_tenant counts the entries of each tenant against its cap and
answers the tenant busy vector, vb_keycache_fill runs the fill sequence with
the key expansion (vb_sm4_iter) and holds the round-key store
(vb_keycache_store), and vb_keycache_lru keeps the replacement order.

Mode unit, pipeline and cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

vb_mode of pipe ``p`` accepts the chunks with ``chunk.pipe == p``. It sees
landed chunks on ``i_land_valid``, ``i_land_slot`` and ``i_land_status``
(pulse). A chunk with a read tag lands exactly once, when its last beat is in
the landing buffer. A zero-length chunk is landed when vb_mode accepts it and
never appears on ``i_land_valid``. It reads the landing buffer with
``o_land_rd_valid``, ``o_land_rd_slot`` and ``o_land_rd_offset`` (byte offset 0
to 255 in the slot) and gets the 16 bytes at that offset as a big-endian block
on ``i_land_rd_data`` two cycles later. It releases a landing slot with
``o_land_free_valid``, ``o_land_free_slot`` and ``o_land_free_tenant`` (pulse,
to vb_dma and vb_sched).

A chunk claims an output slot (``i_out_avail``, ``i_out_unreserved``,
``i_out_slot``, ``o_out_claim``) only once its data has landed and its cache
entry is ready (``i_entry_ready[e]``), so an output slot is never held by a
chunk that waits for a key. A chunk that writes, of a tenant whose write wait
flag from vb_dma (``i_tenant_write_wait``, the registered per-tenant form of
``o_write_wait``) is set, does not claim either. Its bursts would wait for the
tenant's slow responses, and its output slot would be held for that long, so
it waits in its landing slot and leaves the output slots to tenants whose
writes flow. A chunk that is neither express nor discarded, of a tenant that
holds OUT_TENANT_SLOTS (2) or more of the pipe's output slots, claims only
while more than OUT_SPARE_SLOTS (12) are free (``i_tenant_out_many``,
``i_out_spare``). vb_dma counts the slots of each tenant per pipe from the
claim, whose tenant the dispatcher sends with it (``o_claim_tenant``) and
which vb_dma registers first, to the release by either free port, keeps the
tenant of every slot for the release, and registers both flags. Sixteen
tenants at the limit hold 32 slots and leave the 12 spare and 4 express slots
free, so the tenants whose chunks wait for slow writes hold at most 36 slots
of a pipe together, and a tenant alone still has 36. The flags trail the
claims by two cycles, so a tenant can claim up to two slots past the limit.
The claim arbiter serves three classes, and while
a class has a request the classes below it wait:

1. the streams whose queue is discarded (a queue abort or a tenant reset),
   which may take any free slot;
2. the streams whose head chunk is express (``chunk.express``, kept with the
   chunk in the chunk list), which may take any free slot;
3. the other streams, which claim only while ``i_out_unreserved`` is set.

Discarded chunks write nothing and the write engine releases their slots
first, so a tenant under reset does not wait for slots that other tenants hold
for their writes. With every queue busy and the W channel stalled in 30% of
the cycles, the reset of a tenant holding 64 landed chunks then takes 486
cycles (``tb_treset_writes``, ``make test``).

vb_dma drives ``o_out_avail`` (a slot is free) and ``o_out_unreserved`` (more
than ``OUT_EXPRESS_SLOTS`` are free) from registers. Both are computed from
the free list's next count, once with and once without a claim, and the claim
of the cycle selects between them, so they are exact in every cycle although
the claim itself is late. The claim requests and the class flags are a cycle
old. The dispatcher selects the availability of the class from registers, so
the claim path is one multiplexer longer than with a single availability.
The post stage keeps the express bit of the claiming chunk for each of the 48
slots, written at the claim, and sets ``out_done.express`` from it at the
hand-over, so the pipeline slot tags carry no express bit. The inline port's
slots are never express. Results are written with ``o_out_wr_valid``, ``o_out_wr_slot``,
``o_out_wr_block`` and ``o_out_wr_data`` (a big-endian block, pulse). When the
last result of a chunk is written, ``o_out_done_valid`` with ``o_out_done``
(out_done_t: slot, job, queue, tenant, byte count, status, discard, first and
last of job, express) hands the slot to the write engine (pulse, the write
engine keeps a record for every output slot).

The pipe takes ``slot_t``, a block and a 128-bit side word every cycle and
returns them ``SM4_PIPE_LATENCY`` (34) cycles later, with the block encrypted
or decrypted under the round keys of cache entry ``slot.entry`` when
``slot.valid`` is set and ``slot.kind`` is not ``KIND_MARK``. It never stalls.
The pipe drives ``o_rk_entry[r]`` and ``o_rk_decrypt[r]`` for round ``r`` and
receives ``i_rk[r]`` from vb_keycache one cycle later. vb_mode releases a pin
with ``o_unpin_valid`` and ``o_unpin_entry`` (pulse) when the slot flagged
``chunk_last`` leaves the pipe. Every chunk ends with exactly one such slot.
A chunk that completes no block issues one ``KIND_MARK`` slot for it. An XTS
job with a final partial block ends with one ``KIND_STEAL`` slot, whose block
passes the rounds unused and whose side word carries output bytes.

vb_mode reads the hash subkey of the cache entry of every slot that leaves the
pipe with ``o_h_rd_entry`` and gets ``H = E_K(0^128)`` on ``i_h`` one cycle
later. The pin of the slot's chunk keeps the entry until then.

Write engine and descriptor engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For an output slot with a nonzero byte count and no discard, the write engine
asks vb_desc for destination segments (``o_dst_req_valid``, ``o_dst_req`` with
queue, job, byte count and output slot). vb_desc answers with
``o_dst_seg_valid`` and ``o_dst_seg`` (dst_seg_t: output slot, address,
length, last, error and status), one segment per beat. The lengths of a
request's segments add up to its byte count. Segments never cross a 4 KiB page
or a destination SGL element. A segment with ``error`` set ends the request
and carries the SGL read status, and the write engine writes nothing for it.

vb_desc drives ``o_dst_queue_ready`` (packed, one bit per queue), high while it
holds no request of the queue. Requests of one queue are sent in output order,
and their segments come back in that order. Segments of requests of different
queues may interleave, because a request that waits for a destination SGL read
is parked and the next one is served. vb_desc accepts one request and sends
one segment per cycle. The write engine must meet three rules so that a parked
queue holds up only itself:

- It matches every segment to its request by the output slot the segment
  carries, and keeps the byte offset, the bytes left and the write record of
  every output slot. Matching segments to requests in request order would
  write one queue's data to another queue's addresses.
- It sends a request only for a queue whose ``o_dst_queue_ready`` bit is high,
  and it chooses among the output slots of ready queues, so a slot of a parked
  queue never stands in front of the slots of other queues.
- It can have a request of every queue in the mapper at once, and sizes its
  records for that (one per queue on top of the writes in flight).

vb_desc also drives ``o_dst_park_count``, the number of requests parked after
their first segment, registered. A request parks only once every segment it
has sent has been accepted, so each request in the count has had its first
segment taken by the write engine, and the count never exceeds the requests
whose first segment the write engine has seen and whose last it has not.

vb_dma drives ``o_dst_queue_hold`` (packed, one bit per queue), registered,
high while the queue has a request outstanding and its tenant is held at its
write tag ceiling or by the shared reserve (Destination and write tags). vb_desc loads a segment with
bytes of queue ``q`` into its segment output register only in a cycle in
which bit ``q`` is low, so such a segment is first presented in the cycle
after one in which the bit was low. Error segments are never held. A request
that reaches a segment with bytes while its bit is high is parked, and the
requests of other queues pass it as they pass a request that waits for a
table read.

vb_dma also drives ``o_write_wait`` (packed, one bit per queue), registered,
high while the queue has a record listed in the take or a request
outstanding and its tenant is held, by its ceiling or by the shared
reserve, or is stalled with STALLED_WRITE_TAGS (16) or more tags. The cutter of vb_desc picks no queue whose bit is set.

Control transfers
~~~~~~~~~~~~~~~~~

vb_desc issues control reads (``o_cr_req_*``: tag 0 to 31, 64-bit address, 1 to
8 beats, no burst crosses 4 KiB) and takes every returned beat
(``i_cr_rsp_*``: tag, data, last, resp) without backpressure, so it reserves
the space before the request. Control writes (``o_cw_req_*`` for the address
phase, ``o_cw_data_*`` for the beats in request order, ``i_cw_rsp_*`` for B)
carry descriptors' completions. Control IDs on the bus are 64 plus the tag,
64 to 95 for reads and 64 to 71 for writes.

Key store
~~~~~~~~~

vb_keystore_regs holds the key-port slave, the key-port registers and the
command check stage. vb_keystore holds the free sequence, the slot valid bits
and owners, the admission lookups and the key SRAM (vb_keystore_sram).

Admission (``i_adm_valid``, ``i_adm_slot``, ``i_adm_tenant``) is answered two
cycles later with ``o_adm_rsp_valid`` and ``o_adm_rsp_ok`` (slot in range,
valid, not freeing, owned by the tenant). The inline port's key check uses a
second port with the same lookup and timing (``i_inline_adm_*`` and
``o_inline_adm_rsp_*``). A FREE marks the slot freeing, waits
two cycles so every admission that read the slot before has written its job
entry, then presents ``o_free_query_valid`` and ``o_free_query_slot`` until
``i_free_busy_desc``, ``i_free_busy_cache`` and ``i_free_busy_inline`` have all
been low for two consecutive cycles. vb_desc's busy covers its job entries and
admissions in flight. The FREE then waits, in its settle step, until every
tweak request that was outstanding in the last quiet cycle has been answered.
Each vb_mode reports ``o_tk_pending`` (requests held by its dispatcher or its
tweak front end, 0 to 2) and ``o_tk_answer`` (the front end has finished a
request), and the key store counts the answers down per pipe. Requests taken
later cannot name the slot, because no job of the slot is in the table and
none can be admitted. The wait is at most about 80 cycles. The key store then
zeroes the slot, clears its owner, and invalidates and zeroes every cache
entry of the slot before the command completes. ``o_inval_valid`` and ``o_inval_slot`` are held until the cycle
``i_inval_done`` pulses.

vb_keycache reads a key with ``o_key_rd_valid``, ``o_key_rd_slot``,
``o_key_rd_tenant`` and ``i_key_rd_ready``, and gets ``i_key_rd_data_valid``
with 256 bits and ``i_key_rd_error``. The data key is bits [127:0] (MK0 in
bits [127:96]) and the XTS tweak key is bits [255:128]. The vb_mode of pipe
``p`` reads tweak keys the same way on ``i_tk_rd_valid[p]``,
``i_tk_rd_slot[p]``, ``i_tk_rd_tenant[p]`` and ``o_tk_rd_ready[p]`` and gets
the 128-bit tweak key on ``o_tk_rd_data_valid[p]``, ``o_tk_rd_data[p]`` and
``o_tk_rd_error[p]``, two cycles after the handshake. Tweak reads for inline
sectors are made by the vb_mode of pipe 0. The cache fill and the pipes share
the key SRAM port round robin, and key-port writes take it first.

Key reads
~~~~~~~~~

Every read of the key SRAM carries the tenant it is made for. The cache fill
carries the owner of the entry being filled. A tweak read carries the tenant
of its job, which the dispatcher takes from the job's head chunk when it picks
the request and which travels with the request. A tweak read for an inline
sector carries the inline tenant latched when the sector was admitted. The pin
request of an inline part carries the same latched tenant, never the live
INLINE_CFG value, so the fill of the sector's data key is made for the tenant
that admission checked. The key store returns the slot's key only when, in the cycle the
SRAM is read, the slot is in range, valid, owned by that tenant and not being
zeroed by a FREE (the FREE sequence in its zero, drain or invalidate step).
Otherwise the read returns zeros with its error flag set and is logged as
``KEY_REFUSED``. A freeing slot that has not reached its zero step still
answers its owner, because jobs admitted before the FREE run to their end with
the old key.

The check is made in the stage cycle that follows the SRAM read, against the
slot valid bits and owner registers:

=====  =========  ==============================================================
Cycle  Stage      Work
=====  =========  ==============================================================
0      grant      round-robin grant, SRAM address, slot and tenant registered
1      stage      SRAM data, slot valid, owner and zeroing checked, data zeroed
                  on a refusal
2      data       ``o_*_rd_data_valid`` with the data and error flag
=====  =========  ==============================================================

The check sees the slot state of the stage cycle. A read is granted only in a
cycle without a key-port write, and every owner change comes with an SRAM
write, so owner and key cannot change between the SRAM read and the check. Two
changes come without a write: the FREE entering its zero step and the valid
bit cleared at its end. Both can only turn a read into a refusal, so a read
granted in the last cycle before the zero step is refused. No read of a job in
the table can be granted then, because the quiet check and the settle step
have passed.

The free interlock keeps every read of a job that is still in the table inside
it. A cache fill runs only for a pinned entry, a host job's tweak reads run
while its job entry is held, and an inline sector's reads run while the inline
port reports the slot busy. A tweak request taken before its job was dropped
(by a read error, an abort or a tenant reset) is waited for by the settle step
of a FREE and by the tenant reset. Such reads are therefore never refused, and
the check is a second line of defence. Were a read to reach the SRAM after the
slot had been freed and loaded for another tenant, it would be refused. A slot
loaded again for the same tenant would give that tenant's new key to the
read, and the tweak would be dropped by the dispatcher because its job has
ended.

A refused tweak read starts no tweak engine. vb_mode_tweak reports it with
``o_fail_valid`` and ``o_fail_stream``. A refused cache fill expands the zero
key and then drops the entry's tag. The entry's valid bit is cleared, it
leaves its owner's entry count, and its ``o_entry_refused`` bit stays set only
for the chunks already pinned to it. No later pin can hit it, so the next pin
of the slot misses and refills under its own tenant. When its pins have
drained the entry is an ordinary victim, and its refused bit is cleared when
it is taken again. The outcome for the job is described under Unit tweaks.

Descriptor engine
-----------------

Destination mapping
~~~~~~~~~~~~~~~~~~~

vb_desc_dst turns each request of the write engine into destination segments.
It holds at most one request per queue. A request that waits for a
destination SGL element, or whose tenant is held at its write tag ceiling, is
parked while requests of other queues pass it, so a queue whose table reads or
whose tenant's writes are slow holds up only itself.

The write engine and the mapper keep the following rules, and both sides are
asserted:

- ``o_dst_queue_ready[q]`` is high while the mapper holds no request of queue
  ``q``, in a stage or parked. It is registered and drops in the cycle after a
  request of ``q`` is accepted.
- The write engine sends a request only for a queue whose bit is high. It keeps
  at most one request per queue outstanding, from the request's acceptance
  until the segment with ``last`` of that request has been accepted.
- The segments of one request come out in order. Segments of different
  requests may interleave. Every segment carries the output slot of its
  request, and the lengths of a request's segments add up to its byte count.
- A segment with bytes of queue ``q`` is loaded into the segment output
  register only in a cycle in which ``i_dst_queue_hold[q]`` is low.
- A segment with ``error`` set covers all bytes left of its request and
  carries the request's output slot and the status. Every later request of the
  same job is answered with one error segment.
- The mapper accepts one request and sends one segment per cycle.

A new request enters through a two-entry skid buffer, so
``o_dst_req_ready`` comes from a register. It then passes three stages, each
holding one request:

=====  =======  ==================================================================
Stage  Name     Work
=====  =======  ==================================================================
1      accept   a parked request that may resume, else a new request, is taken
                and its queue marked busy. The cursor RAM and the park RAM are
                read, and their data is kept in a register while the stage is
                held
2      cursor   the cursor from the RAM, or for the first request of a job the
                descriptor from the store. The only wait is for the store port,
                which admission shares
3      segment  one segment per cycle, limited by the bytes left, the 4 KiB page,
                the element and 511 bytes. A used-up element is replaced from the
                queue's element buffer in the same cycle
=====  =======  ==================================================================

When the element is used up and the queue's element buffer is empty, stage 3
parks the request. It writes the cursor back, stores the output slot, the job
and the bytes left in the park RAM, sets the queue's parked bit and takes the
next request from stage 2 in the same cycle. A parked queue may resume once no
table read of it is pending. Resumes are picked round robin and go ahead of new
requests. A resumed request continues from its cursor, or sends its error
segment when the read failed. The last segment of a request writes the cursor
back and clears the busy bit. Because a queue has one request in the mapper at
most, the cursor RAM needs no bypass, and a park record is written at least one
cycle before it is read.

Stage 3 also parks a request while the hold bit of its queue
(``i_dst_queue_hold``) is high, unless its next segment is an error segment
or it needs an element that has not arrived, which parks it for the table
read instead. Such a request would send a segment with bytes, or take an
element of no bytes first. As for a table read, the cursor is written back,
with an element taken in that cycle already in it, and the park record is
written. A held bit per queue records the reason, and a park for the hold
makes no table read of its own, although a read ahead of the next table
beat may start in the same cycle. A held queue may resume once its hold bit
is low and no table read of it is pending, in the same round robin as the
other parked queues. The resume pick reads the hold bits through a register
of its own, which keeps the port off the arbiter and the RAM read address. A
request resumed on a bit that has risen again parks in stage 3, which reads
the bit of its own cycle. Since
a queue has at most one request in the mapper and the park RAM has an entry
per queue, a park for the hold needs no storage but the held bit, and the park
RAM cannot be full. The hold bit is read from a register through a multiplexer
at the queue of stage 3, beside the element checks of the park for a table
read, and stage 3 moves to the next request in the cycle in which it sees the
bit.

The cursor and park RAMs are read in every cycle at the accept candidate (the
resume winner, else the new request), whether it is taken or not. A request
uses the read data in its first cycle in stage 1, and a hold register keeps
that data for the cycles the stage is held. The RAMs of a queue are written
only by stage 3 for its own queue, and a queue is in one stage at most, so the
held data stays equal to the RAM (asserted). The read address therefore does
not depend on stage 3 finishing. Stage 3 ends a request when its bytes fit the
page and the element, compared directly with the bytes left rather than
through the segment length, for the same reason.

A request can park after some of its segments have gone out, when it needs an
element of a table beat that has not arrived or when its tenant is held. Such
a request parks only in a cycle in which the segment output register is empty
or its segment is accepted, and a bit per queue and a counter
(``o_park_count``) hold the requests parked after their first segment, for
either reason. The write engine leaves them out of its write flight count, so
a request parked on a slow table read or on its tenant's hold holds no part of
that budget whether or not it has sent a segment.

The parked bits also go to the cutter, which picks no queue whose bit is set,
and so do the write wait bits of the write engine (``i_write_wait``). A queue
whose destination request waits for a table read or for its tenant's hold,
or whose records wait in the take for the IDs of its stalled tenant, is
therefore offered no new chunk. Only the chunk already offered and one
in the cut stages can still be granted, so the queue keeps the chunks it was
granted before it parked and takes new ones only as fast as its table reads
return. Without this rule the scheduler goes on granting the queue its share
while none of its records can be written. A trace of tb_measure_slow_sgl
(``make test`` with a monitor added to the testbench) on the tree before this
rule showed the slow tenant's two queues holding 75 chunks 3,500 cycles after
their doorbells, and every output and landing slot of the pipe both were bound
to. The other tenants' queues bound to that pipe waited behind them while the
other pipe stood idle. The rule does not bound the chunks granted before the
first park, about one grant-to-request latency (read, landing, pipe and take)
at the queue's share. A queue parked for the hold takes new chunks only as
fast as its tenant's write responses return, for the same reason.

A queue is also held out while its tenant is stalled and at its take limit,
because its next record then waits at the take after each held request
ends, until responses bring the tenant below the limit, with none of its
requests in the mapper to park. Without the wait bit a stalled tenant of one queue with 16-byte
destination elements and 256-byte chunks is granted its full share in that
time, and its chunks fill the 64 landing and 48 output slots of the pipe so
that every other queue of the pipe stops. A flowing tenant at
TENANT_WRITE_TAGS (48) is not held out. Its tags return within a normal
write response time, its chunks are written soon after, and holding it out
would take grants from a tenant that is entitled to them, such as the
weighted tenants of the write fairness case.

Each queue has at most one table read pending. Stage 3 writes the read (table
address and lanes) to the queue's entry of u_fetch_ram and sets the queue's
request bit, and an arbiter issues the requested reads round robin through a
two-entry queue to the control read unit. A read that waits for a control tag
therefore never stops stage 3. The next beat of two table entries is requested
while the current element is in use, once the buffer is empty and the stream
goes on past the element. After a failed read no further read is made for the
job.

The element buffer is read in every cycle at the queue of stage 3, or of stage 2
while stage 3 is empty. An element that arrives in the cycle of the read is
taken from the bus instead. A request that enters stage 3 behind another one
and needs a new element at once waits one cycle for the read.

=================  ===========  =====  ==============================================  ==================
RAM (vb_ram_1r1w)  Depth        Width  Contents                                        Written
=================  ===========  =====  ==============================================  ==================
u_cursor_ram       NUM_QUEUES   214    address, bytes left in the element and in the   park, last segment
                                       stream, table address, entries left, status
u_park_ram         NUM_QUEUES   24     output slot, job and bytes left of the request  park
u_element_ram      NUM_QUEUES   192    two table entries                               table read returned
u_fetch_ram        NUM_QUEUES   72     table read of the queue                         read requested
=================  ===========  =====  ==============================================  ==================

Per queue the mapper also keeps in flip-flops the loaded job, the two valid
bits of the element buffer, the status of the last table read and the busy,
parked, held, pending, stale and request bits.

The mapper sees no abort and no tenant reset. A parked request completes when
its table read returns, with the read status when the read failed, so its
output slot is always released and the reset's wait for output slots ends. A
request parked for the hold resumes once write responses of its tenant bring
the tenant below the hold. A held tenant sends no segment with bytes, so its
count only falls as the bus answers its writes and the hold always ends. The
request then writes its remaining segments like any request sent before a
reset or an abort. A queue is enabled only when it is idle, so no request of
it is in the mapper at a restart. When the next job of a queue is loaded while
a table read of its previous job is still pending, the read is marked stale
and dropped on arrival, and the new job waits for it parked, not in a stage.

With one-segment requests on eight queues and every handshake ready, the
mapper accepted 1.000 requests and sent 1.000 segments per cycle
(``make test-desc``, run ``desc_dst``). ``make synth UNIT=vb_desc_dst
HIERARCHY=1`` at the ASAP7 slow corner with a 1,875 ps clock gives 28,439
cells (nine of them fakeregfile_64x64 macros), 5,869 um2 and a worst slack of
+324.5 ps.

Write engine
------------

The write engine of vb_dma turns finished output slots into payload writes and
retires each chunk once its writes are acknowledged. A handover from a pipe is
stored as a record at the index of its output slot, so the record store holds
every output slot without a FIFO. Records are linked into one list per queue in
handover order, which is the queue's output order because a queue keeps its
pipe until all its chunks have retired.

Take
~~~~

The scheduler's grant owns the tenants' shares, also when the payload writes
are the bottleneck. The take keeps that order rather than weighting the
tenants a second time. It moves at most one record per cycle from the heads
of the queue lists to the held register, which sends the destination
request, and it takes the record that left its pipe first among the heads
that can be written. Back pressure from the W channel then fills the output
slots and the landing slots, and the landing slots are handed out by the
scheduler's DWRR. Two weighted orders in series each reshuffle the other's
output, and the written shares then follow neither.

A record at a list head is ready when it writes nothing, or when vb_desc shows
its queue ready on ``o_dst_queue_ready``, the queue has no request of its own
outstanding and its tenant is under its record and write tag limits. A
queue's request is outstanding from its take until the segment that ends it
is accepted, or until the held register finds that the record writes nothing
after all. A record writes nothing when it is discarded, carries an error
status, has no bytes or belongs to a tenant whose reset is in progress. A
record taken as writing nothing is never written, because its queue was not
checked for a free request.

Every record gets a handover stamp, a 10-bit count of the cycles with a
handover, and a 2-bit age. The age of every stored record steps each time the
low 8 bits of the count wrap, and a record whose age has stepped twice is old.
Young records are therefore less than 512 stamps apart, within half the stamp
range, and a modular compare orders them. A record is express and old at once
when its ``out_done.express`` bit is set (a chunk granted in the scheduler's
express class), or when it is appended to the empty list of a queue with no
request outstanding and no record in the take. The writes of an express job or
of a queue that was idle then do not wait behind the backlog of the other
queues (a 64-byte job of an idle queue beside 63 queues whose writes fill the
W channel). The express chunks of a queue are its oldest chunks in flight,
because an express job starts only on a queue with no granted chunk that has
not retired and a normal grant ends the queue's express chunks, so an express
record never passes a record of its own queue. The bit is used only here, and
the held register does not keep it. The head of each list keeps its record's
stamp and age in registers.

The take runs in three registered stages.

=======  =======================================================================
Stage    Work
=======  =======================================================================
group    the ready masks of the cycle before are registered. In each group of
         eight queues the young ready head with the oldest stamp is found, every
         pair compared once, and its queue and stamp are registered
queue    a record that writes nothing is picked first, round robin over the
         queues. Otherwise, while the write flight budget has room, an old
         ready head round robin over the queues, else the oldest of the eight
         group winners that are still ready. The queue in the update stage is
         left out
update   the head record is read from the record RAM into the held register,
         the list moves to the next record and the queue's request is marked
         outstanding
=======  =======================================================================

The ready masks are a cycle old, and the group winners two. A winner is
checked again against the ready mask and the update stage in the queue stage,
and every list that changed in the cycle before was the one in the update
stage, which is masked, so a stale bit never takes a record twice.

Records that write nothing are taken ahead of records that write, one per
cycle, so an abort or a tenant reset drains its records at the take rate even
when the writes are saturated. A record of a resetting tenant is discarded in
the held register, and its output slot is released without a write.

A queue whose destination SGL element is still being read holds up only its own
list. Its head grows old while it waits and is taken ahead of the young heads
once its queue is ready again, which is its place in the handover order.

Because a queue has one request outstanding, a queue can move at most one
record per trip from the take to the segment that ends it. The take therefore
keeps a write flight budget. A writing record counts from its take until the
mapper accepts its request (or the held register releases it as writing
nothing), and again from its first segment at the segment skid until the
segment that ends it is accepted. A request inside the mapper is not counted,
and one parked there after its first segment is subtracted through
``o_dst_park_count``, so a request parked on a slow SGL table read or on its
tenant's hold holds no part of the budget. A writing record is taken only
while fewer than WRITE_FLIGHT_MAX (2) are counted, so the choice is made as
late as the W channel allows and the oldest ready head is the one taken.

The pipes hand records over in the order of their dispatchers, which serve
the landed chunks of a pipe round robin by queue, so the handover order
follows the grant order up to that interleaving.

Destination and write tags
~~~~~~~~~~~~~~~~~~~~~~~~~~

The request carries the record's output slot, and every segment returns it.
Segments of different requests may interleave, so the byte offset, the record
entry and the queue are kept per output slot, written when the request is sent
and read by every segment. Up to NUM_QUEUES requests can be outstanding, one
per queue.

Every segment with bytes takes a data write tag and becomes one burst with the
tag as its AXI ID. A tag is held from the address phase to the write response,
about 280 cycles when the memory answers in 500 ns (267 cycles of latency, up
to nine beats and the registered response). Sixty-four tags of 256-byte bursts
then carry about 58 bytes per cycle, above the 32 bytes per cycle of the W
channel, so the tags do not limit the write bandwidth at that latency.

The write engine counts the tags each tenant holds. A tenant at
TENANT_WRITE_TAGS (48) tags is left out of the take until a response brings it
below, so a tenant always leaves 16 tags to the others. The small tenant of
the fairness case at weight 1 needs 35 tags at its share, so the limit never
holds a tenant that flows. A tenant whose writes are answered slowly is
stalled and held to STALLED_WRITE_TAGS (16).

Both limits are checked when a record is taken, and a record over small
destination elements can make many bursts (up to 18 for a 256-byte chunk over
elements of 16 to 48 bytes). The bursts of records already taken are
therefore held at a ceiling of WRITE_TAG_CARRY (8) tags past the limit, 56
tags for a flowing tenant and 24 for a stalled one. The hold acts in the
destination mapper, which parks the held request and passes the requests of
other queues, so the segment stream never waits for a tenant. A segment at the
segment skid waits only for a free tag and for room in the burst and write
descriptor queues.

The write engine keeps an issued count per tenant, the tags it holds and its
segments with bytes in the segment skid. A segment is counted when the skid
accepts it, with its tenant looked up from its output slot, and stays counted
through its tag until the write response. The mapper's segment output register
holds at most one segment that is not yet counted, so the hold of a tenant is
set when its next count reaches the ceiling less one. It is cleared when the
next count is WRITE_HOLD_ROOM (4, in vb_dma_pkg) below that, so a released
tenant sends at least four segments before it is held again and a held request
is not resumed for one segment at a time. The hold flags are registered per
tenant, and the take registers them per queue through its queue tenants, from
the same next values, as ``o_dst_queue_hold``. The mapper decides a segment on
the bit of the cycle before it is presented, and that bit was formed from the
count of the same cycle, so the segment decided then is the one that is not
yet counted.

The next value of a tenant's stall flag can only rise in the cycle after the
ages step. So that no segment is decided on the flowing ceiling in that cycle,
the hold bits sent to the take use the stalled ceiling in the cycle at whose
end the ages step for a tenant with a tag at age 6 whose data has gone out,
as well as whenever the next stall flag is set. The hold state, which keeps
the hysteresis, uses the stalled ceiling only while the next stall flag is
set. A tenant answered in 321 to 384 cycles has a tag at age 6 at almost
every step and is never stalled, and with the early ceiling in its state it
would stay held from 52 to 55 issued segments. It is held for the one cycle
of each such step instead. The stall flag and the take's limits are not
changed by this. From the cycle in which its next stall flag sets, the
issued count of a tenant at 24 or more does not rise, so its IDs on the bus
rise by at most the eight bursts that can be past the mapper. These are one in
the segment output register, two in the segment skid, three in the payload
burst queue and two in the address skid of vb_dma_axi_wr. The payload burst
queue has three entries for this reason, one fewer than the write descriptor
queue. A tag ages from the cycle after its last beat enters the W skid, and
the beat reaches the port a cycle or more later, so a write has been 448
cycles without a response at the port no earlier than the cycle in which the
next stall flag of its tenant sets.

==========================================  ==================================
Invariant (asserted in vb_dma_wr_ctrl)      Rule
==========================================  ==================================
issued count                                equal to the tags held plus the
                                            segments with bytes in the skid
ceiling                                     the issued count of a tenant, with
                                            its segment in the mapper's output
                                            register, never exceeds 56
stalled ceiling                             from the cycle in which a tenant's
                                            next stall flag sets, that count
                                            does not rise while it is 24 or
                                            more
hold contract                               a segment with bytes is first
                                            presented only in the cycle after
                                            its queue's hold bit was low
queue hold                                  the hold bit of a queue with a
                                            request outstanding equals the
                                            hold flag of its tenant
issued total                                equal to the sum of the issued
                                            counts
reserve ceiling                             from a cycle in which the issued
                                            total is 48 or more, the count of
                                            a tenant at 8 or more does not
                                            rise
reserve bound                               the counts of 10 or more of
                                            tenants not in reset add up to at
                                            most 49
reserve small                               a tenant held by the reserve has
                                            an issued count of 8 or more or a
                                            late tag
==========================================  ==================================

The hold is a stricter form of the ceiling on tags, because the tags a tenant
holds never exceed its issued count. A tenant stays held only while its issued
count is at least its take limit plus 4, when it holds at least its limit plus
2 tags and the take takes no record of it. The only exception is an age step,
after which the take's registered limit follows the stall flag two cycles
later than the hold. The requests that a hold parks are therefore the ones
already taken, at most one per queue, and they keep their output slots and
record entries, which the tenant's limits of the record table already count.
Segments of one request keep their order, because a held request resumes from
its cursor, and requests of one queue keep theirs, because a queue has at most
one request in the mapper. Segments of different tenants are not ordered.

A segment of a tenant below its ceiling therefore waits for no write response
of another tenant while a data write tag is free. At the mapper it waits for
the requests ahead of it in the three stages and for the resumes picked before
its request. A held request leaves stage 3 in the cycle in which it sees its
hold bit, and after each release the held tenant sends at most
WRITE_HOLD_ROOM + 1 segments before it is held again, whichever of its parked
queues resumes. A release of a held tenant with ``n`` parked queues
therefore delays the requests of other tenants in the mapper by at most
``2 * n + 5`` cycles (a resume and a park cycle per queue and five segments),
9 cycles for a tenant of two queues, and a release follows at least four
write responses of the held tenant. Beyond the mapper a segment waits only
at the segment skid, for the two skid entries and the four write descriptors
ahead of it, as every segment does. These bounds follow from the rules above
and have not been measured.

The ceilings alone do not keep the pool of 64 tags from running out. Two slow
tenants can hold all 64 tags before either is stalled, and three stalled
tenants may hold 24 each plus the carry. A segment of another tenant would
then wait at the head of the segment skid for a free tag, with the segments of
every tenant behind it, until a response of the slow tenants returns. A shared
reserve of WRITE_TAGS_RESERVED (16) tags prevents this.

The write engine keeps the issued total, the sum of the issued counts, in a
counter of its own. The reserve is in use from the cycle after one whose next
total is 48 (64 less the reserve) or more, and it is released once the next
total is WRITE_HOLD_ROOM below that, at 44. While it is in use, every tenant
whose next issued count is WRITE_TAGS_SMALL (8) or more is held at the
destination mapper through the same hold flags, and its records are left out
of the take through the same limit flags, both formed from the next values
and registered. A tenant below 8 is held by the reserve only when one of its
tags has reached age WRITE_LATE_TICKS (6), 321 to 384 cycles after its data,
which a write answered in 500 ns never reaches. Without that term, slow
tenants that each stay below 8 would take the reserve between them, three of
them one after another up to 8 and 7 beside one held at 49. The late flag of
a tenant is registered from the tag ages. The rule does not depend on the
stall flags, so it also bounds slow tenants before they are stalled. A
tenant whose reset is in progress takes no new record, and a hold at 8 would
stretch the drain of its requests in the mapper to one round trip per eight
bursts, so the reserve holds it only at STALLED_WRITE_TAGS (16) or more, and
a tenant in reset still leaves the others about 30 tags. The late flag also
lowers the tenant's buffer cap (Scheduler).

The mapper decides a segment on the hold bit of the cycle before, so from a
cycle in which the reserve is in use a tenant at 8 or more gains no segment.
A tenant below 8 can gain its segment in the output register and one more,
and it then stops at 9. With the reserve released the total is below 48, so
the issued counts with the segment in the mapper's output register add up to
at most 49 a cycle later. Together these give the bound that is asserted:
the tenants whose count with the output register segment is 10 or more hold
at most 64 - 16 + 1 = 49 issued segments, and so at most 49 tags, tenants
in reset left out of the sum. The bursts
past the mapper (two in the segment skid, three in the payload burst queue and
two in the address skid) are inside the issued counts, so only the output
register adds to the bound. At least 15 tags are therefore left to the
tenants below 10, and a tenant that needs about five tags (1 KiB jobs
answered after 30 cycles) finds them while slow tenants hold the rest. When
the payload writes are the bottleneck, tenants that issue many share about
49 tags, which at 500 ns writes still carry about 44 bytes per cycle, above
the 32 of the W channel. A single tenant is held at 49, below its flowing
ceiling of 56.

A held tenant is always released. Its own issued segments are past the
mapper and are never held, and each of them gets a tag because the tags are
released by responses of every tenant, so each returns its response. Its
count then falls below 8 and its late tags are answered, which releases it
whatever the total, or the total falls to 44. A tenant that the reserve holds near 8 can be released for one
segment per response of its own, and the hysteresis then does not apply.

The hold keeps per tenant a 7-bit issued count, a hold flag and a late flag,
the issued total and the reserve state, and per queue a hold register and a write wait
register in the take and a held bit and a copy of the hold bit in the mapper,
408 flip-flops in the default build. It needs no RAM and no queue, because a
held request keeps its place in the park RAM of the mapper.


Every tag has a bit that is set
when the last W beat of its burst enters the W skid (``o_data_done_valid`` of
vb_dma_axi_wr with the tag) and a 3-bit age that steps every 64 cycles while
the bit is set. Both are cleared when the tag is taken, so a tag released late
never marks its next tenant. A tag at age 7, 385 to 448 cycles after its data,
marks its tenant stalled, and the flag is registered. A normal response
arrives 250 to 280 cycles after the data. The age counts from the data and not
from the address, because when the writes are the bottleneck a burst waits for
the W channel for several hundred cycles after its address, and a flowing
tenant would look stalled.

Retirement
~~~~~~~~~~

Every taken record gets an entry of the record table from a free list of 160
and keeps it until it retires. The entries of one queue form a chain in take
order, and only the oldest entry of each queue can retire. A write response
finds its entry through its ID, so responses may return in any order.

=====================  =========================================================
Event                  Rule
=====================  =========================================================
take                   the entry is appended to its queue's chain, and becomes
                       the queue's oldest entry when the chain is empty
segment with bytes     the entry's burst count goes up, and the tag points to
                       the entry
write response         the burst count of the tag's entry goes down, and the
                       first error is kept
retirement             round robin over the entries that are the oldest of
                       their queue, have seen their last segment and have no
                       burst outstanding, one per cycle. The pick is
                       registered and the entry retires the next cycle, when
                       the next entry of the chain becomes the oldest
=====================  =========================================================

A slow write response therefore holds back only the later chunks of its own
queue, but those chunks keep their entries after their own writes are
answered. The tag limit does not bound them, and the bytes one tenant may have
in flight allow more chunks than the table has entries. The take therefore
counts the entries of each tenant from its queue stage to retirement, which
includes the records in the update stage, the held register and the held
FIFO.

=======================  ======  ==============================================
Parameter                Value   Use
=======================  ======  ==============================================
TENANT_ENTRIES_KEPT      4       entries every tenant can always get
SHARED_ENTRIES           96      entries above the kept ones, shared by all
                                 tenants
TENANT_ENTRIES_MAX       80      entries one tenant may hold
=======================  ======  ==============================================

A tenant that holds at least TENANT_ENTRIES_KEPT entries while the shared
entries are used up, or that holds TENANT_ENTRIES_MAX, is left out of both the
writing and the no-write pick of the take. The three terms of the limit (at
TENANT_ENTRIES_KEPT, at TENANT_ENTRIES_MAX, shared entries used up) are
registered from the next counts, so every pick sees the one before it. Each
term is formed for both outcomes of the queue stage, and the taken tenant only
selects between them, which keeps the counters off the path through the pick.
The counted records never exceed the 160 entries, so a record that reaches the
in-order held FIFO always finds a free entry and never stops the records of
another tenant behind it.
A tenant whose chunks wait for a slow response holds at most half the table,
and the other half is left to the other tenants. Every tenant keeps its four
entries even when several tenants wait at once, so its retirement never stops,
although it may slow down to four chunks in flight.

Descriptor engine
-----------------

Fetch
~~~~~

The fetch sequencer reads up to four descriptors of one queue per control read
and allocates their job entries before the request, so every returned beat has
a place. A queue may fetch while its ring holds unfetched descriptors, it is
enabled, has no error and is not discarded, and the limits below allow it.

Work fetched ahead of the scheduler is bounded in bytes, not in jobs. The
charge of a job with ``r`` source bytes not yet cut into chunks is ``r``
limited to the range 16 to 8,192, so a job with no source bytes is charged 16.
Per queue the engine keeps in flip-flops:

================  =====  ==================================================
Register          Bits   Contents
================  =====  ==================================================
``ahead_r``       20     sum of the charges of the queue's admitted jobs
``inflight_r``    7      descriptors requested and not yet admitted, at most
                         64 because of the entry limit below
``class_r``       4      size class of the last admitted job, the charge
                         rounded up to a power of two (4 to 13), reset 8
``ahead_ok_r``    1      ``ahead_r + (inflight_r << class_r)`` is below
                         8,192
================  =====  ==================================================

Admission adds a job's charge once its key lookup has answered. A job that
fails a check or its key lookup is charged 16. Every pass of the cutter that
cuts a chunk or ends a job subtracts the drop in that job's charge, and the
pass that ends a job (last chunk, zero-length chunk, a stop on an error or the
skip of a failed job) subtracts all that is left of it. The sum therefore
returns exactly to the charges of the other jobs, and a job longer than 8 KiB
changes ``ahead_r`` only in its last 8 KiB. Because the cutter runs at most
one chunk ahead of the grant, ``ahead_r`` counts at most 256 bytes that are
cut but not granted. A fetch adds its count to ``inflight_r`` and an admission
takes one off. The events are registered before they change the counts, and
the flag is recomputed in the next cycle for the at most three queues they
touched. A fetch request clears its queue's flag at once, so the queue is not
picked again on a flag that does not yet include the request. Enable and
clear set all four to their reset values.

A fetch on a shared tag needs ``ahead_ok_r``, fewer than 64 entries for the
queue, the tenant's job cap and the read limits above. Its count is the
smallest of five, the descriptors on the ring, the ring end, the 4 KiB page,
the free entries and ``1 + ((8191 - ahead_r) >> class_r) - inflight_r`` (at
least 1, from the values at the claim). The count can be zero, as described
under Fetch pick. A ring of 4 KiB jobs therefore holds its current job and
one or two fetched jobs. A ring of 16-byte jobs is limited by the 64 entries
and the tenant cap. The 8 KiB limit covers a descriptor read of about 300
cycles at the rate of the whole engine, so one queue alone is never left
without an offer.

Job entries
~~~~~~~~~~~

Three round-robin arbiters choose the next queue to fetch, in this order:

1. a queue with no job in the table, on a priority control tag;
2. a queue holding fewer than ``NUM_JOBS / NUM_QUEUES`` (4) entries, those of
   descriptors in flight included;
3. any other queue that may fetch.

When shared entries run short, every entry released goes first to a queue
that holds fewer than four, so the backlogged queues share the table about
equally and none is
left with its reserved entry alone. Such a queue would offer one job and then
nothing for a job's lifetime while its ring stays full, and it would lose its
scheduler turns.

Fetch pick
~~~~~~~~~~

The pick takes three cycles, so that no path runs from the job counts through
their compares and a 64-way arbiter into the claim:

=====  =======  ===============================================================
Cycle  Name     Work
=====  =======  ===============================================================
1      flags    the request flags of the three classes are computed for every
                queue and registered (``prio_req_r``, ``low_req_r``,
                ``norm_req_r``), the tenant job caps from the register block
                one cycle before (``cap_jobs_r``)
2      pick     each class has a vb_desc_pick, a round-robin arbiter whose
                winner (valid, index, one-hot grant and the queues above it) is
                registered
3      claim    in FETCH_IDLE, the class is chosen from the registered winners
                and the free tags, the winner is checked again, and the tag is
                claimed
=====  =======  ===============================================================

A class's pointer moves past its winner only when the winner is claimed, so a
winner that is not taken keeps its turn. The flags are one cycle and the
winners two cycles behind the state, and three rules keep a stale flag from
granting:

- A fetch request forces its queue's flags to zero in the cycle of the
  request, and a winner picked in that cycle is dropped when it is the same
  queue. The claim in the next cycle therefore never takes the queue just
  fetched, and from the cycle after the flags include the request itself.
  Between a claim and its request the sequencer is busy for at least five
  cycles, so the claim's tag and read counts are in the flags before the next
  claim. The entries allocated in the last cycle of the pass can be missing
  from the flags of other queues that the next claim uses, and such a claim
  can find no free entry or no room under the cap, which ends it with a count
  of zero as below.
- In the claim cycle the winner is checked for what stops fetch at once: the
  engine and queue enables, the error state and the discard, and for the
  shared classes ``ahead_ok_r``. A winner that fails the check with a tag of
  its kind free claims nothing and holds back the classes below it in that
  cycle, so a lower class never passes a queue of its class. The next winners
  come from flags that include the change.
- Every other change comes from outside the sequencer (a doorbell, a released
  entry, a retired read, a cap write) and reaches the claim two cycles after
  it happens, as if it had arrived two cycles later. Of these, only an SQ_TAIL
  written back to the fetch pointer and a lowered CAP_JOBS can take away a
  queue's right to fetch. The count is computed from the tail and the cap seen
  at the claim and in the cycle after it, so it then comes out zero. A pass of count
  zero allocates nothing and sends a request of count zero, which the control
  read unit accepts at once without a bus read. Its tag is done at once and
  retires in order behind the earlier reads of the queue, with SQ_HEAD moving
  by zero.

The class order, the round robin inside a class and the cap rule therefore
hold exactly, with the flags of one cycle compared. A doorbell on an idle queue
reaches the claim two cycles after it is seen, and one queue fetches at most
four descriptors in nine cycles.

Destination mapping
~~~~~~~~~~~~~~~~~~~

The mapper turns a write engine request into segments in three stages, and it
holds at most one request per queue:

=====  ========  ===========================================================
Stage  Name      Work
=====  ========  ===========================================================
1      accept    a resumed request, else a new one, is taken, the queue is
                 marked busy, the cursor RAM and the park RAM are read and
                 their data held while the stage is held
2      cursor    the cursor is loaded, or the job's descriptor is read from
                 the store for its first request
3      segment   one segment per cycle, limited by the page, the element and
                 the bytes left, the next element taken from the queue's
                 element buffer
=====  ========  ===========================================================

The next table beat of two elements is read while the current element is in
use. When a request needs an element that has not arrived, the segment stage
writes the cursor back, stores the output slot, job and bytes left in the park
RAM, marks the queue parked and takes the next request. A request whose next
segment has bytes while the write engine holds its queue
(``i_dst_queue_hold``) is parked the same way. Parked queues resume ahead of
new requests and round robin among queues, one parked for an element once its
element buffer is filled or holds a read error, and one parked for the hold
once its hold bit is low and no table read of it is pending. The last segment
writes the cursor back and clears the busy bit. Because a queue has one
request in the mapper at most, the cursor RAM needs no bypass. The only wait
in stage 2 is for the descriptor store port, which is shared with admission.

Completion writer
~~~~~~~~~~~~~~~~~

vb_desc_cmpl writes the completions of one queue per run. A run takes the done
jobs from the head of the queue's list, reads each job's cookie from the
descriptor store and sends the entries as one burst of up to eight beats on a
control write tag. A queue whose completions are dropped, because of its error
state or a discard without abort, releases its entries two per cycle instead
and writes nothing.

A writing run takes at most 16 entries, stays inside one 256-byte line of the
ring and before the ring end, and takes no more entries than the ring has room
for, ``(CQ_HEAD - CQ_TAIL - 1) mod size``. A dropping run is limited only by
the 16 entries and the queue's job count. The limits are computed in the cycle
after the claim from the claimed queue's own state, its drop flag included, so
they never depend on the run before. A run limited to zero returns to idle
without writing and keeps the queue's check, so the queue is claimed again
once it may run.

The drop flag can change during the walk, when a completion write of the queue
is answered with an error or a tenant reset starts, and a run claimed as
dropping can become a writing run when CTRL.ABORT is written in its claim
cycle. The flag is therefore read again in ``CMPL_ADDR``. A run whose queue
now drops its completions goes to ``CMPL_FREE`` and releases its entries
without writing, and a writing run raises its address request only while a
tag is free for its class.

Per queue the writer keeps:

=================  =====  =====================================================
Register           Bits   Contents
=================  =====  =====================================================
``check_r``        1      the head may be done: set when the head job is done,
                          when the discard settles and after every run of the
                          queue, cleared at the claim
``express_r``      1      the queue has an express job whose completion is not
                          written: set by the chunk broadcast of the first
                          chunk of an express job, cleared in ``CMPL_FINISH``
                          of a run that took ``express_job_r``, at enable,
                          at tenant clear and while the queue is discarded
``express_job_r``  8      job number of the queue's last express job, written
                          with ``express_r``
=================  =====  =====================================================

A queue may be claimed when ``check_r`` is set, it holds a job, and it drops
its completions or its ring has room and a tag is free for its class. It is
then an express request when ``express_r`` is set and it holds at most two
jobs (``EXPRESS_JOBS``), and a normal request otherwise. The job limit keeps
busy queues out of the class. Queues rung together after an idle time each
start an express job, and without the limit every one of them would keep the
class until its express job is written, however many jobs it holds behind it,
so the job of a queue that is really idle would wait behind up to 63 express
requests. Two jobs cover a queue that posts two jobs with one doorbell. The descriptor engine's chunk broadcast (``chunk_t.express``,
copied from ``grant_t.express``) marks the first chunk of a job that the
scheduler granted in the express class, one cycle after the grant and long
before the job can be done. A broadcast of a discarded queue sets nothing.

A run of an express queue takes the done jobs from the head as any run does,
so normal jobs that are done ahead of the express job are written in the
express run and the queue's order is kept. A run that stops before the express
job, because of its limits or because the job is not done, leaves the queue
express, and its next run is claimed in the express class again. At
``CMPL_PREP`` the run copies ``express_job_r`` of its queue, and the walk
notes when it takes that job. ``CMPL_FINISH`` then clears ``express_r``,
whether the entry was written, dropped or written as ABORTED, unless the
broadcast marked another express job of the queue during the run, which keeps
the class for that job. A later express job of a queue overwrites the job
number. It is behind the earlier one in the queue's order, so a run that
reaches it has taken the earlier one. A claim whose walk finds nothing ends
without ``CMPL_FINISH`` and keeps the class.

Every express job leaves the table through a run of its queue, so the class
ends with it. Queue enable, tenant clear and discard clear ``express_r`` as
well, and outside its own run an express queue always holds a job
(a_express_held), so no class is left over for the next job of a queue that
is enabled again or whose tenant was reset.

Completion pick
~~~~~~~~~~~~~~~

The pick takes three cycles, so that no path runs from the ring pointers and
job counts through a 64-way arbiter into the run registers. It runs in every
cycle, also during a run, so a run that ends finds registered winners.

=====  =======  ===============================================================
Cycle  Name     Work
=====  =======  ===============================================================
1      flags    the express and normal requests of every queue are computed
                from its registers, the ring pointers and the busy tags and
                registered, the queue claimed in the cycle left out
2      pick     each class has a vb_desc_pick whose winner (valid, index,
                one-hot grant and the queues above it) is registered
3      claim    in ``CMPL_IDLE`` the class is chosen, the winner is checked
                again, and the queue is loaded into the run registers and its
                ``check_r`` cleared
=====  =======  ===============================================================

The claim takes the express winner when the last claim was normal or no normal
winner is valid, and the normal winner otherwise, so while normal requests
wait, express and normal claims alternate. An express run needs a free tag and
fewer than four tags held by express writes, and a normal run needs two free
tags. Express writes therefore hold at most four of the eight tags, normal
writes at most seven, and at least three tags stay within reach of the normal
class while express writes hold their four. A writing queue without a tag for
its class makes no request, so a dropping queue, which needs no tag, is not
held behind it. In the check the winner's ``check_r``, and for an express
claim its ``express_r``, must still be set. When the chosen winner fails the
check, the other class's winner is claimed if it passes. A class's pointer
moves past its winner only when the winner is claimed, and the claim drops a
winner of the claimed queue picked in its cycle in both classes.

The flags are one cycle and the winners two cycles behind the state. Only the
writer takes tags, in ``CMPL_ADDR``, at least three cycles before the next
claim, so a winner never counts a taken tag as free. A queue's ring room only
grows while it is not running, and its ``check_r`` is set in the same cycle as
its tail moves at the end of its run, so no flag of the queue is computed from
the tail before the run. A winner whose drop flag has changed since its flags
were computed is claimed with the limits of its present state.

Wait bounds
~~~~~~~~~~~

A run lasts at most ``R`` = 110 cycles when the descriptor store grants every
cookie read and the memory takes a W beat in every cycle. Of these, 21 cycles
are the writer's own (claim, preparation, a walk of 16 jobs and its last
cycle, address and finish) and 89 are the W channel: the burst follows at most
nine payload bursts of up to nine beats, the eight in the order queue of
vb_dma_axi_wr and one that wins the address round robin before it, and then
sends its own burst of at most eight beats.

A run may also wait for a tag. With completion writes answered within ``L``
cycles of their last W beat, the tag wait is at most ``W = L + 3`` cycles.
Every tag held at a claim belongs to a run whose burst has been sent, so its
response returns within ``L`` cycles, and it is seen by the flags, the
winners and the claim in the three cycles after. While a class waits for a
tag, the other class is claimed, so the wait overlaps that class's runs, and
the run in progress when the tag returns ends within ``R``.

The head job of a queue is done in cycle ``d``. Its ``check_r`` is set in
``d+2``, its flags in ``d+3``, its winner in ``d+4``, and its run, once
claimed, requests the address four cycles after the claim. With ``X`` other
express requests ahead of it in the express round robin, and ``N`` normal
requests ahead of it in the normal one:

======================  ===========================  ===========================
Request                 Claim, cycles after d        Bound at L = 267
======================  ===========================  ===========================
express                 ``4 + (X + 1) (2R + W)``     494 cycles at ``X = 0``
normal                  ``4 + (N + 1) (R + W)``      24,324 cycles at ``N = 63``
normal beside express   ``4 + (N + 1) (2R + W)``     31,364 cycles at ``N = 63``
======================  ===========================  ===========================

Between two claims of its class a request waits for the run of its class, one
run of the other class when both classes wait, and the tag wait that overlaps
the other class's run.

``X`` is at most ``NUM_QUEUES - 1``, because a queue makes one express
request at a time and the round robin claims every other express request at
most once ahead of it. What keeps ``X`` small is the scheduler's express rule
(Scheduler): an express job starts only on a queue that has run out of work
and has no granted chunk that has not retired, and a tenant starts an express
job only while it has spent at most 256 bytes of express grants in the budget
period. A tenant whose smallest charge is ``n`` bytes therefore starts at most
``floor(256 / n) + 1`` express jobs per budget period, the express picks of
the interface specification (Scheduling), and queues that stay backlogged
start none. The last row needs an express request at every other claim, which
only that budget can supply.

The express completion of a queue beside 63 backlogged queues, which start no
express jobs, requests its address within ``8 + 2R + W`` cycles of its job
being done, 498 cycles at ``L = 267``, and within 228 cycles when no express
write holds a tag at ``d``, because the tag wait applies only when four
express writes or all eight tags are out. This holds also when the queue's
previous completion was written shortly before, when a normal job of the
queue follows the express job, and when normal jobs of the queue are done
ahead of it.

One queue whose completion writes are answered slowly holds up to seven tags
with its normal runs, one per run, so the normal requests of other queues
wait for its responses. The tag limits keep three tags in reach of the normal
class and give the express class its own share, but no tenant has a tag cap.

Runs do not overlap. Most of a run in the busy case is the wait of its burst
behind payload bursts in the W order queue. A second set of run registers
(about 1,300 flip-flops for 16 jobs, statuses and cookies) would let the next
walk proceed during that wait but not the next burst's data, so it would
save only the walk of a busy run. Hiding the wait would need a set of run
registers for every burst the order queue holds.

Scheduler
---------

The scheduler runs deficit weighted round robin at two levels, over tenants
and, inside the chosen tenant, over its queues. A client's quantum is its
weight times 512 bytes at the tenant level and times 256 bytes at the queue
level, and a grant charges the chunk's source bytes (16 for a chunk of length
zero). A turn starts with one quantum on top of the deficit carried from the
last turn, at most two quanta in all, and lasts while the deficit is positive,
so it ends at most one chunk below zero. A round ends when no eligible client
may start or continue a turn. A holder between two offers keeps its turn for up
to 8 blocked cycles, counted from its grant. The first three of them are the
offer hazard after the grant, and an offer is selected a cycle after it is
sampled, so the holder keeps its turn when its next offer is back by the
eighth cycle after the grant.

A client that may start or continue a turn and offers a chunk under its caps,
but finds no landing slot or read tag on its queue's pipe, holds the round of
its level open for up to ``ROOM_HOLD_CYCLES`` (32) blocked cycles, counted
from the level's last grant. The clients that have spent their turn wait
meanwhile, and the next free entry of that pipe goes to the waiting client by
its rank. Without the hold a pool that is full on one pipe ends the rounds of
the tenants bound to that pipe while the tenants of the other pipe start new
turns. In ``make test TESTS=tb_measure_fair_full_two_queues_s1`` (16-byte
jobs at weight 1 beside 4 KiB jobs at weights 2, 4 and 8, two queues each)
the tenants of 4 KiB jobs were up to 13.5% over their share in a window
without the hold and are within 6.9% with it (8.4% over seeds 1 to 8). With one pipe every queue lacks
room at the same time, so no level is blocked and the hold never counts.

Clients are picked in this order at each level:

1. an express client;
2. the holder of the current turn;
3. a client with credit left from an earlier turn in this round, the first
   after the last granted client;
4. a client that has not had its turn in this round, the first after the last
   granted client.

A client gains no rank by turning backlogged. When room is scarce, grants go
out one at a time as landing slots and read tags free, and a rank given on
every rising edge of the backlog would let a queue that pauses between jobs
take each free slot ahead of a sibling that stays backlogged. Only the express
rule below serves a newly active queue early, and it is limited per budget
period.

An express job starts on a queue that offers the first chunk of a job, has run
out of work at least once since its last grant, has no granted chunk that has
not retired and a deficit above -256, while its tenant owes less than a
quantum and has budget left (below). A queue drops its debt as soon as it has
neither backlog nor a chunk in flight, so a queue that is idle at its doorbell
meets the deficit condition whatever express jobs it took before. The later
chunks of the job stay express while the queue's deficit is above -512,
whatever the tenant's budget and debt, and the request stage reads that from
a second flag of the queue credit unit, a constant compare like the solvent
flag. A job that has started therefore does not fall back to the tenant round
for its last chunk. A queue that starts without debt takes at most 768 bytes
in one express job, and a 64-byte GCM job with its tag chunk and a chunk of
additional data always fits. The job ends at a grant of the queue outside the
express class, at a discard or tenant clear, when the queue's held backlog
falls, or when one of its chunks is eligible while the queue's deficit is at
or below -512. It does not end at a round end or a period end. A queue that
runs out of work may have its debt dropped, and a job that went on after that
would take another 768 bytes each time. A queue that is idle therefore gets a whole short
job ahead of the round, such as a 64-byte GCM decryption whose tag is a second
chunk, or GCM with additional data in its own chunk. Skipping the tenant round
saves up to 15 tenant quanta behind busy tenants.

The rule about running out of work keeps backlogged queues out of the express
class. A queue of low weight beside heavier siblings is granted rarely, so its
chunks retire between its turns, and without the rule every job it starts
would go ahead of the round. Its share over a window would then swing by the
express budget, while an idle queue that receives a doorbell always qualifies.

The start of express jobs is limited by a budget per tenant and budget period.
A tenant may start an express job while it has spent at most 256 bytes of
express grants in the period. The later chunks of its jobs add to the count
without needing it, so once the count passes 256 it only stays, and the
10-bit register holds at most 512. An express chunk whose commit fails, such
as for a refused pin, is counted as well, because it has taken the commit
slot ahead of the round. A period ends for all tenants at every tenant round
end and when the refill counter of the request stage, which adds the charge
of every grant outside the express class (inline grants included), reaches
``EXPRESS_REFILL_BYTES`` (16,384, in vb_pkg). The counter restarts at every
period end, and its flag is the top bit of the registered count, so the
refill adds nothing to the select. A budget per tenant round would not do at
high weights. With 16 tenants at weight 32 a round carries 16 quanta of 16
KiB, thousands of cycles, and an idle queue that rings a few times in that
time would spend its tenant's budget on its first jobs. At 16 to 32 bytes of
grants per cycle a period lasts 512 to 1,024 cycles, whatever the weights.

A tenant also starts express jobs only while its deficit is above
``-512 * W`` (``W`` its weight, 0 counts as 1). The tenant credit unit
registers each client's quantum from the weights and registers the flag from
the deficit register and that quantum, so the compare stays off the grant
path. The flag lags the deficit by a cycle. The tenant being committed sits
out the select of the commit cycle, so only the select of the next cycle can
start one more job of a tenant whose deficit has just reached the limit. The
request stage makes no start request for a queue whose tenant's flag is low,
so the tenant's turn goes to its queues in the queue order and a sibling that
stays backlogged is not passed by new express jobs of its tenant on every
turn. At level one a tenant is an express client if one of its queues has an
express request and either that request continues a job or the flag is set.
The request stage registers which express requests continue a job for this.
The tenant being committed sits out a cycle, because its charge is not yet
known. Express grants are charged to both deficits like any other. They start
no turn, move no round pointer and do not restart the hold counters, so the
holder keeps its turn.

The inline port's level-one client is never express. Its parts come from
sectors of 512 bytes or 4 KiB that arrive as a stream, with no job start the
scheduler can see and no latency target of their own, and a sector of two to
sixteen parts would spend the express budget on its first part or two.
Express grants would only let storage traffic pass the host tenants' turns.
The express term of the service bound therefore counts the 16 tenants only.

A client drops positive credit at once when it is not backlogged. A queue
that is not backlogged at the end of a round, or at the end of a tenant round
(a tenant whose only queue is idle ends no queue rounds), drops its debt, and
so does a queue as soon as it has no chunk in flight. Its tenant's turns can
be thousands of cycles apart at high weights, and an idle queue that kept the
debt of its express jobs until a round end would fall below -256 after a few
of them and lose the express class. A queue that runs dry while its chunks
are in flight keeps its debt until a round end. It has run out of work since
its last grant, and when it posts its next job right after each grant, the
job waits behind the chunk in flight and finds the queue idle when that chunk
retires. Without the debt every such job would be express, and the ringing
queue of ``sched_q64_late_s1`` took 34% of its tenant's bytes against a share
of 11%.

A tenant that is not backlogged at a tenant round end and has had no turn in
that round is forgiven one quantum of debt, its deficit becoming
``min(0, deficit + 512 * W)``, as if it had taken its turn. vb_sched_credit
does this when built with ``QUANTUM_FORGIVE``, from the registered quantum,
so the sum is formed from registers and the late round end only selects it.
Dropping the whole debt would leave the express grants of a light tenant
uncharged, and eight tenants at weight 1 with three queues of short jobs each
would take bytes from eight backlogged tenants at weight 8. A tenant that had
its turn keeps its debt for the next round, because forgiving it as well
would give it two quanta in the round. In ``sched_q64_express_light_s1`` each
light tenant got 1.059 times its share with that second quantum and 0.999
times without it.

The credit logic, the hold of the round end and the express rule's record of
running out of work count a client as backlogged in the two cycles after each
of its own grants, in which the interface specification counts a queue as
ready. vb_desc clears a granted offer and may report no backlog until the
queue's next chunk is offered. Without the held backlog a queue of one-chunk
jobs whose ring has been fetched would drop its credit after every grant and
use 16 bytes of its quantum per turn. A tenant is held backlogged while one
of its queues is, and the inline client in the two cycles after each of its
own grants. A queue's held backlog is masked by its discard, and a tenant reset
clears the credit as before. Eligibility and the commit still need a real
offer. The queue's enable has no part in them, because a disabled queue
offers only the chunks of the jobs it fetched before, which the interface
lets run to their end.
Express grants are charged without a credit check. A tenant starts jobs only
above ``-512 * W``, one more may start in the cycle after, and each of its
queues adds at most 768 bytes with a job under way, so its deficit stays above
``-(512 * W + 768 * N + 256)``. vb_sched passes that floor at weight 255 as
``DEBT_MAX`` to the tenant credit unit, which sizes ``DEFICIT_W`` to hold it
(19 bits at 64 queues, against 179,968) and asserts it in
``a_deficit_floor``. The larger weight also covers a weight lowered while the
tenant is in debt. A queue's deficit stays above -768, because it continues
an express job only above -512 and ends a turn less than a chunk below zero.

Service bound
~~~~~~~~~~~~~

The wait bound of the interface specification (Scheduling) follows from the
credit rules above. It counts from the first cycle in which queue ``x`` is
ready with its own pins acknowledged, and it is the sum of worst cases that
cannot all occur in one wait, so real waits are much shorter.

A turn starts with at most two quanta and lasts while the deficit is
positive, so a queue turn holds at most ``ceil(512 * w / L)`` grants and a
tenant turn at most ``ceil(1024 * W / L)``. Ahead of ``x`` each sibling takes
at most the rest of a turn under way and one turn in the next queue round
(``G2``). Tenant ``t`` takes a turn in every tenant round in which it is
ready, and the first grant of a turn needs no credit, so ``t`` has at least
one grant per round whatever its debt. That grant goes outside the express
class unless a sibling's express chunk is picked, which the express term
counts. New express jobs of the siblings stop while ``t`` owes a quantum or
more, so its turn-start grants go to its queues in the queue order. The
``G2 + 1`` grants that reach ``x`` take ``G2 + 1`` rounds at most, and the
round under way adds one (``R``). The bound does not count on the tenant's
credit. At level one every other tenant and the inline port take at most one
turn in each tenant round, which with ``G2`` gives the grants outside the
express class (``G_N``). Every tenant starts at most ``X`` express jobs,
picked whether granted or not, in each budget period, and each job has at
most ``J`` chunks, because a queue starts without debt and continues only
above -512. A wait holds the periods of its ``R`` rounds and one more per
16,384 bytes of grants outside the express class, each of which charges at
most 256 bytes, so at most ``ceil(G_N / 64)`` more. The jobs under way when
the wait starts add at most ``N`` jobs. Together these give ``G``.

In a cycle of the wait without a grant the select picks a client whose
commit then fails, or it picks none, because every ready client has spent its
turn. The round holds count the second kind. Each level keeps a round open
for at most ``H`` such cycles after its last grant and ends it in the next
one, where ``H`` is the longer of the round hold and the room hold. After both
levels have ended a round, ``x`` is first in its tenant or its tenant first at
level one. A queue refused a pin sits out until the retry counter wraps, so
every queue and the inline port are refused at most once per retry period, and a tenant picked for a refused sibling of ``x``
may sit out the next cycle. A period therefore holds at least ``P - F``
cycles that the holds count, and ``E`` follows, with the express picks, their
sit-outs and the pick delay ``D`` added. The bound needs ``P > F``, which
``PIN_RETRY_CYCLES = 2 * NUM_QUEUES`` meets for every tenant layout. The
wait ``T`` is at most ``G + 1`` such gaps after the pick delay.

At the scheduler harness's size (three queues in two tenants, every weight
1, ``L = 128``, ``H = 3`` for both holds, ``P = 6``, ``x`` queue 0 beside one
sibling) the terms are ``X = 3``, ``J = 4``, ``G2 = 8``, ``R = 10``,
``G_N = 88``, ``G = 388``, ``F = 4``, ``E = 38`` and ``T = 14,784`` cycles.

vb_sched_count keeps the read tags, buffer slots and chunks each tenant holds.
The buffer cap it reads is registered in vb_top from CAP_BUF_BYTES and the
slow flag of vb_dma, which lowers the cap of a slow tenant to LATE_BUF_BYTES
(2,048). The flag is set while a tag of the tenant is at age WRITE_LATE_TICKS
or more and stays set until a response of the tenant arrives within that age
or the tenant is reset. A slow tenant answers in waves, and with the cap
following the late tags alone it rose back to the register value between
them, so that F beside three slow tenants completed 27 jobs against a share
of 30 (``tb_measure_slow_write_sgl_k3_s2``).
The cap room flags are registered from the next counts, so the count adders
and the compares with the caps stay out of the pick path. The flags are
computed with the caps of the cycle before. A tenant whose CAP_READ_TAGS or
CAP_BUF_BYTES has just changed has no room for that cycle, so a grant never
passes a cap that was lowered.

The scheduler works in three stages, one cycle each:

========  ================  ===================================================
Stage     Module            Work
========  ================  ===================================================
Request   vb_sched_request  forms and registers the request bits of every queue
                            and of the inline client, and the room waits, for
                            the next select
Select    vb_sched_select   masks the candidate, runs the 16 level-two picks and
                            the level-one pick, ends and holds the rounds, and
                            registers the picked chunk as the candidate
Commit    vb_sched          checks the candidate again, grants, and updates the
                            credit (vb_sched_credit) and the counts
                            (vb_sched_count)
========  ================  ===================================================

At the end of every cycle the request stage registers, for every queue,
whether the queue may be picked in the next cycle and in which classes it
is: credit left from a turn, a fresh turn and express. A queue may be picked when it is not discarded, offers a
chunk, has room under its tenant's caps, finds a landing slot (and a read
tag unless the chunk is of length zero) on its pipe in the next cycle, and
is outside the offer hazard and the pin retry. The credit, express and
in-flight flags that the classes need are taken at their next state, the
values the select cycle holds, so the registered bits are exactly the bits
that the select would form from the state of its own cycle. vb_sched
forms them again in the select cycle in simulation and compares
(``a_request_eligible``, ``a_request_credit``, ``a_request_fresh``). The
room wait of a queue is registered the same way, with the room inverted and
every other condition of the request (``a_request_room_wait``). The
select then masks only the queue of the candidate being committed, which is
the select of the cycle before, and the express requests of a tenant whose
express chunk is being committed. The picks start from registers, and no
count, cap compare or input lies in front of them.

The room of the next cycle comes from the data mover. For each pipe and for
its read tags and landing slots, vb_dma shows the value its avail flag will
have in the next cycle if this cycle pops no entry and if it pops one, both
formed from registers. The scheduler's own allocation of the cycle selects
one. The select therefore sees the room of its own cycle, which
``a_room_exact`` checks in every test. The room must be exact. With the room
of the cycle before, the unit fairness runs (``make test-sched``, fair
scenarios) moved the share of a queue inside its tenant to 5.47% off in a
window against 5%, and with that room cleared after each of the scheduler's
own allocations to 27.4% off. A room bit that is set wrongly yields a
candidate that fails its commit, and because a candidate's queue sits out
the next select, the queue that was first in the round loses the slot that
frees next to a later one. A room bit that is clear wrongly lets the select
take a later client in the round order.

A request bit formed in cycle ``c-1`` is used in cycle ``c`` and cannot
grant twice. The queue granted in ``c-1``, ``c-2`` or ``c-3`` is left out of
the request, whose hazard is formed with the grant of ``c-1``. The
candidate of ``c`` is masked in the select. The commit checks the offer,
the discard, the caps, the cap settle rule, the room and the pin in its own
cycle, so a bit that went stale in any other way costs a candidate and
never grants. A grant in cycle ``g`` keeps its queue out of the selects of
``g`` to ``g+3``, because the offer registered in ``g+2`` may still show
the granted chunk. An offer first valid in cycle ``v`` is granted in ``v+2``
at the earliest, and a queue is granted at most once in five cycles. The
inline client has the same window.

The caps seen by the request are one cycle older than those of the commit.
The commit therefore also needs the tenant's caps unchanged in the cycle
before (``o_cap_settled`` of vb_sched_count), so a tenant gets no grant in
the cycle its CAP_READ_TAGS or CAP_BUF_BYTES changes value and in the two
cycles after it.

The backlog input is not part of the request, because an offer implies a
backlog (asserted). It is read in its own cycle by the credit units, the
round holds and ends and the express rule's record of running out of work.
A tenant's readiness and eligibility for the round ends are OR reductions of
its queues' masked request bits, so the round ends, which update the credit,
do not wait for a pick.

The synthesis figures of vb_sched at both sizes are in the implementation
document. At 64 queues and two pipes the longest path runs from the cap
inputs through their compare with the caps of the cycle before into the
request registers. The paths from the request registers through both picks
and the chunk mux into the candidate, and from the candidate through the
level-one pick and the tenant round end into the request registers, have
more slack.

Each pick (one per tenant over its queues, and one over the 17 level-one
clients) lists every class in rank order, lowest rank first, and finds the
first client of the first nonempty rank with one lowest-set-bit search per
class. The search is a prefix OR in log2 stages. The picks were checked
against the earlier form, which scanned the seven ranks in series, by a SAT
proof of the two netlists at 5, 8, 17 and 64 clients.

vb_sched takes from the register block only the fields it uses, as packed
arrays:

==========================  =================================  ==============================
Port                        Width                              Use
==========================  =================================  ==============================
i_queue_enable              NUM_QUEUES                         queue live with i_queue_discard
i_queue_tenant              NUM_QUEUES by 4                    membership of the picks
i_queue_weight              NUM_QUEUES by 8                    level-two quantum
i_tenant_weight             16 by 8                            level-one quantum
i_tenant_cap_read_tags      16 by CAP_TAGS_W                   read tag room
i_tenant_cap_buf_bytes      16 by BUF_BYTES_W                  buffer room
i_retire_queue,             queue and tenant of a retirement   chunks in flight
i_retire_tenant
==========================  =================================  ==============================

With the whole queue_cfg_t and tenant_cfg_t arrays and retire_t, vb_sched had
14,280 pins in the default build (64 queues, two pipes) and 2,723 at 8 queues
and one pipe. With the fields it has 3,099 and 1,006. The counts are the
port bits of vb_sched after read_slang and hierarchy in Yosys, without
synthesis.

Mode unit
---------

The mode unit of a pipe keeps the chunks of each stream (one per queue) in
arrival order and plans the head chunk of every stream as a run of issues: its
blocks, then one issue for the tail or the end marker. The dispatcher grants
one issue per cycle to the streams that are ready, those whose head chunk is
express ahead of the others, round robin within each class. An issue
reads 16 bytes of the landing slot, joins them with the bytes carried from the
chunk before and enters the pipe with a side word four cycles after the pick.
After the pipe the post stage combines the result with the side word, writes
it to the chunk's output slot and hands the slot over with the chunk's last
slot. Stream state between blocks (counter, chaining block, carried bytes and
the bytes left in the job) is kept in the context RAM.

Issue pick
~~~~~~~~~~

The dispatcher picks in three stages, so that no path runs from the stream
state through the request logic, the 65-way arbiter and the issue into the
stream state in one cycle.

======  ======================  ==============================================================
Cycle   Module                  Work
======  ======================  ==============================================================
t-2     vb_mode_dispatch        issue request of every stream from its state, registered
                                (``req_r``)
t-1     vb_mode_dispatch_pick   round robin over the express requests (``express_req_r``)
                                and over ``req_r``, the express pick taken when it has a
                                request, one-hot grant registered (``grant_r``)
t       vb_mode_dispatch_issue  the picked stream's state selected by ``grant_r``, issue
                                decoded, stream state, slot count and wheel written, pop
======  ======================  ==============================================================

A request bit is two cycles old when its grant reaches the issue stage, and
the stream may have issued, popped its head, started a wait or reached its
tenant's cap since. The issue stage therefore computes the request of every
stream again from the current state and ANDs it with ``grant_r`` per stream.
A grant whose stream no longer requests issues nothing, and every update of
the stream (index, pop, wait, slot count) is gated by the same AND, so a
stale request bit never issues a block twice. The tenant's cap flag read
there already counts the issue of the cycle before, so the cap stays exact.
The request stage registers the express requests (requests of streams whose
head chunk is express) beside all requests. The pick runs both round robins in
parallel and takes the express grant when any express request is set, which
adds one multiplexer level to the pick stage and nothing to the request stage.
Within a class the pick leaves out the stream in ``grant_r``, which issues in
that cycle, unless no other bit of the class is set, so a lone stream still
issues in every cycle. A lone express stream is therefore granted in
consecutive cycles while normal streams wait, and the two grants in flight
when its requests end (at its pop or a CBC wait) are dropped. Each class has
its own round-robin pointer, which moves only on an issue of that class that
passes the check, to just past the issued stream, so a dropped grant takes no
turn from the streams behind it and express issues do not move the normal
turn. Normal streams wait while express streams request. The express chunks
are bounded by the scheduler's express budget, and ``tb_vb_mode_express``
(case ``share``) checks that normal streams keep claiming and issuing beside
a steady load of express chunks. A tenant that reaches a nonzero CAP_PIPE_SLOTS still has bits in
the two request registers made before the cap was seen, and up to two of its
grants per freed pipeline slot are dropped. Because an issue reads
the current state and never a copy taken at the pick, a landing error, a
discard or a refused key that arrives between the pick and the issue is seen
by the issue.

The wheel that holds a CBC encryption stream, a GCM stream before its tag
issues and an XTS stream before its final partial block releases the stream
two cycles before it may issue again (32 entries). The stream then requests,
is granted and issues 35 cycles after its waiting block, as a stream without
the two request stages would.

A head chunk can issue six cycles after the pop of the chunk before it (load,
claim request, claim, issue request, pick), two cycles later than a
single-cycle pick would allow, so a lone stream of 256-byte chunks issues 17
of every 22 cycles. With three
or more ready streams in a pipe the gaps are filled by the other streams.

XTS
~~~

An XTS block enters the pipe as ``P xor T`` with ``T`` as its side word, and
the post stage writes ``E_K1(P xor T) xor T``. Decryption runs the same slot
with the decryption schedule of the cache entry. The context counter holds the
tweak of the stream's next block. It is multiplied by alpha after every full
block (shift left by one bit of the little-endian value and XOR ``0x87`` into
byte 0 on a carry), which is wiring and eight XOR gates. A block that starts a
data unit takes the tweak of its unit instead.

The dispatcher tracks the block position inside the unit of every stream
(``unit_pos_r``, masked to 32 or 256 blocks), so it knows when the next block
starts a unit. Such a block is issued only when the stream's unit tweak is
ready, and the issue passes ``tweak_load`` to the pre stage, which reads the
tweak from the unit tweak RAM in the cycle before its data stage.

Unit tweaks
~~~~~~~~~~~

``vb_mode_tweak`` computes ``E_K2(i + u)`` for data unit ``u`` of a job with
two iterative SM4 cores (``vb_sm4_iter``, key expansion on the fly, 35 cycles).
Requests are served one at a time:

=====  ==========  =================================================================
Step   Cycles      Work
=====  ==========  =================================================================
1      1           request taken, seed or next-unit RAM read
2      1           unit number, key slot and units left chosen, next-unit RAM written
                   with the number plus one, or an answer that no unit is left
3      2 or more   tweak key read from the key store
4      35          engine run, result written to the unit tweak RAM and reported
=====  ==========  =================================================================

A request is taken when an engine is idle, so the two engines overlap the key
reads and runs of different streams. The dispatcher asks for the next unit
tweak of a stream as soon as the stream has used its last one, so a stream
with several units finds the next tweak ready at the unit boundary. The first
request of a job is made when its first chunk becomes the head of its stream.
When the job has no unit left, the answer comes in step 2 without an engine
and the stream stops asking until its next job.

=============  ===========  =====  ================================================
RAM            Depth        Width  Contents
=============  ===========  =====  ================================================
u_seed_ram     LAND_SLOTS   162    IV as an integer, key slot and units of the job,
                                   written when the job's first chunk is accepted
u_next_ram     NUM_STREAMS  162    next unit number, key slot and units left
u_tweak_ram    NUM_STREAMS  128    tweak of the stream's next unit
=============  ===========  =====  ================================================

The seed of a job is indexed by the landing slot of its first chunk. That chunk
is therefore not issued, even when it is skipped, until its request has read
the seed, because its landing slot could be reused after the release. The
tenant of a tweak read is registered with the request from the stream's head
chunk and never taken from the queue's TENANT register, because a queue can
be given to another tenant after a tenant reset while a request of the old job
is still waiting. A tweak that arrives
after its job has ended (after an error or a discard) is dropped by the
dispatcher. Per stream the dispatcher keeps in flip-flops six bits for the
tweak handshake, the data unit size, an 8-bit unit position and the 4-bit
count of blocks that may be stolen.

When the key read of a request is refused, step 4 is replaced by the report
``o_fail_valid``. The dispatcher drops the report of a job that has ended, like
a late tweak. Otherwise it sets the stream's ``tw_fail_r``, which stops the
stream's tweak requests and makes every chunk of the job that has not issued
skip with KEY_ERROR. A chunk whose cache entry is refused skips the same way.
Both conditions are picked with the stream and take part in the issue-time
skip, so a chunk that meets them writes no more payload. KEY_ERROR ranks after
an unsupported mode, the chunk's landing status and the job's earlier status,
so a job keeps its first error. ``tw_fail_r`` is cleared
when the stream loads the first chunk of its next job.

Ciphertext stealing
~~~~~~~~~~~~~~~~~~~

Stealing applies only to the last unit of a job, because every other unit is
512 bytes or 4 KiB. With ``m`` full blocks and ``r`` bytes (1 to 15) in the final
partial block, the last chunk of the job issues three slots in place of its
last block and its tail:

======================  =====================================  ============  ====================
Slot                    Block into the pipe                    Side word     Written
======================  =====================================  ============  ====================
stolen block            ``P(m-1) xor T1``                      ``T1``        nothing, ``CC`` is
(byte count 0)                                                               the result xor ``T1``
final partial block     ``(P(m), CC bytes r to 15) xor T2``    ``T2``        16 bytes in the
                                                                             stolen block's place
steal slot              unused                                 ``CC``        bytes 0 to r-1 of
(``KIND_STEAL``)                                                             ``CC`` after it
======================  =====================================  ============  ====================

For encryption ``T1`` is ``T(m-1)`` and ``T2`` is ``T(m)``. Decryption swaps
them. ``CC`` returns through the same path and chain RAM as a CBC encryption
result, with the side word XORed in. The pre stage recognizes the stolen block
from the bytes left in the job (17 to 31 before the block). The stolen block
may sit in an earlier chunk than the final partial block, and its output then
moves to the chunk that completes the job, so every chunk's output stays a
contiguous run of the destination stream.

The dispatcher cannot see the bytes left in the job. It counts every XTS block
that ends a chunk in the stream's ``steal_wait_r`` until that block has
returned (the same wheel that holds a CBC encryption stream), and the final
partial block is issued only when the count is zero. Like a CBC encryption
block, it may be picked 35 cycles after the stolen block, and its data stage
takes ``CC`` straight from the pipe output, which adds one XOR level to that
path. Other streams fill the pipe meanwhile.

Throughput
~~~~~~~~~~

Without stealing an XTS stream issues one block per cycle like ECB. A job
waits for its first unit tweak (about 40 cycles) once, and later units find
their tweak ready. With 16 streams of 4 KiB sectors (data unit 4 KiB, 256-byte
chunks) one pipe issued a data block in every cycle of the measured window
(100.0 %, ``make test-mode``, run ``mode_xts_load_16``).

Inline port
-----------

vb_inline turns the sectors of the AXI4-Stream input into chunks of the
inline stream of pipe 0 and sends the results out in sector order. The inline
stream is the one after the last queue (``INLINE_STREAM``, 64, in the full
build), and only the mode unit of pipe 0 has it. A sector of 512 bytes is two chunks and one of 4 KiB is sixteen,
each one 256-byte part. Each sector is one XTS job with one data unit: the
chunk record carries the job parameters (XTS, the direction, LENGTH and data
unit size equal to the sector size, IV from the LBA), and the tweak engines of
pipe 0 compute ``E_K2(LBA)`` from the job seed like for a host job. Apart
from its output slot, the mode unit does not tell the inline stream from a
queue.

Buffers
~~~~~~~

The port keeps its input parts and output slots in its own RAMs and borrows
only identifiers from the data mover, so the data mover is not changed and
the mode unit keeps its per-landing-slot state as it is.

- Landing. A grant to the port pops a landing slot of pipe 0 from the data
  mover's free list like any grant. No read is issued for it. The port records
  that the landing number now names one of its eight input parts, and pulses
  ``o_land_valid`` for it two cycles after the grant, or in the first cycle
  after that in which the data mover lands no chunk of pipe 0. Landing reads of pipe 0
  whose slot is marked go to the port's input RAM and are masked from the data
  mover. Both answer two cycles after the request, and the result is
  multiplexed by the mark delayed two cycles. The landing release of pipe 0
  clears the mark, frees the input part and returns the landing number to the
  data mover.
- Output. The data mover has 48 output slots per pipe and ``out_t`` counts to
  63, so slots 48 to 63 of pipe 0 are the port's. The port allocates them as a
  ring in grant order and passes the slot of each chunk in its chunk record.
  The dispatcher takes that slot for the inline stream instead of claiming one
  of the data mover, and writes and hand-overs of slots 48 and above go to the
  port. A slot number names one of the 32 parts of the port's output RAM
  (8 KiB, two 4 KiB sectors), which is also taken in grant order. The number
  returns to the ring at the hand-over of its part, because pipe 0 writes
  nothing to it after that, while the output part is kept until its last beat
  has been read for the output port.

Both are taken at the grant, so an inline chunk in the mode unit never waits
for output space. When the output port stalls, the output parts fill, the port
stops offering, its input parts fill, and ``o_in_tready`` drops, while pipe 0
keeps serving host queues.

Input
~~~~~

The input stage tracks the beat position in the current sector and keeps one
record per sector (size, LBA, key slot, direction, tenant, status, parts
taken by the pipeline). On the first beat it asks the key store's second
admission port, which answers two cycles later with the same check as a
descriptor's admission. The record exists from the request, so a FREE that
marks the slot in the same cycle finds it. Beats are written into the input
part of their position. A part is offered when its eight beats are in and the
sector's key check has passed. A sector that fails the check, ends with a
framing error or is aborted offers no more parts, and its unoffered parts are
dropped at once.

Scheduling
~~~~~~~~~~

vb_sched has 17 level-one clients: the 16 tenants and the port. The port's
client has its own deficit, quantum and weight (INLINE_CFG) and is skipped
when it has no part to offer (``i_inline_offer_valid`` with the key slot and
tenant of the part), no free output slot or output part, no free landing slot
of pipe 0, or its tenant is at a cap. Like a queue, it sits out the commit
cycle and the two cycles after a grant, and waits for a retry period after a
refused pin. It takes turns only and is never an express client. The port keeps ``i_inline_offer_valid`` up during that rest,
and the scheduler also counts its client as backlogged in the two cycles
after each of its grants, because the credit of a client whose offer drops is
cleared. A grant to the port
raises ``o_inline_grant`` in place of ``o_grant.valid``, and the landing
number and cache entry are in ``o_grant``. vb_desc does not see it. One cycle later the port broadcasts the chunk record to the mode
unit of pipe 0, in the cycle in which vb_desc is silent because there was no
grant to a queue. Caps are counted under the port's tenant. A part
retires to the scheduler one cycle after its result is in the port's output
slot (``i_inline_retire_valid`` of vb_sched).

Output
~~~~~~

The output stage starts a sector when its input has ended and the results of
all its parts are in the ring, or at once when its status is not OK. It
reads the two 128-bit banks of the output RAM into a four-beat FIFO and frees
each slot after its eighth beat. The FIFO carries the record number of every
beat, and the data and status at the port are taken from the record, so that
a sector aborted after its beats entered the FIFO but before its first beat
was presented still leaves with zeros. A record is marked presented when its
first beat is at the port, and from then on an abort leaves it alone.

Throughput
~~~~~~~~~~

Two limits held the port below its share and below pipe 0. They follow from
the RTL of the port's offer and of the scheduler's credit. The figures after
the change come from counting, per cycle, the port's offer, the eligibility
and credit of the inline client and the cause of every missing offer.

- Lost credit. The port used to lower its offer for two cycles after every
  grant, on top of the scheduler's own rest, and vb_sched clears the deficit
  of a client whose offer drops while the deficit is positive. Every grant
  therefore ended the port's turn, and the port moved one part per level-one
  round where weight 4 allows eight. The offer now stays up through the rest.
- Output space. The 16 output slot numbers covered one 4 KiB sector, and a
  sector is sent only when all its parts are in, so the next sector could not
  be granted until the previous one was being sent. Slot numbers now return
  at hand-over, and the output RAM holds two sectors.

With both changes the port alone moves 12.38 bytes per cycle (77.4 % of
pipe 0, ``tb_measure_inline``, formerly 10.69). Its entry queue is then empty
in 85 % of the cycles, and ``o_in_tready`` is high in 40 % of them although
the source offers a beat in 99 %, so the eight input parts, which are held
until pipe 0 has read them, are the next limit. Beside four backlogged tenants (``tb_measure_inline_fair``)
the port got 28.3 % less than its share over the span (formerly 78.4 %) on
the tree before the scheduler's express rule, and 25.3 % less with it. In
82 % of the cycles in which it offers a part, pipe 0 has no free landing slot,
because host chunks hold all 64 during their memory reads. The host tenants
are then served on pipe 1, level-one rounds end while the port waits, and the
port can carry at most one quantum into the next round. A reserve of eight
landing slots of pipe 0 that only the port could take, with host chunks
limited to 56 slots of pipe 0, left the port 25.9 % below its share and put
the weight-8 tenant 82.5 % below its own, over a span of 236,288 bytes
(``tb_measure_inline_fair``, ``make test``). The reserve was taken out. With a
landing slot always free, the port's eight input parts, which wait in pipe 0
behind the host streams of the dispatcher's round robin, are the likely next
limit, but this was not counted.

Key interlock and tenant reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_free_busy_inline`` is the registered OR over the 16 records of a compare
of their key slot with the query slot, for every record whose key check
passed or is pending and whose parts may still enter or are inside the
pipeline. A record stops counting when its input has ended and every part
taken has been handed to the ring, so the output port never holds a FREE.

When ``o_treset_active`` of a record's tenant rises, the record is marked
ABORTED unless presented. Its unoffered parts are dropped, and its parts in
pipe 0 are discarded by the mode unit, because the inline stream's discard bit
is the reset of the port's tenant. ``o_in_tready`` stays low until the reset is
done. vb_err waits for the port's busy vector, which is high while the port
holds an input part of the tenant. The remaining beats of a sector cut by the
reset are accepted and dropped after it. Neither wait depends on the stream
ports, so the reset time is bounded by the engine alone.

GCM in the mode unit
--------------------

A GCM job is a sequence of slots of its stream through the pipe. Every slot
runs the forward cipher, and the dispatcher issues them in this order.

=========  ==============================  =============================  ==================================
Kind       Issued for                      Block and side word            Use at the pipe exit
=========  ==============================  =============================  ==================================
KIND_J0    the first issue of the job      J0, and the job record         starts the hash, the record is
                                           (lengths, tag length,          kept per stream
                                           direction)
KIND_AAD   each additional data block      counter, data block            side word into the hash
KIND_DATA  each payload block              counter, data block            written as in CTR, ciphertext
                                                                          into the hash
KIND_LEN   the end of the hashed data,     counter, expected tag on       length block into the hash,
           on decryption the expected      decryption                     with the expected tag
           tag block
KIND_TAG   one or two, after the tag wait  not used                       tag writes or AUTH_FAIL, the last
                                                                          one ends the chunk
=========  ==============================  =============================  ==================================

The counter of the stream context starts at J0 (the 96-bit IV and a counter of
one). The J0 slot advances it like a CTR block, so the payload uses inc32(J0)
and on, with the 32-bit wrap. Chunks never cross a section, and every section
of the source stream starts on a block. The last chunk of the additional data
and of the payload therefore flushes a partial block, zero-padded, as CTR
flushes at the end of a job. Additional data and the expected tag straddle
chunks through the carry register like payload, and the expected tag becomes
the side word of the ``KIND_LEN`` slot. A job without additional data and
payload is one zero-length chunk with the J0, length and tag slots.

Tag stage
~~~~~~~~~

Post-processing sees the pipe exit one cycle late, in the exit stage, so that
vb_mode_gcm can read its per-stream RAMs and the hash subkey at the exit and
have the data with the slot. The tag stage feeds vb_ghash in exit order, one
block per cycle at most.

=================  =====  ==============================================  ===================
RAM (vb_ram_1r1w)  Width  Contents                                        Written
=================  =====  ==============================================  ===================
u_job_ram          70     additional data and payload bytes, tag length,  J0 slot at the exit
                          direction
u_tail_ram         120    partial last ciphertext block of an encryption  exit stage
u_tag_ram          129    tag and check result                            vb_ghash result
=================  =====  ==============================================  ===================

The J0 slot starts the hash of its stream with a zero block, which leaves
GHASH unchanged and brings H and E_K(J0) to vb_ghash, so E_K(J0) needs no
storage in the mode unit. The ``KIND_LEN`` slot carries ``i_end`` with the
length block ``len(A) || len(C)`` in bits from the job record. Its tag is in
the tag RAM six cycles after the slot leaves the pipe. The dispatcher holds the
first tag issue of the stream for the CBC wait of 34 cycles after the length
issue, so the tag slots leave the pipe long after that, and an assertion checks
it.

On encryption the tag follows the payload in the last chunk's output slot. The
partial last payload block is not written at the exit but kept in the tail RAM.
The first tag slot writes it with the leading tag bytes, and a second tag slot
writes the rest when the partial block and the tag exceed 16 bytes. Whether a
job needs the second slot is known from LENGTH modulo 16 and the tag length
when its first chunk is accepted. Every block of the output slot is written
once, the byte count of the last chunk includes the tag, and the highest block
is 17.

On decryption the plaintext is written as in CTR. vb_ghash compares the tag,
and the tag slot ends the last chunk with AUTH_FAIL on a mismatch. The output
slot of the last chunk is handed to the write engine at the tag slot, after the
check.

A skipped chunk (landing error, discard or an earlier failure of its job)
issues only its end marker, so a job cut short leaves its hash stream open.
The J0 slot of the stream's next job starts the stream again.

GHASH unit
----------

vb_ghash computes the GCM tag of every stream of one pipe. Each mode unit has
one instance in its tag stage and presents at most one block per cycle, with no
backpressure. The parameter ``NUM_STREAMS`` defaults to 65, one stream per
queue and the inline stream, and the mode unit passes its own stream count. The types are in ``rtl/ghash/vb_ghash_pkg.sv``.

Ports
~~~~~

=====================  ===========  ===================================================
Signal                 Type         Meaning
=====================  ===========  ===================================================
i_valid                pulse        a block in this cycle
i_stream               stream_t     stream, 0 to NUM_STREAMS - 1
i_kind                 kind_e       KIND_AAD, KIND_DATA (ciphertext) or KIND_LEN
i_block                block_t      the block, zero-padded, big-endian
i_start                1 bit        first block of the stream
i_h                    block_t      H = E_K(0^128) from ``o_h`` of vb_keycache, with
                                    i_start
i_ek_j0                block_t      E_K(J0), with i_start
i_end                  1 bit        last block of the stream, the length block
i_decrypt              1 bit        decryption, with i_end
i_tag_len              5 bits       tag length in bytes, 4 to 16, with i_end
i_expected_tag         block_t      expected tag in the leading i_tag_len bytes, with
                                    i_end for decryption
o_tag_valid            pulse        result of a stream, 4 cycles after its i_end
o_tag_stream           stream_t     stream of the result
o_tag_decrypt          1 bit        i_decrypt of the stream
o_tag                  block_t      encryption: the leading tag-length bytes of the
                                    tag, other bytes zero. Decryption: zero
o_tag_fail             1 bit        decryption: the tag does not match. Encryption: low
=====================  ===========  ===================================================

A stream sends its AAD blocks, then its ciphertext blocks, then the length
block, in order. Its first block carries ``i_start`` and its length block
carries ``i_end``, so a stream without AAD and payload is one block with both
flags. A stream index may start again in the cycle after its previous stream
has ended. A start block also drops a stream of the same index that never
ended, and the live bits keep its lane values out of the new stream. Blocks of different streams interleave in
any order, and one stream may send a block in every cycle. Fields that belong
to a flag that is low are ignored. The kind is checked by assertions and does
not change the result. ``GHASH_LATENCY`` in the package is the tag latency of
4 cycles.

Lanes
~~~~~

The serial GHASH is ``Y(i) = (Y(i-1) xor X(i)) * H`` over the blocks ``X(1)``
to ``X(n)``, so a block needs the product of the block before it. The
multiplier takes two cycles, and a stream that sends a block in every cycle
would wait. The unit therefore folds the blocks of a stream alternately into
two lane accumulators, lane 0 for ``X(1)``, ``X(3)`` and so on. A block folds as
``A = (A xor X(i)) * H^2``, except the length block, which multiplies by ``H``.
Block ``X(i)`` then ends up multiplied by ``H^(n-i+1)`` in its lane, and the sum
of the two lanes is ``Y(n)``. A lane is folded at most every second cycle, which
is the latency of the multiplier.

H^2 comes from a squarer in the input cycle, not from the multiplier. Squaring
in GF(2^128) is linear, 200 cells and three XOR levels in synthesis, and the
multiplier has no free slot when every cycle carries a block. The start block
therefore folds one cycle after it arrives like any other block, and the next
block of its stream may follow in the next cycle. No cycle is added between a
stream start and its first fold.

Pipeline
~~~~~~~~

=====  ==========  ==============================================================
Cycle  Stage       Work
=====  ==========  ==============================================================
0      input       key record written on a start block (H, H^2, E_K(J0)), stream
                   RAMs read for the other blocks
1      fold        lane state and lane value through the bypass, operands
                   ``lane xor block`` and ``H^2`` (``H`` for the length block),
                   Karatsuba split into three 64 x 64 carry-less products
2      reduce      recombination, reduction modulo ``x^128 + x^7 + x^2 + x + 1``
                   in the bit order of NIST SP 800-38D
3      tag         product written to its lane RAM. For the length block the
                   tag is the product xor the other lane xor E_K(J0)
4      result      o_tag_valid
=====  ==========  ==============================================================

A 64 x 64 carry-less product is an AND and a balanced XOR tree of six levels.
The fold stage adds the stream compare and multiplexer of the bypass, the XOR
with the block and the Karatsuba operand sums. The reduce stage is XOR only.
``make synth`` at the ASAP7 slow corner with a 1,875 ps clock gives:

=================  ======  ==========  ===========================================
Module             Cells   Area (um2)  Timing
=================  ======  ==========  ===========================================
vb_ghash_mul       33,424  4,380       slack 989 ps, split stage from the input
                                       port, reduce stage 437 ps register to
                                       register
vb_ghash_square    200     32          three XOR levels, 152 ps
vb_ghash           39,395  7,689       slack 677 ps from i_stream, fold stage
                                       1,053 ps register to register. Ten
                                       fakeregfile_128x64 macros (2,752 um2)
=================  ======  ==========  ===========================================

The cell counts include 513 flip-flops in vb_ghash_mul, synthesized alone with
``USER_W`` of 1, and 1,608 in vb_ghash, where the multiplier carries the
144-bit fold record beside the product.

Per-stream storage
~~~~~~~~~~~~~~~~~~

=================  =========  =====================================  ==================
RAM (vb_ram_1r1w)  Width      Contents                               Written
=================  =========  =====================================  ==================
u_key_ram          384        H, H^2, E_K(J0)                        start block, cycle 0
u_state_ram        2          lane of the next block, lane 1 live    every block, cycle 1
u_lane_ram (two)   128        lane accumulator                       every product, cycle 3
=================  =========  =====================================  ==================

All are read in cycle 0 and give their data in cycle 1. That data misses the
lane writes of the fold's own cycle and of the cycle before, so the fold takes
the product register or the register of the previous lane write when either
holds the stream and lane, the newest first. The lane state of the block
before is bypassed the same way. A start block writes its key record before any
later block of the stream reads it and carries its own operand to the fold. Live
bits in the lane state mask what an earlier stream on the same index left in
the lane RAMs, so nothing is cleared at a start. When the block before the
length block came one cycle before it, the other lane's last product is still
in the multiplier at the fold, and the tag stage takes it from the register of
the previous lane write.

Tag
~~~

For decryption the expected tag joins the same XOR as E_K(J0) and the other
lane, so the result is the difference between the computed and the expected
tag. The difference is masked to the first tag-length bytes and its 128 bits
are ORed, so every byte is compared in every case and the time does not depend
on the data. Decryption reports only pass or fail and never outputs the
computed tag.
