Ingress transaction layer (cs_ing)
==================================

The ingress takes one TLP at a time from the data link layer of its port,
checks and routes it, writes its payload into the shared buffer and links one
descriptor into the ordering queues of the port. There is one instance per
port. ``PORT`` selects the variant: UP0 and UP1 take 32-dword beats and own two
cell writers, the slots take 16-dword beats and own one, and the management
port (``PORT = NUM_SLOTS + 2``) takes whole TLPs from cs_cfg and owns no
writer, because its payloads are at most one dword and travel inline.

The unit is split into six modules:

==================  =========================================================
module              contents
==================  =========================================================
cs_ing_rx           input select (DLL, completion injection or cs_cfg), beat
                    register, arrival stamp, length count, end record, ECRC
                    (an instance of cs_dll_lcrc)
cs_ing_parse        header decode, malformed checks, window and bus compares
cs_ing_route        route decision, ACS, Type 1 to Type 0 conversion, record
cs_ing_cell         payload realignment, chunk queue, cell writers, cell list
cs_ing_link         TLP queues, tracker lookup, verdict, link, close, drop,
                    open-TLP bus, error events, received credits
cs_ing_park         park slots of an upstream ingress
==================  =========================================================

Parameters
----------

==========  ==================  ============================================
parameter   default             meaning
==========  ==================  ============================================
NUM_SLOTS   8                   downstream slots
PORT        2                   port index, UP0 = 0, DS k = 2 + k,
                                MGMT = ``NUM_SLOTS + 2``
W           32 for UP, else 16  dwords per beat
CW          6 for UP, else 5    width of ``dll_ing_cnt``
NW          W / 16              cell writers
==========  ==================  ============================================

Pipeline
--------

A TLP whose first beat is taken in cycle t moves as follows.

=======  ====================================================================
cycle    work
=======  ====================================================================
t        beat taken, input select, arrival stamp assigned
t+1      beat register (p1): header decode, malformed checks, window and bus
         compares, payload realigned into the chunk queue, length count
t+2      route decision, ACS, conversion (p2); end record of a one-beat TLP
t+3      TLP record with header parity (p3), written into the TLP queue
t+4      link stage: the head TLP is judged and linked, dropped or answered
t+5      output stage: link, close, drop and tracker close are shown from
         registers and taken by cs_voq and cs_ort at the end of the cycle
t+6      error events, header log and credit reports
=======  ====================================================================

No logic of the link stage reaches another unit in the cycle of its
decision. The output stage holds a link that ``voq_ing_link_ready`` refuses,
and the link stage makes no decision while it does. It holds a drop that
``voq_ing_drop_ready`` refuses in the same way, because the cells of a drop
stay in its registers until the ordering queues take them. While the output
stage shows a store-and-forward TLP with cells that the tracker may still void
into a drop, a low ``voq_ing_drop_ready`` stops the link stage for that cycle
as well. A close or tracker close is shown for one cycle.

Payload cells follow a path of their own. A chunk of W dwords (one cell per
writer) leaves the realigner at the end of p1, requests a cell in t+2 and is
written in t+3 at the earliest. The cell list of the TLP is complete one cycle
after its last cell is granted. Measured from the cycle in which the first
beat is taken to the cycle of the link, a 64-byte posted write with a 4-dword
header takes 7 cycles on a slot and 6 on an upstream port in store-and-forward
mode, and 5 cycles in cut-through mode. Completions add the tracker round trip
when their lookup is still outstanding at the head of the queue, and a TLP
whose ECRC is checked can wait up to two cycles for its verdict (see below).

The unit takes one TLP start per cycle. ``ing_dll_ready`` is low while the
TLP queue holds eight TLPs that have not left the link stage, while the chunk
queue has fewer than four free entries, and while a short TLP is padded out (see
below). Every TLP passes the link stage in one cycle unless it waits for a
held link in the output stage, its cells, its last beat, its ECRC verdict or a
tracker answer.

ECRC check
----------

The ECRC is computed by cs_dll_lcrc, the pipelined CRC-32 of the data link
layer, which runs beside the header pipeline and takes every beat from the
beat register.

=====  =====================================================================
stage  work
=====  =====================================================================
p1     dwords past the count zeroed (the digest among them), a CRC of each
       4-dword segment from a constant matrix
p2     segments advanced to the end of the beat and folded, then chained onto
       the state of the previous beat
p3     advance over the zero dwords of the last beat undone, result
       complemented
p4     verdict: result compared with the digest and written into the ECRC
       queue of cs_ing_link
=====  =====================================================================

The LCRC block starts a TLP from the state after its sequence number. The
ingress gives it sequence number 0 and XORs the difference between that state
and all ones into the first dword, which yields the CRC started from all ones.
Type bit 0 and EP are set to one in the same dword.

A TLP is checked when its TD bit is set, ECRC Check Enable is set in the
bridge of the arrival port and it was not injected. Its end record then
carries a check bit, and its verdict is written into the ECRC queue two cycles
after the end record, in cycle L+4 for a last beat taken in cycle L. The link
stage reads verdicts in TLP order and waits for the verdict of a checked TLP
before it links, drops or closes it, so a checked TLP leaves the link stage in
cycle L+5 at the earliest. The end record of any other TLP is complete as
written. In cut-through the TLP is linked before its verdict is known. Its
close waits for the verdict, which cannot make it bad, because a forwarded TLP
with a failed ECRC stays forwarded. An empty last beat (``cnt`` 0) comes only
with a TLP that is shorter than its header says or fails its LCRC, so the
digest and verdict it yields are never used.

Payload realignment
-------------------

The first beat of a TLP carries W - 1 dwords and every later beat W (see the
unit interfaces document), so beat k ends with TLP dword (k + 1)W - 2. The
first beat is moved up by one dword as it enters the realigner, which puts
every beat one dword before a multiple of W. The payload starts behind a 3-
or 4-dword header, so chunk k of a TLP is built from the upper dwords of beat
k and the first 4 or 5 dwords of beat k+1, the same fixed shift on every beat.
Every beat after the first produces the chunk that ends in it, and the last
beat also produces the chunk that it holds alone, so a beat pushes at most two
chunks. A chunk is therefore written as soon as the beat holding its last
dword is taken, and that beat is the receive beat holding the dword when the
TLP starts a receive beat.

The ingress takes the short first beat instead of building its chunks from
whatever dwords it holds, because a fixed shift keeps the realigner at two
choices per dword and the cell writers at one cell per cycle, and the ECRC
pipeline keeps its full beats. The ECRC block processes the first beat behind
one zero dword from a start state taken back over that dword. The number of cells is taken from the Length field (``ceil(Length /
16)`` for 2 to 128 dwords, none otherwise). A TLP whose stream ends before its
Length is padded with zero chunks, one per cycle with the input held, so that
every TLP writes exactly the cells its header announces. Such a TLP is
malformed and its cells are dropped.

The chunk queue has eight entries per writer, each writer in an array of its
own (4,096 bits). The writers of an x16 port move together: a chunk leaves the
queue when every valid cell in it has been granted, and a writer that is done
early drops its request until the next chunk. A writer keeps
``ing_sb_wr_req`` high while its cell waits, and asks for the next cell in its
grant cycle when the next chunk is already queued. ``ing_sb_wr_excl`` carries
the banks already used by the TLP. Even parity per dword is formed from the
registered beat, realigned with the payload and queued beside each chunk, so
``ing_sb_wr_par`` leaves the chunk queue as directly as the data. The shared
buffer checks it in the grant cycle, before its RAM, so no parity tree may
sit behind the queue read.

Route decision
--------------

Bridge 0 of ``cfg_br`` is the upstream bridge and bridge 1 + k the bridge of
slot k. Windows are the memory window (address bits 31:20, 32-bit addresses
only), the prefetchable window (bits 63:20), the I/O window (bits 31:12), and
the VGA ranges when VGA Enable is set, with the ISA alias hole removed from
the I/O window when ISA Enable is set. The lowest matching slot wins if
windows overlap.

=========================  =================================================
TLP, arrival               route
=========================  =================================================
memory, I/O, AtomicOp,     slot whose window matches, when the upstream
address message, from UP   window also matches and Memory (or I/O) Space
                           Enable is set in both bridges, else UR
the same, from DS k        UR when Bus Master Enable of bridge 1 + k is clear
                           (messages excepted) or the request is locked;
                           own window: UP with ACS Upstream Forwarding,
                           else UR; peer window: the peer, or UP with ACS
                           P2P Request Redirect; no window: UP, or UR when
                           the upstream window matches or its Bus Master
                           Enable is clear
completion, ID message     bus inside a slot's secondary to subordinate
                           range: that slot (UP with ACS P2P Completion
                           Redirect for peer completions from a slot, UR or
                           Upstream Forwarding for the own range); internal
                           bus: MGMT; other buses inside the upstream range:
                           UR; outside: UP (UR when received on UP)
Type 0 configuration       MGMT from UP, UR from any other port
Type 1 configuration       internal bus, device below ``NUM_SLOTS``: MGMT,
                           converted to Type 0, else UR; a slot's secondary bus:
                           that slot, converted to Type 0 for device 0 or
                           any device with ARI Forwarding, else UR; deeper
                           buses of a slot: that slot as Type 1; other
                           buses: UR. From DS or MGMT: UR
message to RC              UP (UR when received on UP); from DS,
                           ERR_COR, ERR_NONFATAL and ERR_FATAL go to UP
                           only under SERR# Enable (see below) and are
                           dropped without an error otherwise
broadcast message          from UP: one descriptor, target mask DS0 to
                           DS(``NUM_SLOTS - 1``), plus MGMT for PME_Turn_Off;
                           elsewhere UR
local message              MGMT (INTx, LTR, Set_Slot_Power_Limit, local
                           vendor-defined); from MGMT: UP
gathered message           from DS: MGMT (PME_TO_Ack); from MGMT: UP;
                           from UP: UR
=========================  =================================================

A request, but not a completion, whose target slot has its link down
(``dll_ing_dl_up`` low), is contained, or has Link Disable set gets UR. A
non-posted request other than a configuration request gets Completer Abort
instead when the slot is contained and its CPL_CA is set in SLOT_CTL. Either
completion carries the Completer ID of the arrival port's bridge.
Every request or completion toward the host targets UP. ACS applies to TLPs
received on a slot whose bridge enables it: Source Validation checks the bus
of the requester (or completer) ID against the slot's bus range, Translation
Blocking rejects memory requests with a non-zero AT field, Direct Translated
P2P sends translated peer requests straight to the peer, and Egress Control,
for which the bridge configuration carries no vector, blocks every peer
request that Request Redirect does not redirect. An ACS violation of a
non-posted request is answered with Completer Abort.

An ERR_COR, ERR_NONFATAL or ERR_FATAL received from a slot is claimed by the
lowest downstream bridge whose secondary to subordinate range holds the
message's requester bus. It goes to UP unchanged, in the posted class, when
SERR# Enable is set in the Bridge Control of the claiming bridge and of the
upstream bridge (``CS_BR_BC_SERR_BIT`` of ``cfg_br``). It is therefore
queued with the slot's posted writes and PM_PME and keeps its place among
them, across an upstream failover as well. Otherwise it is dropped without an
error and its credits are returned. Either way it is reported on
``ing_err_msg_*`` with its code, the claiming bridge and that bridge's SERR#
Enable, so that cs_err counts it and sets Received System Error. A message
that is malformed or fails its ECRC check is not reported.

Checks and verdict
------------------

The header checks run in p1. The length check (stream dwords against 3 or 4
plus Length plus TD) and the LCRC result arrive with the end record, and the
ECRC verdict two cycles after it. The link stage decides once the end record
of the head TLP, and its verdict if it is checked, are known, in this order:

=====================================  ==================  =================
condition                              action              event
=====================================  ==================  =================
LCRC error, nullified or duplicate     drop, silent        none
(``dll_ing_bad``), or not injected
while ``fo_ing_discard`` is high
receiver overflow                      drop                RX_OVERFLOW
malformed (reserved type or format,    drop                MALFORMED
prefix, Length against the stream,
payload above Max Payload Size,
4 KB crossing, byte enables, I/O and
configuration field rules, AtomicOp
sizes, message code against routing,
TC and data, reserved routing)
ECRC error, TLP not forwarded, to      drop                ECRC
MGMT, or a slot's error message
completion missing in the tracker,     drop                UNEXP_CPL and
or its hold voided                                         STALE_CPL, or
                                                           ECRC alone when
                                                           failed
forwarded                              link                POISONED when EP,
                                                           except for a
                                                           configuration
                                                           request to MGMT,
                                                           ECRC when failed
non-posted request, UR or ACS          completion linked   UR or ACS
                                       toward own port
posted request or completion, UR or    drop                UR, ACS or
ACS, unroutable completion                                 UNEXP_CPL
=====================================  ==================  =================

Every event of the uncorrectable range comes with the received header on
``ing_err_hlog`` (Type 1 headers are logged before conversion). A synthesized
completion that misses the tracker counts as stale but raises no AER event. A
completion that misses the tracker and fails its ECRC check reports the ECRC
error alone, because ECRC Check Failed takes precedence over Unexpected
Completion (PCI Express Base Specification, Revision 4.0, section 6.2.3.2.3).
A poisoned configuration request for the switch's own functions is logged by
the configuration space, which ranks Unsupported Request above Poisoned TLP
Received by the same rule, so the ingress raises no event for it.
Max Payload Size is read from the bridge of the arrival port. The digest is
always forwarded unchanged, and a TLP with a failed ECRC is still forwarded
unless it goes to MGMT, which stands for the switch's own functions, or is an
error message from a slot, which the switch's bridges judge themselves.

The receiver overflow check keeps CREDITS_RECEIVED per class (8 header and 12
data bits) and flags a TLP when (limit - received) modulo the field size is at
least half the field size after counting it, as the specification describes.
An overflowing TLP is not counted. Classes marked infinite are not checked.
The room (limit less received) is kept in a register per class, so the check
sees the limits of the previous cycle and starts one cycle after
``cred_ing_lim_valid`` rises. A limit only grows, and the partner learns of a
new one many cycles later, so the older limit never flags a TLP wrongly.

Completions and the tracker
---------------------------

A completion that is forwarded is looked up in the table of its arrival port
(0 for UP0 and UP1, 1 + k for DS k), with ``ing_ort_lk_upalso`` set when a
slot completion goes to another slot. Lookups are issued from the TLP queue
in order, one per cycle, as soon as a record is queued. A wait answer rewinds
the issue pointer to the waiting completion and discards the answers of the
lookups issued after it, so a later part of a split completion can never pass
an earlier one. A discarded hit is released on ``ing_ort_cl`` with good
clear two cycles after its answer, ahead of any close of the link stage. The
waiting completion is asked again only after the discarded answers are in and
their locks have reached the tracker. The close of a hit is sent from the
output stage in the cycle after the TLP leaves the link stage, with good set
only for a forwarded TLP. In cut-through this is the TLP close, so a
completion whose last part fails its LCRC releases the lock unchanged.
The output stage also shows the tracker on ``ing_ort_ln_valid`` that a link
is presented, taken or not, because the close of a store-and-forward hit is
presented with its link and the queues may refuse that link for some cycles.

A hit whose hold the tracker reports voided on ``ort_ing_cl_void`` (an
earlier part of the same request closed bad after this one was looked up) is
dropped as stale, with the same events as a completion missing in the
tracker. The tracker shows the void of a hold while the hold is its oldest,
which is the cycle in which the output stage presents the close. The output
stage applies it there: it withdraws the link and frees the cells instead,
marks a cut-through close bad and turns the credit report into a return. It
leaves the tracker's good flag as registered, because the tracker closes a
voided hold without good by itself. A cut-through link of a hit waits until no close is on its way to
the tracker, so that the void shown in its decision cycle is its own. Synthesized completions
with ``cont_ing_inj_track`` clear skip the lookup and are marked drained.

Park slots
----------

An upstream ingress has four park slots (``CS_ING_PARK``) for later parts of
redirected peer reads that come back ahead of their earlier parts (Request
tracker (cs_ort), Later parts of redirected peer reads). The ingress reports a
free slot on ``ing_ort_park_room``, from a register that counts the occupied
slots and the park answers not yet parked. When the tracker answers park, the
completion is treated as forwarded until it reaches the link stage. Once it
is complete, it leaves the TLP queue without a link, and its descriptor,
received data credits and ECRC verdict move into the youngest free slot. The
TLPs behind it then pass, which PCI Express ordering allows, because posted
requests, non-posted requests and completions of other Transaction IDs may
pass a completion (PCI Express Base Specification, Revision 4.0, section
2.4.1, Table 2-40). A later part of the same read that also gets the park
answer is parked behind it, and the earlier part that arrives behind them
passes them. A park answer does not rewind the lookups. A part that turns out
bad before it is parked is dropped like any other.

The slot keeps the descriptor as the link stage built it, rather than the TLP
record, end record and cell list, so a parked TLP is linked from one register
without passing the descriptor logic again. It holds 320 bits of descriptor,
the received credits, the ECRC verdict, the path of the tracker entry that the
park answer met (``ort_ing_lk_path``), whether it is kept across the DL-down of
its port, and whether a new request has taken its key. Slot 0 is the oldest,
and a slot that leaves moves the younger ones down.

A parked TLP is reported to the credit manager as kept when it is parked, as
a linked TLP is. The limits that restart with a new link of the port
therefore leave room for it. A hit links it without a second report, so the
ordering queues return its credits at the commit, and every other end
returns them on ``ing_cred_ret`` with ``ing_cred_ret_held`` set.

A parked TLP asks the tracker again with ``ing_ort_lk_retry`` set, oldest
first and then each younger one in turn, one retry at a time. A retry is
presented when no lookup of the TLP queue is pending or between two lookups
of a head that waits, and only while no lookup is in flight and no hit of the
ingress waits for its close. No lookup of the TLP queue is issued until the
retry's outcome has left the link stage, and the head waits while it is
pending, so a hit on a retry closes in the order of the hits.

=======================  ================================================
answer to a retry        outcome
=======================  ================================================
hit                      linked as a complete store-and-forward TLP and
                         closed good at once, with Poisoned TLP Received
                         and ECRC events as at a forward
stale                    dropped and its cells freed, with the events
                         and credit return of a stale completion
park or wait             stays parked, the next slot is retried
=======================  ================================================

A parked TLP has no time bound of its own and stays in its slot for as long
as its retries answer park. A hot reset from the host clears the bus numbers
of the upstream bridge, so no completion is a peer's afterwards, and the next
retry of each parked TLP is stale. The slot ingresses have no park slots and
never receive a park answer.

Parts kept and given up
-----------------------

A later part that finds the park slots full is answered wait with
``ort_ing_lk_park`` set. It waits at the lookup and stops the TLPs behind it,
and the TLP queue entry is marked as a waiting later part, with the path and
the moved flag (``ort_ing_lk_moved``, the entry owes copies) of the answer.
It is asked again like any waiting completion, without a bound of its own.

The tracker shows every key checked at the UP0 and UP1 egresses on
``ort_ing_reuse_valid`` and ``ort_ing_reuse_key``. The read with that key is
no longer tracked, so the ingress compares the key with each park slot and
each TLP queue entry and marks those that carry it. A marked slot's next
retry, and the next lookup of a marked waiting part, carry
``ing_ort_lk_final``, which the tracker answers stale. A marked entry with a
park answer marks its slot when it is parked. A retry already on its way that
hits is closed bad and dropped as stale. None of them can therefore pass as a
part of the new request. A completion that reaches the TLP queue after the
check, or that was queued but not yet answered park or wait, meets the new
request's entry like any completion of that key.

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
ort_ing_lk_moved       in     1       the entry the answer met owes copies
ort_ing_reuse_valid    in     2       a key was checked at the UP0 or UP1 egress
ort_ing_reuse_key      in     52      that key
ing_ort_lk_final       out    1       the lookup's TLP is given up
=====================  =====  ======  ==============================================

Failover of a path
------------------

A parked TLP of a read tracked on the ingress's own path belongs to the
port's failover run: it keeps ``ing_idle`` low and is dropped at the port's
discard. A parked TLP of a read tracked on the other path belongs to no run
while the port's link stays up. Once the link goes down (``cred_ing_rx_clr``)
the slot marks it kept, and from then on it belongs to the run of the other
path. ``ing_fo_park_path`` shows the paths that parked TLPs and kept TLP queue
entries belong to, and the top level holds the other path's ``ing_fo_idle``
low with it. Both upstream ingresses take the discard of both paths
(``fo_ing_park_discard``). While a path is discarded, no retry is made until
every parked TLP that belongs to it has been dropped, in turn and without an
event, its held credits returned. A retry that was already on its way and
hits is closed bad, like a discarded hit in the TLP queue. The walk of a path
follows its drain or its discard, so no TLP received on a link that went down
leaves a slot after its read has been re-issued.

A kept TLP therefore survives the discard of the port that received it. It
does not hold that port's run, keeps its slot through the return of the
port's link, and goes on retrying, because its retries need no link. It
reaches the requester once the earlier parts have left, or is stale once its
read is written off, quarantined or freed, or its key is used again. When the
path of its read goes down as well, that path's run waits for it and its
discard drops it, before the walk re-issues the read. A parked TLP of a port
whose link is up is left to its retries when the other path fails over, and
meets the re-issued read's entry like any later part.

Every entry of the TLP queue is marked dead while ``fo_ing_discard`` is high,
and so is every entry written meanwhile, so the mark outlasts the return of
the port's link. A dead entry is dropped without an event when it leaves the
link stage, unless its answer keeps it. The answer keeps it when it placed
the read on the other path, the entry owes no copies and that path is not
discarded, and the answer is a wait for a park slot, a park answer or a hit.
Such an entry belongs to the other path's run like a kept parked TLP. It is
linked or parked (kept) as usual once its answer allows. A waiting later part
at the head of the lookups is kept in this way, and so are the later parts
behind it, which are looked up once it has moved. A dead entry whose answer
does not keep it is lost for good, and a dead waiting part that is lost asks
with ``ing_ort_lk_final`` and is dropped. A later discard of the other path
loses the kept entries in the same way. TLPs received on the returned link
carry no mark and pass as usual. A waiting part keeps the ingress busy, so a
dead port with a kept waiting part is given up by its run after the drain
wait, as before.

Completion injection
--------------------

An injected completion is taken only between two TLPs of the data link layer
and has priority there, so ``ing_dll_ready`` is low in that cycle. It enters
the pipeline as a one-beat TLP, gets an arrival stamp, meets the tracker like
a received completion, and is linked with the no-credit mark.

Linking and the open TLP
------------------------

A TLP whose end record and cells are both present when it reaches the head is
linked with its complete cell list and the CT bit clear, whether cut-through
is enabled or not. With ``cfg_ct_en`` set, a forwarded TLP with cells whose
last beat or cells are still outstanding is linked at once with the CT bit set
and becomes the open TLP, and no other TLP leaves the link stage until it
closes. The open-TLP bus ``ing_ct`` shows its entry, the count of cells
published so far and the newest of them, from the cycle after cs_voq takes
the link, which is when the entry is known. Cells are published from then on,
one per cycle in list order, so a following egress sees every pointer. A
cell is published once it is written, even while the next beat of the TLP has
not arrived, because the collector keeps the written cells of the TLP shown
from its first chunk to its last. The
close is presented to cs_voq and shown on the bus in the same cycle. The close waits until
every cell has been published, and the close cycle shows the closed mark with
the final count and the bad mark. A close is bad when the TLP failed its LCRC,
was malformed or overflowed.

Descriptor fields follow ``cs_desc.vh``. The header is the converted header
with even parity per dword. A payload of one dword is placed inline in the
first cell slot. The target field is 0 for a broadcast, whose targets are on
``ing_voq_link_tmask``. A completion generated for an unsupported request
carries the completer ID of the port's bridge (``{primary bus, 0, 0}`` for the
upstream bridge, ``{internal bus, k, 0}`` for slot k), the requester ID, tag,
TC and attributes of the request, and for memory reads the byte count and lower
address of the whole request, otherwise a byte count of 4. A locked read is
answered with CplLk, any other request with Cpl (PCI Express Base
Specification, Revision 4.0, section 2.2.9).

Storage
-------

=====================  ==============================  ====================
array                  size                            kind
=====================  ==============================  ====================
chunk queue            8 x 528 bits per writer         flops
TLP queue              8 x 274 bits plus lookup state  flops
end queue              8 x 35 bits                     flops
ECRC queue             8 x 1 bit                       flops
cell-list queue        8 x 100 bits                    flops
cell list collector    8 x 12 bits                     flops
park slots (UP only)   4 x 343 bits                    flops
=====================  ==============================  ====================

No array exceeds 4,096 bits, so no RAM wrapper is used.

Interfaces beyond the unit interfaces
-------------------------------------

======================  ====  ======  =========================================
signal                  dir   width   meaning
======================  ====  ======  =========================================
dll_ing_dl_up           in    N       per slot: the slot's link is DL_Up
cred_ing_lim_valid      in    1       the limits below are valid
cred_ing_lim_hdr        in    3*8     header credit limit granted to the
                                      partner, per class
cred_ing_lim_data       in    3*12    data credit limit, per class
cred_ing_inf_hdr        in    3       the class has infinite header credits
cred_ing_inf_data       in    3       the class has infinite data credits
cred_ing_rx_clr         in    1       clear the received credit counters
                                      (link down)
ing_cred_rx_valid       out   1       a TLP from the partner is kept (linked
                                      and forwarded)
ing_cred_rx_cls         out   2       its class
ing_cred_rx_data        out   6       its data credits
ing_cred_ret_valid      out   1       return one header credit and the data
                                      credits of a TLP that the ingress dropped
                                      or answered after a good LCRC
ing_cred_ret_cls        out   2       its class
ing_cred_ret_data       out   12      its data credits
ing_voq_close_digest    out   32      digest of the closing TLP, which a
                                      cut-through link does not know yet
ing_err_msg_valid       out   1       an error message was received from
                                      the slot, passed on or not
ing_err_msg_code        out   8       its message code
ing_err_msg_fn          out   4       function of the bridge that claims its
                                      requester bus (1 + k), 0 for none
ing_err_msg_fwd         out   1       that bridge has SERR# Enable set in
                                      its Bridge Control
fo_ing_discard          in    1       drop every TLP that is not injected,
                                      set by the failover engine on a dead
                                      upstream port it gave up waiting for
======================  ====  ======  =========================================

A TLP dropped because of ``fo_ing_discard`` does not wait for a link that the
ordering queues refuse, because it makes none. A completion among them closes
its tracker entry as bad, as a cut TLP does.

The descriptor bit 294 (the first spare bit, ``CS_D_NOCRED_BIT`` in
``cs_ing.vh``) marks a descriptor whose commit must return no local credits:
generated completions and injected completions. The ordering queues must
return no credits for a bad close either, because the ingress returns the
credits of a malformed TLP itself and an LCRC failure consumed none.
``voq_ing_link_idx`` is taken as the entry of a link presented in the same
cycle. On the management port the cell writer ports exist and are held
idle, and the DLL and injection inputs are ignored.

Limits
------

Only one TLP is open at a time, so a second cut-through TLP waits for the
close of the first. A fifth later part of redirected peer reads waits at the
lookup while the four park slots are full, and stops the TLPs behind it.

Verification
------------

The testbench (``dv/unit/ing``) drives beats with random gaps and checks every
descriptor, close, drop, tracker lookup and close, credit return, error event
and error message in arrival order against a Python model of the routing and
check rules. The shared buffer, ordering queues and tracker are stand-ins with
random grant, entry, drop ready and busy answers, and the open-TLP bus is
followed like an egress would. The bound checker ``dv/checkers/cs_ing_chk.sv``
runs in every test, and its ``a_wr_parity`` and the testbench both compare
the parity of every granted cell write with its data. One testbench build (``cs_ing_tb``)
holds the slot variant (PORT 2), the
upstream variant (PORT 0) and the management variant (PORT 10), and every test
runs on each of them where it applies, with the other two held in reset.

=========================  ==================================================
test                       covers
=========================  ==================================================
test_random_store_forward  300 random TLPs with malformed, poisoned, ECRC and
                           LCRC errors and backpressure
test_random_cut_through    the same with cut-through, tracker busy answers and
                           bad closes
test_full_rate             one TLP start per cycle, and 512-byte writes at
                           one beat per cycle with no backpressure
test_latency               link of a 64-byte write within 7 cycles, both modes
test_config_device1        Type 1 to device 1 on a slot bus, UR unless ARI
                           Forwarding, and conversion for device 0
test_ct_completion_lcrc    cut-through completion with an LCRC error on its
                           last part; the lock is released and the replay
                           passes
test_injection             synthesized completions, tracked and untracked,
                           merged into traffic
test_overflow              a partner that exceeds its posted header credits
test_acs                   each ACS control on a slot
test_link_down             requests to a slot that is down or contained
test_reset_mid_traffic     reset in the middle of traffic, then traffic from
                           the first cycle after it
test_poisoned_config_own   poisoned configuration writes to the switch's own
                           functions raise no event, one to a slot's bus
                           raises Poisoned TLP Received
test_split_completions     eight 64-byte parts of one read back to back, one
                           per cycle
test_split_voided_part     a part that fails its LCRC after the next part hit:
                           the next part is dropped as stale, the replay
                           passes
test_park_pass             two later parts parked, a write, a read and a
                           completion behind them pass, the first part
                           passes, the parked parts follow in address order
test_park_stale_and_long   a parked part whose read is freed is stale on its
                           retry, one whose earlier part leaves 6,000 cycles
                           later is retried all that time and then passes
test_park_full             a fifth later part waits at a full park for 5,000
                           cycles and stops the write behind it until a
                           parked part hits
test_park_discard          parked parts of reads on the port's own path keep
                           the ingress from idle and are dropped quietly by
                           its discard, their held credits returned
test_park_kept             parts of a read on the other path, kept at the
                           link's DL-down, survive the discard beside a
                           dropped one of the own path, hold only the other
                           path, stay parked through the link's return and
                           follow the earlier part
test_park_path_discarded   a part of a live port is left alone by the other
                           path's discard; once kept it is dropped quietly
                           at that discard and never linked, even when its
                           retry would hit
test_park_reused           a new request's key gives up a parked part and a
                           part waiting at a full park, which are dropped as
                           stale although they would now hit; the port goes on
test_dead_keeps_waiting    at the discard of the port, four parked parts, a
                           fifth waiting and a sixth behind it, all of the
                           other path, are kept, a write and a part of the
                           own path behind them are dropped quietly after
                           the link's return, a write of the returned link
                           passes, and the six parts reach the requester
test_dead_gives_up_own     a waiting part of the own path is given up at the
                           port's discard with the write behind it, the
                           parked parts of the other path are kept and then
                           dropped by that path's discard
test_pause_every_beat      writes of 1, 2, W-1, W, W+1 and 128 dwords, with
                           and without a digest, pausing after each beat in
                           turn: the cells the taken dwords complete are
                           written and shown during the pause; LCRC failure
                           and nullified TLP after a pause; an empty last
                           beat one beat short of the Length is malformed
test_drop_hold             24 writes of 128 dwords that fail their LCRC,
                           with short writes between them, while the queues
                           take a drop in one cycle of ten: each drop is
                           held unchanged until taken
test_locked_read_cpllk     locked reads answered with UR get CplLk, an
                           unlocked read Cpl
test_slot_error_messages   a slot's ERR_COR, ERR_NONFATAL and ERR_FATAL
                           from its own, another and no bridge's bus, under
                           the four settings of SERR# Enable, each followed
                           by a posted write, with PM_PME and a message
                           that fails its ECRC: passed ones go to UP in
                           arrival order with the writes, the others are
                           dropped quietly, each is reported with its
                           claiming bridge; from UP they get UR
=========================  ==================================================
