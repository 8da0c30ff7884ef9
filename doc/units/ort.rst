Request tracker (cs_ort)
========================

The request tracker records every non-posted request that an egress sends and
matches the completions that come back against it. It holds one upstream table
of 1024 entries, shared by the two upstream paths, and one table of 128 entries
for each slot. A completion that matches an entry, with the byte count the
entry expects, is forwarded. A later part of a redirected peer read that comes
back ahead of its earlier parts is parked by its upstream ingress, or waits at
the lookup when the ingress has no room. Every other completion is stale: the
tracker counts it, and the ingress drops and logs it.

Both kinds of table are instances of ``cs_ort_tbl``. The upstream table has two
allocation regions and three compare ports, a slot table one region and one
compare port. ``cs_ort`` adds the lookup pipeline, the per-ingress queues of
pending updates, the shared compare port of the slots and the stale counts.
``cs_ort_free`` selects the free entries that a region offers,
``cs_ort_walk`` scans the occupancy bitmap of a table for the walk ports, and
both find the lowest set bit of a vector with ``cs_ort_lowest``.
``cs_ort_quar`` keeps the quarantine state of the upstream entries, and
``cs_ort_ord`` the completions that the two upstream ingresses have queued.

Entries
-------

An entry is reserved when an egress grants a non-posted request, written when
the request commits and freed by a rollback or by the completion that finishes
the request. Its state is split between flops and RAM.

==================  ========  ===================================================
field               storage   meaning
==================  ========  ===================================================
occupied            flop      reserved or written, one bit per entry
held                flop      waiting in the offer queue of its region
keyed               flop      written at commit, the entry takes part in lookups
checked             flop      the key of the entry's request was checked before
                              it was sent and the request is not yet keyed
locked              flop      a completion that hit the entry has not closed yet
copies, age         flop      upstream table only: copies of the request still
                              owed a completion, and ticks since the last one
quarantined         flop      upstream table only: the request has finished
                              and its key waits for the late copies
path                flop      upstream table only: the path carrying the request
key                 flop      requester ID and 10-bit tag, written at the key
                              check and again at commit
remaining           flop      bytes the next completion must report as its count
header              RAM       the request header as sent, with a SECDED check
                              byte per 64-bit word
==================  ========  ===================================================

The remaining byte count sits in flops beside the key, because every compare
port checks it together with the key in the same cycle and three closes can
update the upstream table in one cycle. A RAM would need a read port per
compare port and a write port per close. The header is written once
at commit and read only by the walk, so each allocation region keeps it in
its own ``cs_ram_1r1w`` (512 x 144 bits per upstream region, 128 x 144 bits
per slot). Bits 127:0 hold the header with dword 0 in bits 31:0, and bits
143:128 the two (72,64) check bytes of ``cs_secded64_enc``, the one of header
bits 63:0 below the one of bits 127:64. The kind (read, non-posted write or
AtomicOp) is not stored, because the walk derives it from the corrected
header.

At commit the remaining count is set to the byte count the first completion
will carry: the size given by Length and the byte enables for a memory read, 4
for an I/O or configuration request, and the operand size for an AtomicOp
(Length times 4, or times 2 for CAS).

Reservation
-----------

Each egress is offered the head of a queue of six entries that its region
has selected ahead (``CS_ORT_OFFER_DEPTH``) on ``ort_egr_rsv_idx``, the entry
behind it on ``ort_egr_rsv_next``, and on ``ort_egr_rsv_avail`` how many
queued entries it may reserve. The queue is registered, so a grant can take
an entry in the cycle of the grant, and the next queued entry is offered in
the following cycle. One reservation per cycle per egress is therefore
sustained. An offer stays until it is taken, even when a lower entry is freed
meanwhile, so an egress may note the index at its grant and pulse
``egr_ort_rsv_valid`` a cycle later. An egress that pulses in the cycle of a
grant notes ``ort_egr_rsv_next`` for that grant. Reset fills each queue with
the first six entries of the region, so an egress can reserve in the first
cycle after reset.

A queue that loses its head in every cycle is refilled in the same cycle, so
it holds five entries while an egress reserves one a cycle. That covers the
requests an egress has chosen and not yet reserved (three waiting for their
answer and one reservation). ``ort_egr_rsv_avail`` is the number of queued
entries while the path or slot table carries no more than its limit less the
queue depth (506 entries on a path, 122 in a slot table), and otherwise one
while ``ort_egr_rsv_ok`` is high, so
near its limit a path is reserved one entry at a time and the limit check
stays a compare with a constant.

The search for free entries is split over two cycles. The entries of a region
are taken in groups of 32. In the first cycle every group registers its lowest
and second-lowest entry that is neither occupied nor held. In the second cycle
the lowest group with a candidate supplies the entry that joins the queue,
which marks it held. The group picked in the previous cycle offers its second
entry when its first is the one just picked, because its registers do not show
that pick yet. A pick is made while the queue has room.

A close that finishes a request clears the occupied bit at the end of its own
cycle. A rollback on ``egr_ort_free_valid`` is registered first and clears it
at the end of the following cycle, together with the path count. An entry whose
bit clears at the end of cycle ``t`` is seen by the group registers at the end
of cycle ``t + 1`` and can join the queue at the end of cycle ``t + 2``. When
the queue was empty it is therefore offered from cycle ``t + 3``. Queued
entries are offered in the order they were picked, which is not always the
lowest free entry of the region.

An entry is counted on its path from its reservation until it is freed or
quarantined. It leaves the count once, whichever of a rollback, a supersede
(Key check) and its last good close meet it in one cycle.

UP0 allocates from entries 0 to 511 and UP1 from 512 to 1023, so each region
RAM has a single writer. The path of an entry starts as the egress that
reserved it and may later be rewritten through the walk port. ``ort_egr_rsv_ok``
for an upstream egress is high when its queue holds an entry and its path
carries fewer than 512 entries.

The regions are not shared, to keep one writer per region RAM and the free
search within one region. The cost is bounded as follows. Entries of region
``r`` that were rewritten to the other path still occupy region ``r``, so
path ``r`` can reserve at most ``512 - m - c`` more entries, where ``m`` is the
number of such entries and ``c`` the entries path ``r`` carries in its own
region. The shortfall is exactly ``m``. It never grows after a failover,
because only path ``r`` reserves in region ``r``, and it shrinks as the moved
requests finish, at the latest at their Completion Timeout. Both paths
together can therefore carry ``1024 - m`` entries while ``m`` entries are moved,
and never fewer than 512. The unit test ``region_short_after_rewrite`` moves
300 entries of UP0's region to UP1, and each path can then reserve 212 more,
until the moved requests complete and UP0 reserves 300 again.

Lookup pipeline
---------------

A lookup is answered two cycles after it is presented
(``CS_ORT_LK_LAT``).

=====  ===================================================================
cycle  work
=====  ===================================================================
0      the completion header is registered, the shared compare port is
       granted to one slot, and the completer's bus of an upstream lookup is
       compared with the bus range below the upstream bridge
1      the key and the byte count are compared with every entry of the
       table, closes of this cycle are forwarded, the entry is locked
2      the answer is presented, a hit is queued for its close
=====  ===================================================================

The key is the requester ID and the 10-bit tag (T9, T8 and Tag). A lookup hits
when an unlocked entry has the key and its remaining count equals the
completion's byte count. A completion with a status other than Successful
Completion hits on the key alone, because it ends the request whatever its
count says. This is what lets a synthesized Unsupported Request or Completer
Abort retire an entry that a real partial completion has just updated. A
lookup that finds the key on an entry locked by another ingress answers wait.
A later part of a redirected peer read on UP0 or UP1 whose count is below the
remaining count answers park or wait (Later parts of redirected peer reads). A lookup
that finds a quarantined entry, and any other lookup, is stale.

A hit locks the entry until the completion closes. The update is computed at
the lookup from the completion alone. The completion carries ``4 * Length -
LowerAddress[1:0]`` bytes. It is the last one when it carries at least its byte
count, has no data, or has a status other than Successful Completion, and
otherwise the new remaining count is its byte count minus the bytes it carries.
``ort_ing_lk_last`` reports this last flag with the hit.

Closes of the current cycle are forwarded by entry index into cycle 1 of the
lookups. A good close of the entry a lookup meets supplies the new count, or
removes the entry if it was the last completion. A bad close leaves the count.
Either releases the lock unless the same ingress holds the entry again.

Two lookups of the upstream table that meet the same entry in one cycle are
ordered by port: UP0 first, then UP1, then the shared port. The later ones
answer wait. Lookups and updates of one key are therefore serialized, and two
completions of one request never both pass. A lookup of a peer's completion
with Successful Completion status that finds a remaining count above its byte
count takes nothing from the later ports. It can pass only on holds of its own
ingress, which keep the entry locked, and it would otherwise keep out an
earlier part on the other ingress for as long as both ask again in step.

Holds of one ingress
--------------------

The parts of a split read arrive on one ingress, back to back, and each is
looked up before the one ahead of it has closed. Each ingress therefore keeps
the key, entry, new count and last flag of every hit it has not closed yet in
its queue of pending updates. A lookup that meets an entry held by its own
ingress is judged against the newest of these holds, as if every hold before
it closes good:

==========================================  =================================
newest hold of the entry on this ingress    answer
==========================================  =================================
its part was the last one                   wait
voided by a bad close                       wait
its new count equals the byte count, or     hit, and one more hold
the status is not Successful Completion
any other count                             wait
none, entry locked by another ingress       wait
none, entry unlocked                        as in the table above
==========================================  =================================

The key is compared with the queued keys in cycle 1, beside the table compare,
so the forwarding needs no entry index. A hold queued in cycle 1 is compared by
the next lookup in the following cycle, and parts of one read or of different
reads pass at one per cycle on every ingress. A part that waits in the table
above is stale if the earlier parts close good, but not necessarily otherwise,
so its verdict is taken once they have closed.

When a hold closes bad and the queue holds later holds of the same entry,
these are voided, because their counts assumed a good close. The entry stays
locked until the last of them closes, and none of them changes the count. A
lookup in the cycle of that close still takes its newest hold as good, and the
hold it adds is voided with the others. This keeps the verdict of the close out
of the lookup decision. The ingress sees ``ort_ing_cl_void`` with the oldest
hold and drops that completion as stale. This happens when a part is malformed or overflows while later parts
are already looked up. After an LCRC failure the later parts fail as well, and
the replayed parts then meet the count of the last good part.

Order across the upstream ingresses
-----------------------------------

The parts of one read can reach the tracker through both upstream ingresses,
for example when the host sends the first parts on UP0, UP0 goes DL-down,
and the rest arrives on UP1. Each part waits in the queue of its own ingress
toward the requester, and the requester's egress serves the two queues in any
order. The tracker therefore keeps its counting order to the egress: a
lookup on one upstream ingress that meets a live entry answers wait while a
completion with the same key from the other upstream ingress is queued and
has not left.

``cs_ort_ord`` keeps, for each upstream ingress and each entry of its
descriptor store, a mark and the key of a completion linked there. The mark
is set when the queues take the link and cleared when an egress commits the
descriptor, sent or dropped, or when it closes bad. A link that the queues
have not taken yet counts as marked, because the close that releases the
entry's lock is presented in the same cycle as the link and the queues may
refuse it for some cycles. The lookup key is compared with every mark of the
other ingress in cycle 1, beside the table compare, so the decision needs no
entry index.

=====================  =====  ========  ==============================================
signal                 dir    width     meaning
=====================  =====  ========  ==============================================
ing_ort_ln_valid       in     2         a link presented by UP0 and UP1, taken or
                                        not
ing_ort_ln_taken       in     2         the queues take it (``ing_voq_link_valid``)
ing_ort_ln_cls         in     4         its class
ing_ort_ln_idx         in     16        its descriptor entry
ing_ort_ln_hdr         in     192       its first three header dwords
ing_ort_ln_bad         in     2         a descriptor of the ingress closed bad
ing_ort_ln_bad_idx     in     16        its entry
xb_ort_commit_valid    in     2(N+3)    the commits of every egress, in the layout
                                        of ``xb_voq_commit_valid`` for UP0 and UP1
xb_ort_commit_idx      in     16(N+3)   their entries
=====================  =====  ========  ==============================================

A contained slot and a slot whose link is down drain their queues, and a
drained completion commits with drop, so a wait for it always ends. A part
that waits stops its ingress like any wait, until the parts ahead of it have
been sent.

Later parts of redirected peer reads
------------------------------------

With ACS P2P Request Redirect and P2P Completion Redirect set, the parts of a
peer read go up on the completer's path, and the host turns each part back
down on the link it came up on. When the completer is moved between UP0 and
UP1 (a failback, a directed MOVE or a failover of its path) between two parts,
the later parts go up on the other port. The host keeps no order across its
two links, so a later part can come back first.

A completion is a peer's when the bus of its Completer ID lies between the
secondary and subordinate bus numbers of the upstream bridge. The tracker
registers the two bus numbers from the configuration space, and a secondary
bus of 0 makes no completion a peer's. The bus is compared in cycle 0.

A lookup on UP0 or UP1 of a peer's completion with Successful Completion
status is a later part when it meets a live entry of its key that is unlocked
and has a remaining count above the completion's byte count. It answers park
while its ingress reports a free park slot on ``ing_ort_park_room``, and the
ingress sets the TLP aside and goes on with the TLPs behind it (Ingress
(cs_ing), Park slots). A park answer takes no hold and is not a wait for the
two lookups behind it. The room flag is registered in the ingress and does
not yet show a park answer of the previous cycle, so no park answer is given
in the cycle after one, and that later part waits instead.

A parked TLP asks again with ``ing_ort_lk_retry`` set. A retry that is still a
later part answers park again and the TLP stays parked, for as long as the
entry is live. A retry that hits is linked at once, and one that is stale is
dropped. A write-off, quarantine or free of the entry makes a retry stale:
the write-off's synthesized Completer Abort closes the entry, which is then
quarantined or free. A retry that meets any other wait (a lock, the other
ingress's parts, a full hold queue) answers wait, and the TLP stays parked.
Retries neither start nor end the wait below, nor change the entry the
ingress watches for a write-off.

Without room the later part answers wait with ``ort_ing_lk_park`` set, and
waits at the lookup for the earlier parts of its read. The wait has no bound
of its own and ends in one of three ways:

* The earlier parts close good and leave toward the requester. The part then
  meets its own byte count and hits, once the parts of its key queued behind
  the other ingress have left (Order across the upstream ingresses).
* The failover engine writes off the request while the part waits, or the
  entry is quarantined or freed. The part is then stale.
* The ingress gives the part up (below). The part is then stale.

The wait runs from its first answer until a lookup of that ingress is
answered otherwise, with a hit, as stale or with another kind of wait. The
two lookups forced to wait behind a wait (Ingress protocol), a lookup that
meets a full hold queue and the retries of parked parts leave it running.
Each ingress keeps the entry of its last lookup, and a write-off of that
entry during a wait (a mark on ``fo_ort_cp_valid`` without a rewrite in its
cycle), compared one cycle after it is presented, ends the wait at the next
lookup.

A lookup with ``ing_ort_lk_final`` set is one that its ingress gives up,
because the read is no longer tracked for it or its dead port discards it
(Ingress (cs_ing), Parts kept and given up). It takes part in no table
compare, so it never hits, parks or waits for a later part. It waits only
where every lookup waits (forced behind a wait, on a full hold queue, or on
holds of its own key), and is otherwise stale and counted. Its valid is
registered apart in cycle 0, to keep the mask off the compare.

The tracker shows the ingresses every key checked at the UP0 and UP1 egresses,
new requests and polls alike, on ``ort_ing_reuse_valid`` and
``ort_ing_reuse_key`` one cycle after the check. A requester sends a request
with the key of a read only once it has the read's answer or has given the
read up, so the read is no longer tracked and its parked and waiting parts
must not pass as parts of the new request.

Every answer gives the path of the entry it met on ``ort_ing_lk_path`` and,
on ``ort_ing_lk_moved``, whether that entry owes copies, which a re-issue or
write-off of the failover walk leaves. The ingress keeps the path with a
parked TLP, so that a TLP kept across the DL-down of its port is held for the
failover run of its read's path and discarded with it.

A re-issue does not end a wait. An entry that owes copies is live for this
rule, so the answer to a re-issued read waits for its earlier parts in the
same way. A late part of the first copy whose byte count is below the
remaining count cannot be told from a later part of that answer, and it
waits as well. A re-issue that the host routes back down behind the waiting
part on the same port reaches its completer only after the wait.

Host completions (a Completer ID outside the range), other statuses, lookups
on the shared port of the slots and lookups that meet a remaining count at or
below their byte count are answered as before. A survivor's host completion
that meets the tracker while a part of its read received on the dead path has
not left is therefore still stale. A peer's part in that case waits. It
passes when the dead path's part leaves, or when the earlier parts of the
answer to the re-issue have left.

Two upstream ingresses cannot wait on each other this way while the host
returns the completions of each link in the order it received them, because
a part waiting on one port went up after the move of its completer and the
part it waits for went up before it, and a parked part was received ahead
of the part that waits behind the full park. The Base Specification lets
completions with different Transaction IDs pass each other, so a host may
return them out of that order. Both ingresses can then stop at a later part
with their park slots full while the earlier parts sit behind the other
port's waiting part, and neither moves until a read is written off, its key
is used again or a port's link goes down (doc/known_issues.rst). An earlier
part that the host returns on the same port behind a parked later one, as it
can after a failover of the completer's path, passes it and restores the
address order, and so does a re-issued read that the host sends down behind
it. A later part that waits because the park slots are full stops its
upstream ingress like any wait, and an earlier part behind it passes only
once a slot has freed and the later part has been parked. A cut-through part
waits before it is linked, so none of it has left the ingress.

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
ing_ort_lk_retry       in     2       the lookup of UP0 or UP1 is a parked TLP's
                                      retry
ing_ort_lk_final       in     2       the ingress gives the TLP up: answer stale
ing_ort_park_room      in     2       registered: the ingress has a free park slot
ort_ing_lk_park        out    2       park the TLP, or with ``ort_ing_lk_wait`` wait
                                      for a park slot
ort_ing_lk_path        out    2       path of the entry the lookup met, 0 for
                                      UP0
ort_ing_lk_moved       out    2       that entry owes copies
ort_ing_reuse_valid    out    2       a key was checked at the UP0 or UP1 egress
ort_ing_reuse_key      out    52      that key
=====================  =====  ======  ==============================================

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
cfg_ort_sec_bus        in     8       secondary bus number of the upstream bridge
cfg_ort_sub_bus        in     8       subordinate bus number of the upstream bridge
=====================  =====  ======  ==============================================

Ingress protocol
----------------

Every hit closes exactly once. It closes with ``ing_ort_cl_good`` when the TLP
ends good and applies its update, and without it when the TLP turns out bad,
which releases its hold unchanged. The ingress raises ``ing_ort_cl_good`` from
its register without looking at ``ort_ing_cl_void``, and the tracker closes a
voided hold without good whatever the flag says. Closes of one ingress
come in the order of its hits, and the tracker keeps every hit in a queue of
eight per ingress (``CS_ORT_PEND_DEPTH``), as many as the ingress has TLPs in
flight. The index on ``ing_ort_cl_idx`` must equal the answered one, and a
voided hold closes without good inside the tracker, which the checker asserts. When the queue
is full, every lookup of that ingress answers wait.

The two lookups presented on an ingress in the two cycles after a lookup that
waits also answer wait, unless that wait was itself of this kind or answered a
retry of a parked TLP. A park answer is not a wait. They are in
flight before an ingress with registered lookup outputs can see the wait, and
it then presents the waiting completion again and keeps the order of its
completions. Without this rule the second part of a split read could meet its
entry after the first part's predecessor closed and be judged stale, and a
completion that the ingress discards for the retry could be logged as stale.

A stale completion is counted on ``ort_stale_count`` when it is answered, so a
cut-through completion that is answered stale and then turns out bad is
counted as well. The error event and header log are raised by the ingress at
its verdict, where an LCRC failure of the same TLP silences them and an ECRC
failure is reported instead, as doc/interface.rst states.

Shared compare port
-------------------

A completion received on slot ``k`` is looked up in slot ``k``'s table. When it
is routed to another slot the ingress sets ``ing_ort_lk_upalso``, and the
upstream table is searched as well, for the entry of a peer request that ACS
redirected upstream. The ten ingresses that could search the upstream table
would need ten 1024-entry compare ports. UP0 and UP1 have their own, and the
eight slots share a third one, granted round-robin among the slots presenting
an ``upalso`` lookup. A slot that does not get it answers wait.

The key, byte count and status of the granted slot's completion are
registered for the shared port in cycle 0, so the compare in cycle 1 does not
wait for the slot select.

When the slot entry hits and the upstream table holds the key with the same
count, both entries are locked and the upstream entry receives the same update
as the slot entry at its close. These secondary updates enter the upstream
table through its third close port, one per cycle, held ones first and lowest
slot first. The port is fed from a register, so an update reaches the table in
the cycle after its close, or later when another one is held. The upstream
entry stays locked until then. A slot keeps at most one secondary lock, so its
next ``upalso`` lookup that finds an upstream entry waits until the previous
secondary update has been applied. If the upstream key is locked the lookup
waits, and if the upstream table misses (ordinary peer traffic) the slot entry
is handled alone. Redirected peer reads therefore never leave entries behind in
the upstream table.

Walk ports
----------

The failover engine walks the entries of one path of the upstream table, and
the containment engine walks each slot table. A walk picks the lowest keyed
entry of the selected path that is not quarantined, that is due, and that it
has not returned yet, one per cycle from the
occupancy bitmap, in groups of 32 like the free search. The pick is
registered, its row, key and remaining count are read in the next cycle, and
the raw row is queued in a four-deep FIFO the cycle after. The row at the head
of the FIFO is checked and moves into the output register, which presents the
response. A response therefore appears four cycles after its pick, and one
response per cycle is sustained while the consumer takes them. Entries written
while the walk is enabled are returned as well, and an entry leaves the
returned set when it is freed. Dropping the enable clears the walk, the FIFO
and the output register.

An upstream entry is due unless its request was sent on a link that is still
up or it was written off, which one flag per entry records. A reservation sets
the flag when its region's path is in DL_Active (``dll_ort_active``), and a
rewrite when the new path is. A mark on ``fo_ort_cp_valid`` without a rewrite
in the same cycle is a write-off and sets it in any case. The DL-down of a
path clears the flag of every entry on it, at the end of the cycle in which
``dll_ort_active`` falls, except for written-off entries. A second flag per
entry records the write-off until the entry is reserved again, so a
written-off entry is never walked again, whatever happens to its path. A path
that came back while both were down therefore walks only the entries that its
old link carried, never the re-issues moved onto it or the requests it sent
since. Every keyed entry of a slot table is due.

The path select is registered, so the first pick is made in the second cycle
of the enable and ``ort_fo_walk_idle`` is not asserted before it. A path
rewrite on ``fo_ort_rw_valid`` is registered as well. The entry's path and the
counts on ``ort_fo_path_count`` change at the end of the cycle after the
rewrite is presented. A rewrite that meets its entry free, reserved in that
cycle, quarantined or leaving the table in that cycle is ignored.

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
fo_ort_walk_en         in     1       walk the upstream entries of one path
fo_ort_walk_path       in     1       the path, held while enabled
fo_ort_walk_ready      in     1       the response is taken
ort_fo_walk_valid      out    1       a response is presented
ort_fo_walk_idx        out    10      its entry
ort_fo_walk_hdr        out    128     the request header
ort_fo_walk_kind       out    2       0 read, 1 non-posted write, 2 AtomicOp
ort_fo_walk_bad        out    1       the row failed its check
ort_fo_walk_rem        out    13      the remaining byte count
ort_fo_walk_idle       out    1       every entry of the path has been returned
fo_ort_rw_valid        in     1       rewrite the path of an entry
fo_ort_rw_idx          in     10      the entry
fo_ort_rw_path         in     1       its new path
dll_ort_active         in     2       DL_Active of UP0 and UP1
ort_fo_path_count      out    22      entries carried by path 0 and path 1,
                                      11 bits each
cont_ort_walk_en       in     N       walk slot ``k``'s table
cont_ort_walk_ready    in     N       the response of slot ``k`` is taken
ort_cont_walk_valid    out    N       a response of slot ``k``
ort_cont_walk_idx      out    7N      its entry
ort_cont_walk_hdr      out    128N    the request header
ort_cont_walk_kind     out    2N      its kind
ort_cont_walk_bad      out    N       the row failed its check
ort_cont_walk_rem      out    13N     the remaining byte count
ort_cont_walk_idle     out    N       every entry of slot ``k`` has been returned
ort_cont_empty         out    N       slot ``k``'s table holds no entry
ort_cont_count         out    11N     registered: entries reserved or keyed in
                                      slot ``k``'s table
ort_err_sbe            out    N + 1   registered: a returned row was corrected
ort_err_dbe            out    N + 1   registered: a returned row is bad
=====================  =====  ======  ==============================================

``ort_cont_count`` is the same register as the path count of the upstream
table, so it needs no search of the table. A reservation and a last good close
change it at the end of their own cycle, and a rollback at the end of the cycle
after it is presented.

A walk response reflects the entry when it was picked. A completion that
closes in the meantime can change the remaining count or free the entry.

Row check
~~~~~~~~~

Each 64-bit word of the row is decoded between the FIFO and the output
register. The requester ID and tag of the response header (RID, Tag, T9 and
T8) are always taken from the key flops, and the remaining count from the
remaining flops, so these fields never depend on the RAM. The kind is derived
from the corrected header.

===================================  ==========================================
row                                  response and events
===================================  ==========================================
no flipped bit                       the header as written
one flipped bit in one or both       the corrected header, ``ort_err_sbe``
words, check bytes included
two flipped bits in a word           ``walk_bad`` set, the header as read with
                                     the key fields of the flops,
                                     ``ort_err_dbe``
===================================  ==========================================

A row with an uncorrectable word raises only ``ort_err_dbe``, even when its
other word was corrected. The event pulses in the cycle after the row enters
the output register, once for every response the walk presents, so a row read
by two walks is counted twice, and a row that a dropped enable clears from the
FIFO is not counted. Bit 0 of ``ort_err_sbe`` and ``ort_err_dbe`` belongs to
the upstream table and bit ``1 + k`` to slot ``k``'s table. The top level
raises the SECDED single-bit and the correctable internal error events for
``ort_err_sbe``, and the SECDED double-bit event for ``ort_err_dbe``. The
uncorrectable internal error of a bad row is raised later, when its Completer
Abort enters the ingress, with that completion as the header log. They join the events of the egress that sent the
request, UP0 for the upstream table and slot ``k``'s egress for its table, so
they are logged in function 0 and function ``1 + k``. No egress raises a
SECDED event of its own, so SBE_CNT and DBE_CNT count every row.

The address, length, byte enables, traffic class and attributes of a bad row
cannot be trusted. Its request is answered and never sent again:

* The failover engine writes a bad entry off (Completer Abort) whatever its
  kind, and never re-issues it.
* The completion synthesizer answers a bad entry with a Completer Abort
  without data, Lower Address 0 and the completion type Cpl, with the
  requester ID and tag of the response and the remaining count as Byte Count.
  TC 0 and attributes 0 stand in for the row's traffic class and attributes,
  which the key does not hold.

Quarantine
----------

A request that the failover engine re-issues is sent twice, and one that it
writes off is answered by a synthesized Completer Abort while the real copy
may still be answered. The engine marks every such extra copy on
``fo_ort_cp_valid``, at the re-issue or the write-off. An upstream entry counts
up to three copies still owed a completion. A completion answered stale on an
entry with copies, which is the last completion of its copy (the same rule as
``ort_ing_lk_last``), lowers the count by one.

When the last completion of an entry with copies closes good, the request has
its answer, and the entry is quarantined instead of freed. It keeps its key,
leaves the count of its path and is no longer walked, and every completion that
meets it is stale. The entry is released when its count reaches zero, or when
its age reaches three ticks of ``CS_ORT_QUAR_TICK`` (10,000 cycles). A mark
restarts the age, so the release comes 20,000 to 30,000 cycles (50 to 75 us)
after the last copy was sent. That covers 50 us, the lower end of the default
Completion Timeout range (PCI Express Base Specification, Revision 4.0,
section 2.8), after which a requester no longer waits for the copy. An entry that reaches that age before it finishes drops its copies
and is freed normally.

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
fo_ort_cp_valid        in     1       one more copy of the entry's request is owed
                                      a completion (re-issue or write-off)
fo_ort_cp_idx          in     10      the entry
=====================  =====  ======  ==============================================

Marks and late copies take effect in the cycle after they are presented or
answered. A stale last part therefore lowers the count only when the entry's
mark was presented in an earlier cycle than the part's lookup
(``ing_ort_lk_valid``). A lookup presented in the cycle of the mark, or before
it, leaves the new copy counted, so the entry stays quarantined after its
request has closed until a later last part or the age releases it. A mark for
an entry that is not keyed is ignored, so a write-off that loses the race to
the real completion quarantines nothing, and the synthesized completion is
then stale. A late copy whose last part fails its LCRC after it
was answered is counted as answered.

Key check
---------

The lookup takes the index of the entry whose key matches, so a key must name
at most one live entry of a table. Every egress but the management port
presents the key of a non-posted request on ``egr_ort_qk_key`` before it sends
the request, together with the entry it reserved for the request, and the
answer on ``ort_egr_qk_hold`` comes one cycle later. A held request returns to
its queue and its source asks again with the key alone, a poll, until the key
is released (Egress (cs_egr), Key check). The key is compared with the entries
of the egress's target table, the upstream table for UP0 and UP1 and slot
``k``'s table for slot ``k``.

A request is keyed only when it commits, which can be many cycles after its
check while the data link layer takes no TLP. The check of a new request
therefore writes its key into the entry named on ``egr_ort_qk_idx`` and marks
the entry checked, whatever the answer. The checked entry holds every later
request of the key until its own request is keyed and from then on as a
keyed entry. A rollback of the request clears the mark. The mark is set at
the end of the cycle after the check, so a check of the cycle between, and
the check of a lower upstream egress in the same cycle, are compared with the
key directly. Of two upstream egresses that check one key in one cycle, UP0
sends and UP1 is held.

======================================  ==========================================
entry with the key in the target table  answer
======================================  ==========================================
none                                    send
checked, not yet keyed                  hold until it is keyed or rolled back
quarantined                             hold until the entry is released
live and locked by a completion         hold until the completion closes
live, upstream table, with copies owed  hold until the copies are answered (the
                                        entry closes and is then quarantined)
live, upstream table, during a          hold until three cycles after the walk
failover walk
live, upstream table, otherwise         send, and the entry is freed in the cycle
                                        of the answer (supersede)
live, slot table                        hold until the entry is answered
======================================  ==========================================

A quarantined key is held because the late copy's completion would be taken
for the new request's own, and the same holds for an entry whose re-issue or
write-off is still owed a completion. A failover walk marks the copy of an
entry it re-issues three cycles after it took the entry, so no upstream entry
is superseded while a walk runs or in the three cycles after it. A requester
uses a key again only after it has the answer to the earlier request, or after
a reset or a Completion Timeout has made it give the earlier request up. An
unlocked upstream entry with the key of a new request is therefore one whose
answer is no longer expected. After a hot reset from the host, for example,
the completions of requests outstanding at the hot reset find the bus numbers
cleared and are dropped before the tracker sees them. Such entries are freed
as their requesters reuse the tags, and completions of the key are then
matched against the new request only. A poll supersedes such an entry as a
check does.

A slot table receives a second request with a live key when the host routes a
read back down that the failover engine re-issued on the survivor while the
slot still owes the answer to its first copy (ACS P2P Request Redirect), or
when a peer requester reuses a tag after a reset before the slot has answered.
Both requests are owed a completion, so the second is held until the first
has been answered, and the two are answered in order, each on its own entry.
The first copy may still wait in the slot's egress when the second arrives,
which the checked mark covers.

The compare uses the entry state of the cycle in which the key is presented.
When a lookup locks the entry in that cycle, the supersede is dropped and the
request is held, and a lookup of the next cycle does not meet a superseded
entry. ``ort_egr_qk_hold`` of an upstream egress is therefore formed from
registers in the cycle of the answer, and that of a slot is registered.

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
egr_ort_qk_valid       in     P       per egress, check a key
egr_ort_qk_key         in     26P     requester ID and 10-bit tag
egr_ort_qk_new         in     P       the check is of a new request, not a poll
egr_ort_qk_idx         in     10P     the entry reserved for that request
ort_egr_qk_hold        out    P       hold the request
=====================  =====  ======  ==============================================

Slice ``p`` belongs to the egress of port ``p``, UP0 and UP1 first and then
the slots.

Stale count
-----------

=====================  =====  ======  ==============================================
signal                 dir    width   meaning
=====================  =====  ======  ==============================================
ort_stale_count        out    16P     stale answers per ingress, saturating
ort_ing_cl_void        out    P       the oldest hold of the ingress was voided
=====================  =====  ======  ==============================================

P is ``NUM_SLOTS + 2``, the ingresses UP0, UP1 and the slots, in the order of
``doc/unit_interfaces.rst``. MGMT has no tracker port. The table select inputs
``ing_ort_lk_tbl`` and ``ing_ort_cl_tbl`` are not used, because the ingress port
selects the table.

Limits
------

The order across ingresses covers UP0 and UP1. A part of an upstream entry
found through the shared port of the slots is not held against parts queued
on the upstream ingresses, which can meet only when the ACS redirect settings
change while a peer read is outstanding. A waiting part stops every TLP behind
it on its ingress, for as long as the requester's egress takes to send the
parts ahead of it. A later part of a redirected peer read does so only while
the four park slots of its ingress are full, and for as long as its read is
tracked.

A directed move or failover that rewrites many entries to one path can leave
that path's own allocation region short, as described above. Quarantined
entries stay in their region until released, so a failover that quarantines
many keys shortens the region of the dead path for up to 75 us. A slot holds
one secondary lock at a time, so redirected peer completions from one slot pass
at most one per close and drain, while its other completions are not slowed,
and a slot does not chain holds on the upstream entry. A completion that loses
the race to its own synthesized completion, in either order, is logged as
stale. The key check of an upstream egress compares a key against all 1024
upstream entries, so each of its two ports costs as much as a lookup port, and
that of a slot against the 128 entries of its table. The entry of a held
request stays checked until its egress returns the request, so the polls of
its source are held until then even when the key was released earlier. A new
request whose key is live upstream waits for the end of every failover walk,
also when the walk runs over the other path. An upstream entry whose
completion was dropped after a hot reset keeps its place in its region until
its requester reuses the tag.

Timing
------

Synthesis of the unit (``make synth-unit UNIT=ort``, RTL of commit
``edf7ff9``) at the slow corner meets the 2.5 ns clock by 137.9 ps in its path
report (1,081,426 cells, 135,306 of them registers, 146,937 um2). The estimate
of the layout (wires, clock tree and port buffers) leaves 38 ps. The worst
paths of the path report are listed below.

==============================  ======================  ==========  =====
from                            to                      slack (ps)  depth
==============================  ======================  ==========  =====
``sh_key_p1``                   ``u_up.tbl_lock_q``          137.9     48
``lk_hdr_p1``                   ``u_up.tbl_lock_q``          141.1     32
``lk_hdr_p1``                   ``stale_count_q``            161.0     45
==============================  ======================  ==========  =====

The first is the shared compare port's registered key into the lock flags of
the upstream table, the second UP0's registered lookup header into the same
flags, and the third a registered lookup header into the stale count. The
layout of the whole unit is given in doc/synthesis.rst (Layout results).

A rollback and a supersede reach the path count from registered one-hot
vectors of their entries, because a decode of the registered index in front
of the path compare did not meet the clock. The key compare of cycle 1 of a
lookup is a compare against 1024 entries, the one-hot reduction to an index,
the index compare with three closes and the lock decision. The holds of an
ingress are judged in parallel with that compare, with the head of each queue
in a fixed slot, and a close of the same cycle voids a new hold instead of
entering the decision. Every lookup in cycle 1 writes its hold into the tail
slot of its queue, granted or not, and the grant only advances the count. The
grant comes at the end of the compare, so it drives no write enable of the
hold registers. A tail slot that no grant counted is not live and is never
read.
