Verification
============

The engine is checked at three levels. Unit testbenches cover the SM4 pipeline
with the round-key cache, the scheduler, the data mover and the hardest
internals of the other units. The top-level testbench runs programs generated
by the Python reference model through the real ports of ``vb_top``. SymbiYosys
proves the ordering, ownership and progress properties at small sizes.

Reference model
---------------

The model in ``dv/model/vbmodel`` is written from ``doc/interface.rst``. It
computes SM4 and the five modes and the job-level behaviour of the engine
(descriptors, SGLs, statuses, completion rings). Its cipher code is checked
against the cryptography package and the openssl command before any RTL test
uses it.

Mode unit testbench
-------------------

``dv/unit/mode/tb_vb_mode.sv`` drives one ``vb_mode`` with chunks, landings,
output slots, cache entries and tweak key reads, and replaces the pipe by a
delay line that looks each block up in a table. ``gen_vectors.py`` writes the
table, the chunks and the expected output of every chunk for one profile. XTS
outputs come from the XTS functions of the reference model, and the generator
fails when the blocks it puts in the table do not assemble to that output. The
testbench fails on a tweak key read of a slot that no open XTS job uses.

======================  ==============================================================
Run                     XTS content
======================  ==============================================================
``mode_xts``            16 streams, whole-job and 512-byte units, chunks of 1 to 256
                        bytes, unit numbers next to the 64-bit and 128-bit carries
``mode_xts_steal``      final partial blocks only, every length 1 to 15 in both
                        directions is required, chunk cuts between the last full
                        block and the end of the job
``mode_xts_units``      jobs of 512 bytes to 4 KiB and of 4 KiB to 12 KiB with
                        512-byte and 4 KiB units, many units per job
``mode_xts_mixed``      32 streams of every built mode, read errors and queue
                        discards
``mode_xts_load_16``    16 streams of 4 KiB sectors, pipe occupancy at least 95 %
``mode_errors``         XTS jobs among unsupported jobs and read errors
``mode_key_refused``    a quarter of the XTS key slots refuse their tweak key reads,
                        among every built mode, read errors and queue discards
======================  ==============================================================

In ``mode_key_refused`` cache entry 15 is never ready and is marked refused
from cycle 400, so its chunks first wait and then fail. A job on a refused
entry or tweak key slot must send no data slot into the pipe and write no
output block, and its chunks must end with KEY_ERROR. A chunk that writes no
output may instead end with OK before the refusal arrives, and a queue discard
may overtake the refusal. Every tweak key read must name the tenant of an open
XTS job of its slot, and that tenant must be busy.

``mode_express_mixed`` grants 30% of the jobs in the express class among
every built mode, read errors and queue discards, and holds output slots up to
300 cycles after their hand-over, so that only the express reserve is free in
many cycles. Every hand-over's express bit must match the grant of its job,
and the run fails when no express chunk is handed over or the reserve is never
reached.

``tb_vb_mode_express.sv`` drives one ``vb_mode`` with ECB chunks through an
identity pipe in two cases:

======================  ==============================================================
Run                     Case
======================  ==============================================================
``mode_express_claim``  14 output slots held for the whole case, 30 streams issuing
                        256-byte chunks and 10 more waiting for a slot, so exactly 4
                        slots must stay free. A 256-byte express chunk then lands. It
                        must claim within 4 cycles of landing, issue its first block
                        within 10 cycles of the claim and have at most 2 normal
                        issues among its 16.
``mode_express_share``  20 streams of six 256-byte chunks beside 4 express streams
                        that each land a 64-byte chunk every 40 cycles up to cycle
                        3,000, output slots returned 100 cycles after the hand-over.
                        Normal claims must happen while express chunks are open,
                        and normal issues must never stop for more than 200 cycles.
======================  ==============================================================

In both cases every chunk must be handed over with its byte count and the
express bit of its grant.

``tb_vb_mode_tweak.sv`` checks ``vb_mode_tweak`` alone (runs ``mode_tweak``)
against unit tweaks of the model, with unit numbers next to the carries, a
landing slot reused right after the seed was read and chunks that are not
first written in between.

Key read checks
---------------

The key store and SM4 unit testbenches check the owner test of key reads,
which no port of ``vb_top`` can reach.

=======================  ===========================================================
Testbench                Cases
=======================  ===========================================================
``tb_vb_keystore``       reads for the owner, another tenant, an empty slot and a slot
                         out of range; the owner's read in the wait and query steps of
                         a FREE (key returned) and in the last cycle before the zero
                         step and the zero, drain and invalidate steps (refused); a
                         FREE held in its settle step by two outstanding tweak
                         requests; a reload for the same tenant. A refused read must
                         return zeros with the error flag and log ``KEY_REFUSED``
                         with its slot and tenant in its stage cycle.
``tb_vb_sm4``            a fill for a tenant that does not own the slot is refused;
(phase refused fill)     the entry must drop its tag, stay pinned and refused, and the
                         owner's next pin of the slot must miss, fill and run its
                         blocks
=======================  ===========================================================

Inline port testbench
---------------------

``dv/unit/inline/tb_vb_inline.sv`` drives one ``vb_inline`` with 400 random
sectors per run. Stand-ins take the place of the engine: the key check passes
slots 0 to 7 of the port's tenant, the scheduler selects an offer after zero
to three cycles and commits it in the next cycle if the same part is still
offered, then rests the port for three cycles as vb_sched does, and pipe 0 reads each landed part and writes it back XORed
with a pattern of the LBA and the block number. Sectors have both sizes, 6 %
end early and 6 % late, 10 % name a bad slot, the input pauses at random and
the output stalls in 70 % of the cycles for 1,500 of every 5,000 cycles and in
10 % otherwise. Every sector
must leave in order with its declared beat count, its status and either its
expected data or zeros. The ``inline_treset`` runs add tenant resets of the
port's tenant, accept ABORTED with zero data for any sector after the first
reset, and fail when a beat is accepted during a reset or the port stays busy
500 cycles into one.

Destination mapper testbench
----------------------------

``dv/unit/desc/tb_vb_desc_dst.sv`` drives one ``vb_desc_dst`` with eight
queues. Stand-ins take the place of the write engine, the descriptor store and
the control read unit. The write engine sends a request only for a queue whose
ready bit is high and whose last request has ended, with a fresh output slot.
The store grants after a random wait, and table reads return after a latency
set per job, up to 302 cycles. Every accepted segment is compared with the
testbench's own walk of the job's destination: its slot, address, length,
``last`` flag and, for an error segment, the status and the job status pulse.
In every cycle a queue shown parked on ``o_parked`` must have an open request,
and ``o_park_count`` must equal the number of parked queues whose open request
has had a segment accepted. A run that never parks a request after a segment
fails. The write engine's hold bits are set per queue by a case or flipped at
random. A segment with bytes first presented in the cycle after one in which
the hold bit of its queue was high fails the run, and so does a run in which
no request is parked for the hold.

=========  ================================================================
Case       Checks
=========  ================================================================
pass       queue 0 waits for slow table reads while at least ten requests
           of queue 1 are accepted after and end before its open request.
           Queue 0 is shown parked for at least 150 cycles and queue 1,
           which has no SGL, never
abort      a request whose job is dropped ends after its read returns, a
           new job with the same entry number starts while a read of the
           old job is pending, and a queue restart follows once it is idle
error      a failed read in the middle of a job and at its first read, and a
           table shorter than the stream, each give error segments
hold       queue 0, with elements of 16 to 48 bytes, is held for 1,500
           cycles after its first request. At least ten requests of queue 1
           end while its request is open, it is shown parked and held for at
           least 1,000 cycles, and its job ends once released
random     400 jobs on all queues, flat and SGL, zero-length elements,
           unused table entries, and a failing table entry in 10 % of the
           SGL jobs, with every hold bit flipped in 5 % of the cycles
rate       one-segment requests on all queues with every handshake ready
           must run at 0.95 requests and segments per cycle or more
=========  ================================================================

Completion writer testbench
---------------------------

``dv/unit/desc/tb_vb_desc_cmpl.sv`` drives one ``vb_desc_cmpl`` with 64
queues. Stand-ins take the place of the job list, the descriptor store and the
write channel, which answers each completion write after a latency set by the
case. Every completion entry is compared with the testbench's own ring: its
address must be the queue's next CQ index, written while the entry after it is
not CQ_HEAD, with the job's cookie, status and SQ_HEAD, and a job is released
only as its queue's head once it is done. A tag issued while in use, a W beat
without a burst, and a write of a queue after its completions were dropped
each fail the run.

=========  ================================================================
Case       Checks
=========  ================================================================
express    63 queues are kept at up to four jobs each, refilled one job a
           cycle, and every 2,500 cycles the idle queue takes one express
           job, marked by the chunk broadcast 2 to 40 cycles after it is
           fetched. Its completion must be written by an express run
           claimed within 4 + 2R + L + 3 cycles and requested within
           8 + 2R + L + 3 cycles of its job being done (R = 110, completion
           writes answered after L = 300 cycles, or after 20 in every other
           trial), in each of eight trials
recent     the same bounds at L = 267 for eight express jobs of a queue,
           each fetched 100 cycles after the queue's previous completion
           was written, and for four more, each marked while the run that
           takes the queue's previous express job waits for its address
pair       the same bounds at L = 267 for the first of two jobs fetched
           together, an express job followed by a normal one, in eight
           trials
behind     the same bounds for an express job fetched behind three normal
           jobs of its queue that are done and wait for their completions,
           which the express run must write first, in six trials (L = 267
           and 20 in turn); the normal jobs must still wait in at least
           three trials
clear      an express job with an error status, one dropped after a queue
           error, one dropped by a tenant reset and one aborted must each
           leave ``express_r`` clear, and after the queue error, the
           tenant clear and the enable that follow, the queue's next job
           must be written by a normal run (L = 267)
drop       eight queues hold the tags with writes answered after 2,000
           cycles while a dropping run is claimed and CTRL.ABORT is written
           in its claim cycle; the run must issue no write without a free
           tag and lose none of its completions. Then a tenant reset and
           an error arrive while a writing run of another queue walks its
           third entry, and that queue must drop all 15 of its completions
           and keep its CQ tail
=========  ================================================================

Descriptor fetch testbench
--------------------------

``dv/unit/desc/tb_vb_desc_fetch.sv`` drives ``vb_desc_fetch`` and
``vb_desc_ctrl_rd`` with eight queues and 64 job entries (runs
``desc_fetch``). The testbench keeps the job table counts, answers every
control read after 40 cycles and charges every landed descriptor 16 bytes. At
every claim it notes the queue's SQ tail, and every request must read from
the testbench's own fetch pointer, no further than that tail, and allocate one
entry per descriptor. No queue may be claimed while it is discarded or
disabled, and once the engine is quiet SQ_HEAD must equal the testbench's
pointer. A shared entry taken above a tenant's cap by a pass claimed after the
cap was written fails.

=========  ================================================================
Case       Checks
=========  ================================================================
class      queues 1 and 2 hold 2 entries, queue 3 holds 9, all rung at once,
           and queue 1 is discarded 0 to 5 cycles after the doorbells.
           Queue 2 must be claimed before queue 3
tail       the tail of an idle queue is written to 3 and back to 0, 0 to 5
           cycles later. At least one pass must read nothing
cap        a queue holding 2 entries of a tenant with a cap of 3 is rung,
           and the cap is lowered to 1 0 to 5 cycles later. At least one
           pass must read nothing
random     20 rounds of 400 cycles on all queues with doorbells, discards and
           released entries at random
reset      10 rounds of the random case with a reset of exactly one cycle
           after 50 to 300 cycles, followed by 300 more cycles. The rings
           are fetched again from their bases
=========  ================================================================

Programs
--------

A case file in ``dv/tests/cases`` describes a scenario (queues, tenants, keys,
jobs, memory behaviour). The generator turns it, with a fixed seed, into a
program for the top-level testbench. A program is a text file with one command
per line. Numbers are hexadecimal without a prefix unless the table says
decimal. Lines starting with ``#`` are comments. Commands run in order, and the
case file format is described in ``dv/tests/cases/README.rst``.

==================================  ===================================================
Command                             Action
==================================  ===================================================
``config Q K P``                    build parameters the program needs (decimal), the
                                    testbench fails if its build differs
``mem ADDR BYTES``                  writes the hex byte string into memory at ADDR when
                                    the command is reached
``lat RMIN RMAX WMIN WMAX``         read and write response latency ranges in cycles
                                    (decimal), drawn per transaction
``lat_range LO HI R0 R1 W0 W1``     read latency R0 to R1 and write latency W0 to W1
                                    (decimal) of accesses touching [LO, HI), ahead of
                                    ``lat``. A range given again takes the new
                                    latencies
``bp AR R AW W B``                  percentage of cycles each channel is stalled
                                    (decimal): ready low on AR, AW, W, valid held back
                                    on R and B
``interleave N``                    percentage of cycles the memory switches to another
                                    outstanding read ID between beats (decimal)
``err LO HI RESP``                  accesses touching [LO, HI) answer RESP (2 SLVERR,
                                    3 DECERR)
``allow LO HI``                     the engine may write bytes in [LO, HI). A write of
                                    any other byte fails the test
``csr_w ADDR DATA``                 host port write, expects OKAY
``csr_r ADDR DATA MASK``            host port read, compares under MASK
``csr_poll ADDR DATA MASK CYCLES``  reads until the masked value matches, fails after
                                    CYCLES (decimal)
``key_w ADDR DATA``                 key port write, expects OKAY
``key_r ADDR DATA MASK``            key port read, compares under MASK
``key_poll ADDR DATA MASK CYCLES``  as csr_poll on the key port
``csr_w_resp ADDR DATA STRB RESP``  host port write with the byte strobes STRB, expects
                                    the response RESP (0 OKAY, 2 SLVERR)
``csr_r_resp ADDR DATA MASK RESP``  host port read, expects RESP and compares under MASK
``key_w_resp ADDR DATA STRB RESP``  as csr_w_resp on the key port
``key_r_resp ADDR DATA MASK RESP``  as csr_r_resp on the key port
``inline_in SLOT LBA FLAGS BYTES``  queues one sector on the inline input (FLAGS bit 0
                                    decrypt, bit 1 4 KiB sector), TLAST on the last
                                    beat of BYTES
``inline_out STATUS BYTES``         the next sector out must be BYTES with STATUS on
                                    its last beat
``inline_out STATUS CYCLES BYTES``  as above, then as ``inline_drain CYCLES``
``inline_out_or STATUS BYTES ALT``  as ``inline_out``, or status ALT with every byte
                                    zero
``inline_bp GAP STALL``             percentage of input beats held back and of cycles
                                    with TREADY low on the output (decimal)
``inline_stall N``                  TREADY low on the output for N cycles (decimal)
``inline_pause N``                  no new input beat for N cycles (decimal)
``inline_drain CYCLES``             waits until every queued sector has been taken and
                                    every expected sector has left, fails after CYCLES
                                    (decimal)
``inline_rate NAME start|stop``     port throughput, see Inline port
``inline_share WEIGHT``             the port takes part in the fairness measurement as
                                    tenant 16 with WEIGHT (decimal)
``wait N``                          N idle cycles (decimal)
``reset N``                         holds i_rst_n low for N cycles (decimal)
``stray CH ID RESP CYCLES``         the memory sends one R beat (CH ``r``, RLAST high)
                                    or B response (CH ``b``) with ID and RESP in the
                                    first cycle in which ID has nothing outstanding on
                                    that channel and is not offered on AR or AW. Fails
                                    when it is not sent within CYCLES (decimal)
``stray_after CH ID RESP CYCLES``   as ``stray``, once the next transaction with ID on
                                    that channel has had its last R beat or its B
                                    response
``irq Q LEVEL``                     o_irq[Q] must be LEVEL now (Q decimal, 64 is
                                    o_err_irq)
``expect ADDR BYTES``               at the end, memory at ADDR must hold BYTES
``expect_any ADDR BYTES ...``       at the end, memory at ADDR must hold one of the
                                    byte strings (two or more, same length)
``check ADDR BYTES``                memory at ADDR must hold BYTES when the command is
                                    reached
``measure NAME start|stop BYTES``   prints the cycles between start and stop and the
                                    throughput for BYTES (decimal)
``outstanding LO HI ...``           one or more ranges [LO, HI). A read touching one of
                                    them must have been taken on AR before the previous
                                    command started and must still be waiting for its
                                    last R beat
``measure NAME stop BYTES MIN``     as above, and fails when the throughput is below
                                    MIN Gb/s (decimal)
``share TENANT WEIGHT``             the tenant takes part in the fairness measurement
                                    with WEIGHT (both decimal)
``track LO HI TENANT``              payload bytes written into [LO, HI) count for
                                    TENANT (decimal)
``backlog ADDR TENANT``             TENANT (decimal) stops being backlogged when a
                                    payload read covering ADDR is issued
``fairness NAME WINDOW PERCENT``    checks every window of WINDOW tracked bytes against
                                    the shares and fails on a deviation above PERCENT
                                    (both decimal)
``latency NAME ADDR LIMIT``         waits for the completion entry at ADDR and prints
                                    the cycles from the last host write, fails above
                                    LIMIT (decimal)
``busy ADDR``                       a queue beside the next ``latency`` job, which
                                    fails if a payload read covering ADDR was issued
                                    at or before its completion
``job NAME ADDR BYTES``             a job of group NAME, rung by the last host write,
                                    completes at the entry ADDR and moves BYTES
                                    (decimal)
``refuse ADDR BYTES``               at the end, no whole 16-byte block of memory at ADDR
                                    may equal the same block of BYTES
``compare BASE OTHER TPUT LAT``     prints throughput and mean completion latency of
                                    the job groups BASE and OTHER, fails when OTHER
                                    loses more than TPUT percent of the throughput of
                                    BASE or has a mean latency more than LAT percent
                                    above it (both decimal)
``window BASE OTHER N PCT ...``     counts the jobs of the groups BASE and OTHER that
                                    complete within N cycles of the group's first
                                    doorbell and fails when OTHER completes fewer than
                                    PCT percent of BASE's count (both decimal). Each
                                    group, and each further group named, must still
                                    have a job left after the window
``window_share BASE OTHER N S``     as ``window`` with the same busy groups after S,
                                    but fails when OTHER completes fewer than BASE's
                                    count divided by S, rounded down (N and S
                                    decimal)
``cmpl_data ENTRY DST BYTES``       when the completion entry at ENTRY is written
                                    (the later of its W beat and its AW), memory at
                                    DST must already hold BYTES. An entry never
                                    written fails at ``end``
``read_beats_max N``                payload read beats outstanding, from each AR to
                                    each R beat, must never exceed N (decimal)
``rtrack LO HI TENANT``             payload reads touching [LO, HI) count for TENANT
                                    (decimal)
``read_cap TENANT N``               the payload reads of TENANT outstanding, from AR
                                    to the last R beat, must never exceed N (decimal)
``write_id_limit L S C AGE``        payload writes of every tracked tenant, from AW to
                                    B, must never exceed L + C. A tenant is stalled
                                    while one of its writes has waited AGE cycles for
                                    B since its last W beat, and while it stays
                                    stalled it holds at most the larger of its count
                                    at the stall and S, plus C (all decimal)
``cq_guard Q BASE ENTRIES``         the completion ring of queue Q at BASE with ENTRIES
                                    entries (Q and ENTRIES decimal). Each entry written
                                    to it must be the next one from zero, while the entry
                                    after it is not the CQ_HEAD last written by the
                                    program, and none may be written within 256 bytes
                                    past its end. The queue must not be enabled again or
                                    reset while it is guarded
``end``                             runs the final checks and ends the test
==================================  ===================================================

Top-level testbench
-------------------

The testbench in ``dv/tb`` drives ``vb_top`` with AXI4-Lite drivers for the
host and key ports, a behavioral AXI4 memory and AXI4-Stream drivers for the
inline port. The memory draws a latency per transaction, interleaves read data
across IDs, stalls every channel at random and injects SLVERR or DECERR by
address range. It applies writes when the B response is sent, so a write that
is still in flight at a tenant reset is visible. Assertions check the AXI
rules on every port. A cycle watchdog ends any test that stops making
progress. Every test ends with one ``PASS`` or ``FAIL`` line.

Test builds define ``VB_RAM_RANDOM_INIT``, and the RAM models then fill their
contents at time zero from a generator of their own (splitmix64), seeded from
``+verilator+seed`` and the instance path. The testbench's random stream
(delays, stalls, read return order) therefore does not move when a RAM is
added to the design or resized.

``tb_top`` takes ``NUM_QUEUES``, ``NUM_KEY_SLOTS`` and ``NUM_PIPES`` as
parameters. ``make test-tb`` builds it once for each configuration of the
Makefile and runs every program listed in ``dv/tb/test.mk``.

=====================  ==================================================================
Plusarg                Meaning
=====================  ==================================================================
``+program=PATH``      program to run, a test without one fails
``+test=NAME``         name on the final line, the program path by default
``+watchdog=N``        most cycles one command may take, 2,000,000 by default
``+trace``             prints each command with its cycle, except ``mem`` and ``expect``
``+trace_control``     prints each completion write, its address, beats and response,
                       once its address and data are both taken
=====================  ==================================================================

Programs come from three places. Hand-written programs in ``dv/tests/cases``
(``smoke_regs*.prog``, ``queue_errors.prog``, ``queue_completions.prog`` and
``queue_enable_busy.prog``)
check registers, the key port, interrupts, the error log and completion
entries of zero-length jobs against values read from the interface
specification and need no model.
``dv/tb/programs.py`` writes programs whose payloads come from SM4 of the
cryptography package (``reset_traffic``, ``reset_traffic_min`` and
``measure``), and ``inline_smoke``, whose sectors are checked against the XTS
of the reference model. The case files are turned into programs by the reference model's
generator. Written programs use the test's seed and are kept in the build
folder.

Drivers
~~~~~~~

The AXI4-Lite drivers present AW and W together or one to four cycles apart in
either order, and hold BREADY and RREADY low in 30 % of the cycles. They fail
the test on a BVALID before both AW and W were taken, an RVALID before AR was
taken, and a response that changes before it is taken. Every command starts
its transfer in the first cycle after the previous one ends, so the first
access after a ``reset`` command falls in the first cycle with ``i_rst_n``
high. The inline source offers queued sectors beat by beat, and the inline
sink takes beats with TREADY low in 30 % of the cycles until the program sets
other rates.

Memory
~~~~~~

The memory is a sparse byte array in which unwritten bytes read as zero. Until
the program says otherwise it answers after 4 to 16 cycles, with no stalls and
no interleaving.

* An access that touches a ``lat_range`` range takes its latency from the
  first such range, and any other access from ``lat``.
* A read may return its first beat once its latency has passed. Reads of
  different IDs are answered in random order and reads of one ID in order.
  Between two beats of a burst the memory switches to another ready ID in the
  ``interleave`` percentage of the cycles.
* A write takes its latency from the later of its AW and its last W beat. B
  responses of different IDs come in random order. When a B response is
  taken, the strobed bytes of the write are stored.
* An access whose beats touch an ``err`` range answers the range's response
  on every beat, or in its B response. A failed write stores nothing.
* Every strobed byte of every write, failed or not, must lie in an ``allow``
  range. The test fails at ``end`` on any other byte.
* A reset drops every transaction in flight and keeps the memory contents.

The measurements of the specification's targets use one memory model, set by
``order oldest`` (``order = "oldest"`` under ``[memory]`` in the case file).
Reads and writes answer after a fixed 267 cycles (500 ns), unless the case
names a slower range. Of the responses that are ready, the one that became
ready first is returned, and of two that became ready in the same cycle the
one whose request was taken first. A burst that has started is finished before
another starts. There is no backpressure unless the case sets ``bp``, and a
stall holds every response alike. A read therefore waits after its latency
only for reads that were ready before it, so the model never starves a read.
The random order of the other tests can pass over one ready read any number
of times, which no latency bound survives.

The memory fails the test on AxSIZE other than 5, a burst other than INCR,
AxCACHE other than ``0011``, AxPROT other than ``000``, a burst that crosses a
4 KiB boundary, an ID outside the AXI ID plan, a payload read ID that is
reused while a read with it is outstanding, WLAST on the wrong beat, WSTRB bits
below the start address in the first beat, and a request or write beat that
changes or drops before it is taken.

Other checks
~~~~~~~~~~~~

In every cycle in which ``i_rst_n`` is low and was sampled low at the previous
rising edge, every valid and ready output of ``vb_top`` and every interrupt
must be low. In every cycle in which ``i_rst_n`` is high and was sampled high
at the previous rising edge, ``o_m_rready`` and ``o_m_bready`` must be high.
At the end no beat may remain on the inline output that no ``inline_out``
command took.

Tweak key reads of dropped jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_key_stale_tweak`` (case ``key_stale_tweak``, small build, so every job and
tweak read is on pipe 0, seeds 1 to 3) frees and reloads a slot while a
dropped job of its old owner may still have tweak key reads outstanding. It
forces no internal net. Whether a read is in flight at the drop depends on
timing, so the test checks the outcome that the interface requires in either
case. The memory answers after 20 to 50 cycles for the whole test, without
stalls. Slot 5 is loaded for tenant 1 and slot 6 for tenant 2, and queues 0,
1 and 2 belong to tenants 1, 2 and 3. The case file holds this setup, and the
script ``key_stale_tweak.py`` beside it writes the sequences with the
generator's steps, so every expected value comes from the model.

Sequence A, tenant reset:

#. Ring queue 0 with four XTS jobs of 4 KiB on slot 5, data unit 512 bytes,
   each an encryption or a decryption at random. Wait 80 to 160 cycles after
   the doorbell, drawn per seed.
#. Write RESET of tenant 1, then FREE slot 5 at once. Poll TRESET_DONE[1],
   then poll KEY_STATUS until it is not busy. The result must be OK and the
   slot empty.
#. LOAD slot 5 for tenant 2 with new keys. SLOT_STATE of slot 5 must read
   valid with owner 2. Clear TRESET_DONE[1] and TENANT_RESET_DONE.
#. Set queue 0 to tenant 2 and enable it on new rings. Ring one XTS job on
   slot 5 on queue 0 and one on queue 1.

Sequence B, read error, after A:

#. LOAD slot 7 for tenant 1. Disable queue 0, wait until it is idle, write
   TENANT = 1 and enable it on new rings.
#. Ring queue 0 with one XTS job of 4 KiB on slot 7 whose first source beat
   is answered with SLVERR. Poll SQ_HEAD until the descriptor has been read
   and write FREE of slot 7 at once.
#. Wait for the completion, then poll KEY_STATUS until it is not busy (result
   OK) and LOAD slot 7 for tenant 3 with new keys.
#. Ring queue 2 with one XTS job on slot 7.

Sequence C, same-tenant reload, after B:

#. FREE slot 5 (owner 2), result OK. LOAD slot 5 for tenant 1.
#. Run steps 1 and 2 of sequence A again with queue 0, then LOAD slot 5 for
   tenant 1 with new keys.
#. Enable queue 0 on new rings and ring one XTS job on slot 5.

Sequence D, inline tenant, after C:

#. With the port idle, set INLINE_CFG to tenant 1. Queue one 4 KiB sector on
   slot 5.
#. After 60 cycles hold the input for 5,000 cycles, so the sector is cut in
   the middle of its input. INLINE_STATUS must read busy. Set INLINE_CFG to
   tenant 2.
#. Drain the port. INLINE_STATUS must read idle.

Expected:

* LOG_STATUS counts no entry at the end, so no ``KEY_REFUSED`` is logged.
* Tenant 1's jobs of A and C write no completion (their ring entries still
  hold zeros), TRESET_DONE[1] is set after each reset, and queue 0 then reads
  disabled and idle with its four pointers at zero.
* Queue 0 in B gets exactly one completion, with READ_SLVERR or KEY_ERROR.
* Every other job completes with OK, and its destination equals the model's
  XTS result under the keys loaded last for its slot.
* No whole 16-byte block of the destination of B's job equals its source
  under the new data key with the old tweak key, the old data key with the
  new tweak key, or both new keys.
* The sector of D leaves with status OK and the model's data under the keys
  of tenant 1's slot 5.
* No assertion fires.

The old completion ring of each queue that was moved answers SLVERR and the
destinations of the dropped jobs are overwritten once the drop is seen done,
so a late completion of a dropped job is logged and fails the log count, and
a late payload write fails the byte compare.

The testbench has no command that waits for an AR, so the reset of A and C
follows the doorbell after the drawn wait, which lies around the first payload
read. A 4 KiB job needs its descriptor read, 128 read beats and its writes,
more than 230 cycles, before it can complete, so no job of tenant 1 has a
completion by then, and the checks above hold for every wait. The FREE of B is
written once the descriptor has been read, where the job has usually been
admitted and runs into its read error. A FREE written before the admission
gives KEY_ERROR with no source read at all, and since the interface leaves
free which of the two outcomes a job fetched while the FREE is written meets,
the test accepts either status. The rings of queue 0 move after every drop, so
that a late completion is seen.

``tb_key_stale_tweak`` is registered in ``dv/tb/test.mk`` at seeds 1 to 3.
Seed 1 runs in ``make test`` and seeds 2 and 3 in ``make sweep``, and all
three pass in the CI run. The test cannot see whether a tweak
key read was outstanding at a drop. A copy of the program that expects a
nonzero entry for one dropped job and one that expects KEY_ERROR for B fail,
so those checks do compare.

The refused read itself cannot be made at the ports, so it is tested in the
unit testbenches of the key store and the mode unit and by the proofs.

Output
~~~~~~

A failed check prints an ``ERROR`` line with the cycle, and a memory compare
also prints the first 16 differing bytes with their address, the expected
value and the value seen. A runtime failure ends the test at once, and the
checks of ``end`` all run before the test ends. The last line is ``PASS NAME``
or ``FAIL NAME: reason`` with the first failure. A passing test also prints
``TEST PASSED``, which the Makefile looks for. A failed assertion inside the
design stops the simulation with the simulator's own message.

A ``measure NAME stop BYTES`` command prints one line::

   MEASURE NAME cycles=N bytes=BYTES gbps=X

where ``X`` is ``BYTES * 8 * 533e6 / N / 1e9``, the throughput at 533 MHz.
With a minimum the line ends in ``minimum=MIN``.

Measured targets
~~~~~~~~~~~~~~~~

Events are stamped with the number of the rising clock edge that carries the
handshake. The memory in every measuring test answers reads and writes after
267 cycles (500 ns at 533 MHz) without stalls. The tenant reset test also
interleaves read data in 30 % of the cycles.

=====================  ==================================================================
Event                  Cycle
=====================  ==================================================================
doorbell               the later of the AW and W handshakes of the SQ_TAIL write on the
                       host port
completion             the W handshake of the beat that carries the job's 16-byte
                       completion entry (a write on IDs 64 to 71 with all 16 strobes
                       set), or the AW handshake of that write if it is later
payload beat           the same rule for a W beat of a payload write (IDs 0 to 63)
backlog end            the AR handshake of the first payload read that covers the last
                       source byte of the last job of any queue of the tenant
=====================  ==================================================================

Latency is the completion cycle minus the doorbell cycle. The ``latency``
command takes the doorbell from the host write just before it and waits for
the first completion of the entry stamped at or after it. A job is timed on an
idle queue after the other queues of the step have been rung and 2,000 cycles
have passed. ``latency_busy`` then reads STATUS.IDLE as 0, which shows the
other queues still had work when the job completed.

Fairness. The memory records every tracked payload beat in the order its data
is taken, with its tenant and the number of strobed bytes. Destination buffers
never share a beat, so a beat belongs to one tenant. The measured span starts
at the first tracked beat and ends at the last beat stamped at or before the
earliest backlog end of the tenants with a share. Every tenant therefore had
a chunk left to offer for the whole span. A window starts at every beat of the
span (it slides one write beat at a time) and ends at the first beat that
brings it to the window size (256 KiB), so it holds 256 KiB plus less than one
beat. A window that would reach past the span is not counted. For tenant
``t`` with weight ``w`` out of a weight sum ``W`` and ``b`` bytes of a window
of ``B`` bytes the deviation is ``b * W / (B * w) - 1``, relative to the
share, and the target holds when it stays within 5% in every window. The
testbench prints the number of windows and, per tenant, the lowest and the
highest deviation.

Throughput is measured from before the first doorbell write to the read of
the last queue's CQ_TAIL that shows every completion, so it includes the
doorbell writes and the polling reads. A throughput figure counts only when
the test passes, because jobs that fail early finish fast. The tenant reset
time runs from the start of the RESET write to the end of the read that finds
RESET at 0, which includes both host accesses.

=============================  ===============================================  ===============
Test                           Scenario                                         Target
=============================  ===============================================  ===============
tb_measure_fair_s1             tenants 0 to 3 weighted 1, 2, 4 and 8 with two   within 5% of
                               queues each, tenant 0 with 4,000 jobs of 16      the share in
                               bytes, the others with 32, 64 and 128 jobs of    every 256 KiB
                               4 KiB, ECB and CTR                               window
tb_measure_latency_idle_s1     one 64-byte ECB job and then one 64-byte CTR     none, checked
                               job on an idle engine                            against 1,500
                                                                                cycles
tb_measure_isolation_ecb_s1    a 64-byte ECB job, then a 64-byte CTR job, on    1,500 cycles
                               queue 63 while queues 0 to 62 (16 tenants) each
                               run two ECB or CTR jobs of 4 KiB
tb_measure_isolation_cbc_s1    as above with one CBC encryption of 4 KiB on     1,500 cycles
                               each of queues 0 to 62
tb_measure_isolation_gcm_s1    a 64-byte GCM encryption (no AAD, 16-byte tag)   1,500 cycles
                               on queue 63, queues 0 to 62 as for ECB
tb_measure_treset_s1           reset of tenant 5 while 32 queues of all 16      3,000 cycles,
                               tenants run two jobs of 4 to 8 KiB, then new     other tenants'
                               jobs of tenant 5                                 output unchanged
tb_measure_xts16_s1            16 queues of 64 XTS jobs of 4 KiB with 4 KiB     100 Gb/s
                               data units, 4 MiB in all
=============================  ===============================================  ===============

Every other tenant's destinations and completions are compared with the
model in the tenant reset test, so a changed output fails it. A missed
latency or fairness target fails the test at ``end``, after the other checks,
so every figure of the program is printed.

The figures of the CI run (``make coverage`` in ``.ci/run``) at seed 1:

=============================  ============================================================  ======
Test                           Figure                                                        Met
=============================  ============================================================  ======
tb_measure_fair_s1             over the span weight 1 -32.1%, weight 2 +14.6%, weight 4       no
                               +14.6%, weight 8 -6.9%, weight 1 between -34.9% and -27.0%
                               in every window
tb_measure_latency_idle_s1     ECB 926 cycles, CTR 926 cycles                                (none)
tb_measure_isolation_ecb_s1    ECB 1,001 cycles, CTR 1,007 cycles                            yes
tb_measure_isolation_cbc_s1    ECB 1,004 cycles, CTR 1,011 cycles                            yes
tb_measure_isolation_gcm_s1    1,017 cycles                                                  yes
tb_measure_treset_s1           359 cycles, other tenants' output unchanged                   yes
tb_measure_xts16_s1            120.2 Gb/s                                                    yes
=============================  ============================================================  ======

tb_measure_isolation_ecb and tb_measure_isolation_gcm also run at seed 4.
The waits of a job's descriptor and payload reads set most of the spread
between seeds. The engine keeps at most 312 payload read beats in
flight (Interface, AXI IDs), close to the 267 that the R channel returns in
one latency, and the memory of the target measurements returns ready reads
oldest first, so a new read waits behind few others. At seed 4 of
tb_measure_isolation_ecb the ECB job takes 994 cycles and the CTR job 1,023
(1,321 and 1,711 before the bound, with the random order). The other seeds
are under Isolation over seeds.

Isolation over seeds
~~~~~~~~~~~~~~~~~~~~

The isolation cases below ran on the ``tb_default`` binary of ``make test``
with the programs that the generator writes for each seed (the programs of
``make test TESTS=tb_measure_isolation_ecb_s4`` and the like), with the read
flight bound and the oldest-first memory. Every figure meets 1,500 cycles. The
other seeds of seeds 1 to 8 and the ``_cbc``, ``_gcm_cbc`` and ``_gcm_xts``
cases have not been run on the present tree.

============================  ====  ====================
Test                          Seed  Cycles
============================  ====  ====================
tb_measure_isolation_ecb      1     ECB 976, CTR 979
tb_measure_isolation_ecb      2     ECB 999, CTR 950
tb_measure_isolation_ecb      3     ECB 968, CTR 1,009
tb_measure_isolation_ecb      4     ECB 1,002, CTR 1,023
tb_measure_isolation_ecb      5     ECB 1,005, CTR 970
tb_measure_isolation_ecb      6     ECB 1,010, CTR 985
tb_measure_isolation_ecb      7     ECB 1,019, CTR 998
tb_measure_isolation_ecb      8     ECB 997, CTR 1,004
tb_measure_isolation_gcm      1     1,043
tb_measure_isolation_gcm      2     1,032
tb_measure_isolation_gcm      4     1,069
tb_measure_isolation_gcm_gcm  6     1,071
============================  ====  ====================

Pool account
~~~~~~~~~~~~

Every top-level test binds ``tb_pool_account`` into ``tb_top``. It reads the
units' own counters and ready signals through hierarchical references, adds
no port or hook to the RTL, and prints one ``POOL`` line per pool and tenant
at the end of the run. Each line gives the tenant's mean occupancy of the
pool, the cycles in which the tenant had work waiting for the pool, the
cycles in which that work was refused because the pool was empty, and the
cycles in which it was refused by the tenant's own cap. A fairness program is
counted from its first tracked payload beat until the first tenant has read
its last source byte, and any other program over its whole run. At the grant
a tenant counts as refused only in a cycle in which none of its offering
queues could be granted. Two further lines are not pools: the cycles in which
a backlogged tenant had no offer, and the cycles in which it could have been
granted and another client was.

The table below is the account of ``make test TESTS=tb_measure_fair_s1``
(16-byte jobs of tenant 0 at weight 1 beside 4 KiB jobs at weights 2, 4 and
8) on the tree before the data mover's pool rework, over 25,339 cycles. Each
cell gives the mean occupancy and the cycles refused by the pool, and then
the cycles refused by the cap where there were any.

===================================  ===============  ============  =============  =============
Pool                                 Tenant 0         Tenant 1      Tenant 2       Tenant 3
===================================  ===============  ============  =============  =============
Job entries                          122.1 / 1,792    18.9 / 0      14.0 / 0       13.3 / 0
Descriptor reads                     8.1 / 0 / 6,190  0.0 / 0       0.5 / 0        0.6 / 0
Payload read tags                    23.3 / 16,353    7.2 / 15,781  14.6 / 17,452  16.8 / 20,208
Landing slots                        31.4 / 217       9.2 / 273     22.7 / 319     27.2 / 2
Cache pins                           33.5 / 0         9.8 / 0       24.0 / 0       28.7 / 0
Offer (backlogged, none)             0.0 / 4,163      0.0 / 265     0.0 / 879      0.0 / 941
Grant order (could go, not granted)  0.0 / 4,098      0.0 / 8,651   0.0 / 5,366    0.0 / 2,707
Pipeline slots                       2.3 / 440        11.1 / 7,424  22.2 / 3,173   25.9 / 2,894
Output slots                         10.1 / 0         1.9 / 0       3.9 / 0        4.5 / 0
Write records                        17.5 / 0         5.4 / 0       10.8 / 0       12.7 / 0
Write flight budget                  0.0 / 4,151      0.0 / 1,246   0.0 / 2,941    0.0 / 3,153
Data write tags                      16.5 / 0 / 89    5.1 / 0       10.2 / 0       12.0 / 0
Completion write tags                5.2 / 0          0.3 / 0       0.6 / 0        0.7 / 0
===================================  ===============  ============  =============  =============


The payload read tags refuse the 16-byte tenant most. It offered a chunk in
20,611 cycles and found no read tag on its queue's pipe in 16,353 of them,
holding 23.3 tags against the 34 its share needs, while the 4 KiB tenants
held 38.6. The scheduler skips a queue whose pipe has no free tag, so a tag
freed in the next cycle goes to whichever eligible queue the round reaches,
and the tenant's offers also went ungranted in 4,098 of the 4,188 cycles in
which it could have been granted. The write side refused no tenant.

The same run on the present tree (the take in handover order, the write tag
limits of 48 and 16 and the payload read flight bound, with the memory order
of the target measurements) counts 30,717 cycles:

===================================  ===============  ============  ============  =============
Pool                                 Tenant 0         Tenant 1      Tenant 2      Tenant 3
===================================  ===============  ============  ============  =============
Job entries                          124.8 / 2,856    19.5 / 0      13.4 / 0      11.8 / 0
Descriptor reads                     6.5 / 0 / 2,683  0.0 / 0       0.3 / 0       0.8 / 0
Payload read tags                    21.1 / 17,602    4.6 / 19,462  9.3 / 18,290  17.6 / 21,881
Landing slots                        21.5 / 0         5.2 / 0       10.8 / 0      22.6 / 0
Cache pins                           23.9 / 0         5.7 / 0       11.7 / 0      24.5 / 0
Offer (backlogged, none)             0.0 / 7,004      0.0 / 552     0.0 / 1,736   0.0 / 2,274
Grant order (could go, not granted)  0.0 / 4,791      0.0 / 9,973   0.0 / 9,617   0.0 / 4,811
Pipeline slots                       2.5 / 705        8.5 / 8,316   17.1 / 3,002  32.5 / 3,090
Output slots                         4.8 / 0          1.4 / 0       2.9 / 0       5.3 / 0
Write records                        18.9 / 0         4.1 / 0       8.2 / 0       15.6 / 0
Write flight budget                  0.0 / 2,290      0.0 / 305     0.0 / 859     0.0 / 1,338
Data write tags                      17.9 / 0         3.9 / 0       7.9 / 0       14.8 / 0
Completion write tags                5.8 / 0          0.2 / 0       0.5 / 0       0.9 / 0
===================================  ===============  ============  ============  =============


The read tags still refuse the 16-byte tenant most (17,602 of 23,148 cycles
with an offer), and the measurement gives it 38.3 % less than its share while
the other tenants are within 9.4 % (Measured targets). The account of
``make test TESTS=tb_measure_fair_writes_s1`` (four tenants of 4 KiB jobs
weighted 1, 2, 4 and 8, writes answered after 250 cycles with W stalled in
30 % of the cycles) on the present tree counts 28,045 cycles:

===================================  ============  =====================  ======================  =============
Pool                                 Tenant 0      Tenant 1               Tenant 2                Tenant 3
===================================  ============  =====================  ======================  =============
Job entries                          12.3 / 0      15.9 / 0               25.6 / 0                43.0 / 0
Descriptor reads                     0.0 / 0       0.1 / 0                0.1 / 0                 0.2 / 0 / 78
Payload read tags                    1.2 / 3,924   2.4 / 3,930            3.4 / 3,922             3.2 / 2,951
Landing slots                        3.0 / 17,441  48.0 / 18,262 / 3,743  44.0 / 20,531 / 11,929  19.3 / 21,648
Cache pins                           3.5 / 0       48.9 / 0               45.0 / 0                20.1 / 0
Offer (backlogged, none)             0.0 / 0       0.0 / 0                0.0 / 16                0.0 / 118
Grant order (could go, not granted)  0.0 / 6,394   0.0 / 5,230            0.0 / 2,683             0.0 / 1,809
Pipeline slots                       8.4 / 3,616   15.1 / 5,140           16.6 / 5,826            14.6 / 2,025
Output slots                         2.1 / 16,842  8.0 / 38,874           50.7 / 40,027           24.5 / 19,764
Write records                        4.6 / 0       7.9 / 0                8.3 / 0                 7.7 / 0
Write flight budget                  0.0 / 3,066   0.0 / 10,866           0.0 / 23,826            0.0 / 23,377
Data write tags                      4.1 / 0       7.1 / 0                7.4 / 0                 6.9 / 0
Completion write tags                0.2 / 0       0.4 / 0                0.4 / 0                 0.4 / 0
===================================  ============  =====================  ======================  =============


With the writes the bottleneck the output slots and then the landing slots
fill, and the landing slots refuse every tenant. They go to whichever queue
the scheduler's round reaches when a slot frees, so the weight-8 tenant holds
19.3 of the 128 while the tenants weighted 2 and 4 hold 48.0 and 44.0 and stop
only at their CAP_BUF_BYTES. The take writes in handover order, so the
written bytes follow these grants.

Further isolation scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fairness and latency targets are also run with other traffic beside the
measured tenant or queue, and the slow tenant tests check that one tenant
whose memory answers late does not slow the others.

=====================================  ============================================  ===============
Test                                   Scenario                                      Target
=====================================  ============================================  ===============
tb_measure_fair_w8_s1                  as tb_measure_fair_s1 with the 16-byte        within 5% of
                                       tenant at weight 8 and the 4 KiB tenants at   the share in
                                       1, 2 and 4 (two queues each of 32, 64 and     every 256 KiB
                                       128 jobs), four queues of 4,400 jobs of 16    window
                                       bytes, so that the 16-byte tenant stays
                                       backlogged for two windows at its share
tb_measure_isolation_gcm_cbc_s1        as tb_measure_isolation_gcm_s1 with two CBC   1,500 cycles
                                       encryptions of 4 KiB on each of queues 0 to
                                       62
tb_measure_isolation_gcm_xts_s1        the same with two XTS jobs of 4 KiB with      1,500 cycles
                                       4 KiB data units on each queue
tb_measure_isolation_gcm_gcm_s1        the same with two GCM jobs of 4 KiB on each   1,500 cycles
                                       queue (AAD of 0 to 64 bytes, tags of 4 to
                                       16 bytes, both directions)
tb_measure_slow_sgl_s1                 twelve queues of six tenants run eight ECB    throughput
                                       or CTR jobs of 4 KiB each, half of them with  within 10%,
                                       a destination SGL, alone and then beside a    mean latency
                                       seventh tenant with 48 jobs of 256 to 512     within 20% of
                                       bytes whose destination SGL tables answer     the first run
                                       reads after 2,665 cycles (5 us)
tb_measure_slow_write_s1               the same with flat destinations, and the      as above
                                       seventh tenant's destinations answer writes
                                       after 2,665 cycles
tb_measure_fair_writes_s1              tenants 0 to 3 weighted 1, 2, 4 and 8 with    within 5% of
                                       four queues each of 8, 16, 32 and 64 ECB or   the share in
                                       CTR jobs of 4 KiB, reads after 10 to 40       every 256 KiB
                                       cycles, writes answered 250 cycles after      window
                                       their data and W stalled in 30% of the
                                       cycles, so the writes are the bottleneck
tb_treset_writes_s1                    reset of tenant 7 (weight 4) 5,000 to 7,000   3,000 cycles,
                                       cycles after the doorbells while 64 queues    other tenants'
                                       of 16 tenants run three ECB, CBC, CTR or      output
                                       XTS jobs of 4 to 8 KiB each, memory as for    unchanged
                                       tb_measure_fair_writes_s1, then new jobs of
                                       tenant 7
tb_treset_writes_500ns_s1              the same with writes answered after 267       as above
                                       cycles (500 ns) and no W stall
tb_measure_slow_write_sgl_s1           tenant F (weight 1) with two queues of 96     F completes at
                                       CTR jobs of 1 KiB to flat buffers, alone and  least half as
                                       then rung 3,000 cycles after tenant S         many jobs in
                                       (weight 1) with two queues of 63 CTR jobs of  6,000 cycles
                                       512 bytes whose destination SGLs have         beside S as
                                       elements of 16 to 48 bytes, reads after 60    alone
                                       cycles, writes after 30 and S's destinations
                                       after 2,665
tb_measure_fair_one_queue_s1           tenants 0 to 3 weighted 1, 2, 4 and 8 with    within 5% of
                                       one queue each of weight 1, tenant 0 with     the share in
                                       1,500 ECB jobs of 16 bytes, the others with   every 256 KiB
                                       16, 30 and 44 aligned ECB jobs of 4 KiB,      window
                                       reads after 267 cycles, writes after 20
tb_measure_fair_one_queue_min_s1       the same in the build with four queues and    as above
                                       one pipe
tb_measure_slow_write_sgl_k2_s1        as tb_measure_slow_write_sgl_s1 with two      F completes at
                                       tenants like S in place of S, each with two   least its count
                                       queues of 63 such jobs, seeds 1 and 2         alone over
                                                                                     k + 1, rounded
                                                                                     down, k slow
                                                                                     tenants
tb_measure_slow_write_sgl_k3_s1        the same with three slow tenants              as above
tb_measure_slow_write_sgl_k5_s1        the same with five slow tenants               as above
tb_measure_slow_write_sgl_k5_buf2k_s1  the same with CAP_BUF_BYTES of 2,048 on each  as above
                                       of the five slow tenants
tb_measure_fair_full_one_queue_s1      tenants 0 to 3 weighted 1, 2, 4 and 8 with    within 5% of
                                       one queue each, every ring filled to its      the share in
                                       capacity at the doorbell: tenant 0 with       every 256 KiB
                                       4,095 ECB jobs of 16 bytes, tenants 1 and 2   window
                                       with 127 and tenant 3 with 255 aligned ECB
                                       jobs of 4 KiB, reads after 267 cycles,
                                       writes after 20
tb_measure_fair_full_one_queue_min_s1  the same in the build with four queues and    as above
                                       one pipe
tb_measure_fair_full_two_queues_s1     the same with two queues per tenant, rings    as above
                                       of 2,047 jobs for tenant 0, 63 for tenants
                                       1 and 2 and 127 for tenant 3
tb_measure_isolation_full_256_s1       a 64-byte GCM encryption (no AAD, 16-byte     1,500 cycles
                                       tag) on queue 63, rung 4,500 cycles after
                                       queues 0 to 62 (16 tenants) were filled with
                                       31 ECB or CTR jobs of 256 bytes each, reads
                                       and writes after 267 cycles
tb_measure_isolation_full_256_w100_s1  the same with writes after 100 cycles         1,500 cycles
tb_measure_isolation_full_4k_s1        the same with five ECB or CTR jobs of 4 KiB   1,500 cycles
                                       on each of queues 0 to 62 (rings of 8
                                       entries), writes after 267 cycles
tb_measure_isolation_gap_256_s1        eight 64-byte GCM encryptions (no AAD,        1,500 cycles
                                       16-byte tag) one after another on queue 63,   for every job
                                       the first rung 4,500 cycles after queues 0
                                       to 62 (16 tenants) were filled with 127 ECB
                                       or CTR jobs of 256 bytes each and every
                                       later one 50 to 400 cycles after the
                                       previous one completed, reads and writes
                                       after 267 cycles
tb_measure_isolation_gap_1k_w100_s1    the same with 31 jobs of 1 KiB on each busy   1,500 cycles
                                       queue and writes after 100 cycles
tb_measure_isolation_pair_256_s1       eight pairs of 64-byte GCM encryptions, each  1,500 cycles
                                       pair rung with one doorbell on queue 63       for the first
                                       after it was idle for 1,200 to 2,000 cycles,  job of each
                                       busy queues as for                            pair
                                       tb_measure_isolation_gap_256_s1
tb_measure_isolation_page_1k_w100_s1   eight 64-byte GCM encryptions whose source    1,500 cycles
                                       starts 14 bytes before a 4 KiB boundary,
                                       each rung 1,500 cycles after the previous
                                       one completed, busy queues as for
                                       tb_measure_isolation_gap_1k_w100_s1
tb_measure_isolation_page_4k_s1        the same with eight jobs of 4 KiB on each     1,500 cycles
                                       busy queue and writes after 267 cycles
=====================================  ============================================  ===============

The window test counts the jobs of F that complete within 6,000 cycles of
F's first doorbell, in the run alone and in the run beside S, and F must keep
at least half of its count alone, its share at equal weights. S is rung first
so that F's window falls where S is already stalled on its write responses.
The test fails without a figure when F has no job left after either window
or S has none left after the second, since the count would then be limited by
the work given and not by the engine. Once the window has passed the memory
answers every access after 10 cycles, so the step drains quickly, and every
destination and completion is compared with the model at the end. In the
``_full`` isolation tests every busy queue must not have issued the read of
its last source byte when the timed job completes (``latency_backlog``), or
the test fails, so the queues were still full at that point. Their rings hold
more jobs in all than the 256 job entries of the default build.

The ``_gap``, ``_pair`` and ``_page`` isolation tests time eight samples on
queue 63 in one run, spread over about 25,000 to 40,000 cycles, and every
sample must meet the target. The busy queues are rung once, with rings deep
enough to stay full past the last sample, and their last source bytes are
marked once (``busy_keep``), so a busy queue that has read its last source
byte before any sample completes fails the test. The first sample is rung
4,500 cycles after the busy queues, and each later one waits a drawn number of
cycles after the testbench has seen the completion entry of the one before,
plus the CQ_HEAD write. Each sample's ``MEASURE`` line gives its doorbell and
completion cycles, from which the idle time before each doorbell follows. The
sources of the ``_page`` samples start 14 bytes before a 4 KiB boundary, so
each of these jobs is read in two chunks. Every destination and completion of
the run is compared with the model at the end.

The figures of ``make test`` at seeds 1 and 2, the lowest and the highest
sample of each run:

====================================  ====  =====================  ======
Test                                  Seed  Cycles                 Met
====================================  ====  =====================  ======
tb_measure_isolation_gap_256          1     969 to 1,047           yes
tb_measure_isolation_gap_256          2     986 to 1,081           yes
tb_measure_isolation_gap_1k_w100      1     877 to 947             yes
tb_measure_isolation_gap_1k_w100      2     885 to 943             yes
tb_measure_isolation_pair_256         1     972 to 1,197           yes
tb_measure_isolation_pair_256         2     1,015 to 1,153         yes
tb_measure_isolation_page_1k_w100     1     920 to 988             yes
tb_measure_isolation_page_1k_w100     2     943 to 1,011           yes
tb_measure_isolation_page_4k          1     1,057 to 1,353         yes
tb_measure_isolation_page_4k          2     1,061 to 1,128         yes
====================================  ====  =====================  ======

The weighted gap tests repeat tb_measure_isolation_gap_1k_w100_s1 with every
tenant at the same WEIGHT and every queue at WEIGHT 1. Queue q belongs to
tenant q mod 16, so the tenant of queue 63 also owns the full queues 15, 31
and 47. Each test runs at seeds 1 to 6, seeds 1 and 2 in ``make test`` and
seeds 3 to 6 in ``make sweep``.

=========================================  =========================================  ===============
Test                                       Scenario                                   Target
=========================================  =========================================  ===============
tb_measure_isolation_gap_1k_w100_weight8   as tb_measure_isolation_gap_1k_w100_s1     1,500 cycles
                                           with every tenant at WEIGHT 8              for every job
tb_measure_isolation_gap_1k_w100_weight32  the same with every tenant at WEIGHT 32    1,500 cycles
                                                                                      for every job
=========================================  =========================================  ===============

The figures at seeds 1 and 2 on the present tree (``make test
TESTS=tb_measure_isolation_gap_1k_w100_weight8_s1`` and the like), the lowest
and the highest sample of each run and the samples above the target:

=========================================  ====  ===============  ===========================  ======
Test                                       Seed  Cycles           Samples above 1,500          Met
=========================================  ====  ===============  ===========================  ======
tb_measure_isolation_gap_1k_w100_weight8   1     865 to 984       none                         yes
tb_measure_isolation_gap_1k_w100_weight8   2     892 to 971       none                         yes
tb_measure_isolation_gap_1k_w100_weight32  1     895 to 966       none                         yes
tb_measure_isolation_gap_1k_w100_weight32  2     871 to 978       none                         yes
=========================================  ====  ===============  ===========================  ======

The ``_k`` window tests replace S by two, three or five tenants like it, all
at weight 1 and rung 3,000 cycles before F, and give F its share
(``window_share``): with k slow tenants F must complete at least its count
alone divided by k + 1, rounded down. Each slow tenant must still have a job
left after F's window. The ``fair_full`` tests fill every submission ring to
its capacity (2\ :sup:`n` - 1 jobs, with the completion ring of the same
size) in one batch and check the windows as tb_measure_fair_s1 does, from the
first tracked beat to the first backlog end. The rings are sized so that every
tenant held to its share stays backlogged past three windows.

The figures of ``make test`` on the present tree:

=====================================  ==============================================  ======
Test                                   Figure                                          Met
=====================================  ==============================================  ======
tb_measure_slow_write_sgl_k2           F 63 jobs (seed 1) and 68 (seed 2) against 122  yes
                                       alone, share 40
tb_measure_slow_write_sgl_k3           F 58 and 26 jobs against 122, share 30          no
tb_measure_slow_write_sgl_k5           F 24 and 22 jobs against 122, share 20          yes
tb_measure_slow_write_sgl_k5_buf2k     F 119 and 76 jobs against 122, share 20         yes
=====================================  ==============================================  ======

The table below gives the figures of the ``fair_full`` tests at seeds 1 to 8
on the present tree (``make test TESTS="tb_measure_fair_full_one_queue_s1
..."`` with all 24 runs). Seeds 2 to 8 are the runs of ``make sweep``. Each cell
gives the lowest and the highest deviation from the share over the span among
the eight seeds, and below it in parentheses the most negative and the most
positive deviation of any window of any seed. No seed meets the target.

==================================  ================  ================  ================  ================  ================
Test                                Windows per seed  Weight 1 (%)      Weight 2 (%)      Weight 4 (%)      Weight 8 (%)
==================================  ================  ================  ================  ================  ================
tb_measure_fair_full_one_queue      38,358 to 38,862  -58.2 to -57.3    +34.2 to +35.8    +32.4 to +33.3    -18.1 to -17.9
                                                      (-60.1 to -56.0)  (+23.0 to +43.6)  (+28.5 to +38.2)  (-18.7 to -16.1)
tb_measure_fair_full_one_queue_min  38,694 to 41,562  -34.8 to -29.9    +26.5 to +30.5    +26.2 to +30.4    -18.5 to -16.0
                                                      (-40.7 to -24.2)  (+20.1 to +37.0)  (+20.7 to +36.0)  (-22.1 to -12.6)
tb_measure_fair_full_two_queues     29,769 to 37,805  -33.8 to -21.5    +2.1 to +3.2      +1.6 to +3.2      +1.3 to +2.2
                                                      (-44.8 to -15.0)  (-2.6 to +8.4)    (-1.5 to +8.4)    (-0.6 to +3.9)
==================================  ================  ================  ================  ================  ================

Seed 1, the seed of ``make test``, gives the following figures. The weight-1
tenant of tb_measure_fair_full_two_queues ranges most widely between seeds,
from -21.5% over the span at seed 8 to -33.8% at seed 5.

==================================  ===============================================  ======
Test                                Figure at seed 1                                 Met
==================================  ===============================================  ======
tb_measure_fair_full_one_queue      38,376 windows, over the span weight 1 -57.6%,   no
                                    weight 2 +35.7%, weight 4 +32.8%, weight 8
                                    -18.1%, weight 1 between -58.9% and -56.4% in
                                    every window
tb_measure_fair_full_one_queue_min  41,562 windows, weight 1 -34.8%, weight 2        no
                                    +30.5%, weight 4 +30.4%, weight 8 -18.5%,
                                    weight 1 between -40.1% and -28.0% in every
                                    window
tb_measure_fair_full_two_queues     34,509 windows, weight 1 -30.7%, weight 2        no
                                    +2.9%, weight 4 +2.9%, weight 8 +1.7%, weight
                                    1 between -40.4% and -19.7% and the others
                                    within 6.9% in every window
==================================  ===============================================  ======

The slow tenant tests time each job of the six tenants from its doorbell to
its completion entry. The throughput of a run is its payload bytes over the
cycles from its first doorbell to its last completion, and its latency is the
mean over its 96 jobs. Both runs are in one simulation with the same memory,
so the first run is the baseline of the second. The margins are set as
follows. The slow tenant moves at most 24 KiB, 6.25 % of the 384 KiB of the
other tenants, so even if it were served at full speed beside them it would
take at most that part of the pipes and the data mover. The remaining 3.75 %
covers the random read and write latency order between the two runs. The
mean latency of jobs rung together is about half the run, so it grows with
the lost throughput and also with the slow tenant's job entries, descriptor
reads and completion writes, which the other jobs queue behind. It is allowed
twice the throughput margin. A design in which the slow tenant holds a shared
resource for its 5 us waits, such as an SGL lookup or a write slot, loses
far more than either margin.

The figures of the CI run at seed 1:

=================================  ==============================================  ======
Test                               Figure                                          Met
=================================  ==============================================  ======
tb_measure_fair_w8_s1              over the span weight 8 -89.5%, weight 1         no
                                   +98.9%, weight 2 +103.8%, weight 4 +102.4%,
                                   weight 8 between -91.6% and -87.2% in every
                                   window
tb_measure_isolation_gcm_cbc_s1    1,023 cycles                                    yes
tb_measure_isolation_gcm_xts_s1    1,079 cycles (seed 4: 1,418)                    yes
tb_measure_isolation_gcm_gcm_s1    1,295 cycles (seed 6: 1,268)                    yes
tb_measure_slow_sgl_s1             alone 90.0 Gb/s, beside the slow tables 75.9    no
                                   Gb/s (-15.7%), mean latency +26.4%
tb_measure_slow_write_s1           throughput +4.6%, mean latency +5.2%            yes
tb_measure_fair_writes_s1          22,054 windows, lowest and highest deviation:   no
                                   weight 1 +34.8% and +83.1%, weight 2 +35.5%
                                   and +63.3%, weight 4 +32.9% and +39.9%,
                                   weight 8 -43.2% and -29.9% (-36.3% over the
                                   span)
tb_treset_writes_s1                RESET still reads 1 after 3,000 cycles          no
tb_treset_writes_500ns_s1          388 cycles, other tenants' output unchanged     yes
=================================  ==============================================  ======

tb_treset_writes_s1 stops at its poll limit of 3,000 cycles, so its other
checks do not run, and ``dv/known_issues.txt`` gives what a copy of its program
that polls longer showed. The jobs of tb_measure_fair_writes_s1 are
sized so that its span holds whole windows.

Key slot reuse
~~~~~~~~~~~~~~

``tb_tweak_window`` (seeds 1 and 2) drops XTS jobs of tenant 1 on one key
slot while their tweak keys may still be read, and gives the slot to tenant 9
as soon as it can. Each of three steps uses its own slot and drops the jobs in
its own way:

1. Every job of the queue has an error response on one random source byte.
   The FREE is written 200 cycles after the descriptors were fetched, so the
   jobs have been admitted and the FREE completes when the last of them ends.
2. The queue is aborted 200 to 400 cycles after its descriptors were
   fetched, and the FREE is written right after the abort.
3. Tenant 1 is reset 300 to 600 cycles after the doorbells, and the FREE is
   written right after the reset.

In each step KEY_STATUS is polled until the FREE completes, the slot is then
loaded with new keys for tenant 9, and tenant 9 rings eight XTS jobs on it.
Twelve queues of six other tenants run XTS jobs on 24 slots meanwhile, so the
key SRAM port and the round-key cache stay busy. The outputs of tenant 9 and
of the other tenants are compared with the model. For every XTS job of tenant
1 on the slot, the generator computes the output under the new data key with
the old tweak key, the old data key with the new tweak key, and both new keys,
and ``refuse`` fails the test if any whole 16-byte block of the job's
destination equals one of them. A refused key read is logged as KEY_REFUSED
only when a stale read meets the reload, so the case does not compare the
error log count (``log_refusals``).

``tb_tweak_window_s1`` and ``tb_tweak_window_s2`` pass: no whole block of
tenant 1's destinations was the output of tenant 9's keys, and every output
compared with the model was correct.

Resets and first accesses
~~~~~~~~~~~~~~~~~~~~~~~~~

Each reset is run alone on a quiet engine and in the middle of traffic, and
the port that the reset concerns is used in the first cycle after the reset
ends. For an engine reset that is the first cycle with ``i_rst_n`` high, and
for a tenant reset or an abort the first cycle after the host read that finds
it done.

==============  ==========================================  ===============================================
Reset           Quiet engine                                Middle of traffic
==============  ==========================================  ===============================================
engine          ``reset_idle`` (host port first),           ``first_access`` (host port first),
                ``reset_key_first`` (key port first)        ``reset_key_first`` (key port first),
                                                            ``inline_reset`` (inline sector offered in the
                                                            first cycle)
tenant          ``reset_idle`` (new rings written at once)  ``reset_first`` (new rings written at once, a
                                                            read of the tenant outstanding after the RESET
                                                            write), ``treset_key_first`` (FREE of the
                                                            tenant's slot at once, then the slot loaded for
                                                            another tenant), ``inline_treset`` (the input
                                                            waits through the reset), ``treset_stages``
                                                            (work in every stage, new rings written at
                                                            once)
queue abort     ``reset_idle`` (new rings written at once)  ``reset_first`` (new rings written at once)
==============  ==========================================  ===============================================

The memory port has no access of its own to place in that cycle. The engine
issues no memory access after an engine reset until CTRL.ENABLE and a queue
are set up again, and the testbench memory drops every transaction at the
reset, so no R or B beat of an earlier transaction can arrive. After a tenant
reset the memory port keeps serving the other tenants, and ``reset_first``
checks that a read of the reset tenant issued before the RESET write was
still outstanding after it.

``treset_stages`` (seeds 1 and 2) resets tenant 5 while its work is in every
stage at once. Sixteen queues of eight tenants, two each, run four ECB, CBC,
CTR or XTS jobs of 4 to 8 KiB, 30 % of them with a destination SGL, and
tenant 5 has weight 8. Reads answer after 10 to 40 cycles, writes after 250
cycles, and W is stalled in 30 % of the cycles, so payload writes are the
bottleneck and finished chunks back up into the output slots, the landed
chunks and the pipes behind them, with writes of the tenant outstanding. The
RESET write comes 3,000 to 4,000 cycles after the doorbells and must read 0
within 3,000 cycles. In the first cycle after the read that finds it done,
SQ_BASE_LO of queue 5 is written, then the rest of the new rings of queues 5
and 13 and their enables, and three new jobs run on each. Every other
tenant's destinations and completions are compared with the model. The test
cannot see which stages hold the tenant's work at the RESET write, only that
the traffic is set up to keep them full. Seed 1 runs in ``make test`` and
seed 2 in ``make sweep``. Both pass (``make test``),
with resets of 442 and 348 cycles, and a copy of the seed 1 program with a
limit of 300 cycles fails at its poll.

``treset_doorbell`` (seed 1) resets tenant 5 while descriptor reads of its two
queues, answered after 1,500 to 1,700 cycles, are outstanding, and writes
SQ_TAIL = 3 to both queues right after the RESET write. RESET must still read 1
after these writes, so they fall inside the reset, and once the reset is done
SQ_TAIL must read 0, because the interface specification loses a doorbell
written during a tenant reset. The queues are then enabled on new rings and
run three jobs each beside tenant 6, and every destination and completion is
compared with the model. The test passes (``make test``), with a reset of
1,252 cycles, most of them the wait for the descriptor reads. A copy of its program
that writes the same doorbells after the reset is seen done fails at the
SQ_TAIL read (3 against 0).

``treset_key_first`` expects the FREE written right after the reset to
complete with OK within 1,000 cycles, because nothing of the tenant is left
in the engine, and the jobs that follow on the slot under its new owner to
match the model. ``key_busy`` writes a LOAD of an empty slot and a FREE of a
valid slot while a FREE waits for a 32 KiB job. Both must read BUSY, the
empty slot must stay empty and the valid slot must keep its key, which the
jobs of the next step use. It is the one case in which a BUSY result is the
only outcome that the interface specification allows. ``key_rewrite`` writes
a LOAD with another owner and new keys to a valid slot while jobs of up to
16 KiB admitted with it run on both pipes. The LOAD must read OCCUPIED, the
slot must keep its owner, and every job must match the model under the old
key.

Held rings, small buffer caps and resets of one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases below each run on the default build and, as their ``_min``
variant, on the build with 4 queues, 16 key slots and one pipe, in ``make
test`` at seeds 1 and 2, and ``treset_cq_full`` also at seed 3. Their scripts share one file per group
(``tb_case_script_of`` in ``dv/tb/test.mk``), and every expected value comes
from the model.

=======================  ===========================================================
Tests                    Checks
=======================  ===========================================================
``cq_hold_treset``,      Queue B of tenant 5 holds CQ_HEAD at 0 while eight 16-byte
``cq_hold_desc_error``,  ECB jobs complete into a ring of four entries, so three are
``cq_hold_cmpl_error``   written and five wait. Queue A of tenant 3 is then rung with
                         six such jobs, and 20 to 200 cycles later, drawn per seed,
                         tenant 3 is reset, or A's fourth descriptor read or one of
                         its completion writes is answered SLVERR. Only then does B's
                         software give back its entries, each time after the writes
                         have landed. ``cq_guard`` checks every entry of B as its beat
                         is taken, and at the end nothing outside a destination or a
                         ring may have been written and every entry of B must match
                         the model (``cq_hold.py``). After the read error, A's jobs
                         rung after the failed descriptor may have been fetched, so
                         their destinations may hold their output, while the failed
                         descriptor's own destination must not be written
``treset_cq_full``       Tenant 6 has three completions in a ring of four that software
                         never reads and five done jobs waiting for room. Tenant 11
                         then runs 40 jobs of 256 to 2,048 bytes, and 50 to 400 cycles
                         later tenant 6 is reset, with the memory answering within 40
                         cycles. RESET must read 0 within 3,000 cycles, and tenant 11's
                         destinations and completions must match the model. Tenant
                         11's CQ_TAIL poll has a budget of 20,000 cycles plus 8 per
                         byte of the batch, because its jobs run as one stream and a
                         CBC encryption issues one block per pass through the pipe
                         (``treset_cq_full.py``)
``cap_small_511``,       One queue of tenant 8 runs three jobs with CAP_BUF_BYTES at
``cap_small_256``,       512. The cap is then written to 511, 256 or 1 while nothing is
``cap_small_1``          held, and an XTS job of 544 bytes, a CTR job of 624 bytes and
                         another XTS job of 544 bytes must complete within 10,000
                         cycles and match the model (``cap_small.py``)
``reset_one_cycle``      With assertions on, i_rst_n is low for exactly one rising
                         edge while a queue has ten jobs of 512 bytes to 4 KiB in
                         flight, the inline port holds three 4 KiB sectors and the
                         command write of a key LOAD has just been answered. From the
                         first cycle after it the global, queue and tenant registers
                         must read their reset values, STATUS.IDLE must read 1 within
                         100 cycles and every slot must read empty. The setup, ten new
                         jobs and the same sectors then run and must match the model
                         (``reset_one_cycle.py``)
=======================  ===========================================================

Key port, register map and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases below run like those above, on both builds at seeds 1 and 2 in
``make test``, with their sequences in scripts of their own name. Every
expected value comes from the model, which takes the caller's word on whether
a coalescing timer has run out (``settle_irq_timer``).

==============  ===============================================================
Tests           Checks
==============  ===============================================================
``keys_port``   Key port reads and writes at 15 addresses outside the map,
                several equal to a register in their low six bits, answer
                SLVERR with data zero and change nothing. Writes to
                KEY_STATUS, SLOT_STATE and KEY_PARAMS are ignored, staging
                words read as zero, and byte strobes merge into the staging
                words, KEY_SLOT and KEY_OWNER. A LOAD with the reserved bits of
                KEY_CMD set is written while XTS jobs run, and every LOAD must
                read BUSY low within a poll of 40 cycles. A refused LOAD, an
                unknown command, a FREE of an empty slot and, on the smallest
                build, a command to a slot above NUM_KEY_SLOTS each clear the
                staging words, so the next LOAD takes a zero or partly staged
                key. ECB, CTR and XTS jobs on every loaded slot check its data
                and tweak keys
``keys_slots``  Descriptor slots at or above NUM_KEY_SLOTS whose low 4 or 10
                bits name a valid slot of the queue's tenant, and on the
                smallest build inline sectors with such slots, fail with
                KEY_ERROR. A queue moved to another tenant and back runs only
                the slots of its tenant of the moment. A cached slot freed and
                loaded with the same key for another tenant fails the old
                owner's jobs, and loaded again with a new key serves its owner
                with it. A FREE must still read BUSY 3,000 cycles after its
                write while a done job of the slot waits for completion ring
                space, a FREE of another
                slot written then must read BUSY and stay the last result once
                the first FREE completes, and its clearing of the staging words
                gives the next LOAD a zero key
``regs_map``    Every tenant register reads its reset value before setup.
                Offsets without a register and writes outside the map whose low
                bits name a register answer SLVERR and change nothing. Writes
                to read-only registers are ignored, neither pop the log nor
                clear its overflow bit, and RW and RW1C registers honour byte
                strobes. Each RW* register and an enable written to an enabled
                queue, or to a disabled queue whose done job waits for ring
                space, is dropped and logged with its offset
``irq_coal``    PENDING sets at each count of IRQ_COAL[7:0] since it was last
                set, with 0 counting as 1 and a count of 200, completions of
                failed jobs counting and those written after the queue is
                disabled not counting. Timers of 400 and 8,448 cycles (33,024 on
                the smallest build) must not have set PENDING 100 cycles before
                they run out and must have set it 100 cycles after, counted from
                the first uncounted completion, and a count reached first
                restarts the timer. ``o_irq`` follows PENDING and CTRL.IRQ_ENABLE
                on two queues, and ``o_err_irq`` follows each IRQ_STATUS bit
                under IRQ_ENABLE, including a queue error whose log entry is lost
                to a full log
==============  ===============================================================

All sixteen runs pass (``make test``). The longest is ``tb_irq_coal`` on the
default build, at up to 79 s of CPU.

Status codes
~~~~~~~~~~~~

Every code of the interface specification is expected by at least one case,
except where noted.

=======================================  ===================================================
Codes                                    Cases
=======================================  ===================================================
job statuses 0 to 7                      ``errors``, ``errors_basic``, ``gcm_corners``
job status 8 (ABORTED)                   ``abort``, ``abort_stress``, ``reset_first``
inline statuses 0, 2, 8 and 9            ``inline_errors``, ``inline_back_to_back``,
                                         ``inline_treset``
key results OK, RANGE, OCCUPIED, EMPTY,  ``smoke_regs``, ``smoke_regs_min``,
BAD_CMD                                  ``smoke_regs_small``, ``key_rewrite``
key result BUSY                          ``key_busy``, ``keys_slots``
log codes 1, 2 and 5                     ``queue_errors``, ``queue_completions``,
                                         ``smoke_regs``, ``regs_map``
log codes 3 and 4                        ``stray_idle``, ``stray_idle_min``,
                                         ``stray_traffic``, ``stray_traffic_min``
host SLVERR outside the map              ``smoke_regs``, ``regs_map``
key port SLVERR outside the map          ``keys_port``
=======================================  ===================================================

Log codes 3 and 4 (``UNEXPECTED_R`` and ``UNEXPECTED_B``) come from R and B
beats whose ID has nothing outstanding, which the ``stray`` and
``stray_after`` commands make the testbench memory send. Code 6
(``KEY_REFUSED``) cannot be reached through the ports and is checked by
``tb_vb_keystore``.

Queue progress
~~~~~~~~~~~~~~

``tb_queues64_one_pipe`` runs twelve jobs of 768 bytes on each of 64 queues of
16 tenants, every weight 1, so every tenant has four ready queues. Once queue
63, rung last, has all twelve completions, every queue must read PENDING. The
service bound in the scheduling section of the interface specification limits
how far a ready queue can trail another in granted source bytes, to
``256 * w + 1280`` within one tenant and to
``(512 * W + 1280) / n + 2 * (256 * w + 1280)`` between tenants of equal
weight with ``n`` ready queues each. With ``w = W = 1`` and ``n = 4`` these are
1,536 and 3,520 bytes. Queue 63 has been granted 9,216 bytes, so the other
queues of tenant 15 have been granted at least 7,680 bytes (ten jobs) and the
queues of other tenants at least 5,696 bytes (seven whole jobs). IRQ_COAL is
set to these counts, 10 for queues 15, 31 and 47 and 7 for the others, so a
queue with fewer completions than its bound guarantees reads PENDING as 0. A
completion trails the last grant of its job by a payload read, the pipe and a
payload write, so two jobs granted at the same time can complete up to about
600 cycles apart with the latencies and stalls of the case. The PENDING reads
therefore start 1,000 cycles after queue 63's last completion.

``tb_queue_disable`` (case ``queue_disable`` with its script, small build,
seeds 1 and 2) rings six jobs of 256 to 2,048 bytes on each of queues 0 and 1
of one tenant and writes CTRL of queue 0 to 0 once its SQ_HEAD shows all six
descriptors read. By the queue registers section of the interface
specification the six jobs must still run to their end and write their
completions. Both queues are then polled for six completions, queue 0 must
read idle and disabled, and it is enabled again with its pointers at zero.
The case runs three such rounds, and every destination and completion entry
is compared with the model at the end.

``tb_queue_enable_busy`` (hand-written, seed 1) disables queue 2 while the read
of its one descriptor, answered after 3,000 cycles, is outstanding, and then
writes CTRL.ENABLE = 1. By the queue registers section of the interface
specification the write is dropped and logged, because the queue is not idle.
STATUS must read disabled and not idle, CTRL.ENABLE 0, IRQ_STATUS only
CFG_IGNORED, ``o_err_irq`` high, and LOG_POP one entry of code 5 for queue 2
with detail 0x1C. The fetched job then runs to its end, the queue must become
idle with nothing more logged, and the same write must then enable it with its
four pointers at zero. The job's completion entry may or may not be written,
because the interface specification does not say whether a descriptor whose
read was issued before the disable counts as fetched; on the present tree it
is written. The test passes (``make test``), and a copy that expects the
dropped write to enable the queue fails at its STATUS read.

``tb_queue_error_disable`` (case ``queue_error_disable`` with its script,
small build, seeds 1 and 2) answers SLVERR on the 32-byte beat that holds the
first two completion entries of queue 0, so the completion of its first job
fails while more of its six jobs of 2 to 4 KiB are fetched. The queue is then
recovered as the interface specification says: CTRL is written 0, the queue
must read idle once its fetched jobs have ended, and it is enabled again on
new rings for three more jobs. The jobs fetched before the error run to their
end without completions, and which of them were fetched depends on timing, so
the model lets every job rung before the error write its destination and
checks that each destination holds either its old bytes or the job's output.

Port rules
~~~~~~~~~~

Some rules of the interface specification can be counted at the AXI port in
every cycle rather than read from memory at the end. A ``[checks]`` table in a
case turns them on (``dv/tests/cases/README.rst``), and the memory counts them
from its own handshakes, so the design is not probed.

=========================================  ==================================================
Rule (interface specification)             Count at the port
=========================================  ==================================================
a completion is written only after every   when a completion entry is written (the later of
payload write of its job has been          its W beat and its AW), its job's destination
acknowledged (Completions)                 holds the job's output from the model. The
                                           memory stores a write only when its B response
                                           is taken, so a completion written before a B of
                                           its job finds old bytes
no new payload read while more than 280    payload read beats from each AR to each R beat,
beats are outstanding, at most 312 in all  IDs 0 to 63, never above 312
(AXI IDs)
CAP_READ_TAGS (Tenant registers)           payload reads of a tenant, by its source bytes,
                                           from AR to the last R beat, never above its cap
                                           (48 where the case writes none)
48 payload write IDs per tenant, 16 once   payload writes of a tenant, by its destination
stalled, up to 8 bursts past either        bytes, from AW to B, never above 56. A tenant
(AXI IDs)                                  with a write 448 cycles past its last W beat
                                           without B is stalled, and while it stays
                                           stalled it holds at most the larger of its
                                           count at the stall and 16, plus 8
CAP_JOBS written by software, and the      descriptors read from a tenant's submission
``NUM_JOBS / 8`` shared entries a flowing  rings less completion entries written to its
tenant at the reset value leaves to the    completion rings, never above the cap (or 160
others (Tenant registers)                  at the reset value) plus one entry per queue. A
                                           write whose data came before its address adds
                                           one, because it may be a completion not yet
                                           counted
=========================================  ==================================================

The port counts can only be lower than the engine's own counts, because the
engine takes a read tag, a write tag or a job entry before the request leaves
it and the memory counts from the handshake. A CAP_JOBS left at its reset value
follows the tenant's flow (Tenant registers, job cap at its reset value), so it
is checked only against the 160 shared entries that a flowing tenant may take.

=======================  ====================================================================
Test                     Content
=======================  ====================================================================
tb_cmpl_after_writes_s1  twelve queues of four tenants, jobs of every mode from 0 to 4 KiB
                         with GCM additional data and a tenth of the GCM decryptions with a
                         wrong tag, 20 % source and 30 % destination SGLs of 16 to 64 and
                         200 to 1,024 bytes, then GCM and XTS jobs with half of their
                         destinations in SGLs of 16 to 64 bytes. Destinations answer
                         writes after 300 to 1,500 cycles, completion rings after 4 to 16,
                         W stalled in 20 % of the cycles. Tenant 2 has CAP_READ_TAGS 3.
                         Completion data, read beats and read tags are checked
tb_write_ids_s1          tenant 0 with eight queues of 4 KiB ECB and CTR jobs whose
                         destinations are SGLs of 16 to 48 bytes, written in short bursts
                         answered after 300 to 380 cycles (never stalled), tenant 1 with
                         four queues whose destinations answer writes after 2,665 cycles
                         (stalled), tenant 2 with four queues of 1 to 4 KiB jobs. Write IDs,
                         read beats, read tags and completion data are checked
tb_job_caps_s1           twelve queues of three tenants with 100 jobs of 16 bytes each, reads
                         and writes after 20 to 60 cycles, CAP_JOBS 3 for tenant 1 and 20
                         for tenant 2 and the reset value for tenant 0, which may hold 160
                         shared entries at most. Job entries, read tags and completion data
                         are checked
=======================  ====================================================================

Each check was shown to fail on a copy of the program of a passing run on
the present tree. One byte of one ``cmpl_data`` changed, the read beat limit
lowered to 296 and the read cap of tenant 2 lowered to 2 each fail
tb_cmpl_after_writes_s1 at the first event that breaks them, and the job limit
of tenant 1 lowered to 6 fails tb_job_caps_s1. The write ID carry lowered to
7 fails tb_write_ids_s1 at cycle 35,531, where tenant 0 holds 56 IDs.

The figures below are the ``PORT`` lines of ``make test JOBS=2
TESTS="tb_cmpl_after_writes_s1 tb_write_ids_s1 tb_job_caps_s1"`` on the
present tree.

=======================  ===========================================================  ======
Test                     Figure                                                       Met
=======================  ===========================================================  ======
tb_cmpl_after_writes_s1  1,620 completion entries found their output, read beats      yes
                         peak 302 of 312, tenant 2 peak 3 reads at its cap of 3, the
                         others 23 and 24 of 48
tb_write_ids_s1          tenant 0 peaks at 56 payload write IDs against 56, tenant 1  yes
                         (stalled) at 19 against its bound of 24, tenant 2 at 15,
                         read beats at 304 of 312, 8,808 completion entries checked
tb_job_caps_s1           tenant 1 peaks at 7 job entries (cap 3 and four queues),     yes
                         tenant 2 at 24 (cap 20 and four queues), tenant 0 at 148
                         (its reset cap of 144 and four queues) against 164, 1,200
                         completion entries checked
=======================  ===========================================================  ======

Tenant 0 of tb_write_ids_s1 writes each 256-byte chunk as up to 18 bursts into
SGL elements of 16 to 48 bytes, so it reaches the segment wait of the write
control (doc/architecture.rst, Destination and write tags) and is held at 56.

Random stress
~~~~~~~~~~~~~

Three cases run random traffic of every mode on the default build, 64 queues
of 16 tenants on two pipes. Jobs are ECB, CBC, CTR, GCM and XTS in both
directions, from 0 to 6 KiB, with GCM additional data, tags of 4 to 16 bytes
and about a third of the GCM decryptions carrying a wrong tag, CTR lengths
that end inside a block, and XTS data units of 512 bytes and 4 KiB with tails.
About 40 % of the sources and 60 % of the destinations are SGLs of 16- to
64-byte elements, so destination table reads are frequent, and the tables of
some groups lie in a range that answers reads after 2,665 cycles (5 us).
Tenant and queue weights and some tenant caps are drawn per seed. Each case
runs in steps, so queues fall idle between bursts and wake beside busy ones.

======================  ==========================================================
Test                    Content
======================  ==========================================================
``tb_stress_mix``       three bursts: 48 queues, then the 16 idle queues beside
                        three GCM and XTS queues on slow tables, then every queue
``tb_stress_events``    aborts of three queues with doorbells held over the abort
                        and a configuration write to an enabled queue, a reset of
                        tenant 5 beside 16 busy queues, slot 500 freed under its
                        jobs and loaded for tenant 12, then a burst on every queue
``tb_stress_bursts``    a long queue beside 32 short ones, aborts and a tenant
                        reset of idle queues, an abort and a tenant reset each
                        followed at once by new rings, then the stopped queues
                        again
======================  ==========================================================

Every destination byte and every completion entry is compared with the
model, including the completion order within each queue and the CQ_TAIL of
every queue. Destinations are filled with random bytes first, and every
strobed byte of every write must lie in the destination of an admitted job or
in a completion ring (``allow``). A write into the gap around a destination
therefore fails the test. A write into another job's destination fails the
byte compare, unless the owner's own write of those bytes lands after it and
hides it. A queue that is starved fails its CQ_TAIL poll, whose budget is
20,000 cycles plus 24 per byte of the batch. The budget is loose (several
hundred thousand to about 2,000,000 cycles for these batches), so it catches
a queue that never runs rather than one that runs late.

``make test`` runs ``tb_stress_events_s1``, and ``make sweep`` runs
``tb_stress_mix_s1``, ``tb_stress_bursts_s1`` and ``tb_stress_events_s2`` (see
Tests outside CI). ``tb_stress_mix_s1`` is the longest run of the suite (493 s
in the CI run).

Seeds beyond those of the suite can be run outside it. The program is written
with ``python3 -m vbmodel.generate <case>.toml --seed N`` (from
``dv/model``) and run on the ``tb_default`` binary of ``make test`` with
``+verilator+seed+N +verilator+rand+reset+2 +program=<file>``, as the
Makefile runs a test. No seed outside the suite has been run on the current
RTL.

Inline port
~~~~~~~~~~~

The source drives ``i_in_*`` half a time unit after the falling edge, so a
sector queued in the cycle that ends a ``reset`` is offered at the first
rising edge with ``i_rst_n`` high. Each beat is held until it is taken, and
after it the source holds TVALID low in the ``inline_bp`` percentage of the
cycles. ``inline_pause`` stops the source between two beats, which leaves a
sector waiting for the rest of its input. The sink compares every sector that
leaves with the oldest ``inline_out`` not yet met: its beat count, its data,
its status on the TLAST beat and a zero TUSER on the other beats. A sector
that leaves with none expected fails the test. A ``reset`` discards the
expected sectors and the beats of a sector in progress, since an engine reset
drops every sector inside the port. At ``end`` every queued sector must have
been taken and every expected sector must have left.

The generator computes each sector with ``vbmodel.inline``: framing first
(a TLAST on a beat other than the last of the sector's size gives
FRAME_ERROR), then the key check against the slot's state and the tenant in
INLINE_CFG, then SM4-XTS of the sector as one data unit with the LBA as its
tweak value. A failed sector is expected with the full beat count of its size
and zero data. ``dv/model/tests/test_inline.py`` checks the transform against
SM4-XTS of the OpenSSL library and against SM4-ECB of cryptography with the
tweak multiplied byte by byte, and replays every inline case with its own
reading of the key port to recompute each expected sector.

Where timing decides the outcome, the case takes only what the specification
allows. A sector cut by ``inline_pause`` is surely inside the port, since its
output cannot start before its last input beat. A reset of the port's tenant
therefore aborts it, and a FREE of its slot reads BUSY and the slot freeing
until the pause ends. Sectors that wait behind it are taken after the reset or
the FREE. Finished sectors held by an output stall may be presented before the
RESET write, so each of them may leave with its data or as ABORTED.

=========================  ===================================================================
Test                       Content
=========================  ===================================================================
tb_inline_basic            60 sectors of 512 bytes and 4 KiB in both directions, random LBAs
                           with values next to the 32-bit and 64-bit limits, 12 consecutive
                           LBAs across the wrap of 64 bits, random slots of the port's
                           tenant, input gaps, 30 % output stalls and stalls of up to 3,000
                           cycles, then the port moved to another tenant while idle
tb_inline_errors           64 sectors back to back, KEY_ERROR (empty slot, another tenant's
                           slot) and FRAME_ERROR (TLAST early, on any beat from the first,
                           or one to four beats late) among good sectors
tb_inline_back_to_back     96 sectors with no input gap and no output stall, KEY_ERROR of
                           every kind and FRAME_ERROR among good sectors of both sizes and
                           directions
tb_inline_error_order      64 sectors, about a third of them with a key error and a framing
                           error at once, which must leave with FRAME_ERROR, among sectors
                           with one of the two and good sectors
tb_inline_treset           reset of the port's tenant while its first sector waits for input
                           (ABORTED), then while finished sectors wait for the output port
                           (ABORTED or processed), each followed by new sectors
tb_inline_treset_errors    the same reset three times with a cut sector that also has an
                           empty slot, a TLAST early or a TLAST late after the cut, each of
                           which must leave ABORTED, then good and bad sectors
tb_inline_free             FREE of a slot while a sector on it waits for input: SLOT_STATE
                           freeing, BUSY until the sector has passed, later sectors on the
                           slot KEY_ERROR, then a new key in the slot seen by new sectors
tb_inline_reset            engine reset in the middle of a 4 KiB sector, a sector offered in
                           the first cycle after it and taken once CTRL.ENABLE is set again,
                           then the same sectors again
tb_inline_host             80 sectors with 5 % key errors while four queues run XTS, GCM and
                           CBC jobs of 1 to 4 KiB, one queue of the port's tenant on the
                           port's slots, memory stalls and interleaving
tb_inline_min              the ``min`` build, slots at and above NUM_KEY_SLOTS, framing
                           errors, an XTS and CBC queue beside the port
tb_measure_inline          64 sectors of 4 KiB, no input gaps, no output backpressure
tb_measure_inline_fair     port weight 4 and four tenants weighted 1, 2, 4 and 8 with 4 KiB
                           ECB and CTR jobs, reads of 500 ns
=========================  ===================================================================

Throughput. ``inline_rate`` counts the cycles from the rising edge that takes
the first input beat after ``start`` to the one that takes the last output
beat before ``stop``, both included, and the output bytes in between. It
prints one line::

   MEASURE NAME cycles=N bytes=B bytes_per_cycle=X of_pipe=P% gbps=G

where ``P`` compares ``X`` with the 16 bytes per cycle of pipe 0, the only
pipe the port uses. The requirements set no throughput target for the port,
so the figure is reported and not judged.

Share. The port takes part in the fairness measurement as tenant 16 with its
INLINE_CFG weight. Its output beats, each 32 bytes, are stamped with the
rising edge that takes them and merged with the memory's payload beats in
cycle order, and its backlog ends when the source takes the last beat it was
given. Windows, span and deviation follow the rule above, so the port and
every tenant must stay within 5% of their shares in every 256 KiB window.

Every inline test of the suite passes in the CI run except
tb_measure_inline_fair, which misses its share target while every sector and
job matches the model. tb_measure_inline moves 12.38 bytes per cycle (77.4% of
pipe 0, 52.8 Gb/s). In tb_measure_inline_fair the port (weight 4) is 35.5%
below its share over the span and between 48.1% and 25.8% below in the
windows, and the tenants weighted 1, 2, 4 and 8 are +58.0%, +54.8%, +48.1% and
-27.2% over the span.

Coverage
~~~~~~~~

With ``make coverage`` the testbench's covergroups go into the coverage data.
They sample every descriptor the engine reads from a known submission ring
(mode, direction, length of 0, 1 to 15, 16, 17 to 255, 256 and more bytes,
source and destination alignment, SGL entries with zero-length and unused
entries, GCM AAD and tag lengths, XTS data unit sizes and stealing), every
completion status written, every nonzero tenant cap written, the number of
queues and tenants that received a doorbell, and the burst lengths and
responses on the AXI4 port.

``tb_mode_lengths`` reaches the mode and length pairs that other cases leave
out. It sends CBC jobs of 1 to 15 bytes, XTS jobs of 0, 1 to 15 and 16 bytes,
GCM jobs of exactly 256 bytes, and jobs of an unknown mode (5 to 15) of 0, 9,
16, 200, 256, 1,000 and 5,000 bytes, with normal jobs on the same queues. The rejected jobs must complete with
BAD_DESCRIPTOR and write nothing, and the others must match the model. The
``bad_lengths`` key of a case fixes the length that a broken length rule
gives. A coverage build of ``tb_mode_lengths_s1`` hits all ten of these bins
of ``cg_job.x_mode_length``.

The cases below run on the default build and, where a ``_min`` file exists, on
the build with 4 queues, 16 key slots and one pipe, each at seeds 1 and 2 in
``make test``. Every expected value comes from the model.

==========================  ============================================================
Tests                       Checks
==========================  ============================================================
``modes_gcm_edges``,        GCM jobs whose additional data and payload end 1 byte
``modes_gcm_edges_min``     before, on and 1 byte after the 256-byte chunk edges of the
                            source stream and inside a block, additional data of up to
                            513 bytes with no payload, and decryption tags that end on,
                            start on or straddle a chunk edge, once with the right tag
                            and once with one bit flipped (AUTH_FAIL), flat and over SGL
                            elements of 1 to 15 and 17 to 47 bytes at any address
``modes_xts_edges``,        XTS jobs whose stolen block pair straddles a chunk edge at
``modes_xts_edges_min``     every tail length from 1 to 15 in both directions, last
                            data units of 16, 17 to 31 and 100 bytes, tweak values next
                            to the 64-bit carry and the 128-bit wrap across 512-byte and
                            4 KiB units, odd SGL elements, and the refused data unit
                            size 3, unit tails of 1 and 15 bytes, LENGTH below 16 and
                            additional data (BAD_DESCRIPTOR, nothing written)
``modes_fields``            Jobs of every mode whose unused fields (tag length outside
                            GCM, data unit size outside XTS, SGL counts without the SGL
                            bit) and reserved descriptor and SGL entry bytes hold random
                            values, zero-length jobs with an SGL bit and a count of zero
                            on either side, which complete OK unless GCM additional data
                            or a tag is on that side, and broken descriptors that also
                            name a slot of another tenant, an empty slot or one out of
                            range, which must complete with BAD_DESCRIPTOR
``modes_sgl_odd_min``       ECB, CBC and CTR in both directions over source and
                            destination SGL elements of 1 to 15 and 17 to 33 bytes at
                            any address and across pages on the one-pipe build, CTR
                            counters that wrap inside the job and lengths that end
                            inside a block, beside XTS jobs of the same tenant
``inline_x_frames``,        Inline sectors with TLAST on the first beat, 4 KiB sectors
``inline_x_frames_min``     ending on beat 16 or 127, 512-byte sectors running 1, 112 or
                            113 beats long, 4 KiB sectors running 1 or 128 beats long,
                            and the same with a key error, each followed at once by good
                            sectors. Every sector must leave with the beat count of its
                            size, FRAME_ERROR and zero data where its framing is wrong
==========================  ============================================================

The testbench drives ``i_in_tuser`` as zero on every beat but the first of a
sector and its reserved bits [79:76] as zero, so no case checks that the port
ignores them.

Mutants
-------

``dv/mutants.tsv`` is a table of deliberate test bugs. Each row is a one-line
fault in a synthesized line of the RTL, given as the line's old and new text,
with the one test that must catch it. ``scripts/mutants.py draw`` picks the
lines once with ``shuf`` from every line of the named units that a fault can be
placed on, so that half of the table falls on control lines (a condition, a
state, a valid, ready or count). Later draws only add rows. A row leaves the
table only if it no longer builds or its line is gone. A row whose text is
unchanged but has moved is given its new line number.

``make mutants`` copies the tree for each row, applies the fault to the copy
and runs the row's test there, as ``make test-results SELECTED=<test>``. Up to
``JOBS`` rows run at once, and every row's make takes its compile jobs from one
jobserver of ``JOBS`` slots, so a top-level build spreads over the slots that
the unit rows leave free. Rows start longest first, by their times in
``build/mutants/results.tsv`` from the last run, or with the top-level rows
first when there are none. The Verilator runtime is built once for all
copies (``SHARED_RUNTIME``), and the copies compile their models at ``-O0``
(Test builds and schedule). The fault is killed when the test
fails, by a check, a design assertion or the testbench's cycle watchdog. A
build error, a wall-clock time-out (``--timeout``, 30 minutes), a missing
result or a test name that ``make test`` does not have is not a kill, and a
test listed in ``dv/known_issues.txt`` is not accepted as a target. A fault
that survives its test is run through its proofs in ``dv/mutants``, and the
target fails on any row that is neither killed nor proved equivalent, unless
the row is waived by a ``mutant:<row>`` line with its reason in
``dv/known_issues.txt``. ``make mutants-prove`` runs the proofs alone.

The test of each row is the first test that killed it when the row's unit
tests were run one at a time, cheapest build first, with ``scripts/mutants.py
find``. A row with no killing test keeps the unit's main test and gets a
proof, a new test or a waiver. Twelve rows run on a smaller build than the
unit's main test: M001 to M005 on ``sm4_pipe1_s1``, M009 and M010 on
``csr_q4_s1``, M011 on ``err_q4p1_s1``, M024 on ``sched_q4p1_legal_s1`` and
M026 to M028 on ``desc_fetch_s1``. With ``make mutants JOBS=2 IDS=...`` on a
machine loaded by other work, the twelve took 424 s of CPU, against 978 s
with their former tests (``sm4_pipe2_s1``, ``csr_q64_s1``, ``err_q64_s1``,
``sched_q64_legal_s1`` and ``desc_smoke_s1``) compiled at ``-Os``.

Two kinds of proof are used. An eqy configuration (``.eqy``) compares the
netlist of the copy with that of the tree, partition by partition, from any
pair of matching states. A SymbiYosys miter (``.sby``) holds the tree's module
and the mutated one side by side, starts both from the same power-up contents,
resets them at the first edge and proves that their outputs never differ. The
miter is used where the fault does change behaviour from states that reset
never reaches, which eqy cannot rule out.

=====  ===============================  ==============================  ====================================
Row    Line                             Fault                           Target and outcome
=====  ===============================  ==============================  ====================================
M001   vb_sm4_pipe.sv:62                reset condition inverted        killed by sm4_pipe1_s1
M002   vb_sm4_iter.sv:46                step compare inverted           killed by sm4_pipe1_s1
M003   vb_keycache.sv:227               victim check AND to OR          killed by sm4_pipe1_s1
M004   vb_keycache.sv:263               unpin match AND to OR           killed by sm4_pipe1_s1
M005   vb_keycache.sv:298               fill flag cleared to set        killed by sm4_pipe1_s1
M006   vb_keystore.sv:247               drain count step 1 to 0         equivalent, ``M006.sby``
M007   vb_keystore.sv:334               slot valid check AND to OR      killed by keystore_k16_s1
M008   vb_keystore.sv:192               inline busy term dropped        killed by keystore_k16_s1
M009   vb_csr_log.sv:45                 reset condition inverted        killed by csr_q4_s1
M010   vb_csr_queue.sv:277              timer stop to start             killed by csr_q4_s1
M011   vb_err.sv:216                    log valid OR to AND             killed by err_q4p1_s1
M012   vb_dma_free_list.sv:102          push count plus to minus        killed by dma_p2_mixed_s1
M013   vb_dma_records.sv:89             oldest term dropped             killed by dma_p2_mixed_s1
M014   vb_dma_ram_fifo.sv:68            in-flight test inverted         killed by dma_p2_mixed_s1
M015   vb_dma_free_list.sv:77           base offset plus to minus       equivalent, ``M015.eqy``
M016   vb_dma_wr_ctrl.sv:582            response hit AND to OR          killed by dma_p2_mixed_s1
M017   vb_mode_post.sv:139              write valid cleared to set      killed by mode_mixed_s1
M018   vb_mode.sv:403                   tenant compare == to !=         killed by mode_mixed_s1
M021   vb_mode_dispatch_issue.sv:104    slot merge OR to AND            killed by mode_mixed_s1
M022   vb_desc_jobs.sv:251              release test inverted           killed by desc_smoke_s1
M023   vb_desc.sv:273                   discard settle test inverted    killed by desc_smoke_s1
M024   vb_sched_credit.sv:183           ample flag on clear 0 to 1      killed by sched_q4p1_legal_s1
M025   vb_desc_admit.sv:73              GCM compare == to !=            killed by desc_smoke_s1
M026   vb_desc_fetch.sv:333             normal claim term dropped       killed by desc_fetch_s1
M027   vb_desc_fetch.sv:210             no-cap compare == to !=         killed by desc_fetch_s1
M028   vb_desc_ctrl_rd.sv:302           retire compare != to ==         killed by desc_fetch_s1
M029   vb_desc_store.sv:51              free half inversion dropped     killed by desc_smoke_s1
M030   vb_desc_jobs.sv:184              push select reset 0 to 1        killed by desc_smoke_s1
M031   vb_mode_dispatch_slots.sv:33     slot count AND to OR            killed by mode_mixed_s1
M032   vb_ghash.sv:257                  write valid reset 0 to 1        equivalent, ``M032.sby``
M033   vb_ghash.sv:169                  bypass stream == to !=          killed by ghash_random_s1
M034   vb_skid.sv:40                    skid valid clear 0 to 1         killed by common_skid_s1
M035   vb_skid.sv:56                    reset condition inverted        killed by common_skid_s1
M036   vb_rr_arb.sv:50                  grant mask AND to OR            killed by common_rr_arb_n5_s1
M038   vb_mode_tweak.sv:146             engine busy != to ==            killed by mode_errors_s1
M039   vb_inline_land.sv:65             free part test inverted         killed by inline_s1
M040   vb_inline.sv:202                 no-cap compare == to !=         killed by inline_s1
M041   vb_inline.sv:199                 frame error != to ==            killed by inline_s1
M042   vb_top.sv:737                    read owner inversion dropped    killed by tb_ecb_one_s1
=====  ===============================  ==============================  ====================================

``M006.sby`` holds ``vb_keystore`` at 4 key slots and two pipes. Besides the
outputs, it asserts that every register except the free counter is equal in
both copies, that the counters are equal while they are read (waiting and
draining), and that a drain starts with the counter at zero. This makes the
property inductive, so k-induction at depth 3 closes it. The fault only
changes the value the counter keeps when a drain ends, and that value is
overwritten before it is next read. ``M015.eqy`` covers the five parameter
sets of ``vb_dma_free_list`` that the data mover builds
(``fv_free_list_sets``). The only nonzero base is 32 on a 6-bit ID, which
equals its own negative. Each proof was also run on a nearby change that is
not equivalent (the wait count for M006, an ID one higher for M015), and
neither passed. A bounded run of the miter found a difference 8 cycles after
reset, and eqy reported the ID partitions as not equivalent.

``M032.sby`` holds ``vb_ghash`` at 2 streams, where every RAM is built of
flops. The fault sets ``last_write_valid_r`` at a reset edge only, so the
two copies differ in the cycle after a reset edge at most. In that cycle
``beat_valid_r`` is low in both, so no lane value is folded and the
multiplier's data registers, which load only with a valid beat, keep their
values. The miter asserts that the outputs, every register and every RAM word
are equal in both copies and that the bypass valids differ only while
``beat_valid_r`` is low. k-induction at depth 2 closes it. The same miter was
run on a fault that is not equivalent (the bypass valid set in every cycle)
and its induction step failed.

The numbers M019, M020 and M037 are not used. The top level and the inline unit offered no control
line that was not taken, so their rows are datapath rows. The table holds 39
rows, 19 control and 20 datapath. M042 names tb_ecb_one_s1, a host job on the
min build, because a test without host jobs never reads a landing slot
through the data mover.

``make mutants`` on a clean clone of the current tree killed 36 rows by their
tests and proved M006, M015 and M032 equivalent.

Formal proofs
-------------

The harnesses in ``dv/formal`` drive one unit, or the round-key cache with
the SM4 pipe, from free inputs that keep only the rules of the unit's
interfaces. Each states its property as immediate assertions and asserts the
auxiliary invariants of its proof in the same run, so the invariants are proved
as well. ``make formal`` runs every ``.sby`` file under ``dv/formal``, each
under a time limit of 15 minutes (``FORMAL_TIMEOUT``), and prints every proof
with its method and depth. The proofs run at once in ``JOBS`` slots, which
SymbiYosys shares with the solver processes it starts. They start longest
first, by their times in the build folder from the last run. Without
times, the proofs with a time limit of their own start first and then the
deepest. With enough slots the target takes about as long as its longest
proof. A proof passes only when SymbiYosys ends in PASS. A
proof that fails, stays undecided or runs out of time fails the target, unless
it is listed as ``formal:<folder>/<name>`` in ``dv/known_issues.txt`` with
that failure (Known issues, below). A listed proof is still run and reported
as KNOWN, never as a pass.

======================  ==================================  ==========================  ========================
Proof                   Property                            Size                        Method
======================  ==================================  ==========================  ========================
``keystore``            no key slot is rewritten while a    4 key slots, 2 pipes        abc pdr, unbounded
                        job or a tweak request references
                        it, and a key read returns key
                        material only for the slot's owner
                        outside the zero step
``ownership_e2``,       no pipe slot pairs one tenant's     2, 4 and 8 cache entries    k-induction, depth 3
``ownership``,          data with another tenant's key
``ownership_e8``        slot, and every cache fill and
                        tweak key read, also one whose
                        chunk has ended, is for the
                        slot's owner outside the zero
                        step, for host chunks and for
                        the parts of inline sectors
``order``               every block of a chunk enters the   2 queues, 4 landing slots,  k-induction at depth 1,
                        pipe, is written and handed over    4 output slots, 2 cache     step fails on
                        exactly once and in order within    entries, chunks up to 63    ``a_lemma_queue``,
                        its queue, ECB, CBC and CTR only    bytes                       listed as a known issue
``order_jobs``          every pipe slot belongs to the      2 queues, 4 landing slots,  bounded, 20 steps from
                        oldest open chunk of its queue and  4 output slots, 2 cache     reset (smtbmc yices),
                        keeps its output slot, a landing    entries, jobs of 1 to 48    passes, reaches no
                        slot is released only after its     payload bytes, 4-round      hand-over
                        chunk's end, and the checks of      cipher (6-cycle pipe)
                        ``order_jobs_output``, for ECB,
                        CBC, CTR, GCM and XTS
``order_jobs_output``   every block of a job is written     as ``order_jobs``           bounded, 23 steps from
                        once, in block order within its                                 reset (smtbmc yices),
                        output slot and in chunk order                                  passes, reaches the
                        within its queue, and every chunk                               first hand-over
                        is handed over once, in order,
                        with its job
``order_jobs_cover``    the depth at which the harness of   as ``order_jobs``           cover, 30 steps from
                        ``order_jobs`` hands over a first                               reset (smtbmc yices),
                        chunk, one job and two jobs per                                 passes
                        queue
``sched_safety``        grants go only to offering queues,  3 queues in 2 tenants       k-induction, depth 4
                        a pin is committed exactly with
                        its grant, tenant deficits stay
                        above -2,304 bytes and queue
                        deficits above -768, both within
                        two quanta, express bytes and
                        hold counters stay in range
``sched``               while queue 0 is ready, a grant     3 queues in 2 tenants,      bounded, 60 cycles from
                        comes at least every ``E`` (38)     chunks of 128 to 256 bytes  reset (abc bmc3), passes
                        cycles, other clients get at most
                        ``G`` (388) grants and the wait is
                        at most ``T`` (14,784) cycles
``sched_share``         queues 0 and 1, ready over an       3 queues in 2 tenants,      bounded, 40 cycles from
                        interval, are granted source bytes  chunks of 128 to 256 bytes  reset (abc bmc3), passes
                        that differ by at most 1,536
``sched_bound``         the three properties of ``sched``   3 queues in 2 tenants,      abc pdr, unbounded,
                        (``E`` = 36, ``G`` = 56,            chunks of 256 bytes         undecided in 10 minutes,
                        ``T`` = 2,054)                                                  listed as a known issue
======================  ==================================  ==========================  ========================

The key store harness takes tweak requests per pipe for slots with a job in the
table and answers them in order, and lets the job leave while its request
waits. The key read property is checked against the key store's own slot
valid and owner registers. The ownership harness models the key store with
the same owner check and settle step and proves that no read is refused, so
the two proofs together cover the rule and its use. Its tweak requester holds
one request at a time, and the request is answered in the cycle of its key
read.

The ownership harness also keeps two inline sector records. A sector is
admitted when the slot is not being freed and its owner is the port's tenant
of that cycle, which the harness changes at random. The parts of the sector
then start as chunks that pin and read keys with the tenant latched at
admission and never look at the slot's owner again. A record answers the free
query as busy from its admission until its input has ended and none of its
parts is left, and inline parts are not counted by the descriptor side's busy
answer, so only the record keeps the slot's owner from changing under them.

The scheduler harness puts queues 0 and 1 in tenant 0 and queue 2 in tenant
1, so requests collide at both levels of the round robin. Every weight is
one, the pin retry period is six cycles (``2 * NUM_QUEUES``, as in the
design) and the round hold three, as long as the offer hazard after a grant,
and the round-key cache may refuse the pins of queues 1 and 2 in any cycle.
The room hold of the rounds (``ROOM_HOLD_CYCLES``, 32 in the design) is set
to the round hold, so the proofs do not cover a room hold longer than the
round hold, and the room-hold path is proved only at that length.
``sched_safety`` proves the invariants by induction, and ``sched``,
``sched_share`` and ``sched_bound`` take them as assumptions and assert only
their own properties. The results in the table are for the scheduler with the
express rule.

The invariants of ``sched_safety`` keep the express bytes of a tenant in a
budget period at 512 or less, every queue deficit above -768 bytes and every
tenant deficit above -2,304 bytes, a quantum and seven chunks at weight 1. A
queue with an express request that starts a job owes less than one chunk, and
one with a request that continues a job or with an express chunk being
committed owes less than two. The afloat flag of a queue follows its deficit,
and the registered quantum of a tenant is 512. These relations close the
induction, because an express chunk may be charged to a deficit that is
already negative.

The service bound of the interface specification is given in bytes.
``sched_share`` checks its first row for queues 0 and 1 at weight 1, which is
1,536 bytes. The interval starts at a free input of the harness and ends in
the first cycle in which either queue is not ready. A queue counts as ready
while it has an offer, a landing slot and a read tag, and in the two cycles
after each of its own grants. A pin refused for queue 0 or 1 also ends the
interval, because the harness may refuse every pin of queue 1, which the
bound does not allow for. The bound between tenants is not checked,
because the two tenants of the harness have different numbers of queues.
``sched_share`` passes at 40 cycles from reset. It depends on the scheduler
counting a client as backlogged in the two cycles after each of its grants,
as the specification counts it as ready, because a queue that reports no
backlog there would otherwise lose its remaining credit.

The 40 cycles hold one whole tenant round after the first offers in cycle 3.
In a round each tenant takes a turn of one quantum (512 bytes), which for
tenant 1 is at most four grants of queue 2, five cycles apart, and for tenant
0 at most four grants that alternate between queues 0 and 1. ``sched_share``
passes in 42 s (``make formal.sched__sched_share``, 31 s in abc) and
``sched`` in 14 s (``make formal.sched__sched``) at a load average of about 8
on 8 cores.

The scheduler's unit testbench checks the case at 64 queues in
``sched_q64_fair_gap`` and ``sched_q64_fair8_gap``: the fairness layouts of
``fair`` and ``fair8``, with the backlog of every 16-byte queue low from its
grant until its next offer three cycles later. The worst tenant and queue
errors are 3.56 % and 3.76 % in ``fair_gap`` and 2.54 % and 3.41 % in
``fair8_gap``.

The hold runs of the scheduler's unit testbench (``sched_q64_hold``,
``sched_q8p1_hold``) check that a bottleneck pool is handed out in the
round order. Four tenants of weight 1 with two queues each share three
landing slots per pipe, and every queue has its own key slot, so the pin
request names the candidate. A candidate whose commit is refused only by the
room of its pipe, with its offer, caps and pin good, holds that pipe, and
the next grant on the pipe must be its own. The hold ends when its offer
goes, its queue is discarded, its tenant is cleared or over a cap, it is
granted on the other pipe, or another queue of its tenant is granted, which
may spend the credit it was picked with. ``hold_abort`` adds queue discards
(each queue starts one in 0.4 % of the cycles, 1 to 40 cycles long) and
tenant clears (in 0.4 % of the cycles, among the four tenants), and fails
unless a discard or a clear ends at least one hold. Every hold run also
fails when a pipe has room and a queue that could take it (an offer, its
caps, out of its offer hazard and not behind another queue's hold) goes
ungranted for longer than the service bound the testbench computes. The
binding check of every run lets a queue free to take either pipe avoid a
pipe that a refused queue may hold. The refused queue is known there only by
its key slot and tenant, so every queue offering that key counts. The hold
runs fail on the present scheduler (known issues).

The express runs (``sched_q64_express_w32`` and ``sched_q64_express_debt``)
give 16 tenants three saturated queues of 1 KiB jobs each and put one more
queue in tenant 0 that posts a one-chunk job 100 to 200 cycles (64-byte
chunks, every weight 32) or 150 to 300 cycles (256-byte chunks, every weight
16) after its last grant, once its chunk has retired. A tenant round then
holds many of its jobs. Every job must be granted in the express class with
at most six grants to other queues ahead of it, the three in flight and
three for the cycles in which one of its siblings is being committed. The
check applies whenever the rule leaves the budget open, that is, when
16,640 bytes or more of normal grants lie between the grant of the job
before the last one and the new job, and at least 90% of the jobs must
qualify. The debt run must also find tenant 0 at or below -256 at 50 of its
doorbells or more. In ``sched_q64_express_w32_s1`` all 639 jobs were
checked and in ``sched_q64_express_debt_s1`` all 428, 184 of them with tenant
0 at or below -256, and at most four grants passed a job in either.

The light express run (``sched_q64_express_light``) gives eight tenants at
weight 1 three queues each that post a one-chunk job of 64 bytes 40 to 80
cycles after their last grant, and eight tenants at weight 8 two saturated
queues each. The light tenants ask for express jobs at several times their
share, and the run fails when one of them gets more than its weighted share
of the measured bytes plus 5% or a heavy tenant less than its share minus 5%.
In ``sched_q64_express_light_s1`` every tenant was within 0.1% of its share.
On the scheduler that raised a tenant's debt to ``-(512 * W + 256)`` instead
of charging it, the light tenants got 1.177 times their share and the heavy
ones 0.978 times.

The small cap runs (``sched_q64_small_cap``, ``sched_q8p1_small_cap`` and
``sched_q4p1_small_cap``) use the layout of the service runs and give tenant
0 a CAP_BUF_BYTES of 1 and, where there are four tenants, tenant 1 one of 2 to
511 bytes, less than the two slots of a grant. The reference model lets a
tenant that holds no slot take one grant under any cap, so the service bound
applies to a capped tenant whenever it holds nothing, and each capped tenant
must get at least one grant per 600 cycles.

The service properties of ``sched`` and ``sched_bound`` are the wait bound
of the interface specification (Scheduling) for queue 0, with its terms
computed in the harness from its parameters: the gap ``E`` between two grants
while queue 0 waits, the grants ``G`` to other queues and the wait ``T``. The
harness names the readiness stage and the pick latency (``READY_STAGE`` and
``PICK_LATENCY``), which enter ``D``. Queue 0 waits while it offers a chunk,
has a landing slot and a read tag and is outside the two cycles after its own
grant, and its pins are always acknowledged. 60 cycles hold at most about 24
grants to queues 1 and 2 and no wait near ``T``, so ``sched`` checks ``E`` in
full but ``G`` and ``T`` only as far as its depth reaches, and only
``sched_bound`` could show them. abc pdr has not decided them within its
limit of 10 minutes. ``sched`` took 283 s in abc (432 s wall time) at a load
average of about 45 on 8 cores.

The harness bound of 36 cycles used before was not derived. abc bmc3 found a
wait of 37 cycles that ended 46 cycles after reset, and the trace, read by
replaying the bmc witness in Yosys, showed the fault of design review row F1.
Queue 1 took six express picks in one tenant round, four of them refused by
the cache, where the budget allows three, and each took the commit slot ahead
of queue 0. With the fix no wait over 36 cycles was found within 52 cycles of
reset. With the derived bound, the first run of ``sched`` found 18 cycles
without any grant while queue 0 waited. Queues 1 and 2 were refused in turn
every four cycles with a pin retry period of two cycles, while tenant 0 was
in express debt and had spent its turn, and the holds of both levels counted
only the cycles between the refusals. The gap term ``E`` then had no term for
refusals. It now counts them, which needs a retry period longer than the
refusals it can hold, so the harness takes the design's period of
``2 * NUM_QUEUES`` cycles.

The order harness accepts ECB, CBC and CTR chunks and chunks of a mode the
unit rejects, lands them in any order, and models the pipe as a 34-cycle delay
of the slot tags followed by the unit's exit register. The proof does not
close, so it is listed in ``dv/known_issues.txt``. The harness invariants
relate the chunk lists, the dispatcher's head of each queue, the issues on
their way to the pipe, the slots in the pipe, the unit's exit register and
the output slots. They also hold the modes of chunk records and slots to
those the harness offers, keep the tweak front end and engines idle, bound
every block count by one chunk's blocks so that no sum of counts wraps, and
state how far the end of a queue's head must have travelled before the
dispatcher loads, claims for and issues the next chunk. Each of these closed
a counterexample of the induction step at depth 1. One of them failed
``a_lemma_queue`` from a state in which the chunk list's register copy of its
second entry (``second_r`` of ``vb_mode_chunks``, which keeps the head load to
one table read) pointed outside the landing slots, so the pop of queue 1
loaded head 35. A lemma ties ``second_r`` and ``single_r`` to the list, after
which the step stayed undecided within 10 minutes. On the present tree the
step fails again on ``a_lemma_queue``, after 58 s of solver time (253 s with
the model build, ``make formal.order__order``). The part that fails is the
sixth of queue 0, which applies while the dispatcher's head chunk of the queue
is loaded and has ended at the pipe input. In the first state of the step
queue 0 is loaded and claimed and the chunk list pops queue 1, and in the
second state both queues are loaded. Whether the first state is reachable
has not been worked out, so the failure shows either a missing invariant or a
fault, and the proof stays listed in ``dv/known_issues.txt``. The trace is
written to ``engine_0/trace_induct.vcd`` in the proof's build folder. The
harness counts the jobs handed over whole per queue, and ``c_two_jobs``
covers two of them for every queue. Every invariant also runs as a concurrent
assertion in the harness's simulation (``make test-order``), which passes.
Even once it closes, the proof leaves out the following:

* GCM and XTS chunks, because the harness does not model their AAD and
  payload sections, tag blocks and tweaks, and the tweak key port and the
  GHASH key input are tied off.
* Block data. The RAM macros of the unit are removed, so their read data is
  free, and only the slot tags are followed through the pipe.
* Queue discard (abort and tenant reset), refused cache entries and inline
  chunks, which are tied low.
* More than 2 queues, 4 landing slots, 4 output slots, 2 cache entries and
  chunks of 63 bytes.

The bounded order proof uses a second harness, ``fv_order_jobs``, which
offers whole jobs of every mode and reads only the ports of ``vb_mode``, so
it holds for any issue order the dispatcher may choose. When a queue starts a
job, its mode, direction, payload length, GCM additional data and tag length,
XTS data unit size and cache entry come from free inputs that pass the
descriptor checks, with payloads of 1 to 48 bytes (a multiple of 16 for ECB
and CBC, at least 16 for XTS), up to 32 bytes of additional data and tags of
4 to 16 bytes. Every section of a job (additional data, payload, and the
expected tag of a GCM decryption) is one chunk. The harness lands chunks in
any order, with or without a read error, and lets the output slots, cache
entries, tweak key reads and pipe slot caps hold the unit back in any cycle.
From the job it works out how many blocks each chunk writes:

* every full payload block,
* a final partial block for CTR, XTS and GCM decryption (with XTS stealing
  the stolen block writes nothing and the final partial block takes its
  place, followed by the stolen head),
* for a GCM encryption the tag, beside the partial block and in a second
  block where the two do not fit in one,
* nothing for additional data, an expected tag, or any chunk from a read
  error in its job onwards.

The first pipe slot of a chunk binds the output slot it carries to the oldest
chunk of its queue that has not ended at the pipe input.

==============================  ==============================================
Assertion                       Check
==============================  ==============================================
``a_jobs_pipe_order``           every pipe slot belongs to the oldest open
                                chunk of its queue, which has landed, carries
                                the chunk's job, key slot and cache entry,
                                keeps the output slot of the chunk's first
                                slot, and is discarded only after a read
                                error in its job
``a_jobs_land_free_after_end``  a landing slot is released, for the chunk's
                                tenant, only once the chunk's end marker has
                                entered the pipe
``a_jobs_write_order``          a write goes to the next block of a bound
                                output slot, within the chunk's block count,
                                and only once every chunk of the queue bound
                                before it has written all its blocks
``a_jobs_done_once``            a hand-over is of a slot whose chunk has left
                                the pipe and written all its blocks, carries
                                the chunk's queue, job and last flag, and is
                                the next hand-over of its queue
``a_jobs_unpin_at_end``         a cache entry is unpinned exactly when a
                                chunk's end leaves the unit's exit stage, with
                                the chunk's entry
==============================  ==============================================

The proof models the pipe as a delay of the slot tags. Its block output is
zero, and its side word brings back only the GCM job record of a J0 slot,
which the harness takes from its own record of the job, because the tag
writes depend on it. The proof script cuts the GHASH tag and check result and
the blocks of the tweak engines to free values and removes the RAM macros.
The proof builds the design with ``VB_PROOF_ROUNDS=4``, which sets ``ROUNDS``
in ``vb_pkg`` and with it ``SM4_PIPE_LATENCY`` (6 cycles instead of 34), the
dispatcher's feedback wait and wheel, and the run time of the tweak engines.
The property depends on the pipe returning every slot after a fixed delay,
not on the round function or on the length of the delay. The abstraction
leaves out the block data, the timing of the 34-cycle pipe and 34-step tweak
engines, and the values of tags and tweaks. The harness's simulation
(``order_jobs`` in ``make test-order``) runs the same checks as concurrent
assertions at 32 rounds with random inputs.

``make formal.order__order_jobs`` passes at 20 steps from reset, the first
two of them in reset, in 685 s wall time and 150 s of process time as
SymbiYosys counts it, at a load average of about 33 on 8 cores. The cover run
(``make formal.order__order_jobs_cover``, 172 s wall time) finds the first
hand-over at step 22, a whole job of each queue at step 23 and two whole jobs
of each queue at step 29. So in the 20 steps of ``order_jobs`` only the pipe
input, landing release and unpin checks can fire. ``order_jobs_output``
asserts the write and hand-over checks without the pipe input checks, which
are the hard part of the bounded run, and passes at 23 steps, which hold the
first hand-over (``make formal.order__order_jobs_output``, 242 s wall time and
30 s of process time). Neither run reaches two whole jobs per queue, and no
cover run has yet shown two jobs per queue with a GCM tag block and an XTS
steal among them, which the harness's simulation requires. In trial runs
every further step took about twice as long as the one before, from the
cycles in which the first chunks reach the pipe, with yices, bitwuzla,
boolector and abc bmc3 alike, with the stalls tied off, and with chunks
accepted back to back and landed in order, and abc pdr did not decide the
checks. The proof also leaves out the following:

* Payloads over 48 bytes, sections of more than one chunk (the carry between
  the chunks of a section, which ``order`` models for ECB, CBC and CTR),
  XTS data units that end inside a job, and jobs without a payload.
* Queue discard (abort and tenant reset), refused cache entries, refused
  tweak key reads and inline chunks, which are tied low.
* More than 2 queues, 4 landing slots, 4 output slots and 2 cache entries.

The ownership and order harnesses also build under Verilator with random
inputs, where the same checks and invariants are concurrent assertions
(``make test-ownership`` and ``make test-order``, also part of ``make
test``).

The top-level builds read ``dv/sva/sva.f``, which binds three checkers
written after the proofs' properties into the design. They are concurrent
assertions and run in every top-level test.

============================  ============  ===========================================
Checker                       Bound into    Assertions
============================  ============  ===========================================
``vb_mode_order_sva``         ``vb_mode``   every pipe slot belongs to the oldest open
                                            chunk of its queue or inline stream and
                                            keeps the chunk's output slot, the data
                                            blocks of ECB, CBC and CTR chunks enter in
                                            order, writes fill an output slot in block
                                            order while its chunk is open, and every
                                            chunk is handed over once, after its end
                                            and in end order within its stream
``vb_sched_service_sva``      ``vb_sched``  while a queue stays eligible, a grant comes
                                            at least every ``E`` cycles, other clients
                                            get at most ``G`` grants and the queue is
                                            granted within ``T`` cycles, with the terms
                                            of the interface specification
``vb_keystore_ref_sva``       ``vb_top``    no key slot is written while a job in the
                                            descriptor engine's table holds it or in
                                            the cycle of its admission and the one
                                            after, and an accepted admission never
                                            follows a write of its slot by one cycle
============================  ============  ===========================================

The order checker follows every mode, but numbers data blocks only for
ECB, CBC and CTR, as ``order`` does, because GCM and XTS chunks add J0, tag
and stolen blocks. The block counts of GCM and XTS chunks are checked by the
``fv_order_jobs`` harness, in its simulation and its bounded proofs. The service checker counts the cycles in which the
scheduler's own eligibility holds (offer, backlog, room, caps, no pin retry
and outside the hazard window after a grant). It works out the terms for
every queue from the weights and tenants of the configuration inputs, with
the inline port as one more client, and takes ``L`` as the smallest charge
granted since reset. At the top level's sizes the terms are large, so the
check finds starvation rather than a tight wait, and the scheduler's unit
testbench (``sched_*_service`` runs) checks a bound of its own worked out
from the weights and quanta with every pin acknowledged. The key store
checker takes the job table of the descriptor engine as the reference and
does not follow tweak requests, which the key store proof covers. The scheduler invariants of ``sched_safety`` and the key read
property run in the top-level builds as the units' own assertions
(``a_grant_offer_valid``, ``a_pin_commit_grant`` and the credit range checks
of ``vb_sched_credit``, and ``a_read_owned`` of ``vb_keystore``), and the
ownership of inline parts as ``a_pin_latched``, ``a_pin_as_offered`` and
``a_chunk_latched`` of ``vb_inline``.

The top-level testbench also binds ``tb_land_sva`` (``dv/tb``) into every
``vb_mode``. It keeps one bit per landing slot, set when the slot is reported
landed on ``i_land_valid`` and cleared by its release on
``o_land_free_valid``, and fails when a slot is reported landed again before
its release or in the cycle of its release. Landed parts of inline sectors
use the same ports on pipe 0 and are checked the same way. A zero-length
chunk is never reported, so the checker does not require a report before a
release, and a chunk whose landing never comes is found by the completion
polls instead. It runs in every top-level test.

Assertions across a reset
-------------------------

A reset of one cycle is legal, so no assertion compares a value sampled
before a reset with one sampled after it. Every concurrent assertion of
behaviour out of reset is disabled while ``i_rst_n`` is low, and the disable
also ends an attempt of a
``|=>`` or ``##n`` property that spans a reset cycle, so a check that starts
before the reset and ends after it is dropped. A check that reads an earlier
cycle's value in its first cycle (``$past``, ``$stable``, ``$changed``, or a
register of the assertion section that copies a signal without a reset) runs
only once the reset has been high for as many cycles as it looks back. Each
module with such a check counts the cycles since the reset in an instance of
``vb_up_cycles``, saturating at the deepest look-back of the module, and the check requires the
count to reach its own depth. The counter is instantiated only in the
assertion section and is absent from the synthesized design. Outside those
first cycles after a reset the checks are unchanged. The checks that look
back from an output valid of a pipeline to its input (``a_no_spurious_output`` of
``vb_sm4_pipe``, ``a_tag_expected`` and ``a_lane_not_in_flight`` of
``vb_ghash`` and ``a_product_expected`` of ``vb_ghash_mul``) need no count,
because the reset clears every valid of the pipeline, so the output valid
stays low for the whole look-back after a reset. The ``reset`` case of the descriptor
fetch testbench and the reset runs of the scheduler's unit testbench
(``sched_q64_reset``, ``sched_q8p1_reset`` and ``sched_q4p1_reset``) reset the
design for one cycle in mid-traffic. The scheduler runs take the random
traffic of the legal runs with three landing slots and four read tags per
pipe and reset every 1,000 to 4,000 cycles, after which the testbench's model,
free lists and release events start over and every queue starts a new job.

Gate-level checks
-----------------

The synthesized netlist of the small whole build passes one top-level program
and is checked for known control outputs after reset from X and from random
starts. The checks and their results are described with the synthesis in
``doc/implementation.rst``.

Known issues
------------

``dv/known_issues.txt`` lists the tests and proofs that may fail, one a line,
each with the failure it may have. A line gives the test's name without its
seed suffix, or ``formal:<folder>/<name>`` for a proof, then the status of the
failing run and a regular expression, each in double quotes, and then the
reason::

   tb_measure_fair "FAIL no pass line" "^ERROR cycle \d+: fairness fair_1_2_4_8: a tenant left its share by more than 5%$" the weight-1 tenant ...

A test's status is the one its ``.result`` file records.

=====================  ==============================================================
Status                 Run
=====================  ==============================================================
``PASS``               ended with ``TEST PASSED`` and an exit code of 0
``FAIL no pass line``  ended with an exit code of 0 and without ``TEST PASSED``
``FAIL exit N``        ended with the exit code N, as after ``$fatal``, a stop after
                       ``$error`` or a crash
``FAIL watchdog``      printed a watchdog line
``FAIL timeout``       was stopped after ``TEST_TIMEOUT`` seconds
``FAIL build``         its build failed
``FAIL not run``       left no result
=====================  ==============================================================

The failure lines of a test's log are the testbench's ``ERROR`` lines and
every line of the simulator with ``%Error`` or ``%Fatal``, apart from the
simulator's ``Verilog $stop`` line after an earlier failure line. A listed test
is reported as KNOWN only when its status is exactly the listed one, its log
has a failure line and every failure line matches the expression. Any other
failure of a listed test, such as a data mismatch, a failed assertion, the
watchdog, the time limit, a crash or a missing result, fails ``make test``,
``make sweep`` and ``make coverage`` as it does for a test that is not listed.
A proof's status is the first word of its SymbiYosys status file, or
``no status`` when the proof was stopped before it wrote one, and a listed
proof is reported as KNOWN only when its status is the listed one and a line
of its log matches the expression. A missed cover point is listed as
``cover:<point>`` and a surviving mutant as ``mutant:<row>``, each with its
reason alone. A line in any other form stops the report, and the target
fails.

Tests outside CI
----------------

``make sweep`` runs the tests below in the build folder of ``make test`` and
reports them in the same way. ``make test`` and ``make coverage``, and so CI,
leave them out to keep the CI run within its time budget. Apart from
``tb_stress_mix`` and ``tb_stress_bursts``, every case among them keeps its
first seed in ``make test``, and ``tb_stress_events_s1`` keeps random traffic
of every mode with mid-run events there.

* ``tb_stress_mix_s1`` and ``tb_stress_bursts_s1`` are the two longest runs
  of the suite. In a full ``.ci/run`` of 41 minutes on an idle 8-core machine
  they took 441 s and 334 s, and the first of them after the 249 s build of
  ``tb_default`` was the longest chain of ``make coverage``.
* ``tb_stress_events_s2`` is the second seed of a stress case whose first
  seed took 208 s in the same run.
* ``tb_smoke_regs_s2``, ``tb_reset_traffic_s2``, ``tb_smoke_s2``,
  ``tb_ecb_one_s2``, ``tb_basic_modes_s2``, ``tb_gcm_s2``,
  ``tb_first_access_s2``, ``tb_abort_s2``, ``tb_treset_s2``,
  ``tb_key_free_s2``, ``tb_treset_stress_s2``, ``tb_treset_early_s2``,
  ``tb_abort_stress_s2``, ``tb_key_free_min_s2``, ``tb_tweak_window_s2``,
  ``tb_queue_disable_s2``, ``tb_queue_error_disable_s2``,
  ``tb_reset_first_s2``, ``tb_treset_stages_s2``, ``tb_inline_basic_s2``,
  ``tb_inline_errors_s2`` and ``tb_inline_reset_s2`` are second seeds, which change only the random draws
  of the program, the testbench and its memory.
* ``tb_key_stale_tweak_s2`` and ``tb_key_stale_tweak_s3`` are further seeds,
  which move the drop of the jobs against their tweak key reads.
* The isolation cases (``tb_measure_isolation_ecb``, ``_cbc``, ``_gcm``,
  ``_gcm_xts``, ``_gcm_gcm`` and ``_gcm_cbc``) run at seeds 1 to 8 to show the
  spread of the idle job's latency. ``make test`` runs each at the two seeds
  below, and ``make sweep`` runs these again with the others.

=================================  ==============
Isolation case                     Seeds in CI
=================================  ==============
``tb_measure_isolation_ecb``       1 and 4
``tb_measure_isolation_cbc``       1 and 2
``tb_measure_isolation_gcm``       1 and 4
``tb_measure_isolation_gcm_xts``   1 and 4
``tb_measure_isolation_gcm_gcm``   1 and 6
``tb_measure_isolation_gcm_cbc``   1 and 2
=================================  ==============

* The weighted gap tests (``tb_measure_isolation_gap_1k_w100_weight8`` and
  ``_weight32``) run at seeds 3 to 6, beside seeds 1 and 2 in ``make test``.
* The ``fair_full`` tests (``tb_measure_fair_full_one_queue``, ``_min`` and
  ``tb_measure_fair_full_two_queues``) run at seeds 2 to 8, beside seed 1 in
  ``make test``. Every seed misses the 5% target, and the figures of seeds 1
  to 8 are under Further isolation scenarios.

Coverage measurement
--------------------

``make coverage`` runs ``make test`` in its own build folder
(``build/coverage``) with every test built with Verilator's line and user
coverage (``--coverage-line --coverage-user``), runs each test with its data
file in the results folder and merges all data files with
``verilator_coverage``. It fails on a failing test as ``make test`` does, so CI
runs the tests once, in this build.

Test builds and schedule
~~~~~~~~~~~~~~~~~~~~~~~~

Each configuration of ``tb_top`` and each unit build is built once per run,
and every test of it is a run of that binary with its own plusargs. A build is
verilated without Verilator's ``--build``, and its C++ is compiled by a make
below the test run, so the compilers of all builds and the simulations share
the ``JOBS`` slots. A unit model is compiled as ``OUTPUT_GROUPS`` files (4) and
a top-level model as ``TB_OUTPUT_GROUPS`` files (8), because one file of the
whole model compiles for longer than any test runs. Verilator 5.052 does not
group the top-level model at all when asked for 16 files, and each of its
about 170 files is then compiled alone. The Verilator runtime
(``verilated*.o``) is compiled once per run in ``sim/verilated_runtime`` and
copied into every build whose model sets the same ``VM_`` flags, which saves
about 14 s of CPU per build (the runtime model compiles in 14 s).
``VM_PARALLEL_BUILDS`` is left out of the comparison, because it only says
whether the model's own files are compiled one by one, and a runtime compiled
for a model that sets it is the same.

Verilator splits every generated function past 1,000 statements
(``--output-split-cfuncs``, ``SPLIT_CFUNCS``), because the compiler takes far
longer on a few very large functions than on many small ones. Both builds
below were made with ``make test-results COVERAGE=1`` on a loaded machine,
and the times are CPU seconds of verilating, compiling and running.

======================================  ===========  ===========  ================
Build                                   Build        Runs         Runs measured
======================================  ===========  ===========  ================
``desc_smoke_256``, not split           457 s        12.4 s       2 seeds
``desc_smoke_256``, split               142 s        12.7 s       2 seeds
``desc_smoke_256``, not split, ``-O1``  150 s        14.5 s       2 seeds
``tb_min``, not split                   417 s        34.8 s       4 programs
``tb_min``, split                       205 s        38.5 s       4 programs
======================================  ===========  ===========  ================

The runs of ``tb_min`` were not made at the same time as each other, so part
of their difference is the load of the machine.

The optimisation level of the model's fast path was compared with the
binaries of one level run side by side with those of the others, which
removes most of the load from the comparison. The builds were made with
``COVERAGE=1`` on a machine loaded by other work. The compile column is the
CPU time of the C++ compile alone, without verilating.

==============================  ===========  ==========================================
Build and fast path             Compile      Runs (CPU seconds)
==============================  ===========  ==========================================
``csr_q64``, ``-Os``            133 s        ``csr_q64_s1`` three times: 8.3 to 9.4 s
``csr_q64``, ``-O1``            114 s        5.3 to 7.4 s
``csr_q64``, ``-O0``            62 s         23.6 to 26.2 s
``tb_min``, ``-Os``             263 s        its nine programs: 47.9 s
``tb_min``, ``-O1``             167 s        40.3 s
==============================  ===========  ==========================================

The ``csr_q64`` build at ``-O1`` had its slow path at ``-O1`` as well, and the
others keep Verilator's unoptimised slow path. ``-O1`` compiles faster than
``-Os`` and its runs were about 15 to 35 % faster in these side-by-side runs
(the 21 runs of ``sched_q64``, not run side by side, took 293 s at ``-O1`` and
255 s at ``-Os`` on the loaded machine), and ``-O0`` halves the compile but
makes the runs three or more times slower. A build is therefore compiled at
``-O0`` (``TEST_CXX_OPT``) unless its compile and runs together were measured
to take less CPU at an optimised level, and then at ``-O1``
(``TEST_CXX_OPT_LONG``). The builds at ``-O1``
are named in ``LONG_RUN_BUILDS`` in the Makefile: the three top-level builds,
``sched_q64`` (its 21 runs took 255 s of CPU at ``-Os`` against a compile of
80 s), ``order_q4`` (9 s against 50 s) and ``ownership_e16`` (17 s against
95 s). The other scheduler and harness builds and the three SM4 pipe builds
are in the list because their runs slowed far more than three times at
``-O0``: in a ``COVERAGE=1`` run at ``-O0`` the three runs of ``sm4_pipe2``
took 218 s of CPU against a compile of 72 s, the two of ``order_q4_wide`` 83 s
against 8 s at ``-Os``, the five of ``sched_q8p1`` 46 s against 4 s and the
three of ``ownership_e4`` 49 s against 7 s. The same run kept ``csr_q64``,
``desc_smoke``, ``desc_smoke_256`` and ``mode`` ahead at ``-O0``, with build
and runs together at 104 s, 91 s, 90 s and 108 s of CPU against 160 s, 149 s,
219 s and 119 s at ``-Os``. The two DMA builds are in the list as well, because only their smoke
runs were timed and the others must stay inside the DMA testbench's own
limit of 600 s. A new build starts at ``-O0``, and its run times in the
report of ``make test`` show when it belongs in the list. The copies of
``make mutants`` compile every model at ``-O0`` (``MUTANT_CXX_OPT``), because
each of them builds its test for one short run.

Every build and run writes its wall, user and system seconds to a ``.time``
file beside its log. The report of ``make test`` ends with the CPU minutes of
the builds and runs, the longest chain of one build and one of its runs, which
bounds the wall time of the target on any number of cores, and the longest
runs and builds. The next ``make test`` or ``make coverage`` in the same folder
starts the tests in the order of that chain, longest first. Tests without a
time, as in a fresh folder, start first, the top-level measurements ahead of
the other top-level tests and those ahead of the units. Each build is named
to make just ahead of its first test. Make waits for a free slot at the first
target of the list that it can start and only then scans on, so with every
build free to start, no run started before the last build had. Each build
therefore waits for the build three places before it in the list
(``BUILDS_AHEAD``), so at most three builds run at once, and a slot that no
build may take goes to the first waiting run. With ``BUILDS_AHEAD=1`` and two
slots, each of seven ``common`` builds had its runs pass before the next build
ended. The two DMA builds have rules of their own in ``dv/unit/dma/test.mk`` and
write their times to ``sim/dma_pipes1`` and ``sim/dma_pipes2``, where the
report counts them with the others. The coverage points make the generated
C++ of a top-level build about 30 % larger (38 MB against 29 MB for the min
build). ``make coverage-report`` merges and reports the data of
the last run again. The build folder then holds the merged data
(``coverage/merged.dat``), an lcov file (``coverage.info``), the sources
annotated with their counts (``annotated/``), the summary (``summary.txt``)
and every missed line and branch arm (``uncovered.txt``).

The report reads the merged data file and counts:

* lines, every RTL line inside a statement block that Verilator counts, and a
  line is hit when any block over it ran in any test. Case items count as
  lines. Continuous assignments and declarations carry no count.
* branch arms, both arms of every ``if`` and every conditional operator in a
  procedural block.
* cover points, every bin of the testbench's covergroups and every ``cover
  property`` of the RTL. Illegal bins must stay at zero.

Lines and branch arms are summed per folder of ``rtl/``. Code that no test
build elaborates, such as a generate branch for a parameter value that no test
uses, has no coverage point and is not counted. The target passes when lines
and branch arms each reach 90 %, every bin is hit, no illegal bin is hit and
every test wrote its data file. New tests and units are picked up from the
test list and the ``rtl/`` folders, so the target needs no change for them.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` lists the code that never runs in a shipped
build, one rule per line with its reason. Two rules cover every
```ifndef SYNTHESIS`` block, which holds assertions and the registers only the
assertions read, and every ```ifdef VB_RAM_RANDOM_INIT`` block, which fills a
RAM with random data at time zero, in every file under ``rtl/``. The report
finds the blocks itself, so they need no update when lines move or units are
added. A line can also name one file and a line range, which must start on a
conditional directive and end on its ```endif``, and the report fails when an
edit has moved it. The behavioral views of the RAM macros and the clock gate
are counted.

Results
~~~~~~~

In the CI run ``make coverage`` ran all 280 tests and hit 99.8% of the RTL's
lines and 99.7% of its branch arms, against 90% each, and all 176 cover points.
``uncovered.txt`` lists every missed line and branch arm.

The ``stray_*`` cases, whose R and B beats have an ID with nothing
outstanding, are not part of that run. Some behaviour cannot be produced by
the testbench. A read is at most 8 beats (256 bytes), so the burst covergroup
has a bin of 9 or more beats for writes only. Because Verilator ignores ``binsof``, read and write burst
lengths are counted in two coverpoints instead of a cross of length and
direction.

``queue_errors`` and ``queue_completions`` cover descriptor read and
completion write errors with their recovery, error log overflow, interrupt
coalescing by count and timer, a full completion ring and the phase after a
wrap. ``ring_pages`` covers descriptor fetches that meet a 4 KiB page inside
a ring of 128 or 256 entries.
