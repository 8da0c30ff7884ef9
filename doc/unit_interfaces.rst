Unit interfaces
===============

Every signal below is named from the driving unit to the receiving unit
(``dll_ing_valid`` is driven by ``cs_dll`` into ``cs_ing``). Widths use the
localparams of ``rtl/include``. W is the dwords per beat of the port (16 for
x8, 32 for x16), CW is ``$clog2(W) + 1``. Units with one instance per port
carry the scalar form, and the widths below are those of one instance. Shared
units carry each port's signals packed into a vector, port ``p`` at slice
``p``. Ports are numbered UP0 = 0, UP1 = 1, DS0 to DS7 = 2 to 9 and MGMT =
``NUM_SLOTS + 2``. Sources (ingresses) and egresses are numbered like the
ports, and there are NS = NE = ``NUM_SLOTS + 3`` of each. Targets are numbered
UP = 0, DS0 to DS7 = 1 to 8 and MGMT = ``NUM_SLOTS + 1``, NT =
``NUM_SLOTS + 2`` in all. Classes are P = 0, NP = 1 and Cpl = 2. N is
``NUM_SLOTS``, NL is ``NUM_SLOTS + 2`` (the ports with a link) and NF is
``NUM_SLOTS + 1`` (the bridges).

Signals that exist per slot only are packed with slot ``k`` at slice ``k``.
Where a unit page describes an interface in full, the table here is kept
short and names that page.

A dword holds four stream bytes, the first in bits 31:24, which is the order
in which the PCI Express Base Specification draws its headers. Dword ``i`` of
a beat sits in bits ``32*i+31:32*i``.

Receive TLP stream (cs_dll to cs_ing)
-------------------------------------

The data link layer strips the sequence and LCRC dwords and hands the ingress
one TLP at a time, header dword 0 in dword 0 of the first beat. A beat carries
at most one TLP.

=============  =====  =========================================================
signal         width  meaning
=============  =====  =========================================================
dll_ing_valid  1      beat valid
dll_ing_sop    1      first beat of a TLP
dll_ing_eop    1      last beat of a TLP
dll_ing_data   W*32   dwords of the beat
dll_ing_cnt    CW     valid dwords in the beat, W - 1 on a first beat and W on
                      a later beat that is not the last
dll_ing_bad    1      with ``eop``: discard the TLP (LCRC error, nullified,
                      duplicate or out of sequence)
ing_dll_ready  1      the ingress takes the beat
=============  =====  =========================================================

The first beat of a TLP carries TLP dwords 0 to W - 2 and every later beat W
dwords, so beat k ends with TLP dword (k + 1)W - 2, which is the last dword of
receive beat k when the TLP starts a receive beat (the sequence dword comes
first). A beat is passed on as soon as the receive beat that completes it has
arrived. A beat that is not the last leaves without the dword behind it when
the header's Fmt, Length and TD put the end of the TLP further on. If the
stream then ends earlier than the header says, the TLP closes with a last beat
whose ``cnt`` is 0. Such a TLP is malformed or fails its LCRC, and ``cnt`` is
never 0 on any other beat.

The LCRC result travels with the last beat, so the ingress never waits for it
after ``eop``. In cut-through the header beat reaches the ingress before the
LCRC is known. ``valid`` may drop between beats of one TLP. While ``ready`` is
low the TLPs wait in the receive FIFO. When the link goes down inside a TLP,
the data link layer ends it with one extra beat that has ``eop`` and ``bad``
set, ``cnt`` = 1 and undefined data.

Transmit TLP stream (cs_egr to cs_dll)
--------------------------------------

===============  =====  =======================================================
signal           width  meaning
===============  =====  =======================================================
egr_dll_valid    1      beat valid
egr_dll_sop      1      first beat, header dword 0 in dword 0
egr_dll_eop      1      last beat
egr_dll_data     W*32   dwords of the beat
egr_dll_cnt      CW     valid dwords in the beat
egr_dll_nullify  1      with ``eop``: end the TLP with EDB and inverted LCRC
dll_egr_ready    1      the data link layer takes the beat
dll_egr_commit   1      pulse: the last dword of the oldest uncommitted, non-
                        nullified TLP has entered the replay buffer
dll_egr_active   1      the link is in DL_Active
===============  =====  =======================================================

Once a TLP's first beat has been taken, ``egr_dll_valid`` stays high in every
cycle until its last beat has been taken, so the transmit packer never has to
open a gap. A nullified TLP consumes no sequence number, never enters the
replay buffer and produces no commit. A TLP in progress when the link leaves
DL_Active is taken to its end and dropped, so it never commits. A TLP whose
first beat has not been taken when the link leaves DL_Active is withdrawn by
the egress, which sends no closing beat for it. Its entry is rolled back with
the other uncommitted ones, so the next link partner never receives it. A
failover TLP whose first beat has not been taken may also be withdrawn when
the failover engine withdraws it, and has then taken no credit and no entry.

Flow control (cs_dll and cs_credit)
-----------------------------------

===================  =====  ====================================================
signal               width  meaning
===================  =====  ====================================================
dll_cred_fc_valid    1      an InitFC1, InitFC2 or UpdateFC DLLP was received
dll_cred_fc_init     1      it was InitFC1 or InitFC2
dll_cred_fc_cls      2      its class
dll_cred_fc_hdr      8      HdrFC field as received
dll_cred_fc_data     12     DataFC field as received
dll_cred_dl_active   1      the port is in DL_Active
dll_cred_rx_start    1      the ingress took the first beat of a received TLP
dll_cred_rx_drained  1      the port is down and its receive drain has ended
cred_dll_adv_hdr     3*8    header credits allocated to the partner, per class
cred_dll_adv_data    3*12   data credits allocated to the partner, per class
cred_dll_upd_req     3      pulse: send an UpdateFC of this class
===================  =====  ====================================================

A value of zero in InitFC means infinite credits, as in the specification.
The data link layer sends the current ``cred_dll_adv_*`` values in InitFC and
UpdateFC DLLPs, capped by the bound of its receive FIFO (Data link layer
(cs_dll), Receive FIFO bound). It also sends an UpdateFC of every class on its
own timer. The credit manager serves UP0, UP1 and the slots, and MGMT has no
flow control.

Link state (cs_dll to other units)
----------------------------------

The DL_Active state of every port is taken from ``dll_egr_active`` and fanned
out by the top level. ``dll_egr_active`` is a flop of the data link layer's
control (``dl_active_q``), set and cleared with its DL_Active state, so every
unit takes it straight from a register. The replay state comes from
``dll_rply_empty``.

==================  =====  =====================================================
signal              width  meaning
==================  =====  =====================================================
dll_ing_dl_up       N      DL_Active of each slot, to every ingress
dll_cont_active     N      DL_Active of each slot, to cs_cont
dll_hp_dl_active    N      DL_Active of each slot, to cs_hp
dll_cfg_dl_active   NL     DL_Active of UP0, UP1 and the slots, to cs_cfg
mac_cfg_link_speed  4*NL   ``up_link_speed`` and ``ds_link_speed`` of the top
                           level in port order, to cs_cfg
mac_cfg_link_width  6*NL   ``up_link_width`` and ``ds_link_width`` of the top
                           level in port order, to cs_cfg
dll_fo_active       2      DL_Active of UP0 and UP1, to cs_fover
dll_fo_rply_empty   2      ``dll_rply_empty`` of UP0 and UP1: no TLP is
                           unacknowledged, to cs_fover
==================  =====  =====================================================

Cell write (cs_ing to cs_sbuf)
------------------------------

An x8 ingress owns one writer, an x16 ingress two (writers ``2p`` and
``2p+1`` of the packed vectors for UP ``p``, ``4 + k`` for DS ``k``), so the
shared buffer has ``NUM_SLOTS + 4`` writers. The widths are per writer. The
MGMT ingress owns none.

==============  =====  ========================================================
signal          width  meaning
==============  =====  ========================================================
ing_sb_wr_req   1      the writer will present a cell in the next cycle
ing_sb_wr_cls   2      class of the TLP, for the reservation count
ing_sb_wr_excl  32     banks that already hold cells of this TLP
sb_ing_wr_gnt   1      registered: the cell presented now is written
sb_ing_wr_cell  12     the cell it is written to, ``{bank, row}``
ing_sb_wr_data  512    cell data, presented in the ``gnt`` cycle
ing_sb_wr_par   16     even parity of each dword of ``wr_data``
==============  =====  ========================================================

A request in cycle t is granted in cycle t+1 at the earliest. The writer holds
``req`` and keeps its data ready until ``gnt``. A writer that keeps ``req``
high in a ``gnt`` cycle asks for its next cell, so one writer can write a cell
in every cycle. The allocator prefers banks outside ``excl``, and uses one of
them only when no other bank with a free cell is readable.

Cell read (cs_egr to cs_sbuf)
-----------------------------

An x8 egress owns one reader, an x16 egress two, numbered like the writers.
The widths are per reader.

================  =====  ======================================================
signal            width  meaning
================  =====  ======================================================
egr_sb_rd_req     1      read the cell ``egr_sb_rd_cell``
egr_sb_rd_cell    12     cell to read
sb_egr_rd_gnt     1      same cycle: the request is taken
sb_egr_rd_valid   1      read data, ``CS_SB_RD_LAT`` (4) cycles after ``gnt``
sb_egr_rd_data    512    corrected cell data
sb_egr_rd_par     16     even parity of each dword, generated after correction
sb_egr_rd_uncorr  1      the cell had an uncorrectable error
================  =====  ======================================================

``egr_sb_rd_req`` comes from a register of the egress, because the arbiter
answers in the same cycle. Data returns in grant order.

Cell free (cs_voq to cs_sbuf)
-----------------------------

The ordering queues of each ingress own as many free ports as the ingress has
writers (``NUM_FREE``), numbered like the writers. The widths are per free
port.

=================  =====  =====================================================
signal             width  meaning
=================  =====  =====================================================
voq_sb_free_valid  1      return a cell to its bank's free list
voq_sb_free_cell   12     the cell
voq_sb_free_cls    2      class it was counted against
=================  =====  =====================================================

Buffer occupancy (cs_sbuf to cs_credit)
---------------------------------------

The counters are described in Shared buffer (cs_sbuf).

=================  =======  ===================================================
signal             width    meaning
=================  =======  ===================================================
sb_cred_pool_free  13       free cells of the shared pool
sb_cred_used       NL*3*13  cells in use, port p class c at slice 3p + c, not
                            connected
sb_init_done       1        the free lists are ready, holds every link down
                            until set
=================  =======  ===================================================

Descriptor link and close (cs_ing to cs_voq)
--------------------------------------------

====================  =====  ==================================================
signal                width  meaning
====================  =====  ==================================================
voq_ing_link_ready    1      a descriptor entry is free
voq_ing_link_idx      8      the entry the next link will take
ing_voq_link_valid    1      link a descriptor
ing_voq_link_desc     320    descriptor fields, ``rtl/include/cs_desc.vh``
ing_voq_link_tmask    NT     target mask of a broadcast, zero for unicast
ing_voq_close_valid   1      the open TLP has closed
ing_voq_close_idx     8      its entry
ing_voq_close_cells   96     its final cell list
ing_voq_close_ncell   4      its cell count
ing_voq_close_bad     1      it turned out bad and is dropped
ing_voq_close_digest  32     its digest, unknown at the link
ing_voq_drop_valid    1      free cells of a TLP that was never linked
voq_ing_drop_ready    1      the queues take the drop in this cycle
ing_voq_drop_cells    96     their list
ing_voq_drop_ncell    4      their count
ing_voq_drop_cls      2      their class
====================  =====  ==================================================

A store-and-forward TLP is linked when its LCRC has passed, with its full cell
list and the CT bit clear, and never closes. A cut-through TLP is linked when
its header is parsed, with the CT bit set, and closes once. A bad close of an
unissued descriptor frees it and its cells when it reaches ``issue``. A bad
close of an issued one is nullified by the egress, which then commits it with
``drop`` set.

``voq_ing_link_ready`` and ``voq_ing_link_idx`` are registered, and a link
takes the entry shown in its own cycle. ``voq_ing_drop_ready`` is registered
too, and a drop that meets it low is held unchanged until it is high. A link in the cycle of a close is held
one cycle inside the queues. Descriptor bit 294, the first spare bit
(``CS_D_NOCRED_BIT``), marks a descriptor whose commit returns no local
credits (completions that the ingress generates or that are injected). The
queues return no credits for a bad close or a drop either.

Open-TLP bus (cs_ing to cs_xbar to cs_egr)
------------------------------------------

Each ingress publishes its one open TLP on ``ing_ct``, which the top level
packs into ``ing_xb_ct`` (source ``s`` at slice ``s``) and the crossbar passes
unchanged to every egress as ``xb_egr_ct``.

======  =====  ================================================================
field   bits   meaning
======  =====  ================================================================
index   7:0    descriptor entry of the open TLP
ncells  11:8   cells published so far
cell    23:12  the newest cell
open    24     a TLP is open
closed  25     the TLP has closed, ``ncells`` is final
bad     26     with ``closed``: the TLP turned out bad
digest  58:27  with ``closed``: the TLP's digest, as written to the descriptor
======  =====  ================================================================

=========  ============  ======================================================
signal     width         meaning
=========  ============  ======================================================
ing_ct     CS_CT_W (59)  open-TLP bus of one ingress
ing_xb_ct  NS*CS_CT_W    the same, packed at the crossbar
xb_egr_ct  NS*CS_CT_W    every ingress's bus, to every egress
=========  ============  ======================================================

Cells are published one per cycle in list order. The descriptor store is
written in the cycle in which ``ing_ct`` shows the TLP closed.

Queue requests (cs_voq and cs_xbar)
-----------------------------------

These signals are described in full in Ordering queues (cs_voq), Interface to
the crossbar. Widths are per source. At the crossbar source ``s`` sits at
slice ``s`` and commit or rollback port ``e`` of source ``s`` at slice
``s*NE + e``.

===================  ======  ==================================================
signal               width   meaning
===================  ======  ==================================================
voq_xb_cand          NT*3    queue 3t + c has a head that may leave
voq_xb_cand_dcred    NT*3*6  data credits of that head
xb_voq_req_valid     1       request the head of a queue
xb_voq_req_tgt       4       its target
xb_voq_req_cls       2       its class
voq_xb_ans_valid     1       answer, ``CS_DESC_RD_LAT`` cycles after the
                             request
voq_xb_ans_acc       1       accepted, the descriptor follows
voq_xb_ans_desc      320     corrected descriptor
voq_xb_ans_idx       8       its entry
voq_xb_ans_uncorr    1       uncorrectable entry
voq_xb_bc_offer      NT      the posted head of target t is a broadcast
xb_voq_bc_req        NT      target t takes its broadcast on the take port
voq_xb_bc_acc        NT      take of target t accepted, ``CS_DESC_RD_LAT``
                             cycles after it
voq_xb_bc_idx        8       entry of the accepted broadcast
voq_xb_bc_desc       320     its descriptor
xb_voq_commit_valid  NE      commit from egress e
xb_voq_commit_idx    NE*8    entry
xb_voq_commit_drop   NE      the egress dropped it, freed like a sent entry
xb_voq_rb_valid      NE      rollback from egress e
xb_voq_rb_cls        NE*2    class of the queue
xb_voq_rb_idx        NE*8    oldest returned entry
===================  ======  ==================================================

Issue, commit and rollback (cs_xbar and cs_egr)
-----------------------------------------------

The crossbar joins the ordering queues of every source to every egress. For
the UP target it offers egress UP0 only sources bound to UP0 and egress UP1
only those bound to UP1. Widths are per egress. At the crossbar egress ``e``
sits at slice ``e`` of every vector.

===================  ==========  ==============================================
signal               width       meaning
===================  ==========  ==============================================
xb_egr_cand          NS*3        the head at ``issue`` of (source, class)
                                 exists and its ordering rule lets it leave,
                                 bit 3s + c
xb_egr_cand_dcred    NS*3*6      data credits of that head
egr_xb_req_valid     1           request the head of (source, class)
egr_xb_req_src       4           source
egr_xb_req_cls       2           class
xb_egr_req_done      1           the source answered the oldest request
xb_egr_req_acc       1           with ``done``: accepted, the descriptor
                                 follows
xb_egr_desc_valid    1           descriptor of an accepted request
xb_egr_desc          320         descriptor fields after correction
xb_egr_desc_src      4           its source
xb_egr_desc_idx      8           its entry
xb_egr_desc_uncorr   1           the entry had an uncorrectable error
xb_egr_ct            NS*CS_CT_W  every ingress's open-TLP bus
egr_xb_commit_valid  1           commit an issued descriptor
egr_xb_commit_src    4           its source
egr_xb_commit_idx    8           its entry
egr_xb_commit_drop   1           it was dropped, not sent
egr_xb_rb_valid      1           set ``issue`` of (source, class) back
egr_xb_rb_src        4           source
egr_xb_rb_cls        2           class
egr_xb_rb_idx        8           oldest returned entry of that queue
===================  ==========  ==============================================

A request is answered ``CS_DESC_RD_LAT`` cycles after it is made, in order.
A source accepts at most one request per cycle, rotating among the egresses
that ask it, so its descriptor store needs a single read port. Requests for a
source that is not bound to the asking upstream egress, or that is held, are
answered with ``done`` and no ``acc``. The answer is the grant: in the cycle
after ``acc`` the egress takes the partner credits and the tracker entry. An
egress has at most one request per class outstanding and at most two in all.
The candidate vector already reflects an accepted request in the cycle after
``acc``, and a queue can be granted in consecutive cycles.

Commits of one egress come in the order of issue. A rollback is one
``egr_xb_rb`` transfer for every (source, class) queue that the egress had
issued from since the returned descriptor, carrying that queue's oldest
returned entry. The egress sends them on consecutive cycles and takes no new
grant until it has sent them all.

Partner credits (cs_credit and cs_egr)
--------------------------------------

===================  =====  ===================================================
signal               width  meaning
===================  =====  ===================================================
cred_egr_hdr_ok      3      the partner has a header credit of the class
cred_egr_hdr_avail   3*8    header credits available, all ones for infinite
cred_egr_data_avail  3*12   data credits available, all ones for infinite
egr_cred_take_valid  1      take one header and ``take_data`` data credits
egr_cred_take_cls    2      class
egr_cred_take_data   12     data credits
egr_cred_give_valid  1      give credits back after rollback or nullify
egr_cred_give_cls    2      class
egr_cred_give_hdr    8      header credits
egr_cred_give_data   12     data credits
===================  =====  ===================================================

A take or give is seen in ``cred_egr_*`` in the next cycle. The three
offers leave registers, so they follow DL_Active one cycle late. The MGMT
egress is not connected and sees every class as infinite.

Local credits (cs_ing, cs_voq and cs_credit)
--------------------------------------------

These signals are described in full in Credit manager (cs_credit). Widths are
per port, for UP0, UP1 and the slots. The MGMT ingress and queues are not
connected.

==================  =====  ====================================================
signal              width  meaning
==================  =====  ====================================================
voq_cred_ret_valid  1      a commit returns one header credit
voq_cred_ret_cls    2      its class
voq_cred_ret_data   6      its data credits
ing_cred_rx_valid   1      the ingress keeps a received TLP
ing_cred_rx_cls     2      its class
ing_cred_rx_data    6      its data credits
ing_cred_ret_valid  1      the ingress dropped or answered a TLP, return one
                           header credit
ing_cred_ret_cls    2      its class
ing_cred_ret_data   12     its data credits
ing_cred_ret_held   1      that TLP was reported kept before (a parked
                           completion), take it off the held count
cred_ing_lim_valid  1      the port is in DL_Active and the limits are valid
cred_ing_lim_hdr    3*8    advertised header limit per class
cred_ing_lim_data   3*12   advertised data limit per class
cred_ing_inf_hdr    3      the class has infinite header credits, always zero
cred_ing_inf_data   3      the class has infinite data credits, always zero
cred_ing_rx_clr     1      the port is not in DL_Active, clear the received
                           counts
==================  =====  ====================================================

Request tracker (cs_ort)
------------------------

Egress side. Egress UP ``p`` uses the upstream table with path ``p``, egress
DS ``k`` uses table ``k``. The tracker has NL egress ports, and the MGMT
egress is not connected.

==================  =====  ====================================================
signal              width  meaning
==================  =====  ====================================================
ort_egr_rsv_ok      1      an entry is free, and on a path fewer than 512 are
                           carried by it
ort_egr_rsv_idx     10     the entry the next reservation takes
egr_ort_rsv_valid   1      reserve that entry, the cycle after the grant
egr_ort_key_valid   1      commit: write the entry
egr_ort_key_idx     10     the entry
egr_ort_key_hdr     128    the request header as sent
egr_ort_free_valid  1      rollback or drop: free the entry
egr_ort_free_idx    10     the entry
==================  =====  ====================================================

Ingress side, one port per ingress of UP0, UP1 and the slots.

===================  =====  =====================================================
signal               width  meaning
===================  =====  =====================================================
ing_ort_lk_valid     1      look up a completion header
ing_ort_lk_hdr       96     the completion's three header dwords
ing_ort_lk_tbl       4      0 for the upstream table, 1 + k for slot k's table
ing_ort_lk_upalso    1      also look up the upstream table (slot completion
                            routed to another slot)
ing_ort_lk_retry     1      the lookup is the retry of a parked TLP (UP0 and UP1)
ing_ort_lk_final     1      give the TLP up: its key was checked again at an
                            upstream egress, so the answer is stale (UP0 and UP1)
ing_ort_park_room    1      registered: a park slot is free for a park answer
                            (UP0 and UP1)
ort_ing_lk_done      1      answer, ``CS_ORT_LK_LAT`` (2) cycles after ``valid``
ort_ing_lk_hit       1      a matching entry was found and is now held
ort_ing_lk_wait      1      the entry is held or the port was busy: ask again
ort_ing_lk_park      1      a later part of a redirected peer read: park the TLP,
                            or with ``wait`` wait for a park slot (UP0 and UP1)
ort_ing_lk_path      1      path of the entry the lookup met, kept with a parked
                            TLP (0 for UP0)
ort_ing_lk_moved     1      the entry the lookup met owes copies (re-issued or
                            written off), given with ``ort_ing_lk_path``
ort_ing_lk_tbl       4      table of the match
ort_ing_lk_idx       10     entry of the match
ort_ing_lk_last      1      the completion finishes the request
ort_ing_reuse_valid  1      a key was checked at this upstream egress (a new
                            request or a poll), one per upstream port
ort_ing_reuse_key    52     that key: the parts it meets are given up
ing_ort_cl_valid     1      the completion has closed
ing_ort_cl_tbl       4      table
ing_ort_cl_idx       10     entry
ing_ort_cl_good      1      apply the update (else release the hold unchanged),
                            ignored for a voided hold
ort_ing_cl_void      1      the oldest open hit of this ingress was voided by an
                            earlier bad close: drop its completion as stale and
                            close it without good
ing_ort_ln_valid     1      a link is presented to the queues, taken or not
                            (upstream ingresses only)
===================  =====  =====================================================

A lookup that neither hits, waits nor parks marks the completion stale. Answers of one
ingress come in order, and every hit closes once, in the order of the hits.
Updates in flight on the same ingress are forwarded to its next lookup of the
entry, so the parts of a split completion pass at one per cycle. The tracker
selects the table by the ingress port and keeps the entry of each hit itself.
Its bound checker asserts that ``ing_ort_lk_tbl``, ``ing_ort_cl_tbl`` and
``ing_ort_cl_idx`` agree with that, and the logic does not read them. The MGMT
ingress never looks up.

The bus range below the upstream bridge tells a peer's completion from the
host's at the upstream lookups. The top level takes it from the configuration
vector of the upstream bridge (``cfg_br``, bridge 0).

===============  =====  ========================================================
signal           width  meaning
===============  =====  ========================================================
cfg_ort_sec_bus  8      secondary bus number of the upstream bridge
cfg_ort_sub_bus  8      subordinate bus number of the upstream bridge
===============  =====  ========================================================

Tracker walk and path counts (cs_ort and cs_fover)
--------------------------------------------------

These signals are described in full in Request tracker (cs_ort), Walk ports.

=================  =====  =====================================================
signal             width  meaning
=================  =====  =====================================================
fo_ort_walk_en     1      walk the upstream entries of one path
fo_ort_walk_path   1      the path
fo_ort_walk_ready  1      the response is taken
ort_fo_walk_valid  1      a response is presented
ort_fo_walk_idx    10     its entry
ort_fo_walk_hdr    128    the request header
ort_fo_walk_kind   2      0 read, 1 non-posted write, 2 AtomicOp
ort_fo_walk_rem    13     the remaining byte count
ort_fo_walk_idle   1      every entry of the path has been returned
ort_fo_walk_bad    1      the row failed its SECDED check: write the entry
                          off, never re-issue it
fo_ort_chk_idx     2*10   entries of walk stages 3 and 4, checked again
ort_fo_chk_live    2      one cycle later: each entry is still tracked on
                          the walked path
ort_fo_chk_rem     2*13   its remaining byte count
fo_ort_rw_valid    1      rewrite the path of an entry
fo_ort_rw_idx      10     the entry
fo_ort_rw_path     1      its new path
ort_fo_path_count  2*11   entries carried by path 0 and path 1, quarantined
                          entries not counted
fo_ort_cp_valid    1      one more copy of the entry's request is owed a
                          completion: drive it at each re-issue and write-off
fo_ort_cp_idx      10     the entry
=================  =====  =====================================================

Tracker key check (cs_ort and cs_egr)
-------------------------------------

These signals are described in full in Request tracker (cs_ort), Key check.
The egress of port ``p`` uses slice ``p``, and the management egress has
none.

=================  =====  =====================================================
signal             width  meaning
=================  =====  =====================================================
egr_ort_qk_valid   1      check the key of a non-posted request before it is
                          sent
egr_ort_qk_key     26     its requester ID and 10-bit tag
egr_ort_qk_new     1      the request is new, so its entry counts the key from
                          now on (low for a held request asked again)
egr_ort_qk_idx     10     the tracker entry reserved for the new request
ort_egr_qk_hold    1      one cycle later: the target table keeps the key, do
                          not send the request yet
=================  =====  =====================================================

Tracker walk (cs_ort and cs_cont)
---------------------------------

These signals are described in full in Request tracker (cs_ort), Walk ports.
All are per slot.

===================  =====  ===================================================
signal               width  meaning
===================  =====  ===================================================
cont_ort_walk_en     N      walk slot k's table
cont_ort_walk_ready  N      the response is taken
ort_cont_walk_valid  N      a response is presented
ort_cont_walk_idx    N*7    its entry
ort_cont_walk_hdr    N*128  the request header
ort_cont_walk_kind   N*2    its kind
ort_cont_walk_rem    N*13   the remaining byte count
ort_cont_walk_idle   N      every entry has been returned
ort_cont_walk_bad    N      the row failed its SECDED check: answer with a
                            Completer Abort built from the key
ort_cont_empty       N      the slot's table holds no entry
===================  =====  ===================================================

Completion injection (cs_cont to cs_ing)
----------------------------------------

One port per ingress of UP0, UP1 and the slots. The upstream ports take the
Completer Abort completions of a failover write-off.

==================  =====  ====================================================
signal              width  meaning
==================  =====  ====================================================
cont_ing_inj_valid  1      a synthesized completion for this ingress
cont_ing_inj_hdr    96     its header (UR or CA, no data)
cont_ing_inj_track  1      pass it through the tracker lookup, clear for a
                           drained request that was never tracked
cont_ing_inj_bad    1      the answer of a tracker row that failed its check;
                           the top level logs it, cs_ing does not take it
ing_cont_inj_ready  1      taken, between two TLPs of the data link layer
==================  =====  ====================================================

Drain (cs_cont and cs_egr)
--------------------------

The containment engine drains the slot egresses only. The upstream egresses
have ``cont_egr_drain`` tied low, and MGMT is not connected.

=================  =====  =====================================================
signal             width  meaning
=================  =====  =====================================================
cont_egr_drain     1      drain: send nothing, take every head at full rate
egr_cont_np_valid  1      a drained non-posted request
egr_cont_np_hdr    128    its header
cont_egr_np_ready  1      the synthesizer took it
=================  =====  =====================================================

Drained posted requests and completions are committed with ``drop`` set. A
drained request whose header failed its check in dword 0 or 1, or whose
descriptor was uncorrectable, is dropped as well, because its requester ID
and tag cannot be trusted.

Every egress except MGMT also offers the non-posted requests that it drops
for a header error while their requester ID and tag are intact (see Requests
with a damaged header in the interface specification). The containment
engine takes them from UP0, UP1 and every slot, whether or not the slot
drains, and injects a Completer Abort into the ingress of the same port.

====================  =====  ==================================================
signal                width  meaning
====================  =====  ==================================================
egr_cont_err_valid    1      a request dropped for a header error, to be
                             completed with Completer Abort
egr_cont_err_hdr      128    its header
egr_cont_err_addr_ok  1      header dwords 2 and 3 passed their parity
cont_egr_err_ready    1      the synthesizer took it
====================  =====  ==================================================

Containment control (cs_cfg, cs_err and cs_cont)
------------------------------------------------

These signals are described in full in Containment engine (cs_cont). Widths
are at the containment engine.

==================  =====  ====================================================
signal              width  meaning
==================  =====  ====================================================
cfg_cont_release    N      pulse: release the slot
cfg_cont_policy_ca  N      answer with Completer Abort while contained
                           (``cfg_cont_ca`` at cs_cfg)
cfg_cont_trig_en    N*4    triggers enabled per slot
cfg_cont_int_bus    8      internal bus (``cfg_int_bus`` at cs_cfg)
cfg_cont_usp_bus    8      bus of the upstream bridge (``cfg_usp_id[15:8]``)
err_cont_trigger    N*4    trigger pulses, bit 4k + t
cfg_cont_hot_reset  N      the slot is in hot reset (``ds_hot_reset``)
cont_cfg_contained  N      the slot is contained
cont_cfg_busy       N      the slot drains and the synthesizer still has work
                           for it
cfg_cont_quiesce    N      pulse: quiesce the slot, driven by cs_cfg only
cont_cfg_status     N*16   SLOT_STS per slot, built by the top level
==================  =====  ====================================================

The trigger bits of a slot are, from bit 0: link loss, malformed TLP,
poisoned TLP received and uncorrectable error.

Slot state (cs_cont to cs_ing and the MAC)
------------------------------------------

=================  =====  =====================================================
signal             width  meaning
=================  =====  =====================================================
cont_contained     N      the slot is contained, from ``cont_cfg_contained``
cfg_slot_ca        N      CPL_CA of SLOT_CTL, from ``cfg_cont_ca``, to cs_ing
cont_link_disable  N      hold the slot's link disabled
=================  =====  =====================================================

The ingress answers a non-posted request to a contained slot with the status
that CPL_CA of the slot names, and logs a Completer Abort when that status is
CA. A configuration request below a contained slot, and any request to a slot
whose link is only down, gets UR. The top level ORs
``cont_link_disable`` into ``ds_link_disable`` and masks the slot's
``link_up`` into the data link layer with it.

Bindings and holds (cs_fover to cs_xbar)
----------------------------------------

==========  =====  ============================================================
signal      width  meaning
==========  =====  ============================================================
fo_xb_bind  NS     per source: 0 for UP0, 1 for UP1
fo_xb_hold  NS*3   per source and class: offer no UP head
==========  =====  ============================================================

Both are flop outputs of cs_fover. A hold follows the engine's state one
cycle late, and the engine's settle counts include that cycle.

Failover control (cs_cfg and cs_fover)
--------------------------------------

These signals are described in full in Failover engine (cs_fover). The top
level splits ``cfg_fo_mode`` (MODE bits 3:0) into the four mode inputs.

==================  =====  ====================================================
signal              width  meaning
==================  =====  ====================================================
cfg_fo_mode_aa      1      active/active mode, MODE bit 0
cfg_fo_auto         1      automatic failover, MODE bit 1 inverted
cfg_fo_active       1      active path in active/standby mode, MODE bit 2
cfg_fo_mgmt_path    1      path of MGMT in active/active mode, MODE bit 3
cfg_fo_affinity     N      path of each slot in active/active mode
cfg_fo_move_valid   1      pulse: directed move (``cfg_fo_move`` at cs_cfg)
cfg_fo_move_src     4      source to move, numbered as the ports
cfg_fo_move_path    1      path to move it to
cfg_fo_proceed      1      pulse: continue a directed failover
fo_cfg_bind         NS     binding of every source
fo_cfg_held         NS     the source is held
fo_cfg_move_busy    1      a move is in progress
fo_cfg_move_done    1      pulse: a source was rebound
fo_cfg_move_reject  1      pulse: a move command was refused
fo_cfg_status       32     FO_STS, driven by cs_fover
==================  =====  ====================================================

Replay read port (cs_dll and cs_fover)
--------------------------------------

These signals are described in full in Data link layer (cs_dll), Interfaces.
They exist on every data link layer and work on the upstream ports only.

===============  =====  =======================================================
signal           width  meaning
===============  =====  =======================================================
fo_dll_hold      1      keep the replay buffer over a DL-down
fo_dll_rd_start  1      pulse: read the held TLPs
dll_fo_rd_valid  1      beat valid
dll_fo_rd_sop    1      first beat of a TLP
dll_fo_rd_eop    1      last beat of a TLP
dll_fo_rd_data   W*32   TLP dwords
dll_fo_rd_cnt    CW     valid dwords in the beat
dll_fo_rd_bad    1      with ``eop``: discard this copy
dll_fo_rd_lost   1      with ``eop`` and ``bad``: the header of this TLP was
                        damaged, it is not read again
fo_dll_rd_ready  1      the beat is taken
dll_fo_rd_done   1      pulse: the last TLP of the read has been read
fo_dll_purge     1      pulse: discard the held TLPs
fo_dll_resume    1      pulse: release the port and keep the held TLPs
fo_dll_free      1      pulse: free the oldest held TLP, in read order
dll_fo_unacked   1      TLPs are held, or the port is down with
                        unacknowledged TLPs
dll_fo_split     1      the port died again while holding TLPs and keeps its
                        last link's TLPs ahead of the held range
===============  =====  =======================================================

Failover stream and idle (cs_fover and cs_egr)
----------------------------------------------

These signals are described in Egress (cs_egr), Failover stream. They exist
on every egress and work on the upstream ports only.

==============  =====  ========================================================
signal          width  meaning
==============  =====  ========================================================
fo_egr_valid    1      beat valid
fo_egr_sop      1      first beat
fo_egr_eop      1      last beat
fo_egr_data     W*32   dwords of the beat
fo_egr_cnt      CW     valid dwords
fo_egr_cls      2      class of the TLP, with ``sop``
fo_egr_dcred    6      data credits of the TLP, with ``sop``
egr_fo_ready    1      the beat is taken
egr_fo_commit   1      pulse: a failover TLP has committed
egr_fo_idle     1      nothing issued and uncommitted and no request pending (2
                       at cs_fover, UP0 and UP1)
egr_fo_pend     5      descriptors issued and not yet committed
==============  =====  ========================================================

The top level also gives cs_fover the non-posted bit of ``cred_egr_hdr_ok`` of
UP0 and UP1 as ``cred_fo_np_ok``, ``up_link_up`` as ``mac_fo_link_up``, and
the next and acknowledged sequence numbers of the data link layers of UP0 and
UP1 as ``dll_fo_seq_next`` and ``dll_fo_seq_acked`` (12 bits each).

Discard (cs_fover to cs_ing)
----------------------------

===================  =====  ===================================================
signal               width  meaning
===================  =====  ===================================================
fo_ing_discard       1      drop every TLP that finishes in the ingress, except
                            injected ones (2 at cs_fover, UP0 and UP1, 0 on
                            the other ingresses)
fo_ing_park_discard  2      ``fo_ing_discard`` of UP0 and UP1, at both
                            upstream ingresses: drop the parked TLPs that
                            ``ing_fo_park_path`` holds for that path
ing_fo_park_path     2      the upstream ingress holds parked or kept TLPs for
                            the run of UP0 (bit 0) or UP1 (bit 1): those of its
                            own path, those of the other path once its link
                            went down, and the entries of a dead link kept
                            because their reads are tracked on the other path
===================  =====  ===================================================

cs_fover raises it for a dead upstream port when the run stops waiting for
that port's receive side and ingress (``DRAIN_WAIT``), and lowers it when the
port is in DL_Active again. A dropped completion closes its tracker entry as
bad, so the entry keeps its remaining byte count for the walk. Both upstream
ingresses drop the parked TLPs that they hold for that port's path as well,
and a retry of such a TLP that hits meanwhile closes bad. Every TLP in the
dead port's queue while ``fo_ing_discard`` is high is marked as of the dead
link, and the mark outlasts the link's return. A marked TLP is kept when its
tracker answer places its read on the other path, which is not discarded,
with no copy owed (``ort_ing_lk_moved`` low), and the answer is a wait for a
park slot, a park or a hit. Every other marked TLP is dropped, and TLPs of
the returned link pass.

Write-off (cs_fover to cs_cont)
-------------------------------

These signals are described in full in Containment engine (cs_cont).

================  =====  ======================================================
signal            width  meaning
================  =====  ======================================================
fo_cont_wo_valid  1      a write-off
fo_cont_wo_port   1      the dead upstream port
fo_cont_wo_hdr    128    header of the written-off request
fo_cont_wo_rem    13     its remaining byte count
fo_cont_wo_bad    1      the request's tracker row failed its SECDED check
cont_fo_wo_ready  1      the write-off is taken
================  =====  ======================================================

Management port (cs_egr, cs_ing and cs_cfg)
-------------------------------------------

The MGMT egress has no data link layer and hands each TLP whole to the
configuration space, and the MGMT ingress takes whole TLPs from it. The ports
exist on every egress and ingress and are tied off on the others. The egress
and ingress carry the data dword in stream order (first byte in bits 31:24),
and cs_cfg works in register order (byte 0 in bits 7:0), so the top level
swaps the bytes between them.

===============  =====  =======================================================
signal           width  meaning
===============  =====  =======================================================
egr_cfg_valid    1      a configuration request or message for the switch
egr_cfg_hdr      128    its header
egr_cfg_data     32     its data dword
cfg_egr_ready    1      taken
cfg_ing_valid    1      a completion or message from the switch
cfg_ing_hdr      128    its header
cfg_ing_data     32     its data dword
cfg_ing_hasdata  1      it carries the data dword
ing_cfg_ready    1      taken
===============  =====  =======================================================

Bridge configuration (cs_cfg to cs_ing)
---------------------------------------

=========  ======  ============================================================
signal     width   meaning
=========  ======  ============================================================
cfg_br     NF*200  configuration of every bridge, bridge 0 upstream and 1 + k
                   for slot k, fields in ``cs_cfg.vh``
cfg_ct_en  1       cut-through enabled on this port (NL at cs_cfg)
=========  ======  ============================================================

Every ingress takes the whole ``cfg_br`` vector. The MGMT ingress has
cut-through off.

Link control (cs_cfg and cs_dll to the MAC)
-------------------------------------------

============  =====  ==========================================================
signal        width  meaning
============  =====  ==========================================================
cfg_link_dis  NL     hold the link disabled, to ``up_link_disable`` and
                     ``ds_link_disable``
cfg_retrain   NL     pulse: retrain the link, ORed with ``retrain_req`` of the
                     data link layer
============  =====  ==========================================================

APB access (cs_apb to cs_cfg)
-----------------------------

These signals are described in full in Configuration space (cs_cfg).

=============  =====  =========================================================
signal         width  meaning
=============  =====  =========================================================
apb_cfg_valid  1      APB access, held until done
apb_cfg_write  1      it is a write
apb_cfg_addr   16     byte address
apb_cfg_wdata  32     write data
apb_cfg_strb   4      byte strobes
cfg_apb_done   1      pulse: the access completed
cfg_apb_rdata  32     read data with ``done``
cfg_apb_err    1      with ``done``: PSLVERR
=============  =====  =========================================================

Error registers and messages (cs_cfg and cs_err)
------------------------------------------------

These signals are described in full in Configuration space (cs_cfg) and Error
logging (cs_err).

==================  =====  ====================================================
signal              width  meaning
==================  =====  ====================================================
cfg_err_acc_valid   1      register access
cfg_err_acc_write   1      it is a write
cfg_err_acc_fn      4      function
cfg_err_acc_dw      10     dword address in configuration space
cfg_err_acc_wdata   32     write data
cfg_err_acc_be      4      byte enables
err_cfg_rdata       32     read data, one cycle later
cfg_err_fn_ctl      NF*6   reporting enables per function
cfg_err_fn_id       NF*16  requester ID per function
err_cfg_devsts_set  NF*4   Device Status set pulses
err_cfg_sts_set     NF*4   Status and Secondary Status set pulses
err_cfg_ecrc_chk    NF     AER ECRC Check Enable
err_cfg_msg_valid   1      error message of the switch to send upstream
err_cfg_msg_hdr     128    its header
cfg_err_msg_ready   1      taken
==================  =====  ====================================================

Hot-plug (cs_cfg and cs_hp)
---------------------------

These signals are described in full in Configuration space (cs_cfg) and
Hot-plug slot control (cs_hp).

===============  =====  =======================================================
signal           width  meaning
===============  =====  =======================================================
cfg_hp_slot_ctl  N*16   Slot Control
cfg_hp_slot_sts  N*16   Slot Status
cfg_hp_ctl_wr    N      pulse: a Slot Control command was written
cfg_hp_debounce  21     HP_DEBOUNCE, stable cycles before a new level
hp_cfg_set       N*6    slot status set pulses
hp_cfg_state     N*2    MRL sensor and presence state
hp_cfg_intx      N      hot-plug interrupt condition
hp_slot_present  N      synchronized presence, not connected
===============  =====  =======================================================

Error events (every unit to cs_err)
-----------------------------------

Each unit of a port drives a pulse vector ``<unit>_err_evt`` of
``CS_EVT_W`` (64) bits laid out in ``rtl/include/cs_err.vh`` (uncorrectable
events at their AER Uncorrectable Error Status positions, correctable events
at their AER Correctable Error Status positions plus 32), and for events with
a header log ``<unit>_err_hlog_valid`` with the header on
``<unit>_err_hlog``. The error unit takes them as below, described in full in
Error logging (cs_err).

==================  ======  ===================================================
signal              width   meaning
==================  ======  ===================================================
dll_err_evt         NL*64   data link layer events per port
ing_err_evt         NL*64   ingress events per port, stale completions
                            included
ing_err_hlog_valid  NL      header log of the ingress
ing_err_hlog        NL*128  its header
egr_err_evt         NL*64   egress events per port
egr_err_hlog_valid  NL      header log with the egress event
egr_err_hlog        NL*128  its header
sys_err_evt         64      ``sb_err_evt``, ``voq_err_evt`` of every source and
                            the MGMT ingress and egress events, ORed
sys_err_hlog_valid  1       header log of the MGMT ingress or egress
sys_err_hlog        128     its header
cfg_err_evt         64      Unsupported Request found by the configuration
                            space
cfg_err_hlog_valid  1       with ``cfg_err_evt``
cfg_err_hlog        128     header of the refused request
fo_err_sp_evt       2       pulses: failover done, directed failover waiting
cont_err_sp_evt     2       pulses: slot contained, quiesce done
hp_err_sp_evt       1       pulse: hot-plug event
ort_err_sbe         N+1     pulses: a tracker row was corrected, the upstream
                            table at bit 0 and slot k at bit 1 + k, joined to
                            the egress events of UP0 and of the slot
ort_err_dbe         N+1     the same for a row that cannot be corrected
==================  ======  ===================================================

The ingress also drives ``ing_err_msg_valid``, ``ing_err_msg_code`` (8),
``ing_err_msg_fn`` (4) and ``ing_err_msg_fwd`` for every error message
received from a slot, which the top level passes to cs_err per slot.

Registered boundaries
---------------------

Every signal that a unit sends to another unit leaves a flip-flop of the
sending unit. The unit's own run (``make synth-unit``) then times every path
on its side of a boundary, because the constraints give each port a fifth of
the period for the neighbour, and the full run (``make synth``) has no path
that crosses two units. The exceptions are the handshakes below, whose answer
the protocol needs in the cycle of the request, and the crossbar, which holds
no state and passes registered outputs of the queues and egresses through a
few cells. Depths count the cells from the nearest flip-flop of the sending
unit to its port, leaving out inverters and buffers, in the netlists of the
units' own runs (``make synth-unit``) on this RTL. The receiving side starts a
new path at the port and may add at most the depth given before its next
flip-flop. A depth marked n/m was not measured, because the run of that
unit was not repeated. The request through the crossbar is the one
exception whose two sides do not fit in one period together (see
doc/known_issues.rst, Targets not met).

==================================  ====================  ======  ========  ======================================
signal                              from, to              send    receive   same-cycle answer
==================================  ====================  ======  ========  ======================================
``ing_dll_ready``                   cs_ing to cs_dll      16      27        ready of the receive stream
``dll_egr_ready``                   cs_dll to cs_egr      18      18        ready of the transmit stream
``egr_fo_ready``                    cs_egr to cs_fover    1       13        the transmit ready, passed on to the
                                                                            failover stream
``ing_sb_wr_req``,                  cs_ing to cs_sbuf     10      n/m       a writer that keeps its request in a
``ing_sb_wr_cls``,                                                          grant cycle asks for its next cell, so
``ing_sb_wr_excl``                                                          it writes one cell a cycle
``sb_egr_rd_gnt``                   cs_sbuf to cs_egr     n/m     8         read grant in the cycle of the request
``xb_voq_req_valid``,               cs_xbar to cs_voq     27      n/m       the source arbiter's winner, which the
``xb_voq_req_tgt``,                                                         queue accepts in the same cycle
``xb_voq_req_cls``
``ing_cont_inj_ready``              cs_ing to cs_cont     16      6         ready of completion injection
``cont_egr_np_ready``,              cs_cont to cs_egr     5       9         readies of the drained and damaged
``cont_egr_err_ready``                                                      requests
``cont_ort_walk_ready``             cs_cont to cs_ort     4       6         ready of the slot table walk
``cont_fo_wo_ready``                cs_cont to cs_fover   4       6         ready of the write-off
``fo_ort_walk_ready``               cs_fover to cs_ort    12      6         ready of the upstream table walk
``fo_dll_rd_ready``                 cs_fover to cs_dll    8       n/m       ready of the replay read port
``cfg_egr_ready``                   cs_cfg to cs_egr      8       n/m       ready of the management egress hand-
                                                                            off
``cfg_err_msg_ready``               cs_cfg to cs_err      3       9         ready of an error message
``xb_egr_cand``,                    cs_xbar to cs_egr     1       25        the queues' registered candidates,
``xb_egr_cand_dcred``                                                       gated by the bindings and holds
``xb_egr_req_acc``,                 cs_xbar to cs_egr     7       22        the queues' registered answers,
``xb_egr_desc_valid``,                                                      steered to the egress that asked
``xb_egr_desc``,
``xb_egr_desc_idx``,
``xb_egr_desc_uncorr``
``xb_voq_commit_*``,                cs_xbar to cs_voq     2       n/m       the egresses' registered commits and
``xb_voq_rb_*``                                                             rollbacks, steered to their source
==================================  ====================  ======  ========  ======================================

Outputs that are combinational today and are not handshakes are listed under
Registered boundaries in doc/known_issues.rst, with their depth. Inputs of the
top level from the MAC and the slot sideband are not unit boundaries.

Open interface points
---------------------

* No unit takes ``ort_stale_count`` of cs_ort. cs_err counts STALE_CNT from the ingress's stale-completion events, which is exact because each ingress judges at most one completion per cycle.
* cs_ort checks ``ing_ort_lk_tbl``, ``ing_ort_cl_tbl`` and ``ing_ort_cl_idx`` in its bound checker only, and its logic does not read them.
* cs_credit takes ``cred_dll_adv_*`` as the limits the partner is told, but cs_dll may advertise less because of its receive FIFO bound.
* cs_fover takes ``ing_idle`` of the UP0 and UP1 ingresses, each low also while the other upstream ingress shows its path on ``ing_fo_park_path``, as ``ing_fo_idle``, and ``dll_rx_drained`` of their data link layers as ``dll_fo_rx_drained``. ``ing_idle`` is high while no TLP taken by the ingress is still unfinished and no parked TLP of a read tracked on its own path is left, and ``dll_rx_drained`` while the port is down and its receive drain has ended.
