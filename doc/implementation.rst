Implementation
==============

The design is synthesized with Yosys through read_slang and timed with
OpenSTA at the ASAP7 slow corner (RVT SS) with a clock of 1,875 ps (533 MHz).
Layout uses the stock OpenROAD flow for ASAP7. The default build is too large
to lay out whole, so ``make pnr`` lays out the units one at a time, at their
default size up to 40,000 cells and at the sizes of the small whole build
above that, and then the small whole build itself (8 queues, 64 key slots,
one pipe, 64 jobs and 4 cache entries). The synthesized netlist of the small
build is also simulated at gate level.

Targets
-------

==========================================  ==============================================
Target                                      Action
==========================================  ==============================================
``make synth UNIT=<module>``                synthesis and slow-corner timing of one module
                                            in ``build/synth/<module>``
``make synth ... HIERARCHY=1``              the same with the hierarchy kept, so that every
                                            unit can be counted
``make synth ... PARAMS="..."``             the same at other parameter values
``make pnr UNIT=<module>``                  layout of one unit in ``build/pnr/<module>``
``make pnr``                                layout of every unit in turn, then the small
                                            whole build
``make pnr-report``                         table of the layout runs with their results
``make gls``                                synthesis of the small whole build and the
                                            four gate-level checks
==========================================  ==============================================

Constraints
-----------

Every layout run reads ``syn/pnr/constraint.sdc``. The clock period is
1,875 ps. Every input with a load, other than the clock, has a maximum input
delay of 375 ps and a minimum of 94 ps, and every output has the same two
output delays. As in ``syn/sta.tcl``, which ``make synth`` times with and which
sets the same maximum delays, each such input is driven by a
``BUFx2_ASAP7_75t_R`` and each output drives a load of 2.0 fF.

The I/O delays are measured from the clock pin of one flip-flop of the unit
(``-reference_pin``, the first by name), so that they start at the insertion
delay of the clock tree at each corner. The registers that launch and capture
at a unit's ports are clocked through the same tree as the registers and RAM
macros inside it. Against the clock port itself an input's minimum delay would
start before the clock edge reached any sink, and nearly every input bit that
drives a RAM macro would need a hold buffer. Before the clock tree is built
every clock pin, the reference included, has the ideal clock.

Unloaded inputs get no delay, because they have no path and because
OpenSTA keeps a separate tag for the delay of every input port and finds them
all in one hash bucket. On a vb_err netlist one timing update took 349 s with
delays on all 11,919 inputs and 4 s with delays on the 526 loaded ones, with
the same worst slack.

Before placement only data pins are timed, because resets are not yet
buffered. The synthesis figures below are therefore before placement. Without
flattening nothing is optimized across a unit boundary and the netlist is not
buffered between units, so the counts with the hierarchy kept are above those
of a flat run and a net that fans out to many units can look slower than it
will be after placement.

Synthesis of units
------------------

====================================  =======  =========  ====  ==============================================
Unit                                  Cells    Slack, ps  Met   Arguments of ``make synth``
====================================  =======  =========  ====  ==============================================
vb_sm4_round                          1,816    +518       yes   ``UNIT=vb_sm4_round``
vb_sm4_pipe                           46,916   +447       yes   ``UNIT=vb_sm4_pipe``
vb_keycache, 16 entries,              100,392  +288.0     yes   ``UNIT=vb_keycache HIERARCHY=1``
hierarchy kept
vb_keystore, 1,024 slots,             70,459   +704.7     yes   ``UNIT=vb_keystore HIERARCHY=1``
hierarchy kept
vb_ghash                              37,320   +709.2     yes   ``UNIT=vb_ghash``
vb_csr, 64 queues, flat               67,225   +558.0     yes   ``UNIT=vb_csr PARAMS="NUM_QUEUES=64"``
vb_csr, 64 queues, hierarchy kept     83,737   +363.8     yes   the same and ``HIERARCHY=1``
vb_err, hierarchy kept                6,659    +1,043.4   yes   ``UNIT=vb_err HIERARCHY=1``
vb_inline, hierarchy kept             23,720   +488.0     yes   ``UNIT=vb_inline HIERARCHY=1``
vb_dma, two pipes, hierarchy kept     215,752  +188.7     yes   ``UNIT=vb_dma HIERARCHY=1``
vb_dma_wr_take, two pipes,            68,914   +279.3     yes   ``UNIT=vb_dma_wr_take HIERARCHY=1``
hierarchy kept
vb_dma_wr_ctrl, two pipes,            166,563  +228.7     yes   ``UNIT=vb_dma_wr_ctrl HIERARCHY=1``
hierarchy kept
vb_dma_records, 160 entries           49,385   +672.7     yes   ``UNIT=vb_dma_records``
vb_sched, 8 queues, one pipe,         24,831   +307.0     yes   ``UNIT=vb_sched HIERARCHY=1``
hierarchy kept                                                  ``PARAMS="NUM_QUEUES=8 NUM_PIPES=1"``
vb_sched, 64 queues, two pipes,       91,958   +147.6     yes   ``UNIT=vb_sched HIERARCHY=1``
hierarchy kept
vb_mode_dispatch, 65 streams,         78,241   +179.3     yes   ``UNIT=vb_mode_dispatch HIERARCHY=1``
hierarchy kept                                                  ``PARAMS="NUM_STREAMS=65"``
vb_desc, hierarchy kept                        +146.0     yes   ``UNIT=vb_desc HIERARCHY=1``
vb_desc_fetch, hierarchy kept                  +158.7     yes   ``UNIT=vb_desc_fetch HIERARCHY=1``
vb_desc_ctrl_rd, hierarchy kept                +543.7     yes   ``UNIT=vb_desc_ctrl_rd HIERARCHY=1``
vb_desc_dst, hierarchy kept           29,112   +322.0     yes   ``UNIT=vb_desc_dst HIERARCHY=1``
vb_desc_cut, hierarchy kept           21,743   +554.4     yes   ``UNIT=vb_desc_cut HIERARCHY=1``
vb_desc_cmpl, 64 queues, hierarchy    65,753   +89.2      yes   ``UNIT=vb_desc_cmpl HIERARCHY=1``
kept
vb_mode_chunks, 65 streams,                    +304.6     yes   ``UNIT=vb_mode_chunks HIERARCHY=1``
hierarchy kept                                                  ``PARAMS="NUM_STREAMS=65"``
====================================  =======  =========  ====  ==============================================

Not every row is of the present RTL. The rows of vb_csr and vb_err are of the
RTL before the register view of a queue's error state waited for its log
entry (a flip-flop per queue in vb_csr and the queues of dropped error events
in vb_err). The rows of vb_sched are of the RTL before a tenant that holds no
buffer slot was given room under any cap and before the room hold of its
rounds (a compare with zero per tenant count, a registered bit per queue and
a select of the hold length), and before the express budget period and the
debt rule (a refill counter, a registered quantum and debt flag per tenant
and a second debt flag per queue). The dispatcher was synthesized with its express
class but before it held back the claims of tenants whose writes wait (a
16-way select per stream in front of the registered claim requests), the
take with the express records and the completion writer with its express
class per job but before the limit of two jobs (one compare per queue in
front of the registered requests). vb_desc whole was synthesized before the
last change of the fetch winners and before the express class, the write
control (+228.7 ps) before the hold of destination requests and the shared
reserve of write tags, and vb_dma and vb_desc before the hold. In the write
control of that run the worst endpoint, a write wait register fed from the
issued counts, had +309.6 ps, and the worst path ran from its held FIFO into
the record table. The take was synthesized at its default size with the
hierarchy kept only, and not flat or with one pipe. Without its request
stage, on the same tree otherwise, vb_sched missed the clock by 82.6 ps
(22,788 cells) at 8 queues and by 397.7 ps (87,870 cells) at 64 queues, on
paths from the landing slot input through both picks into the credit and the
candidate. The key cache is above the 60,000 cells planned for it.

In vb_dma the worst path runs from the held FIFO of the write control into
the free list of the record table. The landing slot and word of a read beat
drive the address pins of every landing buffer bank, and before placement
nothing buffers them across the unit boundary, so vb_dma_rd looks both up as
the beat is registered. With both lookups behind the beat register, vb_dma
missed the clock by 185.3 ps, and with only the word moved it met the clock
by 152.6 ps. The take of the write engine registers each tenant's write tag
limit itself, because with the register in the write control the take alone
met the clock by only 28.7 ps, on the path from that input through the pick.
In vb_keycache the entry counts of the tenants are formed ahead of the retag,
the end of a refused fill, the invalidation and the request, which only
select among them. With those events subtracted ahead of the cap compare the
key cache missed the clock by 212.4 ps. Its worst path now runs from the
requested slot input into the count of the requesting tenant.

``make synth`` also writes, for every instance of a netlist, the worst setup
slack among the endpoints inside it, the number of those endpoints and of the
failing ones and the register of the worst endpoint (``units.txt`` in the
synthesis folder), and the worst path into each unit and part
(``unit_paths.txt``).

Synthesis of the small whole build
----------------------------------

The small build is synthesized with its hierarchy kept by
``make synth UNIT=vb_top HIERARCHY=1 SYNTH_NAME=vb_top_small
PARAMS="NUM_QUEUES=8 NUM_KEY_SLOTS=64 NUM_PIPES=1 NUM_JOBS=64
CACHE_ENTRIES=4"``, which ``make gls`` also runs. On the present RTL, before
the key store's admission lookup was written as one function, it took
14 minutes of CPU with a peak of 1.6 GB. The netlist has 700,266 cells
(104,463 flip-flops, 460 clock gates and 58 RAM macros) and a worst setup
slack of -16.8 ps, and 40 of its 110,660 endpoints fail, all in the
dispatcher.

=========================================  ====================  ==================
Unit in the small build                    Worst setup slack,    Failing endpoints
                                           ps
=========================================  ====================  ==================
vb_mode dispatcher                         -16.8                 40 of 1,687
vb_keycache                                +215.2                0
vb_sched                                   +221.3                0
vb_dma (take)                              +277.6                0
vb_desc control reads, mapper, fetch       +333.2, +349.4,       0
                                           +392.1
vb_inline                                  +354.4                0
vb_desc jobs, admission, offer, cutter,    +415.8, +460.3,       0
store, completions                         +568.4, +575.3,
                                           +616.8, +671.6
vb_mode chunks, tweak, pre, GCM, post      +664.8, +686.1,       0
                                           +881.1, +902.3,
                                           +986.0
vb_sm4_pipe                                +736.8                0
vb_err                                     +870.4                0
vb_csr                                     +1,001.9              0
vb_keystore                                +1,002.0              0
=========================================  ====================  ==================

The failing path starts at the chunk valid register of vb_inline and runs
through the chunk mux of pipe 0 in vb_top, the head chunk lookup of
vb_mode_chunks and the dispatcher's issue pick into its plan register. The
mux's AO21x1 drives 24 loads with a slew of 616 ps and takes 296 ps of the
path, because it is mapped in vb_top apart from its loads in vb_mode. The
path needs a register at the chunk input of vb_mode, or buffering of that
net across the unit boundary, which synthesis with the hierarchy kept does
not do.

Synthesis of the default whole build
------------------------------------

The default build (64 queues, 1,024 key slots, two pipes) is synthesized with
its hierarchy kept by ``make synth UNIT=vb_top HIERARCHY=1``, which took 1 h
50 min with a peak of 5.0 GB. The netlist has 1,644,367 cells and a worst
setup slack of -264.2 ps, so the default build misses the clock. The table is
from the run before the last timing changes of vb_dma, vb_keycache, vb_csr and
vb_err (the unit figures above). A second run after those changes gave the
same worst slack on the same path, and its per-unit figures were not kept.

=========================================  ====================  ==================
Unit in the default build                  Worst setup slack,    Failing endpoints
                                           ps
=========================================  ====================  ==================
vb_mode of pipe 0 (with the inline port)   -264.2                1,956
vb_keycache                                -193.9                56
vb_dma                                     -166.6                136
vb_sched                                   -66.0                 621
vb_mode of pipe 1                          +87.3                 0
vb_desc                                    +177.6                0
vb_inline                                  +343.0                0
vb_csr                                     +455.7                0
vb_err                                     +607.8                0
vb_sm4_pipe, both                          +736.8                0
vb_keystore                                +775.3                0
=========================================  ====================  ==================

The worst path starts at a register of vb_inline and runs through the head
chunk lookup of vb_mode_chunks into the plan register of the dispatcher of
pipe 0. The dispatcher of pipe 1, which has no inline port, meets the clock,
as the dispatcher and the chunk list do alone. In vb_keycache the path runs
through the pin cap compare of a tenant into the cache's pick, in vb_dma from
the tag word register of the read engine through a net of 161 fF that nothing
buffers before placement, and in vb_sched from the express byte count of the
request stage into the queue credit.

Layout flow
-----------

Every unit is built from ``syn/pnr/unit/config.mk`` and
``syn/pnr/constraint.sdc``. The flow repairs setup at the slow corner (WC)
and hold at both the slow and the fast corner (BC). Hold is repaired to a
margin of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/pnr/common.mk``), because
detailed routing can take back part of the slack that the repairs before it
left. The repairs keep the flow's limit of hold buffers (20% of the
instances). The table gives the hold buffers that the repairs after the clock
tree and after global routing inserted, with the I/O delays taken from the
reference pin and, on the same RTL, from the clock port.

=================  ==========================  ==========================
Unit               From the reference pin      From the clock port
=================  ==========================  ==========================
vb_desc_admit      1 (1 and 0)                 30 (22 and 8)
vb_dma_rd          146 (134 and 12)            2,354 after the clock tree
=================  ==========================  ==========================

With the I/O delays from the clock port, vb_dma_rd was run to the end of
clock tree synthesis only (``PNR_STAGE=cts``). With those from the reference
pin, every endpoint that the repair after the clock tree names in its log is
an address or data pin of the RAM macros of the unit's burst FIFO, whose hold
time is 50 ps.

After routing, ``syn/pnr/corners.tcl`` writes the worst setup and hold slack
of each corner and the number of signal nets without a wire to
``reports/asap7/<module>/base/6_corners.rpt``. ``make pnr-report`` reads these
reports and the router's DRC count (``scripts/pnr_report.py``) and passes a
run that reached the end of the flow with no DRC violation, no unrouted net
and no negative slack.

Dies and pins
~~~~~~~~~~~~~

The per-queue buses give several units and parts far more pins than their
logic needs room for. These have a fixed square die in which the pins sit
four tracks apart on M4 or M5 with at most about 80% of the slots taken, and
the core leaves room for the cells and RAM macros at about 35% utilization.
vb_err keeps its pins two tracks apart. The other units take their die from
40% utilization. The dies of every part are in ``syn/pnr/unit/config.mk``,
and the largest are listed here. Pins are counted at the size each unit is
laid out at.

======================  =====  ==============
Unit                    Pins   Die
======================  =====  ==============
vb_err                  734    60 by 60 µm
vb_csr at 8 queues      2,895  180 by 180 µm
vb_sched at 8 queues    2,723  170 by 170 µm
vb_inline               1,388  200 by 200 µm
vb_desc_cmpl            2,602  160 by 160 µm
vb_desc_fetch           1,396  90 by 90 µm
vb_desc_jobs            2,710  170 by 170 µm
vb_desc_cut             2,474  150 by 150 µm
======================  =====  ==============

With its pins two tracks apart (104 pins in every 10 µm of edge) on a 120 by
120 µm die, vb_csr did not finish detailed routing, although global routing
had no overflow and the cells took 27% of the core. The 180 µm die with the
pins four tracks apart and a placement density of 0.45 is set for that
reason.

Sizes
~~~~~

A unit of up to 40,000 cells is laid out whole at its default size. The
larger units are laid out at the sizes of the small whole build or by their
parts at those sizes. The small-build counts are from ``make synth`` with the
hierarchy kept, which are above those of a flat synthesis. The unit counts
are of an earlier tree and the vb_top count is of the present one.

=============  ======================  ==============================  =================
Unit           Cells at the default    Laid out as                     Cells in the
               size                                                    small build
=============  ======================  ==============================  =================
vb_csr         66,510                  NUM_QUEUES 8                    33,041
vb_keycache    99,019                  CACHE_ENTRIES 4                 28,765
vb_sched       87,870 (hierarchy       NUM_QUEUES 8, NUM_PIPES 1       13,921
               kept)
vb_inline      22,793                  whole (no size parameter)       22,793
vb_desc        not measured            its parts at NUM_QUEUES 8 and   140,678
                                       NUM_JOBS 64
vb_dma         not measured            its parts at NUM_PIPES 1        156,365
vb_mode        not measured            its parts at 9 streams and 4    187,364
                                       cache entries
vb_sm4_pipe    46,916                  its round stage vb_sm4_round,   49,175
                                       of which the pipe holds 32
vb_keystore    67,569 (flow            NUM_KEY_SLOTS 64                7,844 (flow
               synthesis)                                              synthesis)
vb_top         not measured            small build                     700,266
=============  ======================  ==============================  =================

================================================  ================================
Parts                                             Cells in the small build
================================================  ================================
vb_desc_admit, vb_desc_store, vb_desc_fetch       216, 3,032, 6,688
vb_desc_ctrl_rd, vb_desc_offer, vb_desc_cmpl      12,733, 14,620, 18,643
vb_desc_dst, vb_desc_cut, vb_desc_jobs            22,853, 29,495, 31,834
vb_dma_out_buf, vb_dma_axi_wr, vb_dma_land_buf    3,885, 5,022, 6,701
vb_dma_wr_data, vb_dma_rd                         9,590, 10,043
vb_dma_wr_take, vb_dma_records                    33,546, 49,310
vb_mode_post, vb_mode_dispatch, vb_mode_chunks    3,115, 13,485, 19,942
vb_mode_tweak, vb_mode_pre, vb_mode_gcm           24,679, 40,599, 83,231
================================================  ================================

vb_dma_records, vb_mode_pre and vb_mode_gcm stay above 40,000 cells and are
laid out last. Most of vb_mode_gcm is its GHASH unit (65,834 cells), which is
also laid out alone at its default size. The write control vb_dma_wr_ctrl
(116,644 cells) is laid out through its take and its records, and its
remaining 33,788 cells (free lists and FIFOs) are not laid out. The key store
is laid out at the 64 slots of the small build, because at its default 1,024
slots it is above the 40,000 cells of a whole-unit layout.

Layout results
--------------

Each row is from ``make pnr-report`` after ``make pnr UNIT=<unit>``. Slacks
are in ps and cells are the count after the flow's synthesis. The flow time
is the sum of the stage times on a machine shared with other jobs.

The rows below are of the present constraints, with ``NUM_CORES`` of 2 to 6
while the load average of the eight cores was about 4 to 29. vb_dma_axi_wr
needed no hold buffer. Every row but vb_desc_cmpl was laid out on the present
RTL of its unit, whose files have not changed since, and the packages they
read have gained only types and parameters that they do not use. vb_err and
vb_desc_fetch have changed since their runs only in assertions and in a list
of unused bits. vb_desc_admit was laid out on the RTL before the completion
writer's express class and the destination hold, and has changed since only
in assertions and in two package parameters that it does not read.
vb_desc_cmpl has changed since its run (the completion writer's express
class per job), so its row is not a sign-off of the present RTL.

vb_dma_wr_take misses the clock at the slow corner. Its worst path starts at
``i_rst_n``, whose input delay is 375 ps, and runs through the open flags
of the queues, which the take gates with the reset, and the old and young
picks into ``shared_full_r``. ``make synth`` does not time reset paths, so
its figure for the take (+279.3 ps) does not include this path. The path
needs the reset gate moved to the end of the cone, at the pick's outputs
and writes, so that the picks are formed from registers alone.

===================  ======  =========  =======  =========  =======  ===  ========  =========  ======
Unit                 Cells   WC setup   WC hold  BC setup   BC hold  DRC  Unrouted  Flow time  Result
===================  ======  =========  =======  =========  =======  ===  ========  =========  ======
vb_sm4_round         1,784   +367.8     +87.6    +984.5     +89.9    0    0         5 min      pass
vb_dma_axi_wr        5,001   +660.7     +104.0   +921.6     +48.2    0    0         9 min      pass
vb_dma_wr_data       8,307   +601.5     +104.1   +978.7     +51.5    0    0         14 min     pass
vb_desc_ctrl_rd      28,903  +272.4     +74.9    +817.4     +37.8    0    0         65 min     pass
vb_keystore, 64      7,857   +466.6     +84.5    +955.0     +14.4    0    0         16 min     pass
slots
vb_dma_land_buf      6,300   +671.6     +104.1   +1,061.8   +50.9    0    0         24 min     pass
vb_desc_store        3,093   +538.4     +104.4   +955.2     +23.3    0    0         14 min     pass
vb_desc_admit        1,225   +706.0     +60.0    +1,019.9   +33.5    0    0         12 min     pass
vb_dma_rd            10,590  +695.5     +75.0    +957.7     +9.5     0    0         23 min     pass
vb_err               7,861   +723.9     +85.2    +943.1     +41.8    0    0         69 min     pass
vb_desc_fetch        12,641  +246.3     +73.7    +757.5     +38.4    0    0         48 min     pass
vb_desc_offer        14,363  +595.5     +103.0   +846.7     +50.8    0    0         21 min     pass
vb_mode_post         2,729   +739.9     +89.2    +1,074.4   +44.4    0    0         6 min      pass
vb_mode_dispatch     14,639  +290.3     +104.4   +832.8     +51.7    0    0         26 min     pass
vb_dma_wr_take, one  50,214  -200.5     +92.2    +695.5     +42.2    0    0         103 min    fail
pipe
vb_desc_cmpl, 8      18,365  +120.3     +90.7    +751.2     +38.5    0    0         56 min     pass
queues, 64 jobs
vb_sched, 8 queues,  25,700  +150.4     +85.2    +712.2     +40.5    0    0         49 min     pass
one pipe
===================  ======  =========  =======  =========  =======  ===  ========  =========  ======

The rows below are of the former constraints, which took the I/O delays from
the clock port, set no driving cell and no load and lifted the limit of hold
buffers to every instance, with ``NUM_CORES`` of 2 to 6. None of them is a
sign-off of the present tree, and they have not been compared with the
present RTL.

===================  ======  =========  =======  =========  =======  ===  ========  =========  ======
Unit                 Cells   WC setup   WC hold  BC setup   BC hold  DRC  Unrouted  Flow time  Result
===================  ======  =========  =======  =========  =======  ===  ========  =========  ======
vb_sm4_iter          4,997   +584.9     +8.6     +1,242.8   +47.9    0    0         97 min     pass
vb_dma_out_buf       4,192   +425.3     +85.6    +927.7     +41.1    0    0         25 min     pass
vb_mode_chunks       20,078  +45.5      +71.2    +634.0     +51.5    0    0         20 min     pass
vb_keycache          28,765                                                         3 h 13     stopped
                                                                                    min
vb_keystore, 1,024   67,569                                                         30 min     stopped
slots
vb_inline, 140 by    23,265                                                         28 min     stopped
140 µm
===================  ======  =========  =======  =========  =======  ===  ========  =========  ======

vb_mode_chunks was run with the hold margin of 20 ps and ``NUM_CORES`` of 6,
and the other passing runs of this table without it.

vb_keycache (4 cache entries) spent 62 minutes in global routing and was
stopped in detailed routing at 30% of a later pass with 9,736 violations and
14 GB resident, to free the memory. vb_keystore at 1,024 slots was stopped in
detailed routing at half of its first pass with 4,992 violations and 17.9 GB
resident. Neither result is a pass.

The run of vb_inline on a 140 by 140 µm die stopped in clock tree synthesis,
when detailed placement could not legalize the 9,924 hold buffers that the
repair after the clock tree inserted for 2,991 endpoints. Most of its inputs
drive the data pins of its RAM macros, as in vb_dma_out_buf, and with the I/O
delays from the clock port nearly every such input bit took hold buffers.
``syn/pnr/unit/config.mk`` gives it a 200 by 200 µm die, on which it has not
been run.

Not laid out with the present constraints are vb_csr (on its 180 µm die),
vb_inline (on its 200 µm die), vb_ghash, vb_keycache, vb_sm4_iter,
vb_desc_dst, vb_desc_cut, vb_desc_jobs, vb_dma_out_buf, vb_dma_records, the
rest of vb_dma_wr_ctrl, vb_mode_chunks, vb_mode_tweak, vb_mode_pre,
vb_mode_gcm and the small whole build, nor vb_desc_cmpl on its present
RTL. The small build, at about 700,000 cells, needs more
memory than the machine had free beside the other runs.

Gate-level checks
-----------------

``make gls`` (outside CI) synthesizes the small whole build as above and runs
four checks on its netlist one after another. ``GLS_NETLIST`` names a netlist
of the same build to check instead.

==============  ==============================================================
Target          Check
==============  ==============================================================
``gls-sim``     Verilator builds ``tb_top`` on the netlist, without the bound
                checkers, and runs ``smoke_regs_small`` (registers, key port
                and interrupts with no job). It passes on ``TEST PASSED``.
``gls-reset``   Icarus starts every flip-flop and clock gate latch at X, holds
                reset for 16 cycles with every input idle and checks that the
                26 control outputs (every valid and ready of the host, key,
                memory and stream ports, ``o_irq`` and ``o_err_irq``) are 0 or
                1 in each of the 64 cycles after reset.
``gls-random``  The same testbench with every flip-flop and clock gate latch
                started from a random 0 or 1, for seeds 1 to 8. Every seed
                must keep the control outputs known and give the same outputs
                after reset as seed 1.
``gls-proof``   Yosys proves on the mapped cells of ``vb_dma_wr_take`` and
                their liberty functions that every register the take's RTL
                resets is 0 one cycle after reset, from any state and with
                any inputs, and reports whether the same holds from X.
==============  ==============================================================

A register that reset leaves unset fails ``gls-reset`` and the comparison of
``gls-random``. A register whose reset logic an X simulation cannot resolve,
such as a mapped cell fed by both a register's output and its inverse, fails
only ``gls-reset``, so the two targets tell a reset fault from X pessimism,
and ``gls-proof`` settles such a case for the take. The proof passes on the
deficits of the two credit units of a vb_sched netlist and fails when reset is
left high in its first cycle.

Each simulation check fails on a copy of a small-build netlist with one fault
put in by hand, run in a build folder of its own with ``GLS_INLINED=1``. With
bit 8 of the read data of the host port's AXI-Lite slave inverted,
``gls-sim`` fails at the first register read (``56420000`` for
``56420100``). With the flip-flop of ``b_valid_r`` in the same slave fed from
its own output, so that reset leaves it unset, ``gls-reset`` finds
``o_host_bvalid`` unknown in all 64 cycles with the other 25 outputs known,
and ``gls-random`` (seeds 1 to 4) fails seed 2, whose outputs differ from
those of seed 1.

Results
~~~~~~~

The figures are from one run of ``make gls JOBS=2`` on the netlist above,
which took 17 minutes on a shared machine. Peak memory is that of the largest
process of each step, and ``times.txt`` in the gate-level build folder lists
every step.

=====================================  ================================  ====================  =================
Check                                  Result                            Time                  Peak memory
=====================================  ================================  ====================  =================
``gls-inline``, cells written as       580,001 cells replaced for        5 s per netlist,      15 MB, 93 MB for
assignments and every replaced cell    Icarus and 682,326 for            2 s for the proof     the proof
type proved equal to its liberty       Verilator, all 70 cell types
function                               proved
``gls-sim``                            passes, 686 cycles                verilating 393 s,     5.3 GB verilating,
                                                                         C++ 195 s, run 3 s    1.3 GB C++
``gls-reset``                          all 26 outputs known in each of   compile 43 s,         4.7 GB compile,
                                       the 64 cycles after reset         run 27 s              1.5 GB run
``gls-random``                         all 26 outputs known, every seed  compile 32 s,         4.4 GB compile,
                                       the same outputs as seed 1 and    26 to 28 s per seed   1.6 GB run
                                       as the run from X
``gls-proof``                          all 1,010 bits 0 one cycle after  106 s                 6.1 GB
                                       reset from any state and with
                                       any inputs, not every bit known
                                       from X
=====================================  ================================  ====================  =================

The proof finds bits of the take that are not known from X, but no unknown
value reaches a control output in the Icarus run.

Netlist as assignments
~~~~~~~~~~~~~~~~~~~~~~

Neither simulator reads the cells as instances, which took Verilator about
20 kB and Icarus about 11 kB per cell, too much for the small build.
``syn/gls/inline_cells.py`` (target ``gls-inline``) writes every
combinational cell of the netlist as one continuous assignment per output,
built from the gate primitives of the cell's model in the flow's Verilog
library. Every gate maps to a bitwise operator with the same truth table for
0, 1 and X, so a simulation from X sees the values it sees with the models.
For Verilator the flip-flops are also written as clocked assignments of the
flow's ``dff.v`` and of ``syn/gls/DFFHQx4_ASAP7_75t_R.sv``, the flip-flop
that ``make synth`` maps to. Icarus keeps the platform's flip-flop and clock
gate models, and ``gls-random`` the models in ``syn/gls/random``, which load
their start value through a table (``vb_gls_random_dff``) because a clocked
``always`` block in each of them made Icarus too slow for the small build.
The clock gates, RAM macros and tie cells stay instances. Before any
simulation ``syn/gls/inline_check.tcl`` proves every replaced cell type equal
to its liberty function with a SAT miter, so a wrong gate model or a parsing
fault stops the target.

On the ``vb_sm4_pipe`` netlist of ``make synth UNIT=vb_sm4_pipe`` (48,110
cells, 7,796 flip-flops) Icarus gives the same outputs, X bits included, in
each of 80 cycles with the cells as instances of the flow's models, with the
combinational cells as assignments and with the flip-flops as assignments as
well. That comparison is not a make target. The forms were measured on the
same netlist:

=========================================  ==================  ==============  ===========
Form of the netlist                        Verilator           Icarus compile  Icarus load
=========================================  ==================  ==============  ===========
cell instances with the flow's models      979 MB, 61.9 s      549 MB, 3.5 s   206 MB
cells flattened by Yosys, a wire per gate  2,050 MB, 125.2 s   1,183 MB, 11 s  331 MB
combinational cells as assignments         440 MB, 38.2 s      421 MB, 3.0 s   131 MB
flip-flops as assignments as well          419 MB, 36.9 s
=========================================  ==================  ==============  ===========

The C++ of the assignment form compiles in 58 s of CPU time at ``-O0``
against 298 s at ``-Os`` with the same peak memory, so ``gls-sim`` compiles
at ``-O0`` (``GLS_CXX_OPT``). It compiles after Verilator has ended, in 32
files (``GLS_OUTPUT_GROUPS``), because with two files each compiler of the
small build took about 2 GB.
