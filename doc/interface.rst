Interface specification
=======================

This document defines what is seen at the ports and registers of ``vb_top``.
It is complete enough to build a reference model and every test from it.
Byte order is little-endian everywhere in memory and on the AXI data buses
(byte ``i`` of a beat is bits ``[8i+7:8i]``). A cipher block is the 16 bytes
at increasing addresses, byte 0 first, as in the SM4 standard.

Parameters
----------

=================  =======  ===========  ==========================================
Parameter          Default  Range        Meaning
=================  =======  ===========  ==========================================
NUM_QUEUES         64       4 to 64      queue pairs
NUM_KEY_SLOTS      1024     16 to 1024   key slots
NUM_PIPES          2        1 or 2       SM4 pipelines
NUM_JOBS           256      64 to 256    job table entries, reduced in layout builds
CACHE_ENTRIES      16       4 to 16      round-key cache entries
=================  =======  ===========  ==========================================

There are always 16 tenants.

Ports
-----

=====================  =========  ====================================================
Group                  Direction  Protocol and use
=====================  =========  ====================================================
i_clk, i_rst_n         in         one clock, synchronous active-low reset
i_host_*, o_host_*     slave      AXI4-Lite, 32-bit data, 16-bit address, host registers
i_key_*, o_key_*       slave      AXI4-Lite, 32-bit data, 8-bit address, key port
o_m_*, i_m_*           master     AXI4, 256-bit data, 64-bit address, 7-bit ID
i_in_*, o_in_tready    slave      AXI4-Stream, 256-bit, inline sectors in
o_out_*, i_out_tready  master     AXI4-Stream, 256-bit, inline sectors out
o_irq                  out        per-queue level interrupt, ``NUM_QUEUES`` bits
o_err_irq              out        global level interrupt
=====================  =========  ====================================================

The AXI4 master uses INCR bursts of 32-byte beats (AxSIZE 5), AxCACHE
``0011`` and AxPROT ``000``, and never crosses a 4 KiB boundary. Payload
bursts cover the 32-byte beats that hold the buffer. Bytes outside it are
read, and written with WSTRB low. Write data is never interleaved. Read data
of different IDs may arrive interleaved and in any order. ``o_m_rready`` and
``o_m_bready`` are high outside reset.

================  =====================================================
AXI ID            Use
================  =====================================================
0 to 63 (read)    payload reads, one ID per outstanding read
64 to 95 (read)   descriptor and SGL reads
0 to 63 (write)   payload writes
64 to 71 (write)  completion writes
================  =====================================================

An R or B beat whose ID has nothing outstanding is dropped and logged
(``UNEXPECTED_R`` or ``UNEXPECTED_B``).

A tenant that holds 48 or more of the 64 payload write IDs has no further
chunk taken for writing until its count falls below 48. A tenant is stalled
while one of its payload writes has had no B response for 448 cycles after
its last W beat. It is never stalled by a write answered within 384 cycles of
its last W beat. A stalled tenant that holds 16 or more payload write IDs has
no further chunk taken for writing. Both limits are checked when a chunk is
taken, so the bursts of chunks already taken can carry the count past them
by up to 8 bursts. A tenant whose writes are answered slowly therefore leaves
at least 8 IDs to the others before it is stalled. Once it is stalled, it
holds no more than 24 IDs or, if more, the IDs it held at the stall plus 8,
and never more than 56. Once its IDs have fallen below 24 it holds no more
than 24, which leaves at least 40 to the others. The bursts of a chunk that wait for the IDs
of its tenant never hold back the bursts of other tenants' chunks.

The last 16 payload write IDs are kept for tenants that issue few. A burst
counts as issued from the cycle in which the engine takes its destination
segment to its B response, whether or not it holds its ID yet. While 48 or
more bursts are issued, a tenant with 8 or more issued has no further chunk
taken for writing and its bursts are held back, stalled or not. So is a
tenant with fewer than 8 issued that has had a payload write without a B
response for 384 cycles after its last W beat, so that slow tenants that each
stay below 8 do not share out the last IDs. A tenant whose writes are answered
within 320 cycles of their last W beat and that has fewer than 8 issued is
never held by this rule. A tenant whose reset is in progress, which takes no
new chunk and drains what it has, is held by it only at 16 or more issued. The hold is released when
the issued total has fallen to 44, or for one tenant when its own count has
fallen below 8 and it has no such late write, so it always ends once
responses return. Tenants with 10 or more bursts issued, other than tenants
in reset, then hold at most 49 together, and a tenant that reaches 8
while the rule holds stops at 9. At least 15 IDs are therefore left to the
tenants below 10, and a tenant whose few writes are answered quickly does not
wait for the responses of slow tenants, including before they are stalled. A
single tenant that writes alone holds at most 49 IDs.

The engine starts no new payload read while more than 280 payload read beats
are outstanding (counted from the engine's request to each beat), so that a
new read waits behind about the 267 beats that the R channel carries in
500 ns. A payload read is one burst of at most 8 beats. At most one read is
granted per cycle, and a read enters the count that the grant checks four
cycles after its grant, through registered stages. A read and the three
granted before it can therefore carry the count past 280 by up to four
bursts, and at most 312 payload read beats are outstanding, counted from each
AR handshake to each R beat. Descriptor and SGL reads are not counted and
never wait for this limit.

Reset
-----

While ``i_rst_n`` is low every valid and ready output is low, no port accepts
a transfer, and every register returns to its reset value in the cycle after
``i_rst_n`` is sampled low. Key slots become empty. The first cycle with
``i_rst_n`` high may carry a transfer on any port. There is one reset domain.
``i_rst_n`` is the reset (ARESETn) of every AXI interface of the block. The
interconnect and the masters of the two slave ports are reset with it.

Host registers
--------------

Every register is 32 bits wide at a 4-byte aligned address. Writes honour
WSTRB byte by byte. An address outside the map answers SLVERR, with read data
zero, and the write is dropped. An offset of a queue or tenant block that holds
no register is outside the map. A write to a read-only register is ignored and
answers OKAY. Reserved bits read as zero.

Global registers
~~~~~~~~~~~~~~~~

=======  ==============  ======  ===================================================
Offset   Name            Access  Fields
=======  ==============  ======  ===================================================
0x0000   ID              RO      0x5642_0100
0x0004   PARAMS          RO      [7:0] NUM_QUEUES, [11:8] NUM_PIPES,
                                 [26:16] NUM_KEY_SLOTS
0x0008   CTRL            RW      [0] ENABLE (descriptor fetch allowed), reset 0
0x000C   STATUS          RO      [0] IDLE (no job in the table, nothing outstanding)
0x0010   IRQ_STATUS      RW1C    [0] QUEUE_ERROR, [1] UNEXPECTED_ID,
                                 [2] CFG_IGNORED, [3] TENANT_RESET_DONE,
                                 [4] LOG_OVERFLOW
0x0014   IRQ_ENABLE      RW      same bits, reset 0
0x0018   LOG_STATUS      RO      [4:0] entries in the error log (0 to 16),
                                 [8] overflow since the last read of LOG_STATUS
0x001C   LOG_POP         RO      oldest log entry, removed by the read
                                 ([7:0] code, [15:8] queue, [31:16] detail),
                                 zero when the log is empty
0x0020   QUEUE_ERROR_LO  RO      error state of queues 0 to 31
0x0024   QUEUE_ERROR_HI  RO      error state of queues 32 to 63
0x0028   TRESET_DONE     RW1C    [15:0] tenant reset done, per tenant
0x002C   INLINE_CFG      RW      [7:0] inline weight (0 counts as 1),
                                 [19:16] inline tenant, reset 0
0x0030   INLINE_STATUS   RO      [0] IDLE (the inline port holds no sector)
=======  ==============  ======  ===================================================

``o_err_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero.

Log codes: 1 ``DESC_READ`` (error response on a descriptor read), 2
``CMPL_WRITE`` (error response on a completion write), 3 ``UNEXPECTED_R``, 4
``UNEXPECTED_B`` (detail holds the ID), 5 ``CFG_IGNORED`` (detail holds the
register offset within the queue), 6 ``KEY_REFUSED`` (a key read was refused,
detail [9:0] holds the slot and [15:12] the tenant of the read, queue 0).
Events 1 and 2
also set QUEUE_ERROR, events 3 and 4 set UNEXPECTED_ID and event 5 sets
CFG_IGNORED. The log holds 16 entries. An event that finds it full is dropped
and sets the overflow bit and LOG_OVERFLOW.
A queue's error state appears in QUEUE_ERROR_LO, QUEUE_ERROR_HI, its
STATUS.ERROR and IRQ_STATUS.QUEUE_ERROR only once the entry of the event that
caused it is in the log or has been counted as an overflow.

Queue registers
~~~~~~~~~~~~~~~

Queue ``q`` occupies 64 bytes at ``0x1000 + 0x40 * q``. Queues at or above
NUM_QUEUES are outside the map.

======  ==========  ======  =======================================================
Offset  Name        Access  Fields
======  ==========  ======  =======================================================
0x00    SQ_BASE_LO  RW*     SQ base [31:0], bits [7:0] ignored and read as zero
0x04    SQ_BASE_HI  RW*     SQ base [63:32]
0x08    CQ_BASE_LO  RW*     CQ base [31:0], bits [7:0] ignored and read as zero
0x0C    CQ_BASE_HI  RW*     CQ base [63:32]
0x10    RING_SIZE   RW*     [3:0] log2 of the SQ entries, [11:8] log2 of the CQ
                            entries, each 1 to 15, reset 1
0x14    TENANT      RW*     [3:0] tenant
0x18    WEIGHT      RW      [7:0] weight, 0 counts as 1, reset 1
0x1C    CTRL        RW      [0] ENABLE, [1] IRQ_ENABLE, [2] ABORT (write 1
                            to start, reads 1 until the abort is done)
0x20    STATUS      RO      [0] ENABLED, [1] IDLE, [2] ERROR, [3] ABORTING,
                            [4] RESETTING (its tenant is in reset)
0x24    SQ_TAIL     RW      [15:0] SQ tail doorbell, taken and read back
                            modulo the SQ size
0x28    SQ_HEAD     RO      [15:0] index of the next descriptor to fetch,
                            advanced by the descriptors of a read (up to four)
                            when all its beats have arrived, in the order of
                            the reads. A completion can carry an SQ_HEAD ahead
                            of it.
0x2C    CQ_HEAD     RW      [15:0] CQ head doorbell, taken and read back
                            modulo the CQ size
0x30    CQ_TAIL     RO      [15:0] index of the next completion to write,
                            advanced when the write is issued
0x34    IRQ_COAL    RW      [7:0] completions per interrupt (0 counts as 1),
                            [31:16] timer in cycles (0 disables the timer)
0x38    IRQ_STATUS  RW1C    [0] PENDING
======  ==========  ======  =======================================================

Registers marked RW* are written only while the queue is disabled and idle. A
write at any other time is dropped and logged as ``CFG_IGNORED``. A new
weight takes effect at the next scheduling round.

Writing CTRL.ENABLE from 0 to 1 while the queue is idle enables the queue and
sets SQ_HEAD, SQ_TAIL, CQ_HEAD and CQ_TAIL to zero, the phase to 1 and clears
the error state. The same write while the queue is not idle is dropped and
logged. Writing ENABLE to 0 stops descriptor fetch. Descriptor reads requested
before the stop may still be issued, and their jobs run. The same holds for
the global CTRL.ENABLE. Jobs already fetched run to their end and write their
completions.

Interrupts. Every completion entry written to memory for an enabled queue
counts once. PENDING sets when the count since PENDING was last set reaches
IRQ_COAL[7:0], or when the timer has run IRQ_COAL[31:16] cycles since the
first uncounted completion. Setting PENDING restarts the count and the timer.
``o_irq[q]`` is PENDING and IRQ_ENABLE.

Tenant registers
~~~~~~~~~~~~~~~~

Tenant ``t`` occupies 32 bytes at ``0x3000 + 0x20 * t``. A cap of zero means
no cap. Lowering a cap below current use blocks new work until use falls under
it. WEIGHT sets the tenant's share of the scheduler. Payload writes keep the
scheduler's order. They are issued in the order in which their chunks left the
pipes, among the chunks whose queue and tenant may write (Payload write order),
so the written shares follow the granted shares also when the writes are the
bottleneck.
The pipeline cap resets to no cap, because the pipe never stalls and a tenant
cannot hold its slots. Every other cap resets to three quarters of its pool,
rounded down and at least 1, so a tenant left at the reset values always
leaves a quarter of every pool to the others.

======  ==============  ======  ====================================================
Offset  Name            Access  Fields
======  ==============  ======  ====================================================
0x00    WEIGHT          RW      [7:0] weight, 0 counts as 1, reset 1
0x04    CAP_PIPE_SLOTS  RW      [7:0] blocks of the tenant inside one pipe, reset 0
0x08    CAP_READ_TAGS   RW      [6:0] payload reads outstanding, reset 48
0x0C    CAP_BUF_BYTES   RW      [19:0] landing plus output buffer bytes, each
                                landing or output slot held counts 256, reset
                                ``NUM_PIPES * 21504`` (43,008). A grant takes
                                two slots and is made while the tenant holds
                                none or its slots after the grant come to at
                                most the cap.
0x10    CAP_JOBS        RW      [8:0] job entries beyond each queue's reserved one,
                                reset ``3 * (NUM_JOBS - NUM_QUEUES) / 4`` (144),
                                or 1 when that is 0
0x14    CAP_CACHE       RW      [4:0] round-key cache entries, reset
                                ``3 * CACHE_ENTRIES / 4`` (12)
0x18    RESET           RW      [0] write 1 to start a tenant reset, reads 1 until
                                it is done
======  ==============  ======  ====================================================

The values in parentheses are those of the default build.

A tenant is slow from the time one of its payload writes has had no B
response for 321 to 384 cycles after its last W beat until, with no such
write left, one of its payload writes is answered within 320 cycles of its
last W beat or its reset starts. While it is slow, its CAP_BUF_BYTES counts
as 2,048, or as the register's value when that is lower and not 0, from two
cycles after the flag sets to two cycles after it clears, and the cap settle
below applies to each change. Otherwise the chunks of several tenants whose
writes are answered slowly would fill the landing and output slots while they
wait for write IDs.

Scheduling
~~~~~~~~~~

Chunks of at most 256 source bytes are granted by deficit weighted round robin
over tenants (quantum 512 bytes times the tenant weight) and, inside a tenant,
over its queues (quantum 256 bytes times the queue weight). A chunk of length
zero is charged 16 bytes. A queue that has run out of work since its last
grant and has no granted chunk outstanding gets its next job ahead of the
round while its deficit is above -256 bytes, and the chunks are charged as
usual. Such a job is an express job. Its chunks granted ahead of the round are
express chunks, and they keep that class through the pipe, the payload write
order and the completion (Payload write order, Completions). The inline port
is one more client at the tenant level (Inline port, Scheduling and caps) and
is never served ahead of the round. A tenant gets no grant in the cycle its
CAP_READ_TAGS or CAP_BUF_BYTES changes value and in the two cycles after it.

An express job starts only while its tenant's deficit is above
``-512 * W`` bytes, where ``W`` is the tenant weight (0 counts as 1), and
while the tenant has spent at most 256 bytes of express grants in the present
budget period. The tenant's deficit is read one cycle late, so one more job
may start in the cycle after a grant takes the deficit to that limit. A budget
period ends for all tenants at every tenant round end and whenever 16,384
bytes have been granted outside the express class (queue and inline grants,
counted by their charge) since the last period end. Both conditions apply to
the start of a job only. Its later chunks are express while the queue's
deficit is above -512 bytes, and their charges count toward the tenant's
express bytes of the period. The job ends at a grant of the queue outside the
express class, at a discard or tenant reset, when the queue has run out of
work, or when one of its chunks is offered while the queue's deficit is at or
below -512 bytes, so one express job takes at most 768 bytes. It does not end at a round end or a period end.

A queue that has run out of work and has no granted chunk outstanding drops
its debt at once, so a queue that is idle at its doorbell starts its job
without debt. A queue counts as having work in the two cycles after each of
its grants. A tenant that is not backlogged at a tenant round end and has not
had its turn in that round has its debt reduced by one quantum, to
``min(0, deficit + 512 * W)``, as if it had taken its turn. Express grants are thus charged to the tenant's share like any
other grant. A tenant is ahead of its share by at most one quantum, one chunk
and 768 bytes for each of its queues with an express job under way, so its
deficit stays above ``-(512 * W + 768 * N + 256)`` bytes, where ``N`` is
``NUM_QUEUES``.

A queue is ready while the engine offers a chunk of it, the queue's pipe has a
landing slot and a read tag, and its tenant is under its caps. It also counts
as ready in the two cycles after each of its own grants, with or without an
offer. The engine offers no new chunk of a queue while the write of one of
its chunks waits for a destination SGL table read. Nor does it offer one of
a queue with a chunk waiting to be written while the bursts of its tenant
are held back at the limit plus 8, or while its tenant is stalled and holds
16 or more payload write IDs. Between two queues that
are ready over an interval, the granted source bytes in that interval differ
by no more than:

==============================================  ===============================
Queues                                          Bound in bytes
==============================================  ===============================
same tenant, equal weight ``w``                 ``256 * w + 1280``
different tenants of equal weight ``W``, equal  ``(512 * W + 1280) / n``
weight ``w``, ``n`` ready queues in each        ``+ 2 * (256 * w + 1280)``
==============================================  ===============================

With every weight 1 and four ready queues per tenant the second bound is 3,520
bytes.

A queue ``x`` of tenant ``t`` that stays ready, with every pin request of its
own acknowledged, is granted after at most ``G`` grants to other clients and
within ``T`` cycles. ``L`` is the smallest charge among the queues, ``C`` is
256, ``H`` is 32 (the longer of the round hold of 8 cycles and the room
hold of 32 cycles), ``P`` is ``PIN_RETRY_CYCLES``
(``2 * NUM_QUEUES``), ``N`` is ``NUM_QUEUES``, ``S`` holds the other queues of
``t`` with weights ``w_k``, ``W_t`` is the weight of ``t``, and ``U`` holds
the other tenants with queues and the inline port, with weights ``W_u``. A
weight of 0 counts as 1.

=======  =========================================================================
Term     Value
=======  =========================================================================
``X``    ``floor(C / L) + 1``, express job starts per tenant and budget period
``J``    ``ceil(2 * C / L)``, chunks of one express job
``G2``   sum over ``S`` of ``2 * ceil(512 * w_k / L)``
``R``    ``G2 + 2``, tenant rounds
``G_N``  ``G2 + R * sum over U of ceil(1024 * W_u / L)``, grants outside the
         express class
``G``    ``G_N + J * ((R + ceil(G_N / 64)) * (|U| + 1) * X + N)``
``D``    2, the readiness stage and the select ahead of the commit
``F``    ``N + |S|``, refused picks and sit-outs in one retry period
``E``    ``P * (ceil(2 * (H + 1) / (P - F)) + 1) + 2 * X + D``, cycles between
         two grants in the wait
``T``    ``D + E * (G + 1)``
=======  =========================================================================

Caps bound a tenant whose work is stalled (slow SGL tables, slow write
responses, a reset). The reset value of every cap is above what a tenant needs
at its share in the fairness cases of the specification at a memory latency
of 500 ns, except where the architecture's budget names the case. A pool
that is full at the fair point is not a cap, and the scheduler's order decides
who gets its next entry. A queue that is ready but for the landing slot or
read tag of its pipe, and whose tenant and queue have credit or have not had
their turn in the round, keeps the round open for up to 32 cycles after the
last grant, so the tenants that have spent their turn do not start new turns
ahead of it on the other pipe. When every tenant is held to its weighted
share of the bytes, the aggregate falls to what the slowest tenant's share allows: with
16-byte jobs at weight 8 beside 4 KiB jobs at weights 1, 2 and 4, every
16-byte job holds a read ID, a write ID and a job entry for as long as a
256-byte chunk does, and the aggregate is about 5 to 6.5 bytes per cycle. The
fairness tests print the aggregate of every run.

Payload write order
~~~~~~~~~~~~~~~~~~~

A chunk's payload write is taken after every chunk of another queue that left
a pipe before it, when that chunk's queue has no destination request
outstanding, the mapper can take a request of that queue, and that chunk's
tenant is under its payload write ID limits. Chunks of one queue are written
in order. The exceptions are chunks that write nothing (a discard, an error or
a reset), which are released ahead of every writing chunk, express chunks
(Scheduling), the first chunk of a queue that had nothing listed, requested or
being taken when it left its pipe, and old chunks. A chunk becomes old between
257 and 512 hand-over cycles (cycles in which a pipe hands over a chunk) after
it left its pipe. Express chunks, the first chunk of a queue as above and old
chunks go ahead of the others, round robin by queue. The express chunks of a
queue are its oldest chunks in flight, so they never pass a chunk of their own
queue. The pipes themselves serve their landed chunks round robin by queue,
express chunks ahead of the others, so two chunks that land in the same pipe
close together may leave in either order. Of the 48 output slots of a pipe, 4
are kept for express chunks, so an express chunk that has landed and whose key
is ready starts while the other chunks of the pipe hold every slot they may
take. A landed chunk that writes does not start in its pipe while the
bursts of its tenant are held back by the payload write ID limits or the
reserve. Nor does a chunk other than an express chunk start while its tenant
holds 2 or more of the pipe's output slots and 12 or fewer are free, so that
chunks waiting for slow writes leave output slots to the other tenants. A
slot is held from the chunk's start to its last W beat or its release
without writes, and both rules act on flags up to two cycles old, so a tenant
can start up to two chunks past them. Chunks of the inline port and chunks
that write nothing are exempt from both. A queue whose ring holds descriptors while it holds fewer than
``NUM_JOBS / NUM_QUEUES`` job entries gets the next free entry and its
descriptor read before any queue that holds more.

Key port
--------

The key port is the only way a key enters the engine. Nothing on the key port
or the host port returns key material.

======  ============  ======  =====================================================
Offset  Name          Access  Fields
======  ============  ======  =====================================================
0x00    KEY_DATA0..7  WO      staging words at 0x00 to 0x1C, read as zero
0x20    KEY_SLOT      RW      [9:0] slot
0x24    KEY_OWNER     RW      [3:0] owner tenant
0x28    KEY_CMD       WO      [1:0] 1 LOAD, 2 FREE
0x2C    KEY_STATUS    RO      [0] BUSY, [11:8] result of the last command. A
                              command refused with BUSY is the last command.
0x30    SLOT_STATE    RO      state of slot KEY_SLOT: [1:0] 0 empty, 1 valid,
                              2 freeing, [7:4] owner
0x34    KEY_PARAMS    RO      [10:0] NUM_KEY_SLOTS
======  ============  ======  =====================================================

Writes honour WSTRB byte by byte. An address outside this map answers SLVERR
with read data zero, and the write is dropped.

KEY_DATA0 to KEY_DATA3 hold the data key and KEY_DATA4 to KEY_DATA7 the XTS
tweak key. Each word is big-endian: key byte 0 is KEY_DATA0[31:24] and key
byte 15 is KEY_DATA3[7:0]. The staging words, KEY_SLOT and KEY_OWNER keep their
values until a command is written. Every command then clears the staging words,
whatever its result.

=======  ========  =============================================================
Result   Name      Meaning
=======  ========  =============================================================
0        OK        command done
1        RANGE     slot at or above NUM_KEY_SLOTS, nothing done
2        OCCUPIED  LOAD to a valid or freeing slot, refused
3        EMPTY     FREE of an empty slot, nothing done
4        BUSY      a command was written while BUSY was set, refused
5        BAD_CMD   unknown command, nothing done
=======  ========  =============================================================

LOAD writes the staged key and owner into an empty slot and makes it valid.
It completes within 16 cycles. FREE marks the slot freeing, so every job
admitted after that cycle fails with KEY_ERROR. It completes once no job in
the table, no inline sector and no round-key cache pin references the slot.
The slot is then zeroed, its cache entries are zeroed and invalidated, and it
becomes empty. BUSY is high from the command write until the command
completes. Software polls KEY_STATUS before the next command.

A job whose descriptor was admitted before the FREE marked the slot uses the
old key to its end. A job admitted in the same cycle as the FREE write or
later fails with KEY_ERROR. Which of the two a job meets when its descriptor
is fetched while the FREE is written is free. The key of a slot never changes
while any job that was admitted with it is in the table.

Inside the engine every read of a key slot is made for one tenant: the tenant
of the job's queue when the job was admitted, or for an inline sector the
inline tenant when the sector was admitted. A read returns the key only when
the slot is valid, owned by that tenant and not yet zeroed by a FREE. Any
other read returns no key material, is logged as ``KEY_REFUSED`` and has this
outcome:

======================================  ===========================================
Read refused for                        Outcome
======================================  ===========================================
a job still in the table                the job writes no more payload and
                                        completes with KEY_ERROR, unless it already
                                        has an error status
a job already ended (dropped by an      nothing beyond the log entry, the job keeps
error, an abort or a tenant reset)      its completion or, after a tenant reset,
                                        has none
an inline sector                        the sector ends with status KEY_ERROR
======================================  ===========================================

Reads for a job in the table or a sector in the engine are never refused,
because the slot cannot be freed while they reference it. A tweak key read
that a job had requested before it was dropped still counts as a reference. A
FREE zeroes the slot only after every such read that was outstanding at its
quiet check has been answered, and a tenant reset is done only after the
tenant's outstanding tweak reads have been answered. Such a read takes the old
key for its own tenant, and its result is discarded with the ended job. No
row of the table above can therefore be reached through the ports, and
``KEY_REFUSED`` is never logged in normal operation. No output ever depends on
a key read that another tenant's slot answered.

Descriptors
-----------

A submission queue entry is 64 bytes.

======  =====  ============  ===================================================
Offset  Size   Field         Meaning
======  =====  ============  ===================================================
0x00    4      CTRL          [3:0] mode, [4] decrypt, [5] src SGL, [6] dst SGL,
                             [12:8] tag length, [17:16] data unit size
0x04    2      KEY_SLOT      key slot
0x08    8      COOKIE        returned in the completion
0x10    8      SRC           source buffer, or the SGL table when [5] is set
0x18    8      DST           destination buffer, or the SGL table when [6] is set
0x20    4      LENGTH        payload bytes
0x24    4      AAD_LEN       GCM additional data bytes
0x28    2      SRC_COUNT     source SGL entries
0x2A    2      DST_COUNT     destination SGL entries
0x30    16     IV            IV, counter block or tweak
======  =====  ============  ===================================================

Other bytes are reserved and ignored.

=====  ====  ==================================================================
Mode   Name  Use of IV and rules
=====  ====  ==================================================================
0      ECB   IV unused, LENGTH a multiple of 16
1      CBC   IV is the initial chaining block, LENGTH a multiple of 16
2      CTR   IV is the initial counter block. Only its last 4 bytes, read as a
             big-endian integer, count and wrap modulo 2^32. Any length.
3      GCM   bytes 0 to 11 of IV are the 96-bit IV, tag length 4 to 16
4      XTS   IV is the tweak value of the first data unit, read as a 128-bit
             little-endian integer. LENGTH at least 16. Data unit size 0 is the
             whole job, 1 is 512 bytes and 2 is 4 KiB.
=====  ====  ==================================================================

Streams. The source stream is LENGTH bytes, except GCM, where it is AAD_LEN
bytes of additional data and then LENGTH bytes of payload, followed for
decryption by the tag length bytes of the expected tag. The destination stream
is LENGTH bytes, plus the tag for GCM encryption. Additional data is never
written. With the SGL bit clear the address is a flat buffer. With it set the
address is a 16-byte aligned table of COUNT entries of 16 bytes (address at
0x0, length at 0x8, 4 reserved bytes at 0xC). Entries are used in order,
zero-length entries are skipped and entries past the end of the stream are
never used. Entries are read in 32-byte aligned pairs, so the neighbour of a
used entry may be read. Buffers may start and end on any byte.

XTS. Data units of one job use tweak values i, i+1, ... where i is the IV. A
data unit size of 512 or 4 KiB cuts the payload into units of that size, and
the last unit may be shorter, but not shorter than 16 bytes. A unit that is not
a multiple of 16 uses ciphertext stealing as IEEE Std 1619 defines. The key
slot's data key is key 1 and its tweak key is key 2.

GCM follows NIST SP 800-38D with a 96-bit IV. For decryption the plaintext is
written before the tag is checked, and AUTH_FAIL tells software to discard
it.

Checks
~~~~~~

Checks are made in this order, and the first failure completes the job with no
data moved.

1. BAD_DESCRIPTOR: mode above 4, ECB or CBC length not a multiple of 16,
   AAD_LEN nonzero for a mode other than GCM, GCM tag length outside 4 to 16,
   XTS length below 16, XTS data unit size 3, XTS with a data unit size of 512
   or 4 KiB and LENGTH modulo that size in 1 to 15, an SGL bit with a count of
   zero while that stream is not empty.
2. KEY_ERROR: key slot at or above NUM_KEY_SLOTS, empty, freeing, or owned by
   a tenant other than the queue's.

While the job runs its status can become:

===================  ===========================================================
Status               Cause
===================  ===========================================================
0 OK                 done
1 BAD_DESCRIPTOR     as above, or an SGL that ends before its stream
2 KEY_ERROR          as above, or a key read of the job was refused
3 READ_SLVERR        SLVERR on a payload or SGL read
4 READ_DECERR        DECERR on a payload or SGL read
5 WRITE_SLVERR       SLVERR on a payload write
6 WRITE_DECERR       DECERR on a payload write
7 AUTH_FAIL          GCM tag mismatch on decryption
8 ABORTED            the queue was aborted
===================  ===========================================================

When a job meets several errors, which of them is reported is free. After a
read error the job writes nothing of the stream from the failed read on.
Writes of earlier bytes may still be issued. After a write error the job
issues no more payload writes. The destination contents of a failed job are
not defined, except that nothing outside its destination stream is written.

Completions
-----------

A completion queue entry is 16 bytes.

======  ====  ========  ===========================================================
Offset  Size  Field     Meaning
======  ====  ========  ===========================================================
0x0     8     COOKIE    from the descriptor
0x8     2     STATUS    status code
0xA     2     SQ_HEAD   index of this descriptor plus one, modulo the SQ size
0xC     2     QUEUE     queue number
0xE     2     FLAGS     [0] phase
======  ====  ========  ===========================================================

Completions of one queue are written in submission order, one per fetched
descriptor, at CQ_TAIL while ``(CQ_TAIL + 1) mod size != CQ_HEAD``, so a ring
of ``n`` entries holds ``n - 1``. The phase is 1 from queue enable until
CQ_TAIL first wraps to zero and toggles at every wrap. Several completions may
be written in one burst. CQ_TAIL can run ahead of the entries in memory, so
software finds new entries by their phase bit. A job's completion is written only after every one
of its payload writes has been acknowledged, and after its tag check.
Completions of different queues are not ordered, and a payload write response
that one queue still waits for never holds back the completions of another.
Completion writes of all queues share eight write IDs, so completion writes
of one queue that are answered slowly can delay the completions of other
queues by up to their response latency per completion write.

Chunks that wait for an earlier chunk of their queue keep an entry of the write
engine's record table of 160 entries. One tenant holds at most 80 entries, and
4 entries are kept for every tenant, so the chunks of a tenant with a slow
write response leave entries to the other tenants.

A completion is express when it is the completion of an express job, a job
whose first chunk the scheduler grants ahead of the round (Scheduling), while
its queue holds at most two jobs. The 64-byte GCM job of a queue that is idle
at its doorbell is an express job unless its tenant has spent more than 256
bytes of express grants in the present budget period or its deficit is at or
below ``-512 * W`` bytes (Scheduling). A job that has started express keeps the
class for its tag chunk and any chunk of additional data.
Completions of the queue that are due ahead of an express job's
completion are written with it, in order. Express completions are written
ahead of the others. While no other express completion waits, fewer than four
express completion writes are out and a completion write ID is free, at most
two completion bursts of other queues are sent between the job's end and its
express completion. Otherwise it may also wait for one completion write
response, and completions of other queues may be written during that wait.
The cycle bounds of the completion writer are given in doc/architecture.rst.

Errors, abort and tenant reset
------------------------------

Descriptor reads requested before an error, an abort or a tenant reset stops
fetch may still be issued, and their descriptors are fetched jobs.

An error response on a descriptor read or a completion write stops the queue.
Its error state sets, fetch stops, no more completions are written for it, its
fetched jobs run to their end without completions, and the event is logged.
Descriptors of the same read whose own beats were OKAY are fetched jobs.
Software recovers the queue by disabling it and enabling it again once it is
idle.

Abort. Writing CTRL.ABORT stops fetch for the queue. Every fetched job then
gets one completion, in order, with ABORTED or, if it had already finished,
its own status. Its payload writes may be partly done. When every fetched job
has its completion, CTRL.ABORT reads 0. ENABLE reads as written during an
abort and reads 0 once the abort is done. A doorbell written during the abort
is stored and has no effect until the queue is enabled again, which zeroes the
pointers.

Tenant reset. Writing 1 to the tenant's RESET register stops fetch for all
queues of the tenant and drops their work without completions. Reads and
writes already issued complete on the bus. The reset is done when nothing of
the tenant is left in the engine: no job entry, read, write, landing or output
slot, pipeline slot or cache pin. Then SQ_HEAD, SQ_TAIL, CQ_HEAD and CQ_TAIL of
the tenant's queues become zero, the queues are disabled, the tenant's
scheduling state restarts, TRESET_DONE[t] and TENANT_RESET_DONE set, and
RESET reads 0. Doorbells written during the reset are lost. Other tenants keep
running and their output does not change. A reset finishes within 3,000
cycles when the memory answers within 500 ns. Queue configuration and the
tenant's keys stay.

In the write path the reset waits until every chunk of the tenant that left
the pipe has retired. A chunk whose destination request was sent before the
reset started still writes its data, and it retires when its last write
response has returned and the older chunks of its queue have retired. Every
other chunk of the tenant, and every chunk that the pipe hands over during
the reset, is released without a write and is taken ahead of the writing
chunks of other tenants. At most two writing chunks of all tenants wait
outside the destination mapper, so a chunk sent before the reset has only the
mapper's own stages, the burst and write address queues and the bursts
already issued ahead of it, and no backlog of other tenants' chunks.

Ordering
--------

========================================  =====================================================
Requests that meet                        Outcome
========================================  =====================================================
FREE and an admission of the same slot    see the key port section
LOAD to a slot being freed                refused with BUSY (a FREE is running) or OCCUPIED
Configuration write to an active queue    dropped and logged as CFG_IGNORED
Doorbell during abort or tenant reset     stored during an abort, lost by a tenant reset
Completion write and an abort             the write completes, the job keeps its status
Abort, then a tenant reset of the queue   completions of the abort may be written until the
                                          reset is done
Abort of a queue in its error state       no completion is written, and the abort is done when
                                          its jobs have ended
Jobs of one queue on two pipes            cannot happen: a queue keeps its pipe for a whole
                                          job, and completions stay in submission order
Two queues writing one address            the order of the writes is free
Host write and key port write             independent, no shared register
FREE of a slot and a tweak key read of    the FREE zeroes the slot after the read has been
a job that has ended                      answered, the read's result is discarded
Inline sector and host job, one key slot  both use the key and neither waits, see the
                                          inline port section
Inline sectors and host completions       not ordered
========================================  =====================================================

Inline storage port
-------------------

The inline port encrypts or decrypts 512-byte and 4 KiB sectors with SM4-XTS
between two AXI4-Stream ports, without touching host memory. Sectors enter on
the ``i_in_*`` port and leave on the ``o_out_*`` port in the order they entered,
one output sector per input sector. The port has no TKEEP or TSTRB: every beat
carries 32 bytes, byte ``i`` of a beat in bits ``[8i+7:8i]``, and byte 0 of a
sector is byte 0 of its first beat.

===================  =========  =================================================
Signal               Width      Meaning
===================  =========  =================================================
i_in_tvalid          1          beat valid
o_in_tready          1          beat accepted
i_in_tdata           256        sector data
i_in_tlast           1          last beat of a sector
i_in_tuser           80         on the first beat of a sector: [63:0] LBA,
                                [73:64] key slot, [74] decrypt, [75] 4 KiB
                                sector, [79:76] reserved and ignored
o_out_tvalid         1          beat valid
i_out_tready         1          beat accepted
o_out_tdata          256        processed data
o_out_tlast          1          last beat of a sector
o_out_tuser          4          on the last beat: status, zero on other beats
===================  =========  =================================================

Both ports follow the AXI4-Stream rules: a beat transfers in a cycle where
valid and ready are both high, and ``o_out_tvalid`` stays high with its beat
unchanged until it transfers. The first beat after reset and every beat after
a beat with ``i_in_tlast`` starts a sector. ``i_in_tuser`` is sampled on that
beat only. A 512-byte sector has 16 beats and a 4 KiB sector 128 beats.

Processing
~~~~~~~~~~

A sector is processed as an XTS host job with one data unit: the data key of
the slot is key 1, its tweak key is key 2, and the tweak value is the LBA
zero-extended to a 128-bit little-endian integer. The first block uses
``E_K2(LBA)`` and every following block the tweak multiplied by alpha, as IEEE
Std 1619 defines. The result equals the destination of a host XTS job with IV
equal to the LBA in bytes 0 to 7 and zero in bytes 8 to 15, LENGTH and data
unit size equal to the sector size, and the same key slot and direction.
Sectors never use ciphertext stealing.

The port belongs to the tenant in INLINE_CFG[19:16]. The tenant is sampled
with each sector's first beat, and a sector keeps it to its end. Software
changes the tenant only while INLINE_STATUS.IDLE is set. The key slot
is checked on the first beat exactly as a descriptor's is at admission: the
slot must be below NUM_KEY_SLOTS, valid, not freeing, and owned by that
tenant.

Flow control
~~~~~~~~~~~~

``o_in_tready`` is low while ``i_rst_n`` is low, while CTRL.ENABLE is 0, while
a reset of the port's tenant is running, and while the port has no room. Input
data is held inside the port until the scheduler grants it a turn of pipe 0,
and every result goes to output space that the port reserved before the grant.
A full output space therefore stops the port's turns and then its input, and
never holds pipe 0, so host queues keep running while ``i_out_tready`` is
low. A sector's first output beat is sent only after its last input beat has
been accepted, because its status is known only then. The output port has no
other latency bound.

``i_in_tvalid`` may drop at any point inside a sector. The port then waits
for the rest of the sector without a time limit. Complete 256-byte parts of
the waiting sector are processed, but the sector and every sector behind it
stay in the port, and a key FREE of its slot waits for it (see below). Host
queues are not affected.

CTRL.ENABLE written to 0 in the middle of a sector stops the input until it is
written to 1 again. Sectors already accepted are processed and sent.

Status
~~~~~~

The last output beat of a sector carries its status on ``o_out_tuser``. A
sector with any status other than OK leaves with every data beat zero. It
never carries plaintext, input bytes or bytes made with another key.

=================  ==========================================================
Status             Cause
=================  ==========================================================
0 OK               processed
2 KEY_ERROR        key slot at or above NUM_KEY_SLOTS, empty, freeing, or
                   owned by a tenant other than the port's
8 ABORTED          reset of the port's tenant (see below)
9 FRAME_ERROR      the beat with ``i_in_tlast`` is not the last beat of the
                   sector's size
=================  ==========================================================

When several causes apply, ABORTED is reported over FRAME_ERROR, and
FRAME_ERROR over KEY_ERROR. No other status code appears on the port.

Framing errors
~~~~~~~~~~~~~~

Every output sector has exactly the beat count of the size given on its first
input beat (16 or 128), whatever its status.

- tlast early. The input sector ends at the beat with ``i_in_tlast``, which may
  be its first beat. The next beat starts a new sector. The output sector has
  the full beat count of its size, all zero, with FRAME_ERROR.
- tlast late. The last beat of the size arrives with ``i_in_tlast`` low. The
  sector ends with that beat and leaves with the full beat count, all zero,
  with FRAME_ERROR. The port then accepts and drops every following beat up to
  and including the next beat with ``i_in_tlast``, and produces no output for
  them. The beat after it starts a new sector.

A sector with a key error or a framing error takes no turn of the pipeline
after the error is seen, and it is still sent in its order.

Key slot use
~~~~~~~~~~~~

A FREE of a key slot waits for every sector that names the slot and passed
the key check, until the last block of the sector has left the pipeline. It
does not wait for the output port, so a stalled ``i_out_tready`` never holds a
FREE. A sector whose first beat is accepted after the write response of the FREE
fails with KEY_ERROR, and one accepted between the acceptance of the write and
its response may meet either outcome.

Host jobs and inline sectors share key slots. When a queue's tenant and the
port's tenant own the slot, both run with its key and neither waits for the
other. A FREE then waits for both, and each later job and sector fails with
KEY_ERROR while the FREE runs. A LOAD that completes before a sector's first
beat is accepted is seen by that sector.

Tenant reset
~~~~~~~~~~~~

A reset of the port's tenant aborts every sector of that tenant whose first
output beat has not been presented. Such a sector leaves with ABORTED, and all
its data beats are zero. A sector whose first output beat was presented
(``o_out_tvalid`` high) before the RESET write was accepted on the host port
keeps its data and status, however long the beat then waits for
``i_out_tready``. A sector whose first output beat is presented between the
write's acceptance and 8 cycles after its write response may leave either
way. While the reset runs, ``o_in_tready`` is low and
the output port keeps sending, so the aborted sectors leave in their order.
When the reset is done, input is accepted again.

A sector whose input was cut by the reset continues after it: its remaining
beats, up to its last beat or its ``i_in_tlast``, are accepted and dropped, and
the sector leaves with ABORTED and the beat count of its size.

The reset does not wait for the input or output port, and it finishes within
3,000 cycles like every tenant reset. Sectors of another tenant (after a change of
INLINE_CFG) and all host queues of other tenants are not affected.

Scheduling and caps
~~~~~~~~~~~~~~~~~~~

The scheduler treats the port as a 17th level-one client beside the 16
tenants, with the weight in INLINE_CFG[7:0] (0 counts as 1), so the port's
share of the chunk grants does not come out of its tenant's queues. Each turn
moves one 256-byte part of a sector into pipe 0. The port never uses pipe 1.
Four caps of the port's tenant include the port's work:

==============  ===============================================================
Cap             Use by the port
==============  ===============================================================
CAP_PIPE_SLOTS  blocks of the port's sectors inside pipe 0
CAP_READ_TAGS   none, the port reads no memory
CAP_BUF_BYTES   512 per part of a sector at its grant, of which 256 return when
                pipe 0 has read the part and 256 when its result is in the
                port's output space
CAP_JOBS        sectors held by the port, counted apart from the tenant's job
                entries
CAP_CACHE       round-key cache entries pinned for the port's sectors
==============  ===============================================================

A sector is held by the port from its first input beat to its last output
beat. While CAP_JOBS is nonzero and the port holds that many sectors of its
tenant, the first beat of the next sector is not accepted.

Reset
~~~~~

While ``i_rst_n`` is low no beat is accepted and ``o_out_tvalid`` is low. An
engine reset drops every sector inside the port without output.

An inline sector reads its tweak key and pins its data key for the inline
tenant that was set when its first beat was accepted, even when INLINE_CFG is
written while the sector is in the engine. A refused read ends the sector with
status KEY_ERROR.
