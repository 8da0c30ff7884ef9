Synthesis and timing
====================

The RTL is synthesized to the ASAP7 RVT standard cells of the PDK and timed at
the slow corner (SS), at 400 MHz. Every landed unit is synthesized alone at its
own top with its default parameters, and the full switch at ``cs_switch``.
A unit run flattens the unit. The full switch is synthesized hierarchically in
one run from the same file list and constraints: every unit module is built
once for each set of parameters it is instantiated with, keeping the ports of
its text, and the top level is then built around the unit netlists, with each
unit's port times taken from the whole design. A flat run of the full switch
does not fit the machine (see below). Every register keeps its written
polarity, so that the equivalence check can pair the registers of the netlist
with those of the RTL. It never uses the cells that the platform bars for
layout (``DONT_USE_CELLS`` of its ``config.mk``: the ``x1p`` and ``xp`` sizes,
the scan flip-flops ``SDF*`` and the clock gates ``ICG*``). The commands and
settings of the synthesis tool are in ``tools/``, whose README describes
them.

Running synthesis
-----------------

=================================================  ===========================
command                                            synthesizes
=================================================  ===========================
``make synth``                                     ``cs_switch`` from
                                                   ``rtl/cs_switch.f``, each
                                                   unit built once
``make synth-unit UNIT=name``                      ``cs_<name>`` from
                                                   ``rtl/<name>/<name>.f``
``make synth-unit UNIT=common UNIT_TOP=module``    one module of a unit, such
                                                   as ``cs_secded64_dec``
=================================================  ===========================

Each run writes the netlist, the timing, area and memory reports and a short
summary to ``build/synth/<top>/``. The target fails if synthesis fails, if a
constraint does not apply, if a register or data port is left untimed, or if a
report is missing or holds a line that the check does not understand.

Two slacks are reported. The path report times the netlist with ideal clocks
and estimates each wire from its fan-out, before any buffering. The layout
estimate adds wire lengths, the clock tree and port buffers, and assumes that
layout buffers the nets with a large fan-out, so it can be positive where the
path report is negative. A path that is negative in both must be fixed in the
RTL.

Memories
--------

The RAM wrappers (``cs_ram_sp``, ``cs_ram_1r1w``) are still behavioral. Every
array that they hold today is over 4,096 bits and will map to a macro, so
synthesis keeps each wrapper instance as a black box and the areas below
exclude the RAMs. Until the macros' Liberty models are read, a RAM output is
taken to be valid at 40% of the period (1,000 ps) and a RAM input to be due
at 60% (1,500 ps). The platform's fakeram macros give their output 218 ps after
the clock and need their inputs 50 ps before it, so every path that starts or
ends at a RAM pin is timed pessimistically.

Register arrays outside the wrappers are built from flip-flops up to 32,768
bits. The largest is the tracker's upstream key table (1,024 entries of 26
bits), which is compared in parallel and cannot be a RAM. A larger array stops
the run.

Constraints
-----------

The constraints are in ``syn/cs_switch.sdc`` and use only standard SDC
commands, because the layout flow reads the same file. Times are in
picoseconds, the unit of the ASAP7 Liberty files. The file serves the units
too: a clock or port group that a top lacks is left out.

=======  ==========  ====================  ====================================
clock    period      uncertainty           source
=======  ==========  ====================  ====================================
clk      2,500 ps    125 setup, 25 hold    port ``clk`` (a virtual clock for a
                                           part without one)
pclk     2,500 ps    125 setup, 25 hold    port ``pclk``
=======  ==========  ====================  ====================================

``pclk`` is asynchronous to ``clk`` and may run at any rate that is not
faster than ``clk`` (doc/registers.rst), so it is constrained at the fastest
of these, 2,500 ps.

Every data port carries separate maximum and minimum delays on its clock. A
fifth of the period is left on each side of a unit boundary for the
neighbouring register and the wire to it. Inputs are driven by ``BUFx2`` and
outputs load 2 fF.

=====================  =====  ==============  ==============
ports                  clock  input delay     output delay
                              max / min (ps)  max / min (ps)
=====================  =====  ==============  ==============
core data ports        clk    500 / 50        500 / -25
APB data ports         pclk   500 / 50        500 / -25
slot sideband inputs   clk    500 / 50
``rst_n`` of a unit    clk    500 / 50
``presetn`` of a unit  pclk   500 / 50
resets of cs_switch    none
=====================  =====  ==============  ==============

The APB data ports are ``psel``, ``penable``, ``pwrite``, ``paddr``,
``pwdata``, ``pstrb``, ``prdata``, ``pready`` and ``pslverr``. The resets are
``rst_n`` and ``presetn``. The core data ports are all the others, the slot
sideband outputs included.

In the switch, the reset ports of every unit are driven by the reset
synchronizers of ``cs_switch``, which release them on an edge of their own
clock, so in a unit run they are inputs of that clock like the data ports.
Their trees are built in layout, so they get their delays in layout only,
from the clock tree stage on (see Layout), and recovery and removal are
checked at every asynchronous clear that they reach. The reset ports of
``cs_switch`` itself are asynchronous.

The slot sideband inputs are asynchronous, but they are given ``clk`` delays so
that a path that bypasses the synchronizer is still timed.

Timing exceptions
~~~~~~~~~~~~~~~~~

==============  ==========================  ================================
exception       paths                       reason
==============  ==========================  ================================
resets of       false path from ``rst_n``   Each is asserted and released
cs_switch       and ``presetn`` of          asynchronously, and its reset
                ``cs_switch``               synchronizer is inside.
resets of a     false path from ``rst_n``   The reset is unbuffered until
unit before     and ``presetn`` of a unit,  placement. At the start of the
the clock tree  in synthesis and in layout  clock tree stage
                until the clock tree stage  ``layout/reset_delays.tcl``
                                            lifts the exception and times
                                            the reset as an input of its
                                            clock.
first stages    false path to the first     The first stage samples another
                stage of every              clock domain or an asynchronous
                synchronizer wrapper        slot input, and the second stage
                (``sync_meta_q`` of         resolves its metastability.
                ``cs_sync``,
                ``rst_meta_q`` of
                ``cs_rst_sync``)
reset release   false path from the other   The reset input of
                clock to the second stage   ``cs_rst_sync`` also clears the
                of ``cs_rst_sync``          second stage. In the full switch
                (``rst_out_q``)             the synchronized core reset
                                            clears ``u_core_up`` on the APB
                                            side this way, and its release
                                            reaches ``pclk`` through the
                                            first stage.
==============  ==========================  ================================

No other path between ``clk`` and ``pclk`` is excepted. The APB request words
(``hold_*_q`` to ``apb_cfg_*``) and the response words (``core_rdata_q`` and
``core_err_q`` to ``prdata`` and ``pslverr``) in ``cs_apb`` cross outside a
synchronizer wrapper. Because the two clocks start together and have the
same period, these paths are timed within one period. In the unit run of
``cs_apb`` they meet it with over 2 ns to spare.

Unit results
------------

Each unit was synthesized by ``make synth-unit`` with the arguments given and
``SYNTH_THREADS=2``, on a machine shared with other jobs. Areas are of
standard cells alone. Depth counts the cells of the worst path, the launching
flip-flop excluded. The time is the wall time of synthesis with its reports
and the memory its peak resident size, both from the run record
(``run.json``). The rows of the APB port, configuration space, error unit,
both egress variants and ordering queues were run on 23 December 2026 between
01:01 and 01:28 UTC, on commit ``fa97cd4``, whose RTL of those units is that
of ``36bde69``, while one or two layout runs and simulation shared the
machine. The rows of the failover engine, the data link layer, the tracker
and both ingress variants were run on 24 December 2026 between 23:50 and
23:58 UTC on commit ``fa6ed19``, which holds their current RTL, beside layout
runs and a CI run. The row of the credit manager was run at 09:35 UTC on
23 December on ``8f6b182``, which holds its current RTL, beside layout runs
and simulations. The other rows were run on commit ``b09a8c2``, and the RTL
of those units and the constraints that they use have not changed since.

===============  ========================================  =========  =======  =======  =====  ========  =====  ====  ======
unit             arguments                                 cells      flops    area     slack  estimate  depth  time  memory
                                                                               (µm²)    (ps)   (ps)             (s)   (MB)
===============  ========================================  =========  =======  =======  =====  ========  =====  ====  ======
apb              ``UNIT=apb``                                    592      197       94  1,220     1,305      4   0.1      68
hp               ``UNIT=hp``                                   4,021      897      616  1,200     1,225     17   0.8      77
fover            ``UNIT=fover``                               14,940    3,445    2,092     97        46     15   3.9     133
cont             ``UNIT=cont``                                 4,845      738      625     22       176     29   1.9     100
cfg              ``UNIT=cfg``                                 15,524    3,792    2,446    715       684     10   2.1     134
err              ``UNIT=err``                                 18,096    5,213    3,196    502       530     38   1.6     152
credit           ``UNIT=credit``                              40,647    6,501    6,120    135        61     25   8.2     208
xbar             ``UNIT=xbar``                                45,602      275    6,150     16         1     26   9.6     314
dll              ``UNIT=dll``                                 66,635    8,295    9,608    196        77     30  27.0     328
egr              ``UNIT=egr``                                 85,790   17,592   12,189    143        64     29  24.5     575
egr, upstream    ``UNIT=egr SYNTH_PARAMS=PORT=0``            107,904   22,460   15,369     32       119     32  12.5     398
ing              ``UNIT=ing``                                 48,366   10,701    7,254    -61         4     34  14.5     307
ing, upstream    ``UNIT=ing SYNTH_PARAMS=PORT=0``             83,098   17,356   12,531     51        47     36  20.1     414
sbuf             ``UNIT=sbuf``                               382,761   13,113   50,725     26        74     23  99.0   1,509
voq              ``UNIT=voq``                                350,943   23,320   46,746     38        45     25  47.2   1,736
ort              ``UNIT=ort``                              1,084,179  135,338  146,851     38        21     32   274   3,047
cs_secded64_enc  ``UNIT=common UNIT_TOP=cs_secded64_enc``         92        0       17    719       499      6   0.3      62
cs_secded64_dec  ``UNIT=common UNIT_TOP=cs_secded64_dec``        277        0       38    434       241     11   0.4      65
===============  ========================================  =========  =======  =======  =====  ========  =====  ====  ======

The slack is that of the path report and the estimate that of the layout
estimate. The egress runs as the slot egress (``PORT`` 2) by default and as
the upstream egress with ``SYNTH_PARAMS=PORT=0``, and the ingress in the same
way. Only the upstream ingress holds park slots. The shared buffer holds 32
RAM instances, the tracker 10, the VOQ unit 2 and the data link layer 21,
none of them in the area. ``switch`` in ``rtl/units.txt`` is the top level,
which ``make synth`` builds with every unit (see below), and it has no unit
run of its own.

Unit timing
-----------

Every unit but the slot ingress meets 2,500 ps at the slow corner in its own
run. The crossbar has the least to spare, 16 ps on the path from
``egr_xb_req_src`` into ``xb_voq_req_cls``. The slot ingress misses the clock
by 60.5 ps on its room check, from the TLP queue's read pointer
(``u_link.info_rd_q[0]``) into bit 10 of the data credit count
(``u_link.g_room[0].data_left_q``), 34 cells deep and ending in a carry chain,
and meets it by 4 ps in the layout estimate. The head's verdict now also
selects whether a TLP of a dead link is kept, which lengthened the path from
the queue's read pointer. The room check missed by 20.9 ps at ``edf7ff9``
and by 21.4 ps at ``36bde69`` and met the clock by 20.3 ps at ``c191f4b``.
The slot ingress's own layout (``ing_ds``) meets setup with 231 ps to
spare. The upstream ingress, with its park slots, meets the clock by 51 ps
on the same room check, and the tracker by 38 ps on a lookup header's
compare into an upstream entry's lock (``u_up.tbl_lock_q``), 32 cells deep.

The worst path of each large unit, from the runs above:

=========  ================================================================  ======  =====
unit       worst path                                                        slack   depth
                                                                             (ps)
=========  ================================================================  ======  =====
ing        ``u_link.info_rd_q`` to ``u_link.g_room[0].data_left_q``             -61     34
xbar       ``egr_xb_req_src`` to ``xb_voq_req_cls``                              16     26
cont       ``dll_cont_active`` to ``g_slot[0].u_synth.synth_inj_hdr``            22     29
sbuf       ``u_alloc.home_q`` to ``u_alloc.free_map_q``                          26     23
egr (up)   ``xb_egr_cand`` to ``u_arb.data_room_chg_q``                          32     32
voq        ``xb_voq_req_tgt`` to ``voq_xb_cand_dcred``                           38     25
dll        ``u_rply.rs_rot_q`` to ``u_rply.pfq_poison_q``                        96     33
ort        ``lk_hdr_p1`` to ``u_up.tbl_lock_q``                                  38     32
egr        ``xb_egr_cand`` to ``u_arb.data_room_chg_q``                         143     29
credit     ``dll_cred_dl_active`` to ``g_port[8].u_link.data_avail_q``          135     25
=========  ================================================================  ======  =====

The ingress keeps the class, credits and injection flag of its head TLP in
registers loaded one cycle ahead, so the room check of the link decision
starts from a register. The egress's cell reader forms its room check for
both outcomes of the pop and lets the pop choose, and the data link layer's
replay prefetch does the same for its loads. The ordering queues stop their
intake before a posted entry is lapped by the stamp counter
(doc/units/voq.rst), from registered compares that are off the candidate
path. They decode the queue of a link by compares, and their candidate logic
prepares its values without the rollback, which only masks the result. The
egress arbiter keeps one flag per queue for the room check of a queue asked
again, so no register drives every check. The management egress
(``SYNTH_PARAMS=PORT=10``, and ``NUM_SLOTS=4 PORT=6`` for the four-slot build)
meets the clock with 557 ps and 713 ps to spare on ``fa97cd4``. The tracker
checks its rows with SECDED in a stage after the walk FIFO. The credit
manager registers its offers to the egress, so its worst path ends at those
registers.

Full switch
-----------

``make synth`` builds each unit once and the top around it. Its last run
(on ``204a06d``, below) synthesized the RTL of ``b09a8c2``. It was not run
again on the final RTL (``36bde69``), so the figures below predate the later
changes to the units. Two attempts to
meet 2,500 ps by fixing the worst paths one at a time ended at -597 ps and
-351 ps (layout estimate -742 ps), on the RTL of 20 December 2026 as of 18:05
and 21:02 UTC. The second left these paths at the top of the report:

====================================================  =====================================================  =======
from                                                  to                                                     slack
                                                                                                             (ps)
====================================================  =====================================================  =======
``g_port[0].u_dll/u_ctl.dl_state_q``                  ``u_mgmt_voq/voq_xb_cand``                             -351
``u_ort/sh_key_p1``                                   ``u_ort/g_pend[6].idx_q``                              -345
``g_port[3].u_ing/u_link.info_rd_q``                  ``g_port[3].u_ing/u_link.link_desc_q``                 -327
``u_ort/lk_hdr_p1``                                   ``u_ort/g_pend[5].idx_q``                              -268
``g_port[0].u_dll/u_ctl.dl_state_q``                  ``g_port[0].u_dll/u_tx.tx_data``                       -264
====================================================  =====================================================  =======

Registered boundaries
~~~~~~~~~~~~~~~~~~~~~

The unit boundaries are now held to one rule: every signal that a unit sends
to another leaves a flip-flop, except the handshakes that
doc/unit_interfaces.rst lists with their depth on both sides. A unit run then
times every path of its side of a boundary, and the full run has no path that
crosses two units. The audit of every output of every unit read the unit
netlists of ``make synth-unit`` and the RTL. The outputs that do not follow
the rule yet are listed in doc/known_issues.rst.

The credit manager registers its offers to the egress (``cred_egr_*``) from
the next values of its counters, which cuts the path from the data link
layer's state through the offers into the failover engine's stream and the
egress (the fifth path above). The ingress sends the good flag of its tracker
close from its register, which removes a loop from the tracker's hold queue
through the ingress back into the tracker's compare. The failover engine is
to register ``fo_xb_hold`` and ``fo_xb_bind``, and the data link layer its
active state, in a change of their own, which cuts the first path above.

Tracker in the full run
~~~~~~~~~~~~~~~~~~~~~~~

The tracker's paths from ``sh_key_p1`` and ``lk_hdr_p1`` to the hold queues
(``g_pend[*].idx_q``) met 2,500 ps with 109 ps to spare in its own run (rerun
on this RTL with the same 846,537 cells and the same slack, 109 ps on
``sh_key_p1`` to ``g_pend[9].key_q``, depth 39), and missed by 345 ps in the
full run (depth 58). The two runs give the tracker the same parameters
(``NUM_SLOTS`` 8, the default of both). Its ports differ: the unit run gives
every port 500 ps, while the full run gives each port of a kept unit the time
that its neighbours leave it. The paths themselves start and end at
registers of the tracker.

The cause is in the full run as a whole. Where a clock is out of reach,
synthesis aims at the period that it can reach and builds every kept unit for
that aim, and the slack of the full run is one figure for all units. The
paths across three units (the first above) could not meet 2,500 ps, so the
full run built the tracker's compare, like every other unit, for a longer
period and reached the same miss there (-345 ps beside -351 ps). The unit run
reaches its clock and builds the compare for it. The ingress's link decision
(-327 ps in the full run, 94 ps to spare alone) shows the same. The first
run of the redesign below reports the clock out of reach in its log, and its
tracker paths again miss by about as much as its worst path across units.
The fix is in
the RTL: the registered boundaries take out the paths that are out of reach,
and the tracker is left as it is. The constraints and options of the full
run are not changed, because building the tracker for 2,500 ps there would
leave the paths across units missed. The full run now also writes the port
times of every kept unit (``borders.rpt``), so the budgets of the two runs
can be compared port by port.

Results
~~~~~~~

The first attempt of the redesign ran on the RTL of commit ``a0f8fbc``
(the two changes above, without the failover engine's). It took 114
minutes with its reports on a machine shared by eight (1,421 s of CPU on four
threads) and peaked at 5.9 GB of memory.

=================  ==========================================================
figure             value
=================  ==========================================================
cells              5,925,550 (671,690 registers)
area               806,207 µm² of standard cells, RAMs excluded
worst slack        -548 ps (path report), -903 ps (layout estimate)
=================  ==========================================================

The run reported the clock out of reach. The 200 worst endpoints
are the tracker's hold queues, from ``lk_hdr_p1`` (-548 ps, depth 39 as in
the unit run) and ``sh_key_p1`` (-506 ps), which are built for the period the
run can reach, and one path
across four units, from the tracker's path count (``u_up.tbl_count_q``)
through the failover engine's hold, the crossbar's request arbiter and the
queue's accept into the broadcast stage of a slot queue
(``u_voq/u_bcast.second_stamp_q``, -500 ps, 35 cells). Of its 2,845 ps,
the crossbar takes 780 ps and the queue 1,520 ps. The failover engine's
registered hold removes the part before the crossbar. The request from the
egress through the crossbar into the queue's accept is a handshake of one
cycle (doc/unit_interfaces.rst), and its two sides together are longer than
the period, so it stays out of reach until the request is registered in the
crossbar, which moves the answer one cycle later.

The second attempt ran on the RTL of commit ``b09a8c2``, which adds the
failover engine's registered ``fo_xb_hold`` and ``fo_xb_bind`` and the data
link layer's registered active state to the first. It took 7 minutes 44
seconds on a machine shared with other work (1,126 s of CPU on three
threads) and peaked at 5.2 GB of memory. An earlier start of the same
attempt was stopped unfinished beside the first and gave no figure.

=================  ==========================================================
figure             value
=================  ==========================================================
cells              6,126,412 (714,894 registers)
area               836,491 µm² of standard cells, RAMs excluded
worst slack        -397 ps (path report), -585 ps (layout estimate)
=================  ==========================================================

The registered hold took the failover engine's hold out of the crossbar's
request path, and the tracker's hold queues no longer lead the report. The
worst 200 endpoints now come from three paths that cross units:

==============================================  ==========================================  =======
from                                            to                                          slack
                                                                                            (ps)
==============================================  ==========================================  =======
``g_port[0].u_egr/g_tx.u_tx.ring_rptr_q``       ``u_ort/u_up.u_walk.walk_out_*_q``          -397
``g_port[4].u_egr/u_arb.egr_xb_req_src``        ``g_port[*].u_voq/voq_xb_cand``             -343
``g_port[0].u_ing/u_cell.chunks_q``             ``g_port[0].u_dll/u_rxbuf.rxb_win_q``       -331
==============================================  ==========================================  =======

The first, 27 cells deep, crosses four units. It leaves the egress from
the head of its transmit ring (11 cells, the ``egr_cont_*`` outputs listed
with 5 to 8 cells), passes 3 cells of the containment engine and 7 of the
failover engine, and enters the tracker's walk through the walk enable. Of its 2,742 ps the egress takes 956, the
containment engine 484, the failover engine 525 and the tracker 777. The
second is the request handshake from the egress through the crossbar into
the queue, which needs a registered request (above). The third is the
ingress's ready to the data link layer's receive buffer, a handshake of the
exception list. Each of these passes outputs that doc/known_issues.rst lists
as not yet registered. The slack is the best of the redesign in the path
report and the best of all runs in the layout estimate (-742 ps before the
redesign), but it misses 2,500 ps. After these two attempts the target is
listed in doc/known_issues.rst with these figures and paths.

The same RTL was synthesized again by ``make synth SYNTH_THREADS=2`` on
commit ``204a06d``, which constrains ``pclk`` at 2,500 ps. It took 11 minutes
32 seconds on a machine whose load was about twice its cores (727 s of CPU)
and peaked at 5.3 GB of memory.

=================  ==========================================================
figure             value
=================  ==========================================================
cells              6,109,049 (714,894 registers)
area               835,107 µm² of standard cells, RAMs excluded
worst slack        -329 ps (path report), -585 ps (layout estimate)
=================  ==========================================================

No ``pclk`` path is among the 200 worst endpoints. They come from the
request handshake from the egress through the crossbar into the queue
(``g_port[9].u_egr/u_arb.egr_xb_req_src`` to ``g_port[8].u_voq/voq_xb_cand``,
-329 ps, depth 46) and from the path of the first table above, from the
egress's transmit ring into the tracker's walk (-313 ps, depth 25). The
path report of this run is 68 ps better than that of the second attempt on
the same RTL, and the layout estimate is the same. The constraint on ``pclk``
is the only change between the two runs. With the clock out of reach,
synthesis aims at the period that it can reach, so a small change of the
constraints moves the netlist, and the target stays missed.

Layout
------

The release layout (``make pnr``) runs outside CI on the four-slot build
(``rtl/cs_switch_slots4.f``: four slots and 32 cells per bank of the shared
buffer). That build is far larger than the 40,000 cells that a whole-block
run can take, so it is laid out unit by unit, each unit whole, from one
configuration (``layout/config.mk``) and the synthesis constraints
(``syn/cs_switch.sdc``). ``layout/units.txt`` lists the runs with the
parameters that ``cs_switch`` gives each unit in that build. A unit with
several variants (the upstream, slot and management ports of the ingress,
ordering queues and egress, and the x16 and x8 data link layers) is laid out
once per variant. The three slot ports differ only in their port number, so
the first stands for all of them.

Each run synthesizes the unit with ``CS_RAM_MACRO`` defined, so the RAM
wrappers instantiate macros, and takes the netlist through the stock OpenROAD
flow on the ASAP7 platform to a GDS file. The configuration times both corners
(``CORNERS = WC BC``, the flow itself at ``WC``), reads the macros through
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, and sets
``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*``. Data ports carry
the maximum and minimum delays of the constraints from the start. The reset
ports are false paths until placement, because they are unbuffered until
then. ``layout/reset_delays.tcl`` runs at the start of the clock tree stage
(``PRE_CTS_TCL``). It lifts the false path of ``rst_n`` and ``presetn`` and
gives them the port delays and driving cell of ``clk`` and ``pclk``, so that
the repairs of the clock tree stage and every later report take in the
recovery and removal checks at the asynchronous clears. It runs there, and
not after detailed placement, because the placement stages write no
constraints: the clock tree stage reads a copy of the floorplan's and writes
its own, which every later stage reads. In ``cs_switch`` the script leaves
the reset ports false.

RAM macros
~~~~~~~~~~

``cs_ram_macro_1r1w`` and ``cs_ram_macro_sp`` map each array to the macros
that a memory compiler would give for it. The depth is rounded up to a power
of two, and the width is split into equal columns of at most 144 bits, each
a multiple of 8 bits. The register files have no bit mask. The wrappers list the
shapes that the units use. An array of any other shape is tiled from the
platform's ``fakeregfile_128x64``, ``fakeram7_64x256`` and
``fakeram7_256x256`` as before, so every array still maps to some macro. The
replay buffer of the data link layer keeps one macro per bank, because each
bank takes its own row address in a write that wraps across banks.

============  ==========================================  ==========  ======
run           arrays (rows x bits) and macros             tiled       shapes
                                                          before
============  ==========================================  ==========  ======
``fover``     staging 16 x 1040: 8 x ``16x136``           17          8
``voq_mgmt``  descriptors 32 x 360: 3 x ``32x120``,       9           4
              free list 32 x 144: ``32x144``
``voq_ds``    the same with 128 rows                      9           4
``voq_up``    the same with 256 rows                      18          4
``dll_ds``    replay table 2048 x 22: ``2048x24``,        60          21
              16 replay banks 128 x 72: ``128x72``,
              4 receive columns 128 x 134: ``128x136``
``dll_up``    replay table: ``2048x24``, 32 replay        104         41
              banks: ``128x72``, 8 receive columns:
              ``128x136``
``sbuf``      32 banks 32 x 576: 4 x ``32x144`` each      96          128
``ort``       2 regions 512 x 144: ``512x144``,           36          6
              4 slot tables 128 x 144: ``128x144``
============  ==========================================  ==========  ======

The register file shapes are named ``fakeregfile_<rows>x<bits>`` and the
single-port ones ``fakeram7_<rows>x<bits>``, after the platform's views. The
four-slot build keeps the replay buffers and the tracker at the sizes that
``cs_switch`` gives them, because the top-level tests run on it with these
sizes. The layout overrides no parameter.

The platform's views are placeholders, and they cannot be routed as they
are. Their signal pins are 24 nm squares on M4 at one edge, and their M4
supply rails of 96 nm start 48 nm inside that edge. A wire that ends on a pin
in front of a rail is 24 nm from it, inside the 25 nm end-of-line keep-out of
M4, and a shape on a pin beside a rail is closer than the 72 nm that M4 asks
next to wide metal. The router left thousands of faults at these pins in
every unit with macros (``fover`` 1,980, ``voq_mgmt`` 837, ``voq_ds`` 1,196,
``dll_ds`` 6,081 in the runs of 21 December before 03:20 UTC). Lower
utilization, sparser placement, wider pin spacing and more router passes
never cleared them.

The layout therefore reads no macro view from the platform. Before the runs,
``make pnr`` calls ``layout/macro_views.py``, which writes into
``build/macros``:

* copies of ``fakeregfile_128x64``, ``fakeram7_64x256`` and
  ``fakeram7_256x256`` with the M4 rails starting 240 nm and the M4 blockage
  120 nm inside the pin edge. Size, pins and Liberty are those of the
  platform.
* views of the compiler shapes in the same style: pins of 24 nm on M4 along
  the left edge at a pitch of 144 nm, M4 rails of 96 nm every 384 nm from
  240 nm inside the pin edge, blockages on M1 to M4, the area per bit of the
  platform view of the same kind (a width of at least a sixth of the height),
  and the Liberty of that view (``fakeregfile_128x64`` or
  ``fakeram7_256x256``) with the widths and the area changed. The access and
  setup times are those of the platform views.

The simulation models of the shapes in ``dv/macros`` are written by the same
script (``--models dv/macros``) and formatted with Verible. The unit tests of
``dv/unit/common`` run each wrapper on a compiler shape and on a tiled array.

The port delays are taken from the ideal clock, while the registers behind
the ports sit at the end of the unit's clock tree, about 145 ps later at the
slow corner. Every register that an input reaches through a few cells
therefore needs hold buffers, often thousands of them in one unit. The flow's
repair stops at a fifth of the instances in each call, so
``layout/hold_repair.tcl`` runs a second hold repair after the clock tree
with a higher limit. Where a hold end still misses, that repair may take
setup slack from the paths through it, and the slow corner then judges the
result. Hold is repaired to a margin of 30 ps, because the
extracted wires of the final report take up to 14 ps more hold slack at the
fast corner than the global-route estimate that repair works on.

A run that needs settings of its own has them in ``layout/runs/<run>.mk``,
which ``layout/config.mk`` reads ahead of its defaults:

============  ===========================================================
run           settings
============  ===========================================================
``apb``       45% utilization and 0.60 placement density, a denser die for
``hp``        the two smallest units
``fover``     pins two tracks apart, because the unit has over 4,600 ports
``voq_mgmt``  20% utilization, 0.40 placement density and 64 router
              passes, because 24 passes left nets unrouted
``voq_ds``    the settings of ``voq_mgmt``, whose unit it lays out with
              more rows
``voq_up``    the same, and the clock skew bounded to 100 ps, because the
              tree builder put its input registers 453 ps down the tree
``sbuf``      macros placed by ``layout/macro_grid.tcl`` in bit slices,
              because the macro placer had not placed its banks after 22
              minutes, and the die, placement density and router passes of
              ``voq_mgmt``
``dll_up``    macros placed by ``layout/macro_grid.tcl``, because it has
              41 of them
``ort``       macros placed by ``layout/macro_grid.tcl``, because the
              macro placer had not placed its six register files after 27
              minutes
============  ===========================================================

``layout/macro_grid.tcl`` is the flow's ``MACRO_PLACEMENT_TCL``. It sorts
the macros by name, so that the banks of one array stand together, or by
the column of the array they hold where ``MACRO_GRID_ORDER`` is ``column``,
and stacks them in columns, 10 um apart at least. The width that the columns
leave is shared out as channels of standard cells, one to the left of each
column, where the macros have their pins. The macros are fixed, and the
macro placer then leaves them where they are. The positions are snapped to
2.16 um vertically, a multiple of the row height and of the M4 pitch, so
the pins stay on their tracks.

A run passes when every net is routed, the router reports no violation, no
setup, hold, recovery or removal slack is negative at either corner, every
asynchronous set or clear has its recovery and removal checks, and the routed
netlist is proved equal to the unit's RTL. ``layout/signoff.tcl`` writes the
worst slack of all paths and of the asynchronous path group (recovery and
removal) at each corner, the count of unrouted nets, and the count of
asynchronous set and clear pins of registers that are checked. A pin held by
a tie cell needs no check, and the synchronizer wrappers are left out,
because their paths are false by the constraints. A run with any other pin
unchecked, or without a recovery or removal figure, fails. The runner copies
the figures to ``build/pnr/<run>/signoff.txt``. The routed netlists are then started from
unknown state through reset in the gate-level simulator, and every one-bit
output must be known after it (``make gate``, with ``dv/gate/reset_x.py``).
The same target runs the crossbar's unit tests (``dv/unit/xbar``) on its
synthesized netlist.

Layout results
~~~~~~~~~~~~~~

The runs happen outside CI, on a shared machine. ``layout/figures.py``
reads the figures from the reports of each run (``build/pnr/<run>``) and of
its gate-level run (``build/gate/reset_<run>``). Cells leave out fill and
tap cells and the macros. The area is that of the cells and macros, and the
utilization is that area over the core. The slacks are in picoseconds, setup
and hold at the slow (WC) and fast (BC) corners. The minutes add synthesis,
layout and the equivalence check, and the memory is the peak of the three.

Current RTL and constraints
^^^^^^^^^^^^^^^^^^^^^^^^^^^

These runs lay out the current RTL, whose last change is ``410d610``, with
the constraints above. Each was made on a copy of a tree that holds the RTL
of the commit in its row, and in that tree the RTL of the unit is its current
RTL. The failover engine, the three ingress variants, the x8 data link layer
and the tracker were laid out on ``75a374b`` from 21:00 UTC on 24 December
2026, up to three at a time with two to four threads each, beside
simulations, and the x16 data link layer on ``fa6ed19`` at 23:48 UTC with
four threads beside a CI run. The credit manager was laid out on ``8f6b182`` on 23 December from 10:38
UTC with two threads, beside the tracker's run and simulations. The ordering queues, the configuration space
and the error unit were laid out on ``374f27c`` and the egress on
``18f98c1`` from 23:58 UTC on 22 December 2026 to 01:03 UTC on 23 December,
three to four at a time with two threads each, on a machine of eight cores
that also ran simulation. The other units have not changed since their runs,
which were made on 22 December 2026 from 15:22 UTC, two at a time with two
threads each, on a machine whose load rose to about twice its cores.
``ef3b21a`` and ``0315f57`` hold the RTL of ``169f550``, and the trees of the
runs on ``94a38f0`` also held the single-port RAM wrapper of ``2323456``,
which the shared buffer alone uses. Each row comes from ``make pnr
PNR_RUNS=<run>`` with these settings, and its last column from ``make gate
GATE_RUNS=<run>``. Recovery and removal are the worst slack of
the asynchronous path group over both corners, and clears counts the
asynchronous clear pins that have both checks.

========  =======  =======  ======  ======  ====  =====  ====  =====  ====  ========  =======  ======  ======  ===========  ====  ====  ======  ======
run       RTL      cells    macros  area    util  setup  hold  setup  hold  recovery  removal  clears  router  equivalence  min   peak  layout  reset
                                    um2           WC     WC    BC     BC                               faults                     GB            from X
========  =======  =======  ======  ======  ====  =====  ====  =====  ====  ========  =======  ======  ======  ===========  ====  ====  ======  ======
apb       94a38f0    1,052       0     135   67%  1,538  47.0  1,717  28.6     1,688     31.8      52       0  proved        0.0   0.4  pass    pass
hp        0315f57    2,845       0     382   55%  1,248  50.3  1,587  28.4     1,606     48.3     445       0  proved        0.2   0.4  pass    pass
fover     75a374b   34,955       8   6,572   44%    424  48.9  1,028  19.1     1,588     58.1     369       0  proved        2.6   0.6  pass    pass
cont      ef3b21a    5,671       0     593   49%    686  54.5  1,152  29.1     1,621     52.4      70       0  proved        0.5   0.4  pass    pass
xbar      ef3b21a   29,414       0   3,346   42%    183  59.4    799  28.1     1,663     39.4     147       0  proved        2.5   1.2  pass    pass
err       374f27c   22,859       0   2,864   46%  1,020  63.9  1,540  27.4     1,534     52.7   2,385       0  proved        0.4   0.5  pass    pass
cfg       374f27c   18,117       0   2,219   42%    884  60.1  1,144  29.4     1,533     42.9   1,711       0  proved        0.4   0.5  pass    pass
credit    8f6b182   36,080       0   4,663   38%    461  89.4  1,153  28.8     1,306     58.6   3,917       0  proved        2.3   1.3  pass    pass
ing_mgmt  75a374b   18,385       0   2,324   38%  1,294  71.6  1,337  27.7     1,619     61.4     156       0  proved        1.3   0.9  pass    pass
ing_ds    75a374b   70,437       0   9,122   39%    231  85.7  1,029  27.2     1,223     93.5     512       0  proved        6.0   1.7  pass    pass
ing_up    75a374b  122,843       0  15,937   39%    177  74.5    953  25.2     1,316     92.8     586       0  proved       10.0   2.8  pass    pass
voq_mgmt  374f27c   94,369       4  12,973   25%    355  78.5  1,178  26.5       995     62.6   1,703       0  proved        3.1   2.5  pass    pass
voq_ds    374f27c  201,693       4  26,983   25%    166  53.5  1,089  27.9       916    101.0   2,287       0  proved        9.7   3.7  pass    pass
voq_up    374f27c  349,261       4  46,688   25%     54  83.7  1,050  24.2       536    118.8   3,072       0  proved       26.2   5.9  pass    pass
egr_mgmt  18f98c1   20,876       0   2,615   38%    964  89.8  1,459  26.8     1,612     58.5     281       0  proved        0.5   0.6  pass    pass
egr_ds    18f98c1  110,793       0  13,863   40%    194  88.1  1,106  27.2     1,190     78.1   1,413       0  proved        3.1   2.0  pass    pass
egr_up    18f98c1  154,188       0  18,933   42%     39  83.5  1,036  27.1     1,114     85.0   1,561       0  proved        5.6   2.7  pass    pass
dll_ds    75a374b   99,817      21  21,447   35%     57  85.4    767  26.2     1,106    129.2   1,068       0  proved        6.6   2.9  pass    pass
dll_up    fa6ed19  242,665      41  45,707   37%    -39  82.5    719  23.1       409     88.3   1,291       0  proved       20.0   5.7  fail    pass
========  =======  =======  ======  ======  ====  =====  ====  =====  ====  ========  =======  ======  ======  ===========  ====  ====  ======  ======

Every run routes without a router fault, meets hold, recovery and removal
at both corners, is proved equal to its RTL, and leaves reset with every
one-bit output known. Every run but ``dll_up`` meets setup at both corners. In each unit the clears counted are exactly its
registers with an asynchronous reset, one pin each, and no other clear is
left without a check. In ``apb`` the seven clears of its synchronizer
wrappers are left out, as their paths are false. The outputs below, each
wider than one bit, stay unknown after reset in the start from X, which the
check allows.

========  ==============================================================
run       outputs
========  ==============================================================
apb       ``apb_cfg_addr``, ``apb_cfg_strb``, ``apb_cfg_wdata``
fover     ``fo_egr_cls``, ``fo_egr_cnt``, ``fo_egr_data``,
          ``fo_egr_dcred``, ``fo_egr_eop``, ``fo_egr_sop``
cont      ``cont_ing_inj_hdr``
cfg       ``cfg_err_acc_be``, ``cfg_err_acc_dw``, ``cfg_err_acc_fn``,
          ``cfg_err_acc_wdata``, ``cfg_err_hlog``, ``cfg_ing_data``
ing_mgmt  ``ing_cred_ret_cls``, ``ing_cred_ret_data``,
          ``ing_cred_rx_cls``, ``ing_cred_rx_data``, ``ing_err_hlog``,
          ``ing_err_msg_code``, ``ing_voq_close_digest``,
          ``ing_voq_close_ncell``, ``ing_voq_drop_cls``,
          ``ing_voq_drop_ncell``, ``ing_voq_link_desc``
ing_ds    ``ing_cred_ret_cls``, ``ing_cred_ret_data``,
          ``ing_cred_rx_cls``, ``ing_cred_rx_data``, ``ing_err_hlog``,
          ``ing_err_msg_code``, ``ing_err_msg_fn``, ``ing_ort_cl_idx``,
          ``ing_ort_cl_tbl``, ``ing_ort_lk_hdr``, ``ing_sb_wr_cls``,
          ``ing_sb_wr_data``, ``ing_sb_wr_par``,
          ``ing_voq_close_cells``, ``ing_voq_close_digest``,
          ``ing_voq_close_ncell``, ``ing_voq_drop_cells``,
          ``ing_voq_drop_cls``, ``ing_voq_drop_ncell``,
          ``ing_voq_link_desc``
ing_up    ``ing_cred_ret_cls``, ``ing_cred_ret_data``,
          ``ing_cred_rx_cls``, ``ing_cred_rx_data``, ``ing_err_hlog``,
          ``ing_err_msg_code``, ``ing_ort_cl_idx``, ``ing_ort_cl_tbl``,
          ``ing_ort_lk_hdr``, ``ing_sb_wr_cls``, ``ing_sb_wr_data``,
          ``ing_sb_wr_par``, ``ing_voq_close_cells``,
          ``ing_voq_close_digest``, ``ing_voq_close_ncell``,
          ``ing_voq_drop_cells``, ``ing_voq_drop_cls``,
          ``ing_voq_drop_ncell``, ``ing_voq_link_desc``
voq_mgmt  ``voq_xb_ans_desc``, ``voq_xb_bc_desc``, ``voq_xb_bc_idx``,
          ``voq_xb_cand_dcred``
voq_ds    ``voq_xb_ans_desc``, ``voq_xb_bc_desc``, ``voq_xb_bc_idx``,
          ``voq_xb_cand_dcred``
voq_up    ``voq_xb_ans_desc``, ``voq_xb_bc_desc``, ``voq_xb_bc_idx``,
          ``voq_xb_cand_dcred``
egr_mgmt  ``egr_cfg_data``, ``egr_cfg_hdr``, ``egr_cred_give_cls``,
          ``egr_cred_give_data``, ``egr_err_hlog``,
          ``egr_ort_free_idx``, ``egr_ort_key_hdr``,
          ``egr_ort_key_idx``, ``egr_xb_commit_idx``,
          ``egr_xb_commit_src``, ``egr_xb_rb_idx``
egr_ds    ``egr_cont_err_hdr``, ``egr_cont_np_hdr``,
          ``egr_cred_give_cls``, ``egr_cred_give_data``,
          ``egr_dll_data``, ``egr_err_hlog``, ``egr_ort_free_idx``,
          ``egr_ort_key_hdr``, ``egr_ort_key_idx``, ``egr_ort_qk_idx``,
          ``egr_xb_commit_idx``, ``egr_xb_commit_src``,
          ``egr_xb_rb_idx``
egr_up    ``egr_cont_err_hdr``, ``egr_cont_np_hdr``,
          ``egr_cred_give_cls``, ``egr_cred_give_data``,
          ``egr_dll_data``, ``egr_err_hlog``, ``egr_ort_free_idx``,
          ``egr_ort_key_hdr``, ``egr_ort_key_idx``, ``egr_ort_qk_idx``,
          ``egr_xb_commit_idx``, ``egr_xb_commit_src``,
          ``egr_xb_rb_idx``
dll_ds    ``dll_fo_rd_cnt``, ``dll_fo_rd_data``, ``dll_ing_data``
dll_up    ``dll_fo_rd_cnt``, ``dll_fo_rd_data``, ``dll_ing_data``
========  ==============================================================

The worst setup path of ``dll_up`` runs from the replay reader's bank
rotation ``u_rply.rs_rot_q`` through the multiplexer over the replay banks'
read data and its SECDED check to the output ``dll_fo_rd_bad``, which leaves
the unit without a flip-flop. The output is timed from the ideal clock, so
the clock latency of ``rs_rot_q`` (about 500 ps) counts in full. On
``aabc27d`` it met the clock with 33 ps to spare after the repair that
follows global routing. On the current RTL, whose logic on that path is
unchanged, it missed by 35 ps on ``75a374b`` with the same settings, by
66 ps on ``42c225a`` with setup repaired to a margin of 50 ps, and by 39 ps
on ``fa6ed19`` with the clock skew bounded to 100 ps, which
``layout/runs/dll_up.mk`` keeps. Every other check of the three runs passes.
The tracker's runs miss setup and
recovery (below).

``voq_up`` is laid out with the clock skew bounded to 100 ps (``CTS_ARGS`` in
``layout/runs/voq_up.mk``), which gives its tree 376 to 440 ps of latency
and 64 ps of skew. Without the bound, a run on ``b244430`` missed setup at
the slow corner by 69 ps on the path from the input ``ing_voq_link_desc``
into ``u_store.desc_row_p1``, because the tree builder had spent 243 ps of
skew on setup and put those registers 453 ps down the tree.

The runs below did not pass. Their cells are those of synthesis, the
minutes run from the start of synthesis to the stop, and the memory is the
peak seen until then.

========================  =======  =======  ======  =====  ==============================  ===  ====
run                       RTL      cells    macros  die    reached                         min  peak
                                                    (um)                                        GB
========================  =======  =======  ======  =====  ==============================  ===  ====
``ort``, fourth           75a374b  902,147       6     --  final report, setup -1,147 ps,  147  18.2
                                                           recovery -85 ps, equivalence
                                                           undecided, reset from X fails
``ort``, third            8f6b182  900,889       6     --  final report, setup -1,042 ps,  135  19.2
                                                           recovery -161 ps, equivalence
                                                           undecided, reset from X fails
``ort``, second           0df43d4  859,071       6    646  final report, setup -673 ps,     47  18.9
                                                           recovery -198 ps, no GDS
``ort``, first            169f550  704,338       6    586  clock tree stage, setup repair   14   7.9
                                                           at -683 ps
``sbuf``, bank order      2323456  238,896     128    496  clock tree stage, hold repair    36   5.3
``sbuf``, slice order     b2947ce  238,896     128    496  global routing, 962,896 tracks   37   5.8
                                                           over on 711,522 edges
``sbuf``, at 20%          ded2499  238,896     128    607  global routing, 151,174 tracks   36   5.9
                                                           over on 95,763 edges
========================  =======  =======  ======  =====  ==============================  ===  ====

The third ``ort`` run lays out ``8f6b182``, the tracker's current RTL. It
was started at 09:27 UTC on 23 December 2026 with six threads
(``PNR_CORES=6``, ``SYNTH_THREADS=6``, ``EQ_THREADS=4``) beside simulations
and, from 10:38, the ingress runs. Synthesis took 5.3 minutes and 5.3 GB,
and the whole run 135 minutes with a peak of 19.2 GB. Every net is routed
without a router fault, and hold and removal are met at both corners. Setup
misses by 1,042 ps at the slow corner, on the path from the input
``egr_ort_qk_key`` through the compare with every quarantined entry into
``u_up.g_quar.sup_idx_q``, and recovery by 161 ps, from ``rst_n`` into
``g_slot[3].u_slot.u_walk.walk_dbe_q``. The equivalence check stopped at its
wall-time budget after 30 minutes with 34,177 compare points undecided, so
it proved nothing. ``make gate GATE_RUNS=ort`` started the routed netlist
from X and failed: the output ``ort_fo_walk_bad`` stays unknown after reset,
because the walk's output register ``walk_out_bad_q`` has no reset and is
qualified by ``ort_fo_walk_valid`` only. The run is the third attempt of the
tracker's layout and is listed in doc/known_issues.rst with these figures.
Its die size is not given, because its layout databases were deleted after
the run to keep the shared disk from filling; it was sized for 30%
utilization, with 129,945 um2 of cells.

The second ``ort`` run lays out ``0df43d4``, whose tracker RTL is that of
``36bde69``. It was started at 01:00 UTC on 23 December 2026 with four
threads (``PNR_CORES=4``, ``SYNTH_THREADS=4``, ``EQ_THREADS=4``) beside the
runs above. Synthesis took 3.5 minutes and 4.5 GB. Global placement took
7 minutes and 8.1 GB, the clock tree stage 6 minutes and 9.8 GB, global
routing 14 minutes and 14.6 GB, and detailed routing 7 minutes and 18.9 GB.
Every net is routed without a router fault, and hold and removal are met at
both corners (7.7 ps of hold slack at the fast corner). Setup misses by
673 ps at the slow corner, on the path from the registered key of a lookup
(``sh_key_p1``) into the stale completion counts (``stale_count_q``). It
had missed by 1,614 ps before the setup repair of the clock tree stage. Recovery misses by 198 ps
at the slow corner, from ``rst_n`` into ``u_up.u_walk.walk_dbe_q``. The
shared disk filled while the final GDS was being written, at 01:46, so the
flow stopped there and the routed netlist that the run hands on was left
empty. The equivalence check therefore proved nothing, and ``make gate
GATE_RUNS=ort`` found no module to start from X.

The first trial laid out the RTL of ``169f550``, before the tracker's
changes of ``94a38f0`` and ``b244430``. It was started at 16:01 UTC on
22 December with four threads and stopped at 16:15 in the setup repair of
the clock tree stage, when it held 7.9 GB and was still growing, to keep it
under 8 GB on the shared machine. The repair had brought setup at the slow
corner from -1,262 ps to -683 ps, on the path from the input
``egr_ort_qk_key`` through its compare with the key of every quarantined
entry of the upstream table into ``u_up.g_quar.hold_q``.

Each bank of the shared buffer used to be one macro of 32 x 576 bits,
whose 1,160 pins on one edge made it 169 um tall and, with the width of at
least a sixth of the height, 28 um wide, six times the area that its bits
take. The 32 banks filled 152,000 of the 183,000 um2 of the unit, spread it
over a die of 784 um, and its run with the earlier constraints was stopped
in global placement at -3,260 ps. The wrapper now splits a single-port array
into columns of at most 144 bits, so each bank is four macros of
32 x 144 bits (7.5 by 44.5 um), and the 128 macros take 42,489 um2. Every
reader selects its cell from every bank, and every bank its write data from
every writer, 576 bits wide, which makes the unit's wiring dense.

With the macros in bank order (``2323456``) global placement swelled at
1.85 times the routing target with 20 m of wire, and setup missed by
2,049 ps after detailed placement. That run was stopped at 16:41 in the
clock tree stage to free its cores. With the macros grouped by bit slice
(``MACRO_GRID_ORDER = column``, ``b2947ce``) the wire fell to 11 m and the
estimate to 1.41 of the target. That run met setup after the clock tree
stage with 7 ps to spare, but missed hold by 498 ps from the inputs
``voq_sb_free_cls`` into ``u_acct.used_q``, whose registers sat 700 ps down
the clock tree, and the global router still lacked tracks on 100,819 edges
after ten of its extra passes, when it was stopped at 17:05. A third run (``ded2499``, started at 17:06 with three threads) gives the
unit 20% utilization, a placement density of 0.40 and 64 router passes, the
settings of the ordering queues, on a die of 607 um. It met setup after the
clock tree stage with 4 ps to spare and missed hold by 843 ps from the
inputs ``voq_sb_free_cell`` into ``u_alloc.free_cell_p1``, whose registers
sit 870 ps down the clock tree (about 145 ps in the other units). Its
global router stopped at 17:42 after 13 extra passes with 151,174 tracks
over on 95,763 edges (GRT-0116), so the flow ended there. The unit needs
fewer wires between its banks and ports, from the RTL or from a
floorplan that places each slice's multiplexers between its banks and its
ports, before it can be routed.

Not yet measured
----------------

Synthesis times setup at the slow corner only. Hold, the minimum port delays
and the fast corner are first timed in layout. The figures above leave out the
RAMs and their access times, which come in with the macros.
