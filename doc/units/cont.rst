Containment engine (cs_cont)
============================

The containment engine keeps the containment state of every slot and answers,
with a synthesized completion, every non-posted request that a contained slot
or a slot whose link is down will never complete. It also injects the
Completer Abort completions of the failover write-off into an upstream
ingress.

Containment state
-----------------

Every slot is contained from reset. A contained slot has ``cont_link_disable``
asserted, which holds its link disabled, and ``cont_egr_drain`` asserted, which
makes the slot's egress take every queued TLP at full rate, drop posted
requests and completions, and hand every non-posted request to the engine. A
slot whose link is not in DL_Active (``dll_cont_active`` low) is drained the
same way without being contained, so its link stays enabled.

The top level registers ``dll_cont_active``, so the drain of a slot whose link
has left DL_Active starts one cycle after the slot's egress has stopped on
its own link state. The register keeps the data link layer's state off the
paths through the containment engine, which do not meet 2.5 ns without it.
Nothing is sent to the slot in that cycle, and what its queues hold is
drained from the next one.

A trigger contains a slot when the slot's policy enables it. The four trigger
bits of a slot are, from bit 0: link loss, malformed TLP, poisoned TLP
received, and uncorrectable error. They are event pulses from the error unit.
The error unit raises the uncorrectable bit for Unsupported Request, ACS
Violation and Completer Abort only while TRIG_REQ of the slot's SLOT_CTL
(``cfg_err_req_trig``) is set, which it is not at reset, so the switch's own answers to a slot's
requests do not contain the slot by default.

A change of the synchronized presence input ``hp_slot_present`` in either
direction also contains the slot, so a freshly inserted module stays contained
until software releases it, and a removed one is contained even when its
policy enables no trigger.

A slot is also contained for as long as ``cfg_cont_hot_reset`` is high, which
the top level drives from ``ds_hot_reset`` (Secondary Bus Reset of the slot's
bridge, or a hot reset received upstream). A release during the reset is
dropped. The slot stays contained after the reset ends, so its link trains
again only after software releases it, and configuration requests to the
reset module get Unsupported Request until then.

Software releases a slot with a pulse on ``cfg_cont_release``. The release is
held until, in two consecutive cycles, the synthesizer has nothing left for the
slot and the slot's egress has dropped everything queued for it: the tracker
walk has returned every entry, the tracker table is empty, no completion waits
for injection, the egress has nothing issued or pending (``egr_cont_idle``) and
no queue offers it a head (``egr_cont_queued``). Only then do
``cont_link_disable`` and the drain fall. The egress must be empty because the
link trains again right after the release, and a posted write still queued from
before the containment would reach the new module. A trigger, hot reset or presence change
in the meantime cancels the release. Waiting keeps a completion that the slot
had started before containment from reaching a requester after software has
reset the module.

While ``cont_link_disable`` is high the slot's data link layer stays in
DL_Inactive, where it clears its replay buffer and flushes its receive FIFO,
and it leaves DL_Inactive after the release only once both are empty. No TLP
received or sent before the containment can therefore cross after it.

Quiesce
-------

A pulse on ``cfg_cont_quiesce`` of a live slot starts a quiesce. While it runs
and the slot is not draining, ``cont_egr_hold`` is high and the top level
removes the posted and non-posted candidates of every source from the slot's
egress, so no new request reaches the slot while completions to it still leave.
The quiesce finishes when, in two consecutive cycles, the slot's tracker table
is empty (``ort_cont_empty``), its replay buffer holds no unacknowledged TLP
(``dll_cont_rply_empty``) and its egress has nothing issued or pending
(``egr_cont_idle``). The slot is then contained and reported quiesced. The
requests held back during the quiesce are drained and answered like any request
to a contained slot.

A quiesce of a slot that is already contained finishes when the slot is idle in
the sense a release waits for. A trigger, hot reset or presence change that contains the
slot first, or a release, ends the quiesce without the quiesced state, and a
quiesce of a quiesced slot is ignored. A release clears the quiesced state.

Slot status and events
----------------------

``cont_cfg_status`` holds one 16-bit word per slot in the SLOT_STS layout of
doc/registers.rst: contained, draining (the slot drains and is not yet idle in
the sense a release waits for), quiescing, quiesced, the enabled trigger bits
of the cycle that contained the slot, and the slot's tracker count from
``ort_cont_count``, saturated at 255. The trigger bits are kept until the
release and read zero when reset, a hot reset, a presence change or a quiesce
contained the slot.

``cont_err_sp_evt`` pulses bit 0 in the cycle after any slot became contained
and bit 1 in the cycle after any quiesce finished, which sets CONTAIN and
QUIESCED in SP_STS.

Completion synthesizer
----------------------

Each slot has a synthesizer (``cs_cont_synth``) with two sources. The tracked
source is the walk of the slot's tracker table, enabled while the slot drains,
which returns every outstanding entry and every entry written later. The
untracked source is the drain interface of the slot's egress, which also
carries the slot's damaged requests (see Damaged requests). The synthesizer
builds one completion per cycle into an output register and alternates between
the sources when both offer one, so each source keeps its own order. The turn
passes only when both offer: a take that finds both sources offering goes to
the source that was passed over at the previous such take, whatever was taken
from one source alone in between.

Completions for tracked entries are injected with ``cont_ing_inj_track`` set
and pass the tracker lookup. A real completion that races its synthesized one
is serialized there, and exactly one of them passes. Completions for drained
requests were never committed, so they were never tracked, and they bypass the
lookup.

Completion fields
-----------------

==============  =================================================================
field           value
==============  =================================================================
Fmt, Type       Cpl without data, CplLk for a locked memory read
TC, Attr, tag   copied from the request, T9 and T8 included
Length          0
Completer ID    the slot's downstream bridge, bus ``cfg_cont_int_bus``, device
                ``k``, function 0
Status          Completer Abort when the slot is contained and its policy bit is
                set, Unsupported Request otherwise
BCM             0
Byte Count      the remaining count of a tracked entry, or the count of the whole
                request for a drained one
Requester ID    copied from the request
Lower Address   memory read: the address of the first byte not yet returned,
                bits 6:0; 0 for every other request
==============  =================================================================

A write-off completion for upstream port ``p`` is a Completer Abort with
completer ID ``{cfg_cont_usp_bus, 8'h00}`` and the remaining count given by the
failover engine. It is injected into ingress ``p`` with ``track`` set.

A tracked entry whose tracker row failed its check (``ort_cont_walk_bad``, or
``fo_cont_wo_bad`` for a write-off) is answered with a Completer Abort of type
Cpl, Lower Address 0, TC 0 and attributes 0, whatever the status policy. Its
requester ID, tag and Byte Count come from the tracker's flops and are kept.
The completion leaves with ``cont_ing_inj_bad`` set, and the top level logs an
Uncorrectable Internal Error with its header in the bridge of the port that
takes it.

Damaged requests
----------------

An egress offers on ``egr_cont_err_*`` every non-posted request that it drops
for a header error in dword 2 or 3 only, because its requester ID and tag can
still be trusted. The engine takes these from UP0, UP1 and every slot, whether
or not the slot drains, and answers each with a Completer Abort built like the
completion of a drained request: Completer ID of the bridge above the port
(the slot's downstream bridge, or ``{cfg_cont_usp_bus, 8'h00}`` for UP0 and
UP1), Byte Count of the whole request, and a Lower Address only when
``egr_cont_err_addr_ok`` is set, 0 otherwise. The request was never
committed, so the completion is injected into the ingress of the same port
with ``track`` clear.

A slot's egress offers drained requests and damaged requests from its ring
head, never both in one cycle, so the two share the untracked source of the
slot's synthesizer. On UP0 and UP1 the damaged requests are the untracked
source beside the write-offs.

Latency
-------

A completion is presented to the ingress one cycle after its source was taken.
Each injection port sustains one completion per cycle while the ingress takes
them.

Interfaces
----------

The injection and drain signals are those of ``doc/unit_interfaces.rst``, with
injection ports for UP0, UP1 and the slots (P = ``NUM_SLOTS + 2``). The walk
signals are described with the request tracker. N is ``NUM_SLOTS``.

====================  =====  ======  ==============================================
signal                dir    width   meaning
====================  =====  ======  ==============================================
cfg_cont_release      in     N       pulse: release the slot
cfg_cont_policy_ca    in     N       answer with Completer Abort while contained
cfg_cont_trig_en      in     4N      triggers enabled per slot
cfg_cont_int_bus      in     8       internal bus, secondary bus of the upstream
                                     bridge
cfg_cont_usp_bus      in     8       bus of the upstream bridge, for write-offs
cont_cfg_contained    out    N       the slot is contained
cfg_cont_quiesce      in     N       pulse: quiesce the slot
cont_cfg_status       out    16N     SLOT_STS word of each slot
cont_err_sp_evt       out    2       pulses: a slot was contained, a quiesce
                                     finished
err_cont_trigger      in     4N      trigger pulses
hp_slot_present       in     N       synchronized presence of each slot
cfg_cont_hot_reset    in     N       the slot is in hot reset
dll_cont_active       in     N       the slot's link is in DL_Active
dll_cont_rply_empty   in     N       the slot's replay buffer is empty
cont_link_disable     out    N       hold the slot's link disabled
cont_egr_hold         out    N       hold new requests to the slot
egr_cont_idle         in     N       the slot's egress has nothing issued or
                                     pending
egr_cont_queued       in     N       some queue offers the slot's egress a head
ort_cont_count        in     11N     entries in the slot's tracker table
egr_cont_err_valid    in     P       a request dropped for a header error, from
                                     UP0, UP1 and each slot
egr_cont_err_hdr      in     128P    its header
egr_cont_err_addr_ok  in     P       header dwords 2 and 3 passed their parity
cont_egr_err_ready    out    P       the request was taken
fo_cont_wo_valid      in     1       a write-off
fo_cont_wo_port       in     1       the dead upstream port
fo_cont_wo_hdr        in     128     header of the written-off request
fo_cont_wo_rem        in     13      its remaining byte count
cont_fo_wo_ready      out    1       the write-off is taken
====================  =====  ======  ==============================================

Limits
------

The triggers are taken as pulses, so a trigger source that holds its bit high
keeps the slot contained. The tracker does not publish its per-slot entry
count yet, so the top level drives ``ort_cont_count`` with zero and the
outstanding-request field of SLOT_STS reads zero in the switch. The quiesce
ends when the slot's own work is done and does not wait for requests still
queued for it, because those are answered by the drain.

Verification
------------

``dv/unit/cont`` drives the engine alone, with models of the tracker walk, the
egress drain and the injection ports, and the bound checker ``cs_cont_chk``.

=============================  ===============================================  ======
test                           what it checks                                   result
=============================  ===============================================  ======
reset_contains_every_slot      reset state, release of one idle slot            pass
drain_requests                 UR and CA completions for drained requests       pass
walk_tracked_entries           completions for walked entries, remaining        pass
                               byte count and lower address
injection_order                each source keeps its order, turns alternate     pass
release_waits_for_synthesizer  release held until idle, link-down drain,        pass
                               trigger enables
write_off                      Completer Abort write-offs into UP0 and UP1      pass
reset_in_traffic               reset during drains, a request in the first      pass
                               cycle after it
quiesce_live_slot              hold, each wait condition alone, quiesced and    pass
                               contained, CONTAIN and QUIESCED events, held
                               requests answered, release
quiesce_interrupted            trigger during a quiesce, first cause kept,      pass
                               quiesce of a contained slot, release aborting
                               a quiesce
hot_insertion                  insertion and removal contain, other slots       pass
                               untouched, presence change cancels a release
hot_reset_contains             hot reset contains its slot only, release        pass
                               during the reset dropped, contained after it
                               until released, reset ending a quiesce
status_word                    outstanding count saturation, draining, only     pass
                               enabled trigger bits as cause
release_waits_for_egress       release held while a queue offers a head or      pass
                               the egress holds a TLP, and while the egress
                               is empty for one cycle at a time
damaged_requests               Completer Abort for damaged requests of every    pass
                               port on live slots, Lower Address only with
                               intact address dwords, write-offs and a
                               draining slot's requests beside them
=============================  ===============================================  ======

``test_cont_periph`` runs the engine inside the shared testbench of
doc/units/cfg.rst (parameter ``WITH_CONT``), joined to the configuration
space, the APB bridge, error logging and hot-plug control as the top level
joins them.

==================================  ==========================================  ======
test                                what it checks                              result
==================================  ==========================================  ======
slot_control_over_apb_and_config    SLOT_STS after reset, release over APB,     pass
                                    quiesce by a configuration write, the
                                    same word read both ways, SP_STS and
                                    ``sp_irq``
insertion_through_hot_plug          a presence change contains the slot and     pass
                                    sets Presence Detect Changed, the slot
                                    stays contained until released
trigger_from_aer                    a malformed TLP contains the slot with      pass
                                    its cause and the DSP logs its header;
                                    a policy without those triggers ignores
                                    it
==================================  ==========================================  ======
