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
======================  ==============================================================

``tb_vb_mode_tweak.sv`` checks ``vb_mode_tweak`` alone (runs ``mode_tweak``)
against unit tweaks of the model, with unit numbers next to the carries, a
landing slot reused right after the seed was read and chunks that are not
first written in between.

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
                                    decrypt, bit 1 4 KiB sector)
``wait N``                          N idle cycles (decimal)
``reset N``                         holds i_rst_n low for N cycles (decimal)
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
=====================  ==================================================================

Programs come from three places. Hand-written programs in ``dv/tests/cases``
(``smoke_regs*.prog``, ``queue_errors.prog`` and ``queue_completions.prog``)
check registers, the key port, interrupts, the error log and completion
entries of zero-length jobs against values read from the interface
specification and need no model.
``dv/tb/programs.py`` writes programs whose payloads come from SM4 of the
cryptography package (``reset_traffic``, ``reset_traffic_min`` and
``measure``). The case files are turned into programs by the reference model's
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
sink takes beats with TREADY low in 30 % of the cycles.

Memory
~~~~~~

The memory is a sparse byte array in which unwritten bytes read as zero. Until
the program says otherwise it answers after 4 to 16 cycles, with no stalls and
no interleaving.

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
``o_in_tready`` and ``o_out_tvalid`` must stay low while the inline port is
not built.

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

Results of these tests at seed 1:

=============================  ============================================================  ======
Test                           Figure                                                        Met
=============================  ============================================================  ======
tb_measure_fair_s1             19,391 windows, lowest and highest deviation: weight 1         no
                               -86.5% and -40.8%, weight 2 +0.3% and +15.7%, weight 4
                               -0.4% and +13.5%, weight 8 +0.2% and +7.1%
tb_measure_latency_idle_s1     ECB 913 cycles, CTR 915 cycles                                (none)
tb_measure_isolation_ecb_s1    ECB 1,202 cycles, CTR 1,228 cycles                            yes
tb_measure_isolation_cbc_s1    ECB 942 cycles, CTR 1,021 cycles                              yes
tb_measure_isolation_gcm_s1    1,266 cycles                                                  yes
tb_measure_treset_s1           448 cycles, other tenants' output unchanged                   yes
tb_measure_xts16_s1            128.7 Gb/s (138,930 cycles for 4 MiB)                         yes
=============================  ============================================================  ======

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

Mutants
-------

``dv/mutants.tsv`` is a table of deliberate test bugs. Each row is a one-line
fault in a synthesized line of the RTL, given as the line's old and new text,
with the test target that must catch it. ``scripts/mutants.py draw`` picks the
lines once with ``shuf`` from every line of the named units that a fault can be
placed on, so that half of the table falls on control lines (a condition, a
state, a valid, ready or count). Later draws only add rows. A row leaves the
table only if it no longer builds or its line is gone.

``make mutants`` copies the tree for each row, applies the fault to the copy
and runs the row's target there. The fault is killed when a test that passes on
the unchanged tree fails, by a check, a design assertion or the testbench's
cycle watchdog. A build error or a wall-clock time-out is not a kill, and a
test listed in ``dv/known_issues.txt`` is not counted. A fault that survives
its target is run through its proofs in ``dv/mutants``, and the target fails
on any row that is neither killed nor proved equivalent. A row can also be
waived by a ``mutant:<row>`` line with its reason in ``dv/known_issues.txt``,
and no row is. ``make mutants-prove`` runs the proofs alone.

Two kinds of proof are used. An eqy configuration (``.eqy``) compares the
netlist of the copy with that of the tree, partition by partition, from any
pair of matching states. A SymbiYosys miter (``.sby``) holds the tree's module
and the mutated one side by side, starts both from the same power-up contents,
resets them at the first edge and proves that their outputs never differ. The
miter is used where the fault does change behaviour from states that reset
never reaches, which eqy cannot rule out.

=====  ============================  ==============================  ==============================
Row    Line                          Fault                           Outcome
=====  ============================  ==============================  ==============================
M001   vb_sm4_pipe.sv:62             reset condition inverted        killed, test-sm4
M002   vb_sm4_iter.sv:46             step compare inverted           killed, test-sm4
M003   vb_keycache.sv:248            victim check AND to OR          killed, test-sm4
M004   vb_keycache.sv:285            unpin match AND to OR           killed, test-sm4
M005   vb_keycache.sv:319            fill flag cleared to set        killed, test-sm4
M006   vb_keystore.sv:377            drain count step 1 to 0         equivalent, ``M006.sby``
M007   vb_keystore.sv:463            admission check AND to OR       killed, test-keystore
M008   vb_keystore.sv:345            inline busy term dropped        killed, test-keystore
M009   vb_csr_log.sv:44              reset condition inverted        killed, test-csr
M010   vb_csr_queue.sv:152           timer stop to start             killed, test-csr
M011   vb_err.sv:196                 log valid OR to AND             killed, test-csr
M012   vb_dma_free_list.sv:102       push count plus to minus        killed, test-dma
M013   vb_dma_records.sv:89          oldest term dropped             not run yet, test-dma
M014   vb_dma_ram_fifo.sv:68         in-flight test inverted         killed, test-dma
M015   vb_dma_free_list.sv:77        base offset plus to minus       equivalent, ``M015.eqy``
M016   vb_dma_wr_ctrl.sv:354         response hit AND to OR          killed, test-dma
M017   vb_mode_post.sv:117           write valid cleared to set      killed, test-mode
M018   vb_mode.sv:337                tenant compare == to !=         killed, test-mode
M020   vb_mode.sv:344                busy OR to AND                  killed, test-mode
M021   vb_mode_dispatch.sv:319       slot merge OR to AND            killed, test-mode
M022   vb_desc_jobs.sv:251           release test inverted           killed, test-desc
M023   vb_desc.sv:249                discard settle test inverted    killed, test-desc
M024   vb_sched_credit.sv:116        ample flag on clear 0 to 1      killed, test-sched
M025   vb_desc_admit.sv:62           GCM compare == to !=            killed, test-desc
M026   vb_desc_fetch.sv:190          normal claim term dropped       killed, test-desc
M027   vb_desc_fetch.sv:126          no-cap compare == to !=         killed, test-desc
M028   vb_desc_ctrl_rd.sv:264        retire compare != to ==         killed, test-desc
M029   vb_desc_store.sv:51           free half inversion dropped     killed, test-desc
M030   vb_desc_jobs.sv:184           push select reset 0 to 1        killed, test-desc
M031   vb_mode_dispatch.sv:618       slot count AND to OR            killed, test-mode
=====  ============================  ==============================  ==============================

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

Rows M001 to M021 were run before M022 to M030 were drawn, and M022 to M030
were then run on their own. M013 was drawn again on the record table when the
reorder buffer was replaced, and it has not been run since. M006 and M015 were run again through ``make
mutants``, which ran test-keystore and test-dma and then the proofs. ``make
mutants`` has not been run over the whole table in one go. Each row rebuilds
its target's testbenches in a fresh copy. With ``JOBS=2`` on a machine shared
with other builds, a row of test-desc or test-sched took 12 to 15 minutes, and
M006 and M015 took 4 and 6 minutes with their proofs (``make mutants
IDS=...``). ``make mutants-prove`` ran both proofs in under two minutes.

The GCM and XTS work in the mode unit moved the lines of M017, M018, M020 and
M021 with their text unchanged, and the rows were moved to the new lines. It
rewrote the line of M019, so that row left the table and M031 was drawn in its
place with ``scripts/mutants.py draw --units mode --count 1``. The five rows
were then run with ``make mutants IDS='M017 M018 M020 M021 M031'`` (about four
minutes a row with ``JOBS=3``) and every one was killed by test-mode.

Formal proofs
-------------

The harnesses in ``dv/formal`` drive one unit, or the round-key cache with
the SM4 pipe, from free inputs that keep only the rules of the unit's
interfaces. Each states its property as immediate assertions and asserts the
helper invariants of its proof in the same run, so the invariants are proved
as well. ``make formal`` runs every ``.sby`` file under ``dv/formal`` and fails
unless each one ends in PASS.

======================  ==================================  ==========================  ========================
Proof                   Property                            Size                        Method
======================  ==================================  ==========================  ========================
``keystore``            no key slot is rewritten while a    4 key slots, 2 pipes        abc pdr, unbounded
                        job references it
``ownership_e2``,       no pipe slot pairs one tenant's     2, 4 and 8 cache entries    k-induction, depth 3
``ownership``,          data with another tenant's key
``ownership_e8``        slot
``order``               every block of a chunk enters the   2 queues, 4 landing slots,  k-induction, depth 1,
                        pipe, is written and handed over    4 output slots, 2 cache     undecided
                        exactly once and in order within    entries, chunks up to 63
                        its queue                           bytes
``sched_safety``        grants go only to offering queues,  3 queues in 2 tenants       k-induction, depth 4
                        a pin is committed exactly with
                        its grant, credits and hold
                        counters stay in range
``sched``               queue 0 waits at most 24 cycles     3 queues in 2 tenants       bounded, 80 cycles from
                        while it has an offer, a landing                                reset (abc bmc3)
                        slot and a read tag
======================  ==================================  ==========================  ========================

The scheduler harness puts queues 0 and 1 in tenant 0 and queue 2 in tenant
1, so requests collide at both levels of the round robin. Every weight is
one, chunks are 128 to 256 bytes, the pin retry period and the round hold are
two cycles each, and the round-key cache may refuse the pins of queues 1 and 2
in any cycle. With a bound of 22 cycles the search finds a wait of 23 cycles
that ends 34 cycles after reset, so the stated bound is at most one cycle
above the longest wait. The bound is proved only to the stated depth. As an
unbounded proof, abc pdr did not decide it, and k-induction, which needs a
depth above the bound, had not finished after 25 minutes on a loaded machine.

The order harness accepts ECB, CBC and CTR chunks and chunks of a mode the
unit rejects, lands them in any order, and models the pipe as a 34-cycle delay
of the slot tags followed by the unit's exit register. It offers no GCM or XTS
chunks, because it does not model their sections, tags and tweaks. The proof
removes the RAM macros of the unit, so their read data is free. The harness
invariants relate the chunk lists, the dispatcher's head of each queue, the
issues on their way to the pipe, the slots in the pipe and the output slots.
The proof does not decide yet, and ``make formal`` fails on it. Its
induction step still starts from states that no run from reset reaches, so
the invariant set is incomplete.

The ownership and order harnesses also build under Verilator with random
inputs, where the same checks and invariants are concurrent assertions
(``make test-ownership`` and ``make test-order``, also part of ``make
test``). The scheduler's service bound is checked in simulation by its unit
testbench (``sched_*_service`` runs).
Coverage measurement
--------------------

``make coverage`` rebuilds every test of ``make test`` with Verilator's line
and user coverage (``--coverage-line --coverage-user``), runs it with its data
file in the results folder and merges all data files with
``verilator_coverage``. ``make coverage-report`` merges and reports the data of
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
every test wrote its data file.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` lists the line ranges that never run in a
shipped build, one range per line with its file and reason. They are the
```ifndef SYNTHESIS`` blocks that hold assertions and the registers only the
assertions read, and the ```ifdef VB_RAM_RANDOM_INIT`` blocks that fill RAMs
with random data at time zero. A range must start on the conditional directive
and end on its ```endif``, and the report fails when an edit has moved the
block. The behavioral views of the RAM macros and the clock gate are counted.

Results
~~~~~~~

The figures below were taken with the rules of ``make coverage``, run in parts
on a shared machine, on the tree before the GCM mode was built, and the run did
not reach its end. 132 of the 179 tests had written their data: every
top-level test of the default and min builds (among them the known-issue
cases, whose data counts although they fail), the unit tests of the scheduler,
the mode unit, the GHASH unit and the common modules, and the concurrent twins
of the order and ownership proofs. The unit tests of the register block, the
error controller, the descriptor engine, the data mover, the key store and the
SM4 pipeline, and the one test of the small build, had not run. Their own lines
are in the table through the top-level tests, but lines that only they reach
may be missing or counted as missed. A coverage build of ``vb_top`` took
about 80 minutes there.

==========  ========================  ========================
Unit        Lines hit                 Branch arms hit
==========  ========================  ========================
common      49 of 49 (100.0 %)        86 of 86 (100.0 %)
csr         174 of 178 (97.8 %)       62 of 66 (93.9 %)
desc        448 of 450 (99.6 %)       420 of 422 (99.5 %)
dma         144 of 144 (100.0 %)      164 of 166 (98.8 %)
err         43 of 45 (95.6 %)         22 of 24 (91.7 %)
ghash       51 of 51 (100.0 %)        30 of 30 (100.0 %)
keycache    133 of 133 (100.0 %)      89 of 90 (98.9 %)
keystore    109 of 109 (100.0 %)      63 of 64 (98.4 %)
mode        214 of 214 (100.0 %)      112 of 112 (100.0 %)
sched       175 of 175 (100.0 %)      38 of 38 (100.0 %)
sm4         96 of 96 (100.0 %)        16 of 16 (100.0 %)
total       1,636 of 1,644 (99.5 %)   1,102 of 1,114 (98.9 %)
==========  ========================  ========================

165 of the 181 cover points were hit. The missed bins are the
crosses of mode and length for GCM and XTS jobs and for invalid modes, CBC jobs
of 1 to 15 bytes, the AUTH_FAIL status, reads of 9 or more beats and the cover
property ``c_merge_overflow`` of ``vb_err``. A read is at most 8 beats (256
bytes), so the bin of long reads cannot be hit and the covergroup should leave
it out. Because the tool ignores ``binsof``, that needs a change in the bin
definitions rather than an ignore bin.

Apart from the GHASH unit, whose unit tests reach every counted line, the
measured tree held no GCM or XTS logic, so no line is missed for them. The
behaviour behind every missed line and branch arm:

======================================================  =========  ===================================
Behaviour not exercised                                 Unit       Lines
======================================================  =========  ===================================
An R or B beat whose ID has nothing outstanding, and    dma, csr   ``vb_dma.sv`` 467,
its UNEXPECTED_R or UNEXPECTED_B log entry and                     ``vb_dma_rd.sv`` 392,
interrupt. The testbench memory cannot send one.                   ``vb_csr.sv`` 239
More log events in one cycle than the merge queue can   err, csr   ``vb_err.sv`` 164 to 198,
take, so that events are dropped and a drop count is               ``vb_csr.sv`` 241
sent
IRQ_COAL timer written to zero while the timer runs,    csr        ``vb_csr_queue.sv`` 159, 209
and a PENDING clear in the cycle a coalescing event
sets it
RING_SIZE written with a zero field, and a write to     csr        ``vb_csr_queue.sv`` 181, 182,
offset 0x1C of a tenant block. The interface does not              ``vb_csr_tenant.sv`` 60
say what either does.
A chunk that needs the next SGL element while no        desc       ``vb_desc_cut.sv`` 369, 370
element pair is buffered or in flight, so the element
is fetched on demand rather than prefetched
A control read or completion write request held for a   desc       ``vb_desc_ctrl_rd.sv`` 193,
cycle by the data mover                                            ``vb_desc_cmpl.sv`` 250
======================================================  =========  ===================================

Three missed items are not behaviour. The log-source case of ``vb_csr`` has a
CFG_IGNORED arm (``vb_csr.sv`` 240) that no unit drives, because the register
block raises CFG_IGNORED itself. Its default arm (line 241) is reached only by
the drop count above. The FREE drain of ``vb_keystore`` lasts one cycle with
the key RAM latency in use, so its wait arm (line 378) cannot run. The first arm of ``is_older`` in
``vb_keycache_lru.sv`` (line 38) counts zero although the function compares
entries both ways, most likely because Verilator folds the calls with constant
arguments.

Three top-level cases were added for behaviours that no earlier case
reached: ``queue_errors`` and ``queue_completions`` for descriptor read and
completion write errors with their recovery, error log overflow, interrupt
coalescing by count and timer, a full completion ring and the phase after a
wrap, and ``ring_pages`` for descriptor fetches that meet a 4 KiB page inside
a ring of 128 or 256 entries. ``queue_errors`` fails on the error log and is
listed as a known issue.
