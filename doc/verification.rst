Verification
============

The switch is verified against one transaction-level model written from the
specification (this document set and the include files), never from the RTL.
The model is fed with what crosses the port boundaries of ``cs_switch``: the
TLPs that every port receives and sends, the ACK and flow control DLLPs that
the link partners send, link events and configuration events. From these it
works out what every egress owes, which reorderings it may make and which TLPs
it must drop, and it reports every departure as a short text. The same model
runs online as the scoreboard of every top-level test and offline over the
trace that each test writes.

Testbench
---------

Each of the ten MAC port groups of ``cs_switch`` is driven by a MAC model and
a partner data link layer from ``dv/common`` (described in the link model
document). The cocotbext-pcie root complex, endpoints and switch model sit on
top of the partner layers through ``PartnerPort``, a cocotbext-pcie port that
hands whole TLPs to a partner data link layer and takes back the TLPs it
received. The cocotbext side runs with infinite credits, so the partner layer
does the real sequence numbers, replay and flow control against the switch.

==================  ==========================================================
component           role
==================  ==========================================================
host                one ``RootComplex`` whose root port is a ``PartnerPort``
                    over the UP0 and UP1 partners; it sends on its preferred
                    live path and takes TLPs from both, so it is one
                    dual-path host
slot modules        a ``MemoryEndpoint`` with a 64 KiB BAR in every slot;
                    the last slot holds a cocotbext-pcie ``Switch`` with two
                    endpoints behind it, a routing peer
service processor   cocotbext-apb ``ApbMaster`` on ``pclk``
scoreboard          ``SwitchModel`` (``dv/model``) fed online by the trace
                    writer
invariant checkers  ``Invariants`` (``dv/top/checkers.py``), independent of
                    the model
coverage            cocotb-coverage cover points (``dv/top/cover.py``)
==================  ==========================================================

The harness (``dv/top/env.py``) reads and drives every port once per ``clk``
cycle. It samples the transmit streams and the ``tx_ready`` it drove, drives
the next receive beats, follows ``link_disable`` and ``retrain_req``, and
keeps ``link_up`` high for every port whose module is present. The transmit
MAC model is throttled to the Gen4 link rate of its port.

The loopback testbench (``dv/top/test_loopback.py``) checks the adapters
and the harness without the switch. In the first bench the root complex
reaches one endpoint over two pairs of MAC models joined back to back,
enumerates it, moves data both ways, loses one path and carries on over the
other, and recovers from injected bit flips and DLLP losses. In the second,
cocotbext-pcie's switch model stands in for the switch between traced MAC
models, and the reference model checks the trace of enumeration, BAR
accesses, DMA and peer writes. The third uses ``tb_port_loop``, a module with
the ports of ``cs_switch`` and no logic, behind which the same switch model
answers at the MAC streams, and runs the top-level tests that do not depend on
the switch's own failover, containment, reset or performance
(``CS_REFERENCE=1``). cocotbext-pcie's switch answers nothing for an empty
slot, so in that run every slot holds a module.

Reference model
---------------

The model (``dv/model/switch.py``) keeps a record for every TLP received at a
port. Routing follows the bridge registers that the host wrote, which the
model takes from the configuration writes it sees completed by the switch,
from APB writes and from explicit configuration events.

===========================  ================================================
function                     rule in the model
===========================  ================================================
address routing              memory, I/O and AtomicOp requests by the memory,
                             prefetchable and I/O windows of the downstream
                             bridges; from the host, a request that no window
                             claims gets Unsupported Request; from a slot, an
                             address in its own window gets Unsupported
                             Request and any other address outside every
                             window goes upstream
ID routing                   completions and ID-routed messages by the bus
                             ranges of the downstream bridges
implicit routing             broadcast from the host to every live, released
                             slot; local messages end at the switch; INTx and
                             PME_TO_Ack messages of the slots are collected
configuration                Type 0 from the host addresses the upstream
                             bridge, Type 1 to the internal bus addresses
                             downstream bridge k as device k; Type 1 to a
                             slot's secondary bus becomes Type 0 when the
                             Device Number is 0 or ARI Forwarding is enabled,
                             otherwise Unsupported Request
ACS                          Source Validation and Translation Blocking
                             violations of a request, P2P Request Redirect
                             sends peer requests upstream, P2P Completion
                             Redirect sends peer completions without RO
                             upstream
tracker                      an entry per non-posted request that left an
                             egress, one upstream table and one per slot; a
                             completion hits when its byte count equals the
                             remaining count, otherwise it is stale and must
                             be dropped; a slot completion routed to another
                             slot is also looked up upstream
requester ledger             what every requester is owed: exactly one
                             completion, or one set of split completions
                             whose byte counts follow each other
credits                      partner limits from InitFC and UpdateFC with the
                             specification's modular counts, checked for
                             every new TLP at every transmitter
containment                  see below
failover                     see below
===========================  ================================================

Ordering is checked within a flow, which is one ingress port to one target,
UP being one target for both upstream ports. A TLP may not leave while an
older posted TLP of its flow is still owed, with these exemptions: a posted
request or completion with RO set, and a non-posted request or completion with
IDO set when every older owed posted TLP of the flow carries one requester ID
different from its own. Completions of one request keep their order. Nothing
is ordered across flows.

A slot is contained by a trigger that its policy enables: a link loss that
is a Surprise Down (not one caused by Link Disable, Secondary Bus Reset or a
hot reset), a malformed TLP, a poisoned TLP, or an uncorrectable error that
the slot's bridge logs and its AER mask leaves unmasked (Surprise Down,
Poisoned TLP Received, Unexpected Completion and Malformed TLP in the model,
and Unsupported Request and ACS Violation only while TRIG_REQ of SLOT_CTL is
set). It is also contained, whatever its
policy, while ``ds_hot_reset`` holds it, and a release during that time is
ignored. TLPs that the slot completes on its receive stream within 32 cycles
after the event that contained it may still pass its ingress or be dropped,
because the ingress stops only once the trigger has taken effect.

On containment of a slot, posted requests and completions owed to it may be
dropped, and every non-posted request owed to it or tracked in its table is
owed a synthesized completion with the slot's chosen status. A completion the
slot had already returned may win the race instead, and the ledger requires
that exactly one of the two reaches the requester. Later requests to the slot
get the synthesized completion, later posted TLPs are dropped, and a late
completion from the slot after its release misses the tracker and is dropped.

On DL-down of an upstream path, every posted TLP and completion that the path
had sent and its partner had not acknowledged must be sent again on the
survivor in the original order, before any newer TLP of a source that was
bound to the dead path. Every tracked read of the dead path must be re-issued
once for its missing bytes, with its requester ID and tag, and only after the
replayed TLPs. Every tracked AtomicOp and non-posted write of the dead path is
owed a Completer Abort, unless its real completion wins the tracker first.
A non-posted request of a source bound to the dead path that was received
but not seen on that path's link before DL-down may have been committed
there, and then it is tracked on the dead path without ever having been
sent. It counts as outstanding on the dead path. For a read, its first copy
on the survivor is its re-issue, not a new request, and it must follow the
replayed TLPs like any re-issue. It may also have been rolled back to its
queue instead, so other new requests of its source need not wait for it.
An AtomicOp or non-posted write of that kind
may get its Completer Abort or leave on the survivor. A read of the dead path
whose last completion reaches the tracker after DL-down but before its
re-issue has no missing bytes, so it owes no re-issue. Because the walk may
already have read its entry, a re-issue may still follow, and the host's
answer to it is stale. A written-off or re-issued key is quarantined as ``Late completions and tag
reuse`` in the protocol model document states. When the survivor dies during
the transfer, its own unacknowledged TLPs are replayed first and the rest of
the earlier buffer after them, onto whichever path comes up. A replayed posted
write may land twice. The check of host memory allows exactly that: for every
byte it expects the last value written by each source, and any of them where
several sources wrote the byte.

A source moves between live paths by a directed MOVE (the ``bind`` event of
the trace) and by failback, when a path returns that is the source's target.
Until the source's first TLP on the new path, either path is allowed. That TLP
may leave only when every TLP of the source on the old path has been
acknowledged, and from then on the source uses the new path alone. A MOVE to a
path that is not up changes nothing. A write of MODE ends every directed move,
and a change of a slot's affinity bit ends that slot's.

A completion that the host turns back from a peer below the switch (its
Completer ID bus lies in the upstream bridge's secondary to subordinate range)
waits when it has Successful Completion status and its read's live entry
expects more bytes than its Byte Count, also when a walk has re-issued the
read. Up to four such parts per upstream port (``PEER_PARK_SLOTS``) are set
aside, and the completions behind them are looked up at once. A part beyond
them waits at the lookup, and the completions behind it on that port are
looked up only after it has passed or has been set aside in a slot that came
free. A waiting part passes once parts received on the other upstream port,
or behind it on its own, have brought the entry's count down to its Byte
Count, and leaves after them. There is no time bound. It is stale once its
read is written off, once the entry is answered or quarantined, or once a new
request with its requester ID and tag replaces the entry. A drain timeout of
a dead upstream port keeps the parts set aside or waiting there whose reads
are tracked on the live path, and drops the other TLPs that its dead link
delivered, also those behind a kept waiting part.
The trace event ``completion_timeout`` records a read that its requester ended
with its own Completion Timeout, which is then owed nothing.

The model answers three queries per egress: ``expected`` (TLPs still owed, in
order), ``allowed_next`` (owed TLPs that may leave now) and ``to_drop``.

Invariant checkers
------------------

``Invariants`` watches the same port events with its own small state, so a
fault in the model cannot hide a broken invariant.

=================================  =========================================
invariant                          check
=================================  =========================================
one completion per request         every non-posted request received at a
                                   port gets one completion, or one set of
                                   split completions, back at that port; a
                                   second one is an error except on an
                                   upstream port after a failover
posted order                       a TLP that left an egress ahead of an
                                   older posted TLP of its flow is an error
                                   unless RO or IDO exempt it
credits                            at every transmit interface, of the
                                   switch and of every partner, no TLP
                                   exceeds the header or data credits
                                   advertised to it
one Transaction ID per host link   a non-posted request that reaches the
                                   host on an upstream link while one with
                                   its requester ID and tag is outstanding
                                   there is an error. A request stays
                                   outstanding until the host's last
                                   completion for it, and a link's requests
                                   are forgotten at its DL-down. A request
                                   that the host turned back down to a peer
                                   also ends with the peer's last
                                   completion sent from slot to slot
                                   without P2P Completion Redirect
=================================  =========================================

``HostOrder`` checks the host's view of posted order over the trace of a run,
in the tests that call it. Each requester's posted writes are numbered in the
order the switch received them. A write may reach the host more than once
after a failover, but the first copies of the writes and their last copies
must each arrive in that order, so a write that reaches the host while an
earlier write of its requester is still to be sent again is an error (a write
with Relaxed Ordering set may pass). Every received write must leave the
switch and every completion for the host must reach it. A copy may follow
another only if the link of the earlier copy went down with it
unacknowledged, or acknowledged at most 64 cycles before the DL-down.

Trace format
------------

Every top-level test writes ``trace_<test>.jsonl`` in the folder named by
``CS_TRACE_DIR`` (the test's build folder when unset). Each line is one
JSON object with at least ``ev`` and ``cycle`` (the ``clk`` cycle since the
test started). Port names are ``UP0``, ``UP1`` and ``DS0`` to ``DS7``, and
``dir`` is ``rx`` for what the switch receives from the MAC and ``tx`` for
what it sends.

==========  ===================================================================
``ev``      fields
==========  ===================================================================
meta        ``version`` (1), ``slots``, ``test``; the first line
tlp         ``port``, ``dir``, ``tlp`` (TLP bytes in hex, header first, without
            sequence number or LCRC), ``seq``, ``status`` (absent for good;
            ``bad``, ``nullified``, ``duplicate`` or ``out_of_sequence``)
ack         ``port``, ``seq``, ``kind`` (``ack`` or ``nak``): the partner
            acknowledged the switch's TLPs up to ``seq``
fc          ``port``, ``dir``, ``kind`` (``init1``, ``init2``, ``update``),
            ``cls`` (``P``, ``NP``, ``Cpl``), ``hdr``, ``data``; ``rx`` is an
            advertisement of the partner, ``tx`` one of the switch
link        ``port``, ``up``, and ``seq`` when the first sequence number is not 0
cfg         ``bridges`` (list of ``function`` with ``bus``, ``mem``, ``pf``,
            ``command``, ``acs``, ``ari``, ``mps``), ``mode``, ``affinity``,
            ``slot_ctl``, ``release``
cfg_write   ``function``, ``offset``, ``value``, ``be``: an APB write
contain     ``slot``, ``cause``; release: ``slot``
bind        ``source``, ``path``: a directed MOVE written to FO_CMD
reset       core reset; everything in flight is lost
note        ``port`` and ``hot_reset``: ``ds_hot_reset`` of a slot changed;
            the slot is contained while it is held and stays contained
hot_reset   ``port``: a hot reset received from the host on that upstream
            port
host_mem    ``addr``, ``data`` (hex): host memory at the end of the test
end         ``quiescent``: whether every owed TLP must have left
==========  ===================================================================

A received TLP is recorded when its last dword is placed on the receive
stream, with the status that the shadow receiver of the MAC model predicts for
the switch. A sent TLP is recorded when its last dword is taken. Replays by the
data link layer are recorded too; the model recognizes them by their sequence
number and compares them with the original.

``dv/model/check_trace.py`` runs the model over one or more traces, prints
every violation and a summary, and exits non-zero when any trace fails. Every
top-level test also runs it on its own trace when it ends, and fails when the
offline run does not find exactly the violations of the online one. The make
target for it is::

    check-trace:
    	$(PYTHON) dv/model/check_trace.py $(TRACE)

Tests
-----

The model has its own pytest tests on hand-written traces
(``dv/model/test_model.py``) and one scenario for every counterexample case
file of the protocol models (``dv/model/test_cases.py``). Each scenario is run
twice, once as the rule requires, which must pass, and once with the rule
broken, which must be flagged. A case file without a scenario fails the test.

=====================================  =====================================================
test                                   drives and checks
=====================================  =====================================================
model: routing, ordering, tracker,     hand-written traces for each rule above, each with
credits, containment, memory           a passing and a failing variant
model: case files                      every ``failover_*`` and ``acknak_*`` case
checkers                               the four invariants on hand-written events
loopback                               enumeration, data both ways, path loss, link errors
                                       through the adapters, without the switch
reference switch                       the model over the trace of cocotbext-pcie's switch
                                       carrying enumeration, BAR accesses, DMA and peer
                                       writes
harness on ``tb_port_loop``            every top-level module with cocotbext-pcie's switch
                                       answering at the MAC streams (``CS_REFERENCE=1``);
                                       the tests of switch features the stand-in lacks are
                                       skipped there
ingress unit against the model         every TLP of the ingress unit tests is also judged
                                       by the reference model (``dv/unit/ing/spec_outcome.py``):
                                       target, conversion, UR or CA completion, or drop
=====================================  =====================================================

The top-level tests are grouped in cocotb modules so that they can run as
separate simulations in parallel. ``dv/top/catalog.py`` lists every module
and test for the pytest file that runs them.

Main path (``top_main``):

==========================  ================================================================
test                        drives and checks
==========================  ================================================================
enumerate_up0               active/standby on UP0: enumeration, the upstream bridge's ID,
                            BAR accesses, slot DMA; every host request and every slot's
                            upstream TLP uses UP0
enumerate_up1               the same with UP1 as the active path
active_active_affinity      active/active with affinity 0110b: each slot's upstream TLPs
                            use the path its affinity bit names; host requests over both
config_every_bridge         every virtual bridge answers with its
                            ID, class code and header type, Vendor ID is read only,
                            Interrupt Line is written and read back over configuration and
                            APB, Interrupt Pin is INTA on the downstream bridges only
type1_conversion            Type 1 to the slot bus reaches the endpoint as Type 0; Device
                            Number 1 and 3 get Unsupported Request (DR-18); a bus below no
                            bridge gets Unsupported Request; with ARI Forwarding enabled,
                            Device Number 1 is forwarded
memory_sizes                host writes and reads of 4 to 4,096 bytes to two slots, slot
                            DMA of the same sizes to host memory and back
==========================  ================================================================

Routing (``top_routing``):

===========================  ===================================================================
test                         drives and checks
===========================  ===================================================================
id_routed_messages           vendor messages from the host routed by ID to each slot, a local
                             one ending at the switch, slot to slot by ID, slot to the host by
                             ID and to the root complex; each arrives once, where its route says
intx_aggregation             Assert_INTx and Deassert_INTx from four slots: each wire is mapped
                             by the Device Number of its downstream bridge (PCI Express Base
                             Specification, Revision 4.0, section 2.2.8.1) and merged, so the
                             host sees one Assert per wire and a Deassert when its last holder
                             lets go, from the upstream bridge's bus
link_down_unsupported        slot 1 loses its link under DMA of slot 0: memory reads and
                             configuration reads to it get Unsupported Request, writes to it are
                             dropped, slot 0 is not disturbed
contained_completer_abort    slot 1 chooses Completer Abort and is contained by a 1 KiB write it
                             sends above Max Payload Size: memory reads to it get Completer Abort,
                             configuration reads Unsupported Request
atomic_ops                   FetchAdd, Swap and CAS of two slots to one host location, completed
                             at the host's link by a small completer in the test because
                             cocotbext-pcie's root complex cannot route AtomicOps; each returns
                             the old value once and the values chain
===========================  ===================================================================

Broadcast messages under posted traffic and the PME_Turn_Off exchange are
``broadcast_under_posted`` in ``top_tests``.

Ordering and credits (``top_flow``):

=============================  ===============================================================
test                           drives and checks
=============================  ===============================================================
ordering_backpressure          every egress drops ``tx_ready`` at random for up to 40 cycles
                               while slots run DMA, the host writes and reads every slot, a
                               peer pair runs, and each slot mixes writes and reads with no
                               attribute, RO, IDO and both; the model checks every passing
one_posted_credit_at_slot      a module advertises one posted header credit and gets writes
                               from the host and three peers at once (DR-1 at a slot egress)
credits_zero_then_bursts       every partner advertises 6 headers and returns no credit for
                               700 cycles at a time, then all it holds at once
credits_infinite               every partner advertises infinite credits; bursts of 128-byte
                               writes from four slots, DMA and host traffic
credit_allowance_completions   both upstream egresses blocked while 384 host reads of 8 bytes
                               make four slots return 8-byte completions up to the switch's
                               completion credits, then released (DR-2)
replay_on_nak                  8% of the TLPs the switch sends on UP0 and DS0 reach the partner
                               with a bit flipped under DMA and host traffic; the partners NAK
                               them and the switch replays each in order
=============================  ===============================================================

The partner advertising one posted header credit upstream is
``one_posted_credit`` in ``top_tests`` (DR-1).

Switching features (``top_switching``):

======================  ====================================================================
test                    drives and checks
======================  ====================================================================
acs_redirect            P2P Request and Completion Redirect on two slots: peer writes and
                        reads go up, the host turns them back down, and the requester gets
                        its data
direct_peer             redirect off: peer writes and reads both ways never reach the host
acs_source_validation   Source Validation on slot 0: a read with another slot's Requester
                        ID gets Completer Abort, such a write is dropped, and the slot's own
                        DMA passes
max_payload_sizes       Max Payload Size 128, 256 and 512 bytes in every function: DMA of
                        2 KiB and host writes of 1.5 KiB split at the size, a host write
                        above it and a slot write above 512 bytes (containment triggers off)
                        are dropped as malformed, and the slot keeps working
cut_through_per_port    five cut-through masks (none, slots, upstream, mixed, all) under DMA
                        and host traffic
cut_through_widths      512-byte writes x8 to x16 and x16 to x8 with 35% receive gaps and
                        cut-through on; prints the underrun count and the nullified TLPs
cut_through_bad_tlp     a 512-byte write with an LCRC error after the header and one
                        nullified by the sender, on both an x8 and an x16 ingress that cut
                        through; the good replay is forwarded once
======================  ====================================================================

The latency figures of one 64-byte write, store-and-forward and cut-through in
both directions, are ``idle_latency`` in ``top_tests``.

Resets (``top_reset``):

============================  ================================================================
test                          drives and checks
============================  ================================================================
core_reset_mid_traffic        ``rst_n`` under DMA: while it is asserted every ``dl_down`` is
                              high, no ``tx_valid``, every slot disabled and in PERST#, APB
                              ends with PSLVERR; a whole TLP on UP0 and DS0 in the first cycle
                              after the release is ignored; APB at the first ``pclk`` edge
                              after it ends with PSLVERR; enumeration and DMA again
apb_reset_alone               ``presetn`` during an APB write under DMA: the write lands whole
                              or not at all, the first access after the release is served, and
                              the DMA never notices
presetn_release_synchronized  ``presetn`` released a third of a ``pclk`` cycle after an edge:
                              the reset of the APB bridge's flops ends on the second ``pclk``
                              edge after the release, and a read set up in the first cycle
                              after it returns the register's value
hot_reset_from_host           a hot reset received on UP0 under DMA reaches every slot on
                              ``ds_hot_reset``; every bridge reads its reset values over APB
                              except a sticky AER mask, the vendor-specific registers keep
                              their values, every slot is contained; enumeration and DMA again
secondary_bus_reset           Secondary Bus Reset of slot 1 under DMA of slots 0 and 2: only
                              slot 1 sees ``ds_hot_reset``, configuration reads to it get
                              Unsupported Request during and right after the reset, and after
                              its release it serves again
============================  ================================================================

``hot_reset_from_host_seed2`` repeats the hot reset test with its DMA and the
cycle of the hot reset drawn from seed 2, in the long regression only.
``hot_reset_from_host_seeded`` runs it on the seeds that ``CS_SEED`` lists,
and on seeds 3 to 8 with ``CS_LONG=1``.

Configuration periphery (``top_config``):

===============================  ================================================================
test                             drives and checks
===============================  ================================================================
config_register_map              every dword of every function's configuration space and of the
                                 VSEC reads its reset value over APB, against a table written
                                 from the register tables; PSLVERR for a function above
                                 ``NUM_SLOTS`` and for APB writes outside the VSEC; after
                                 enumeration, configuration reads return what APB reads
config_payload_size_and_errors   a Max Payload Size above 512 bytes leaves the field unchanged;
                                 with 128 bytes on the upstream bridge a 256-byte host write is
                                 malformed, dropped, logged with its header and First Error
                                 Pointer, and reported with ERR_FATAL from the upstream bridge
config_link_control              Retrain Link gives one ``retrain_req`` pulse; Link Disable takes
                                 the slot's link down without containment or Surprise Down,
                                 requests get Unsupported Request, and the link returns
config_link_status_trained       a slot whose MAC reports 5 GT/s x4 shows it in its bridge's
                                 Link Status, read by the host, and the other bridges show
                                 16 GT/s at their full width
perst_release_delay              PERST# of an empty slot released exactly ``PERST_CYCLES``
                                 cycles after its power comes on, with the 512 cycles that
                                 the test builds give the top level
config_slot_control              indicators, power and PERST# of an empty slot, Command
                                 Completed, the hot-plug interrupt as Assert_INTx and
                                 Deassert_INTx from the upstream bridge, Attention Button
                                 Pressed, Presence Detect Changed, containment on insertion and
                                 the HOTPLUG event, with HP_DEBOUNCE written to 16 before the
                                 button is pressed
config_aer_messages              a Bad TLP, a poisoned write and a fatal-severity poisoned write
                                 of a slot give ERR_COR, ERR_NONFATAL and ERR_FATAL from its
                                 downstream bridge with the header logged; a masked error sets
                                 its status only
config_slot_error_forwarding     ERR_COR, ERR_NONFATAL and ERR_FATAL from a module under the
                                 four settings of SERR# Enable in its slot's and the upstream
                                 bridge: forwarded unchanged only under both, and Received
                                 System Error set in each bridge as the AER registers specify
config_apb_same_register         a configuration write and an APB write to SP_EN swept over 24
                                 relative timings: disjoint bytes are both applied, overlapping
                                 writes leave one whole value
===============================  ================================================================

Containment and hot swap (``top_contain``, ``top_contain_defaults``,
``top_hot_plug_debounce``):

=================================  ================================================================
test                               drives and checks
=================================  ================================================================
containment_link_loss,             the victim slot contained by each trigger under the traffic of
containment_malformed,             the other slots; CAUSE, the AER status and header log, and
containment_poisoned,              release with no stale TLP reaching the module
containment_uncorrectable
containment_peer_write_in_flight   peer writes queued for a blocked slot that loses its link never
                                   reach the module that returns
hot_swap_under_traffic             quiesce, removal, insertion and release under DMA, with
                                   HP_DEBOUNCE written to 16 first
containment_software_link_down     Link Disable with only the link-loss trigger leaves the slot
                                   released; a Secondary Bus Reset contains a slot with no
                                   trigger, CAUSE zero, and a release during the reset is dropped
containment_cut_through_target     the victim contained while UP0 cuts 512-byte writes through to
                                   it; prints the nullified count
containment_cut_through_source     the victim's link drops inside a 512-byte write that UP0 cuts
                                   through; prints the nullified count
containment_completion_race        the victim's link drops just behind one of its completions with
                                   twelve host reads in flight, twice; each read gets exactly one
                                   answer; prints the stale count
containment_throughput             the other slots' posted bytes over 3,000 cycles with the victim
                                   contained by a poisoned write, against the same run without the trigger after a
                                   core reset, every slot streaming throughout; must reach 95%
containment_malformed_under_load   the victim sends a write whose payload is longer than its
                                   Length field while its posted credits are in use; the slot is
                                   contained and the credit checkers stay quiet
containment_default_triggers       SLOT_CTL reads 0Fh after reset; a read of the slot's own window
                                   is answered with UR and leaves the slot live, a poisoned write
                                   then contains it; with TRIG_REQ written the same read contains
                                   another slot with the uncorrectable cause
peer_abort_keeps_requester_live    slot 1, with Completer Abort chosen, is contained by a malformed
                                   write; slot 0's read of slot 1's window is answered with CA,
                                   which slot 0's bridge logs, and slot 0 stays live
presence_debounce                  HP_DEBOUNCE reads 1,600,000 after reset; with 64 written and
                                   the empty slot released, its contact bouncing in pulses shorter
                                   than 64 cycles sets no status and leaves the slot released, and
                                   a closed contact sets Presence Detect Changed and Presence
                                   Detect State within 80 cycles and contains the slot
=================================  ================================================================

Link errors and internal faults (``top_link_acknak``, ``top_faults``,
``top_faults_ecrc``, ``top_faults_replay``):

====================================  ==============================================================
test                                  drives and checks
====================================  ==============================================================
acknak_nak_oldest_across_wrap_ds0,    both sequence numbers of the port are moved to 4,094 with
acknak_nak_oldest_across_wrap_up0     posted writes, then 4,094 is corrupted each way: the switch
                                      NAKs 4,093, replays 4,094, 4,095 and 0, and ACKs 0
acknak_duplicate_and_lost_dllps_ds3,  TLP index 1 lost each way, ACKs to the switch lost until its
acknak_duplicate_and_lost_dllps_up1   replay timer fires, the next ACK doubled: one NAK, every
                                      write once and in order
acknak_replay_num_rollover_up0,       every DLLP to the switch lost until ``retrain_req``: four
acknak_replay_num_rollover_ds2        timeouts, one rollover, the replay after the retrain, the
                                      sequence kept
link_errors_acceptance                TLP flips, DLLP flips, drops and duplicates at 2% both ways on
                                      every port under mixed traffic in active/active mode, and an
                                      ``rx_err`` cycle every 997 cycles
link_errors_tlp_flips_exact           TLP flips into the switch only
link_errors_dllp_loss_exact           DLLPs to the switch dropped, flipped and doubled at 2%, TLPs
                                      from the switch flipped at 2%
link_errors_heavy_dllp_loss           the same at 20%
sram_single_bit, sram_double_bit      bit 5 (or 5 and 6) flipped in every shared buffer row while
                                      posted writes wait ungranted behind the host's posted
                                      credits: SBE_CNT or DBE_CNT equals the cells of the held
                                      writes, exactly the held writes arrive poisoned, ERR_FATAL
descriptor_single_bit                 the same in every descriptor store row: one SBE_CNT per held
                                      descriptor
descriptor_double_bit                 host writes held in the upstream ingress behind the slots'
                                      posted credits: held writes dropped, one DBE_CNT each, Header
                                      Log with the damaged dword and First Error Pointer of the
                                      upstream bridge, ERR_FATAL, later writes pass
descriptor_double_bit_nonposted       host reads held behind DS1's non-posted credits when their
                                      descriptors become uncorrectable: no completion for them,
                                      one for every other read, their tags reused
header_parity_nonposted_address       held host reads answered to DS1's egress with a parity error
                                      in header dword 2 (test probe of the upstream VOQ): none sent,
                                      one Completer Abort each from DS1's bridge, no data, the
                                      request's byte count, lower address 0
header_parity_nonposted_requester     the same in header dword 0: dropped with no completion
cell_parity_poisons                   every cell read after the release of held slot writes fails
                                      its lane parity (test probe of the shared buffer): exactly
                                      the writes that leave after it arrive poisoned, once each
replay_ram_single_bit                 eight writes held in DS1's replay buffer, bit 5 flipped in
                                      every replay buffer bank, a replay on the timer: one SBE_CNT
                                      per replayed beat, Corrected Internal Error in DS1's bridge
replay_ram_double_bit                 the same with bits 5 and 6: the damaged header word stops the
                                      transmitter, no damaged header leaves, DS1's link goes down,
                                      Uncorrectable Internal Error and ERR_FATAL from DS1's bridge
ecrc_cut_through_digest               512-byte writes x8 to x16 and x16 to x8, cut-through, the
                                      receive stream slowed, without a digest, with one unchecked
                                      and with one checked: the digest arrives unchanged, no ECRC
                                      error; prints the copies started before the ingress closed
ecrc_failure_at_ingress               a write with a bad digest from DS2: forwarded unchanged, ECRC
                                      Error, First Error Pointer 19 and the Header Log in DS2's
                                      bridge, ERR_NONFATAL from that bridge
ecrc_failure_unexpected_completion    a completion with a bad digest from DS2 for no outstanding
                                      request: dropped, ECRC Error with its header and no
                                      Unexpected Completion
====================================  ==============================================================

Every link test compares, for every port, LINK_ERR_CNT, COR_CNT and REPLAY_CNT
over APB and the AER Correctable Status bits with the link error model
(``dv/model/link_errors.py``). It follows each port at its MAC interface:
Bad TLP for every LCRC error and for an out-of-sequence TLP that schedules a
NAK, Bad DLLP from the shadow receiver, Receiver Error from the
``rx_err`` cycles, and the switch's REPLAY_TIMER, REPLAY_NUM and replays from
the TLPs the switch sends and the ACKs and NAKs it receives. The model expects
an expiry REPLAY_LIMIT cycles after the last beat of the TLP that started the
timer, the ACK that restarted it or the end of a replay, and it counts a NAK
received in a replay only when the replay has already sent the oldest
unacknowledged TLP again. A NAK that acknowledges every TLP causes no replay.
An ACK or NAK within 30 cycles of an expiry, and a NAK that meets the replay
within 24 cycles of the oldest TLP, are counted as uncertain, because the
pipelines between the MAC interface and the timer are not specified, and each
allows one more count.

The other RAMs and probes are reached by ``top_faults_inject``, and two
checks that need a slot or a link to fail at a chosen point by
``top_faults_cut_through`` and ``top_faults_rollover``. The flips are made
through the wrappers' ``sim_inj_*`` registers, in the rows of the TLPs that
wait in the switch, so every expected count follows from the specification.

=================================  ==============================================================
test                               drives and checks
=================================  ==============================================================
free_record_single_bit,            eight writes of DS0 held behind the host's posted credits, bit
free_record_double_bit             5 (or 5 and 6) flipped in every free record row of DS0's
                                   ingress: every write arrives once and intact, SBE_CNT or
                                   DBE_CNT rises by one per held write, Corrected or
                                   Uncorrectable Internal Error in the bridge of DS0, and DMA of
                                   DS0 passes afterwards
free_record_upstream_double_bit    the same for eight host writes held in UP0's ingress behind
                                   DS0's posted credits: DBE_CNT and Uncorrectable Internal
                                   Error of the upstream bridge, and the host and the slots carry
                                   traffic afterwards
start_table_single_bit,            eight writes held in DS1's replay buffer, the start table
start_table_double_bit             entries of exactly those TLPs flipped: one SBE_CNT per entry
                                   read (each replayed TLP and each ACK that acknowledges new
                                   TLPs); with two bits nothing is replayed, DBE_CNT counts the
                                   entry, and the unmasked Internal Error contains DS1, which
                                   serves again after release
tracker_row_single_bit             twelve host reads kept unanswered at DS1, address bit 2 flipped
                                   in every tracker row of the slot, then DS1's link drops: one
                                   Unsupported Request per read with its own tag and Lower
                                   Address, one SBE_CNT per row read
tracker_row_double_bit             the same reads with TC 2 and Relaxed Ordering, two bits of the
                                   traffic class and attributes flipped in every row: one
                                   Completer Abort per read with TC 0, attributes 0 and Lower
                                   Address 0, one DBE_CNT per row read, Uncorrectable Internal
                                   Error in DS1's bridge with one of those completions logged
tracker_row_failover               the same for twelve reads of DS0 kept unanswered by the host in
                                   UP0's region of the upstream table, then UP0 dies: each read
                                   re-issued on UP1 with its original header, one SBE_CNT per
                                   row read
receive_fifo_flip                  UP0's intake stopped by ten broadcasts behind writes to slots
                                   without posted credits, bit 5 flipped in every row of UP0's
                                   receive FIFO: every TLP stored there is a Bad TLP, the first
                                   is NAKed, LINK_ERR_CNT rises by the TLPs sent after the NAK's
                                   sequence number, and every TLP arrives once
contained_uncorrectable_request    host reads to DS1 held behind its non-posted credits, every
                                   descriptor row of UP0 double-bit flipped, DS1's link drops:
                                   the held reads are dropped without completion, one DBE_CNT
                                   each, the others complete once
contained_damaged_address,         the same with a header parity error in dword 2 (or 0) of
contained_damaged_requester        every answer the drain reads: one Unsupported Request from
                                   the bridge of DS1 for the whole byte count (or none)
cell_parity_internal_error         held slot writes read with every lane parity inverted and the
                                   cell not flagged by the shared buffer: poisoned once each, and
                                   Uncorrectable Internal Error with its message in the upstream
                                   bridge
containment_cut_through_nullified  DS1's receive stream stops after six of the nine beats of a
                                   512-byte peer write, and DS1's link drops while DS0 sends it:
                                   DS0 must end a copy of it nullified after the link loss and
                                   never deliver it whole
replay_rollover_random_faults      mixed traffic with 1% link faults on every port and seeded
                                   blackouts of every ACK and NAK on four ports: one
                                   ``retrain_req`` pulse per rollover that the link error model
                                   predicts, the REPLAY_NUM Rollover status of each function,
                                   LINK_ERR_CNT and REPLAY_CNT as the model says, and at least
                                   one rollover
=================================  ==============================================================

The tracker rows and the receive FIFO carry no check of their own. A flipped
bit of a stored receive segment is caught by the LCRC, which is checked
after the FIFO.

Performance (``top_perf``):

=================  =======================================================================
test               drives and checks
=================  =======================================================================
upstream_busy_mix  the host advertises 64 posted headers and 2,048 data credits while
                   every slot offers more than the Gen4 x16 link of UP0 carries: 64-byte
                   writes, 512-byte writes, 256-byte completions of host reads kept 160
                   deep, and all three at once; each phase prints the busy fraction of
                   UP0 over 2,000 MAC-ready cycles and must reach 97%
dma_read\_          slot 0 keeps 32 reads of 512 bytes open to host memory while the root
throughput         complex splits completions at 64, 128 and 256 bytes; prints the
                   completion bytes per cycle at the slot and their share of the x8 link
np_request_rate    four slots keep 64 reads of 64 bytes open each while the host grants
                   non-posted credits without limit; prints the reads per cycle that
                   reach the host
=================  =======================================================================

Failover (``top_failover``, ``top_failover_corners``, ``top_failover_split``,
``top_failover_cases``):

=====================================  ===============================================================
test                                   drives and checks
=====================================  ===============================================================
``failover_acceptance_seed1`` to 6     every slot runs DMA, AtomicOps and peer traffic in active/active
                                       mode, the host acknowledges late, and a seeded upstream port
                                       dies at a seeded cycle; every request completes once, host
                                       memory matches and the first replayed TLP leaves within 512
                                       cycles; seed 1 also runs on the full build
                                       in the long regression
``failover_acceptance_seeded``         the same on the seeds that ``CS_SEED`` lists (for example
                                       ``CS_SEED=4,9``), and on seeds 7 to 30 with ``CS_LONG=1``
``failover_tail_seed1``, ``5``         the same with the port dying while the traffic winds down
``failover_mid_cut_through``           UP0 dies inside a 512-byte host write that DS0 is cutting
                                       through (80% receive gaps keep it arriving), while slot DMA
                                       fills UP0's replay buffer; DS0 sees the write nullified, and the
                                       host's data written again over UP1 reads back
``failover_completion_races_abort``    eight AtomicOps executed by the host over UP0 have their
                                       completions held when UP0 dies and released on UP1 20 to 90
                                       cycles after DL-down, most of them around the write-off; each
                                       requester gets one completion, SC or CA, and each AtomicOp ran
                                       once (DR-5)
``failover_split_``                    DS0 and DS1 read 1,024 and 512 bytes with their links stopped
``completions_in_order``               for 400 cycles; the host sends posted writes and the first parts
                                       of each answer on UP0 in 64-byte completions, UP0 dies, and the
                                       re-issued reads are answered on UP1; each requester gets the
                                       parts in address order with the Byte Count still owed
``failover_write_progress``            a 64-byte write, a read of it and a FetchAdd from DS0, with UP0
                                       dying 0 to 60 cycles after the write's last dword reached DS0
                                       (0 to 9 before the grant, 12 to 18 around the commit, 21 and 24
                                       as it leaves, 30, 45 and 60 while it waits for its ACK); UP0
                                       returns between choices; the read returns the write and the
                                       FetchAdd completes once and runs at most once (DR-5)
``failover_survivor_replay_full``      UP1's replay buffer is full when UP0 dies; the first replayed
                                       TLP leaves within 512 cycles of UP1's next ACK (DR-15)
``failover_survivor_nak_replay``       UP1 is replaying after a NAK when UP0 dies; reports the first
                                       replay latency (DR-15)
``failover_failback``                  UP1 dies and returns under DMA; slots 1 and 3 move to UP0 and
                                       back to UP1
``failover_directed_move``             the service processor moves slot 1 to UP0 and back under DMA
``failover_duplicate_after_ack``       UP0 dies one cycle after its host's ACK reaches the switch, and
                                       what that ACK acknowledged reaches the host again on UP1
``failover_case_file``                 one pytest case per ``failover_*`` case file of the protocol
                                       models, run at the top level
=====================================  ===============================================================

Failover with a second death, a return or a fault (``top_failover_deaths``),
each checked at the ports against the model and the failover rules of the
interface specification:

=========================================  ===========================================================
test                                       drives and checks
=========================================  ===========================================================
``failover_return_dies_in_staging``        both paths die with twelve writes of DS1 held by UP1; UP1
                                           comes back and dies again as its first held write reaches
                                           the link; UP0 then carries every write, in order, and host
                                           memory ends with the last
``failover_damaged_header_aborted``        the header of one of four held writes is damaged in UP0's
                                           replay buffer; UP1 takes the two good writes it has posted
                                           credits for, acknowledges them and dies; UP0 returns and
                                           sends the fourth write alone
``failover_stuck_ingress_discarded``       a broadcast that waits in UP0's ingress behind DS0's stopped
                                           stream holds the first part of DS0's read there when UP0
                                           dies; the run gives up after 256 cycles (FO_STS bits 15:8),
                                           the re-issue covers all 128 bytes, and the stuck part never
                                           reaches DS0
``failover_resume_drops_in_training``      UP1 holds the older copies and UP0 the newer writes when both
                                           are down; UP1 is resumed and loses its link late in training,
                                           UP0 comes back on a slowly training MAC and UP1 returns
                                           meanwhile, its stream stopped for 1,000 cycles should it reach
                                           DL_Active first; the host gets the older copies first and
                                           memory ends with the last write
``failover_reissue_withdrawn``             UP1's replay buffer is full when UP0 dies with a read held at
                                           its host; the host answers the read on UP1 while the re-issue
                                           waits for UP1's egress, and the re-issue must never leave
=========================================  ===========================================================

The case files ``failover_second_down_frees_in_held_order`` (UP1 dies while
its run from UP0 walks the tracker, after its host acknowledged every copy)
and ``failover_return_dies_before_own_run_ends`` (a path that came back
while both were down dies again after its host acknowledged part of its own
run) run at the top level through ``failover_case_file``.

A survivor that dies during the transfer, and reads re-issued after both
paths were down (``top_failover_survivor``). These tests run active/standby
on UP0 with a host that acknowledges 300 cycles late and answers every
request 300 to 900 cycles late, on the link it came on. A root port that
loses its link loses the answers it had not sent. Each survivor test checks
over the trace that every posted request and completion that a dead link
held unacknowledged is sent again, the survivor's copies ahead of the first
path's uncopied TLPs, before any newer TLP. Whether a copy is lost depends
on the exact cycle of the second DL-down, so these tests take UP1 down at a
different offset from UP0's DL-down in each round:

=============================================  ======================================================
test                                           drives and checks
=============================================  ======================================================
``failover_survivor_dies_holding_copies``      eight writes of DS0 held unacknowledged by UP0's host;
                                               UP1 down 14 to 29 cycles after UP0, both down 1,500
                                               cycles, UP0 returns and then UP1
``failover_survivor_dies_under_dma``           the same rounds under DMA of every module, peer traffic
                                               and bursts of six AtomicOps, UP1 down 18 to 28 cycles
                                               after UP0
``failover_survivor_dies_sweep`` (long)        as above with offsets of 18 to 57 cycles
``failover_reads_moved_twice_up0_returns``     under the same traffic, 164-dword reads of every module
                                               outstanding at the host and two more inside the switch
                                               when UP0 dies; UP1 dies 280 cycles later and UP0
                                               returns 800 cycles after that; no read may reach the
                                               host twice on one link while outstanding there
``failover_reads_moved_twice_up1_returns``     the same with UP1 returning
``failover_reads_moved_twice_short_gap``       the same with UP1 down 100 cycles after UP0
=============================================  ======================================================

CI runs ``failover_reads_moved_twice_up0_returns`` on the full build only,
because the four-slot build ends UP0's run before UP1 dies 280 cycles later.
The long regression also runs the UP1 return, the held-write rounds and the
sweep on the full build.

A path that came back while both were down and goes down again while it
sends held TLPs (``top_failover_return_dies``). Every slot runs host DMA,
peer traffic and AtomicOps, the host reads the slots' BARs, and the host
acknowledges up to 100 cycles after a TLP. A path goes down holding at least
eight unacknowledged posted requests or completions, and the other path goes
down once four of the first path's copies have left on it. After 800 cycles
one path returns and goes down again as soon as it has sent one or two of the
held TLPs of the named path. The next path returns 800 cycles later, and both
are up 800 cycles after that. Each test is judged by the model, the
invariants, the trace checks of the sweeps (owed TLPs sent again in order,
one Transaction ID per host link, every slot request completed once) and
``HostOrder``. A round whose second DL-down of the returned path came after
the last TLP of the named set had left fails as not reaching its case, and a
path that does not reach DL_Active within 4,000 cycles of its link coming up
is an error:

=====================================================  ==============================================
test                                                   first down, returned path, goes down again
                                                       during, next to return
=====================================================  ==============================================
``failover_returned_dies_in_copies_seed1`` to          UP0 (active/standby); UP0; UP1's copies, after
``seed3`` (full build)                                 the first; UP1
``failover_returned_dies_in_copies_up0_first``         UP0; UP0; UP1's copies, after the second; UP1
``failover_returned_dies_in_copies_up1_first``         UP1 (UP1 active); UP1; UP0's copies; UP0
``failover_returned_dies_in_copies_same_returns``      UP0; UP0; UP1's copies; UP0 again
``failover_returned_dies_in_own_held``                 UP0; UP0; its own held TLPs after every copy
                                                       of UP1; UP1
``failover_returned_dies_in_own_held_same_returns``    the same with UP0 returning again
``failover_survivor_returns_dies_in_own_copies``       UP0; UP1; its own copies; UP0
``failover_survivor_returns_dies_in_first_held``       UP0; UP1; UP0's TLPs not yet copied; UP1
                                                       again
``failover_returned_dies_in_copies_active_active``     active/active, two rounds, UP0 and then UP1
                                                       first; that path; the other's held TLPs; the
                                                       other
``failover_returned_dies_in_own_held_active_active``   active/active, UP1; UP1; its own held TLPs;
                                                       UP0
=====================================================  ==============================================

A returned path that goes down again shortly after DL_Active, and the case
in which both paths keep copies from their last links
(``top_failover_split_paths``). The traffic, the host and the checks are
those of ``top_failover_return_dies``, and UP0 goes down with at least eight
unacknowledged TLPs and eight tracked reads. Each round ends with one path
returning while the other stays down. That path must reach DL_Active within
4,000 cycles and, within the next 1,500 cycles, send every TLP still owed to
the host and at least one newer TLP. The owed TLPs are followed from what
left on each link and what the model saw unacknowledged at each DL-down. A
round whose returned path goes down after its host has received a TLP on the
new link, or whose second return does not leave that path holding TLPs of its
own, fails as not reaching its case:

=======================================================  ==================================================
test                                                     UP1 down after UP0; UP0's return ends; UP1's
                                                         return ends; alone
=======================================================  ==================================================
``failover_returned_dies_before_sending_same_returns``   20 cycles; as the first TLP begins on the new
                                                         link; none; UP0
``failover_returned_dies_before_sending_survivor_dies``  the same, then UP1 returns and goes down 2, 12, 23
                                                         and 40 cycles after DL_Active, one round each;
                                                         UP0
``failover_both_split_first_returns``                    four copies; after two of UP1's copies; after one
                                                         of UP0's kept copies; UP0
``failover_both_split_survivor_returns``                 the same; UP1
``failover_returned_dies_before_sending_seed1`` to       10 to 60 cycles, drawn from the seed; as the
``seed6``                                                first TLP begins; none; UP0
=======================================================  ==================================================

In the tests above the returned path goes down in the cycle after its first
TLP begins, and the TLPs that the switch sends on that link until then are
lost with it, so that its host receives none. A fixed delay after DL_Active
is not used, because the first TLP leaves at a different cycle on each build
and seed. On the four-slot build it began 26 to 31 cycles after the host's
DL_Active, so a DL-down 23 cycles after DL_Active left the returned path
split on only one seed of six there, and in neither full-build test on the
default seed.

The first two also run on the full build in the long regression. CI runs
seeds 1 and 2 of the seeded test, and the long regression seeds 3 to 6.
These tests pass, and none of them is an expected failure.

``top_tests`` holds the earlier tests, including the failover, containment and
performance tests:

=====================================  =====================================================
test                                   drives and checks
=====================================  =====================================================
``main_path``                          UP0 and DS0 only: enumeration, configuration reads of
                                       the switch, host writes and reads of the slot BAR
                                       (4 to 1024 bytes), slot DMA to host memory and back
                                       (8 to 2048 bytes, split completions), host memory
``idle_latency``                       one 64-byte posted write over an idle path, x16 to
                                       x8 and x8 to x16, store-and-forward and cut-through;
                                       prints the four latency figures
``one_posted_credit``                  the host advertises one posted header credit and
                                       four slots send 32 writes back to back (DR-1)
``containment_on_link_loss``           host reads outstanding to DS1 when its link drops,
                                       traffic of DS0 and DS2 continues, release, DS1 in
                                       use again
``failover_under_dma``                 four slots run DMA when UP0 dies at a seeded random
                                       cycle; prints the first-replay latency
``reset_under_traffic``                ``rst_n`` in the middle of DMA, APB access during
                                       reset and in the first cycle after each reset,
                                       enumeration and traffic again
``mixed_dma``                          both paths in active/active mode, all slots with
                                       cocotbext-pcie's switch and two endpoints behind the
                                       last one, DMA writes and reads of host memory, peer
                                       writes and reads, host writes and reads over both
                                       paths, late credit release by the slots, receive gaps
``upstream_busy``                      every slot streams 512-byte writes to the host with
                                       cut-through on; prints the busy fraction of UP0 over
                                       2000 cycles with the MAC at the Gen4 x16 rate
``link_errors`` (long)                 bit flips, DLLP drops and duplicates at 1% on every
                                       port under DMA
``failover_kill_return_kill`` (long)   UP0 dies and returns, then UP1, under DMA (DR-8)
``credit_allowance``                   both upstream egresses blocked while four slots send
                                       400 eight-byte writes each, as many as their credits
                                       allow, then released (DR-2)
``broadcast_under_posted``             the host mixes posted writes to four slots with
                                       broadcast messages with data and PME_Turn_Off; every
                                       slot gets each once, and their four PME_TO_Ack become
                                       one at the host (DR-9)
``cut_through_errors``                 cut-through on every port, 1% LCRC errors on every
                                       receive stream and gaps on the slot streams under DMA
                                       and host reads (DR-3, DR-6, DR-12)
``failover_survivor_without_credits``  UP1 has used its posted credits and its host holds
                                       them back when UP0 dies with unacknowledged writes;
                                       the first replay must follow the credit return within
                                       512 cycles (DR-15)
``slot_reinsert``                      writes queued for a blocked DS1 when its link drops;
                                       after release none reaches the new module (R-2)
``redirected_peer_reads``              ACS P2P Request Redirect on DS0 and DS1, Completion
                                       Redirect off; 1100 peer reads from DS0 to DS1, which
                                       the host turns back down, with at most 128
                                       outstanding, so the upstream table must retire every
                                       entry (DR-11)
``bench_speed`` (on demand)            prints the cycles per second of the bench, idle and
                                       under DMA on every slot
=====================================  =====================================================

ACK and NAK latency (``top_ack_latency``). Every test holds ``tx_ready``
high and measures from the cycle of a TLP's last dword on the receive stream
to the first later ACK or NAK that answers it, against the Ack latency limit
of the port's width and Max Payload Size (doc/interface.rst, Link errors):

=================================================  ==================================================
test                                               drives and checks
=================================================  ==================================================
``ack_latency_after_write_bursts_up0``, ``_ds1``   bursts of n one-dword writes g cycles apart, each
                                                   followed by 300 idle cycles, for g = 2 to 6 and
                                                   n = 1 to 16, at 128 bytes; every TLP is
                                                   acknowledged within the limit
``nak_after_cut_short_tlp_up0``, ``_ds1``          a good one-dword write, then d cycles later one
                                                   cut short (EDB, a wrong LCRC and ``rx_err`` in
                                                   its last beat), for d = 0 to 47; a NAK within
                                                   the limit for every d
``ack_latency_under_full_size_transmit_mps256``,   the switch sends TLPs of the Max Payload Size
``_mps512``                                        back to back to slot 1 and then on UP0, while
                                                   the partner sends short writes at 37 to 112
                                                   cycle intervals; every ACK within the limit
=================================================  ==================================================

Completions dropped, tracker keys and failover order (``top_completion_drops``,
``top_tracker_keys``, ``top_tracker_keys_reflected``, ``top_split_reflected``,
``top_split_parked``, ``top_split_kept``, ``top_failover_tracker``). The
host's side of these tests is written by hand, so the completions' sizes and
timing are exact:

==============================================  ========================================================
test                                            drives and checks
==============================================  ========================================================
``duplicate_completions_dropped``               24 rounds of four 512-byte reads of slot 0, answered on
                                                UP0 in parts of 64 to 256 bytes at MPS 256 with a copy
                                                of nine parts in ten one to five cycles later; every
                                                read completes once, STALE_CNT and the model count
                                                every copy, the tags are used again, and every credit
                                                the partners see is back at its idle value
``completions_behind_bad_lcrc_dropped``         eight rounds of the same reads answered in back-to-back
                                                64-byte parts, one of them with a bad LCRC, so the
                                                parts behind it are dropped as out of sequence until
                                                the replay; the reads and credits as above
``hot_reset_tracked_read_tag_reused``           slot 0's read with tag 9 is partly answered when the
                                                host holds a hot reset on UP1 for 12 cycles, and its
                                                remaining parts arrive after the bus numbers were
                                                cleared; after the host numbers the buses again, eight
                                                rounds of 0 to 7 other reads and a read with tag 9
                                                must complete with the right Byte Counts and data
``redirected_peer_reads_across_failover``       ACS P2P Request and Completion Redirect in every
                                                downstream bridge; slot 0 keeps 48 to 96 reads of 128
                                                to 1,024 bytes outstanding to slot 1, which the host
                                                turns back down with slot 1's completions, and UP0 goes
                                                DL-down after 1,500 to 3,000 cycles; every one of 600
                                                reads is answered whole, with the right Byte Counts
``reflected_reissue_meets_held_read``           the redirect settings and reflecting host above, slot 3
                                                reading slot 0's window; in each of four rounds the
                                                reads drain, slot 0's MAC holds ``tx_ready`` low from
                                                23 cycles before UP0's DL-down for 1,100 cycles behind
                                                host writes to slot 0, and four reads reach UP0 two to
                                                six cycles before the DL-down, so their re-issues come
                                                down on UP1 while the first copies wait uncommitted;
                                                slot 0 never holds two reads with one requester ID and
                                                tag, and every read is answered whole, once
``reflected_reissue_meets_held_read_mirror``    the same with slot 0 reading slot 3 and the stall
                                                starting 77 cycles before the DL-down
``reflected_split_completion_across_return``    the redirect settings above; with UP0 down, slot 0
                                                reads 128 bytes of slot 3's window, and slot 3
                                                answers in two parts, the first up on UP1 and the
                                                second up on UP0 after UP0's return and slot 3's
                                                failback; the host turns each part down on its own
                                                link, the second at once and the first 600 cycles
                                                later; slot 0 receives both parts in address order,
                                                and STALE_CNT does not move
``reflected_split_across_move_standby``,        the same read with both links up, in active/standby
``_active``                                     on UP0 and in active/active with slot 3 alone on
                                                UP1; a MOVE takes slot 3 to the other path between
                                                the parts, and the first part follows the second
                                                600 cycles later; both reach slot 0 in address order
``reflected_split_across_move_cut_through``     the active/standby MOVE with cut-through on every
                                                port and two parts of 256 bytes
``reflected_split_across_failback_active``      active/active with slot 0 on UP1 and slot 3 on UP0;
                                                the first part goes up on UP1 while UP0 is down and
                                                the second on UP0 after the failback; as above
``reflected_split_three_parts``                 a 192-byte read answered in three parts, the first
                                                on UP0 and the other two on UP1 after a MOVE; the
                                                second waits for the first with the third behind
                                                it, and all three reach slot 0 in address order
``reflected_split_earlier_part_lost``           the host never returns the first part, and the
                                                second is set aside on UP1 with a host write to slot
                                                1 behind it; the write reaches slot 1 within 200
                                                cycles of the part's arrival, and for 10,000 cycles
                                                the part reaches neither slot 0 nor STALE_CNT; slot
                                                0's Completion Timeout ends the read, slot 0 reads
                                                again with the same tag, and slot 3 answers in two
                                                parts of other data, which come straight back down
                                                UP1; slot 0 receives the new parts alone, in address
                                                order, and STALE_CNT counts the old part once
``reflected_split_across_failover``             active/active with slot 0 on UP1 and slot 3 on UP0;
                                                the host keeps the first part, UP0 goes down, and
                                                the second part comes back on UP1 followed by the
                                                first and a host write; the second is set aside,
                                                the first passes it, and both reach slot 0 in
                                                address order within 2,048 cycles of the second
                                                part's arrival, with STALE_CNT unchanged
``reflected_split_wait_ended_by_failover``      the second part is set aside on UP1 with a write
                                                behind it as in the lost part case, and the write
                                                passes it; UP0's DL-down makes the walk re-issue the
                                                read on UP1, which leaves the part set aside; the
                                                host turns the re-issue down UP1 behind the part,
                                                and it reaches slot 3 within 2,048 cycles of the
                                                part's arrival; the answer to the re-issue alone
                                                completes slot 0's read, after which the part is
                                                stale and STALE_CNT counts it once
``reflected_split_part_after_reissue``          the host keeps both parts of the read, the second from
                                                UP1 after a MOVE; UP0 goes down and the walk re-issues
                                                the read on UP1; the old second part comes back on
                                                UP1 after the re-issue has reached slot 3 and is
                                                stale, and slot 3's one-part answer to the re-issue,
                                                behind it, alone completes the read
``reflected_split_reissue_across_failback``     slot 3's one-part answer goes up on UP0 and is never
                                                returned; UP0 goes down, the walk re-issues the read,
                                                and slot 3 answers the re-issue in two parts, the first
                                                up on UP1 and the second up on UP0 after the failback;
                                                the second comes back first and both reach slot 0 in
                                                address order
``reflected_split_host_completion_stale``       with UP0 down slot 0 reads host memory on UP1; after
                                                UP0's return the host sends the second part on UP0,
                                                followed by a write, and the first on UP1 600 cycles
                                                later; the second is stale at once, the write
                                                leaves within 200 cycles, and the read stays
                                                outstanding
``reflected_split_park_full``                   a 384-byte read answered in six parts, the first up
                                                on UP0 and kept by the host, the other five up on
                                                UP1 after a MOVE; the host turns them down on UP1
                                                with a write to slot 1 behind the fourth and another
                                                behind the fifth; the first write passes the four
                                                parts set aside, the fifth part stops UP1's ingress
                                                and the second write leaves only after the host has
                                                turned the first part down on UP0, and all six parts
                                                reach slot 0 in address order
``reflected_split_park_passing``                the second part is set aside on UP1, and a host
                                                write to slot 1 and a host read of slot 2 behind it
                                                reach their slots within 200 cycles of its arrival;
                                                the first part follows on UP0 600 cycles later and
                                                both reach slot 0 in address order
``reflected_split_park_dl_down``                active/active with slot 0 on UP1 and slot 3 on UP0;
                                                the host keeps the first part for good, and the
                                                second and third wait on UP1 after a MOVE; UP1 goes
                                                down, FO_STS bits 15:8 count the drain timeout that
                                                the waiting parts cause, the walk re-issues the read
                                                on UP0 for 192 bytes, and slot 3's one-part answer
                                                alone completes it; STALE_CNT does not move
``reflected_split_park_dl_down_live_read``      active/standby on UP0; the second part is set aside
                                                on UP1 after a MOVE, and UP1 goes down while slot 0's
                                                read is on the live path UP0, so the part is kept;
                                                the host turns the first part down on UP0 600 cycles
                                                later, and slot 0 receives both parts in address
                                                order, with no re-issue
``reflected_split_slow_return``                 active/standby on UP0 with the redirect settings
                                                above; with UP0 down, slot 3 (function 0) reads 128
                                                bytes at offset B000h of slot 5's window with tag 38,
                                                and slot 5 sends the first part up on UP1, which the
                                                host keeps; after UP0's return and the failback slot
                                                5 sends the second part up on UP0, which comes
                                                straight back down; the host turns the first part
                                                down on UP1 6,879 cycles later, and slot 3 receives
                                                both parts in address order with STALE_CNT
                                                unchanged; on the four-slot build slot 1 stands in
                                                for slot 5
``reflected_split_slow_return_seeded``          the same with the first part returned 4,500 to 9,000
                                                cycles after the second, drawn from the seed
``reflected_split_dead_port``                   the same setting; with UP0 down, slot 1 (function 0)
                                                sends six reads of 128 bytes, 1 KiB apart from the
                                                start of slot 0's window, with tags 156, 65, 73, 47,
                                                137 and 16; the host keeps the six first parts from
                                                UP1, and after the failback the six second parts
                                                come straight back down UP0, where four are set
                                                aside and two wait behind the full park; UP0 goes
                                                DL-down 120 cycles later, and the host turns the
                                                first parts down on UP1 3,041 cycles after that; no
                                                read is re-issued, every read reaches slot 1 whole
                                                and in address order, and STALE_CNT does not move
``reflected_split_park_full_long_wait``         the six-part read of ``reflected_split_park_full``
                                                with one host write to slot 1 behind the five later
                                                parts; four are set aside and the fifth waits at
                                                UP1's lookup with the write behind it; for 10,000
                                                cycles nothing reaches slot 0 or slot 1 and
                                                STALE_CNT does not move; once the host turns the
                                                first part down on UP0, all six parts reach slot 0
                                                in address order and the write leaves
``reflected_split_kept_wait_discards_behind``   the same parts and write; UP1 goes DL-down, and the
                                                five later parts are kept, because the read is
                                                tracked on UP0, while the write that the dead link
                                                delivered is discarded and never reaches slot 1; UP1
                                                returns and the host sends another write to slot 1
                                                on it; once the host turns the first part down on
                                                UP0, all six parts reach slot 0 in address order and
                                                the new write reaches slot 1
``failover_late_answers_beside_reissues``       60 reads of the slots outstanding on UP0 at DL-down;
                                                the host answers them on UP1 and answers each re-issue
                                                one to eight cycles after it arrives; one completion
                                                per read, FO_STS without DEAD or UNANSWERED, UP1's
                                                credits back at idle, and every slot reads again
``failover_split_completion_order_512``,        a read of 512 or 1,024 bytes of slot 1 answered on UP0
``_1024``                                       in 64-byte parts behind 5 to 10 posted writes while
                                                slot 1's ``tx_ready`` is low for 400 cycles; UP0 goes
                                                DL-down after 6 or 10 parts and the rest come on UP1;
                                                every part's Byte Count is the remaining count
==============================================  ========================================================

``reflected_split_slow_return`` and ``reflected_split_dead_port`` also run on
the full build in the long regression, which repeats
``reflected_split_slow_return_seeded`` on seeds 1 to 4.

Requests of a slot that the switch answers and a slot's error messages
(``top_contain_requester``, ``top_slot_errors``, ``top_slot_error_order``):

================================================  =====================================================
test                                              drives and checks
================================================  =====================================================
``completer_abort_leaves_requester_live``         slot 0 has three reads held by slot 1, slot 1 chooses
                                                  Completer Abort and is contained by a malformed
                                                  write, then slot 0 reads slot 1 again; all four
                                                  reads end with Completer Abort and slot 0 stays
                                                  live
``locked_read_answered_with_locked_completion``   a one-dword MRdLk of slot 0 to host memory is
                                                  answered with a CplLk of status Unsupported Request
                                                  from slot 0's bridge (PCI Express Base
                                                  Specification, Revision 4.0, section 2.2.9)
``slot_error_message_serr_gating``                ERR_NONFATAL of slot 1 under the four combinations
                                                  of SERR# Enable in the Bridge Control of bridge 2
                                                  and of the upstream bridge: forwarded only when
                                                  both are set, Received System Error set in bridge 2
                                                  every time and in the upstream bridge when bridge 2
                                                  has SERR# Enable
``slot_error_message_ahead_of_posted``            with SERR# Enable in both bridges, slot 1 sends
                                                  ERR_COR, ERR_NONFATAL or ERR_FATAL and two cycles
                                                  later a two-dword MWr to host memory (RO and IDO
                                                  clear) or a PM_PME; the message reaches the host
                                                  first (PCI Express Base Specification, Revision
                                                  4.0, section 2.4.1, rule A2a), MSG_CNT[1] adds one
                                                  and Received System Error follows registers.rst;
                                                  with SERR# Enable clear in either bridge the
                                                  message is dropped and the write still leaves; both
                                                  builds
================================================  =====================================================

Every test starts from random initial state (``+verilator+rand+reset+2``),
runs on fixed seeds with assertions on and with the bound checkers of
``dv/checkers``, and ends by comparing host memory with the model and
requiring no model violation online or offline, no invariant error and no MAC
or partner protocol error. The figures are printed as ``FIGURE <name> <value>``
lines and also kept in ``build/figures``, one file per run named after the
build, the test and its seed, so a quiet ``make test`` leaves them too.

Failover engine testbench from the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The failover engine has a second unit testbench (``dv/unit/fover/tb_fover_spec.py``
with its environment in ``spec_env.py``), written without reading the engine's
RTL or its first testbench. Its authors worked from the failover engine page,
the unit interfaces, the interface specification, the architecture, the
failover rows of the design review, the register map and the reference model,
and saw only the port list of ``cs_fover``. The bound checkers of
``dv/checkers/fover_chk.f`` run in every test.

Behavioural models stand in for the engine's neighbours: a data link layer per
upstream port with its host (sequence numbers, ACKs after 20 to 60 cycles,
the held range and a split port's last link's range, the replay read port,
frees, purges and resumes, the receive drain 5 cycles and the ingress 17
cycles after DL-down), an upstream
egress per port (issue from the bound sources that are not held, commit three
to six cycles later, rollback at DL-down, the failover stream taken only when
nothing is issued and the class has credits), the upstream table of the
tracker (walk with four cycles of latency of the entries that are due,
re-check, rewrite, copy marks, path counts), the write-off port of the containment engine and the slot
queues with their posted-first order. The host answers every request it
receives, reads in one or two parts, and may answer on the other path.

The data link layer model keeps a split port's two ranges in the order in
which they are owed, its last link's range ahead of its held range, and it
keeps them across a resume. A read of a split port covers the last link's
range only, on a dead port and on a live one, and the frees after its start
take that range first. Once that range is empty the port is no longer split
and the next read covers the held range. A DL-down of an upstream port ends
in one of these states.

===========================================  ===============================================
port at the DL-down                          ranges afterwards
===========================================  ===============================================
nothing held                                 its unacknowledged TLPs become the held range
TLPs held, none of them unacknowledged       unchanged
TLPs held, and copies unacknowledged on      split, with those copies as the last link's
the new link                                 range
split and resumed, in or before the read     still split, with the unacknowledged copies
of its last link's range                     ahead of the last link's TLPs not yet freed
===========================================  ===============================================

Frees that arrive after the DL-down and before the next read still take the
range that was being read, because they belong to copies that had committed.

Every outcome is judged twice. The bench checks the rules it takes from the
specification: each copy is the oldest held TLP read and not yet copied, no
non-posted request is copied, class and data credits on ``fo_egr_cls`` and
``fo_egr_dcred``, no gap inside a failover TLP, every held TLP freed in read
order and only after its copy committed or was dropped, each re-issue a single
header for exactly the missing bytes of a live read entry with its rewrite and
copy mark the cycle after, each write-off for a live non-read entry of the
dead path with its remaining count, bindings changed only while every class of
the source is held, every source held while no path is up or while its path is
dead, ``fo_cfg_bind`` and ``fo_cfg_held`` against the crossbar outputs, and
FO_STS UP, WAIT, DRAIN_WAITS and COUNT. It also derives the order in which
the held TLPs are owed to the host. At every DL-down the posted requests and
completions that the link's host had not acknowledged go ahead of every TLP
still owed. Each copy that an egress takes from a failover stream must be the
oldest owed TLP not yet taken, no source may issue a new TLP while one of its
own TLPs is owed, and nothing may be owed at a quiescent end. The first
replayed TLP must reach the MAC (first beat taken plus four cycles) within
512 cycles of DL-down. The
reference model then runs over the trace of the slots' TLPs, the upstream
links, ACKs, host answers and synthesized completions, and must report no
violation: every unacknowledged posted request and completion replayed once
and in order, before any newer TLP of the moved sources, and every tracked read
re-issued for its missing bytes.

==========================================  ========================================================
test                                        drives and checks
==========================================  ========================================================
``spec_standby_failover``                   active/standby, UP0 dies under mixed traffic with its
                                            ACKs stopped, returns and takes its sources back
``spec_standby_failover_up1``               the same with UP1 active and more reads
``spec_active_active``                      affinity 5Ah, MGMT on UP1, UP1 dies and returns
``spec_survivor_dies_destination_returns``  UP1 dies after six copies have committed on it, both are
                                            down, UP1 returns first (its own run, then the failover
                                            of UP0)
``spec_survivor_dies_source_returns``       the same with UP0 returning first
``spec_return_dies_again``                  UP0 dies, fails back, dies again
``spec_resumed_dies_in_own_run``            both down, UP0 resumed, dies during its own run (split),
                                            UP1 returns and takes the failover
``spec_backpressure``                       read port, failover stream, walk and write-off with
                                            random stalls, two non-posted credits returned 40 cycles
                                            after each take
``spec_random_seed1`` to ``4``              mode, affinity, traffic and three episodes of deaths and
                                            returns drawn from the seed
``spec_reset_mid_failover``                 core reset during the transfer and during the walk, a
                                            MOVE in the first cycle after reset, then a failover
``spec_directed_failover``                  directed mode: WAIT, FO_STS bit 1, PROCEED
``spec_directed_move``                      MOVE of slot 2 to UP1, refused moves, failover and
                                            failback of the moved source
``spec_stuck_ingress``                      the dead ingress never empties: DRAIN_WAITS and discard
``spec_split_resumed_other_empty``          UP1 dies holding nothing, UP0 is resumed and dies in its
                                            own transfer (split), then returns alone
``spec_split_held_after_other``             UP0 dies in the transfer of UP1's held TLPs, so its held
                                            range goes after them, then returns alone
``spec_split_other_returns_dies``           as the first, but UP1 returns, takes copies of UP0's
                                            last link and dies 2 to 40 cycles after reaching
                                            DL_Active, then UP0 returns
``spec_both_split``                         as the second, but UP1 is resumed, takes copies of UP0's
                                            last link and dies, so both paths are split, then UP0
                                            returns
``spec_split_resumed_dies_in_last_link``    as the first, but the resumed split UP0 dies in the read
                                            of its last link's range and returns again
==========================================  ========================================================

The five tests of split paths run in active/standby mode with the stricter
hold rule of that mode: no source issues a TLP while held TLPs are owed, and
no non-posted request while a tracked request waits for its walk. Each also
checks FO_STS while both paths are down and once the returned path carries
new traffic alone, and that every request tracked on a dead path at that
point is re-issued (reads) or written off once (the rest).

All 21 tests pass. ``test_fover_spec.py`` has its own ``KNOWN_FAILING``
for tests that fail on the current RTL, and it is empty. The whole file
takes 67 s on two workers with Verilator and 69 s with the team simulator.
Where the drains end promptly the first replayed TLP reached the MAC 31 to
36 cycles after DL-down. It took 238 and 272 cycles in the back-pressure and
stuck ingress tests and 337 cycles in the second failover of a random
episode, all within the 512-cycle bound. No mutant of the engine was run against this bench.

The bench drives no non-posted write (kind 1), no damaged tracker row and no
damaged held TLP. It checks FO_STS DEAD only in the tests of split paths and
never checks UNANSWERED.

Random initial state
~~~~~~~~~~~~~~~~~~~~

Every unit and top-level simulation runs with ``+verilator+rand+reset+2``, so
each register, memory and input that the testbench has not yet driven starts
from a random value. The seed (``+verilator+seed+N``) is fixed per run. It is
the CRC-32 of the run's name (build, run folder, cocotb test and stimulus
seed) taken modulo 2\ :sup:`31` − 1, plus one, so every test has its own
initial state and a rerun of the same test repeats it. The seed is kept
nonzero because the simulator picks one from the clock when given zero. The
stimulus seed of cocotb is not changed by it. Setting ``CS_RAND_SEED``
replaces the seed of every run, and a failing case names the seed it ran with
so that the state can be replayed. CI runs the derived seeds only.

This covers every register and RAM that the reset does not clear. A control
register left out of the reset, or logic that reads a RAM entry before it was
written, shows up as a failure that depends on the seed. The top-level testbench drives ``rst_n`` and ``presetn`` high at time
0 and low 100 ps later, before the first clock edge, because a reset input
that starts low in the random state has no falling edge and the asynchronous
reset would not reach the flops until the first clock edge. Every bound
checker keeps its properties off until the clock edge after one that saw its
reset low. The simulator can evaluate a clock edge at time 0 from the random
value of the clock, before any input has been driven, and in the time step that
applies the reset it can still sample the outputs from before it. The checkers
must not judge either state. From then on every property is checked,
including the one that requires the ingress ports to take nothing while in
reset (``a_reset_quiet``). That property also runs at the first clock edge
in reset when the reset fell in an earlier time step, as it does in the
top-level testbench, because the flops were cleared before that edge. Every
other property is off while the reset is low.

Bench speed
~~~~~~~~~~~

The harness reads each packed port group once per cycle as one integer,
builds and takes beats as whole integers, leaves idle receive ports to a
single check, drives a signal only when its value changes, and samples the
cover points once per distinct value at the end of a test. The figures below
are from ``bench_speed`` on ``tb_port_loop`` with four slots
(``CS_REFERENCE=1``), where cocotbext-pcie's switch at the streams costs about
as much as the harness, on a machine shared with other jobs.

=======================  ==============  ==============
cycles per second        before          after
=======================  ==============  ==============
idle, links up           1560 to 2070    3620 to 6360
DMA on every slot        320 to 410      390 to 640
=======================  ==============  ==============

Each range is two runs of the old and the new harness, back to back in pairs.
Under DMA most of the time goes to cocotbext-pcie's functions and switch
model and to the cocotb scheduler, which the harness does not touch.

On the four-slot switch build a top-level test runs at 250 to 600 cycles per
second on the shared machine, and the simulator's own evaluation takes about
two thirds of the time (a profile of ``config_every_bridge``). Enumeration by
cocotbext-pcie takes about 15,000 cycles of every test: it issues about 400
configuration requests one after another, and each takes the switch's round
trip of about 37 cycles.

Builds and run time
-------------------

``make test`` runs the unit tests and the top-level tests together, spread
over every core by pytest-xdist (``--dist loadgroup``). The cases of one unit
test file stay on one worker, and every top-level test is a pytest case of
its own. The unit tests run on Verilator, which measures line and branch
coverage. The testbenches of ``dv/top`` (the switch, the harness loopback and
the reference switch) run in the team simulator, which compiles the switch
anew for every run in a few seconds. The runs of the top-level test
modules against the reference switch (``test_top_tests_against_reference_switch``)
check the tests and the model rather than the RTL, and run in the long
regression only. ``TOP_SIM=verilator`` of ``make test``,
``make test-long`` and ``make test-top`` (``CS_TOP_SIM`` in the environment)
runs them on Verilator, which builds each switch simulator once per run. The
top-level tests use two builds of ``cs_switch``:

======  =========================  =========================================
build   parameters                 tests
======  =========================  =========================================
slots4  ``NUM_SLOTS=4``,           every test of the ``dv/top/top_*.py``
        ``SB_CELLS_PER_BANK=32``   modules, 64 of them in CI
full    ``NUM_SLOTS=8``,           ``main_path`` and
        ``SB_CELLS_PER_BANK=128``  ``failover_acceptance_seed1`` in CI,
                                   ``idle_latency``, ``mixed_dma`` and
                                   ``upstream_busy_mix`` in the long
                                   regression; all five in the long
                                   regression only on Verilator
======  =========================  =========================================

The four-slot build is the layout build. It uses the same sources and
include files as the full build, with four slots and a quarter of the shared
buffer (1,024 cells). Its parameters are given once, as ``-G`` lines in
``rtl/cs_switch_slots4.f``. Replay buffers, descriptor stores and tracker
tables keep their full sizes, because they are sized per port rather than by
the slot count.

In the team simulator every register and memory below the toplevel starts at
a random two-state value. Its seed is the one that the runner gives
Verilator's random reset for the same run (``random_state_seed``), and
``CS_RAND_SEED`` replays it. The bound checkers of ``dv/checkers`` are
compiled in, and the first failed assertion ends the run. There ``test_build``
only elaborates each build, in about two seconds. tools/README.rst gives the
simulator's options.

On Verilator the runner (``dv/common/runner.py``) builds a simulator under a
file lock and writes a stamp of its sources, include files and options when
the build succeeds. A case that finds a matching stamp runs the existing
simulator, so the cases of one build wait for one build and then run side by
side. The switch builds are scheduled first and run beside the unit tests,
and the switch tests are scheduled last (``dv/conftest.py``). ``make
sim-top`` builds the switch simulators alone (``TOP_SIM=verilator``) or
elaborates them.

On Verilator only the ports of ``cs_switch`` are visible to the testbench,
and the RAM wrappers' error-injection registers and the test probes below
are public, so Verilator optimizes across the rest of the hierarchy. The generated C++ is
split into small functions (``--output-split 5000 --output-split-cfuncs 500``)
and compiled at ``-O1`` (``OPT_SLOW=-O0``), because at Verilator's default
settings the compile of the full switch did not finish within an hour. The C++
compiler runs ``CS_BUILD_JOBS`` jobs, by default one per core.

``OPT_FAST=-O2`` was compared with ``-O1`` on the x16 build of the data link
layer unit with coverage, on the shared machine. The build took 127 s of CPU
time against 85 s, and five cases of ``tb_dll`` in three alternating runs took
40.3 s of CPU time against 41.9 s. The 4% gain is within the spread of single
runs (12.2 to 15.3 s), and the switch builds would pay the longer compile on
the critical path of every run, so they stay at ``-O1``.

Two parity checks cannot be reached through a RAM, because the SECDED of the
descriptor store and of the shared buffer corrects or flags every stored bit
flip first. Each has a test probe, a register that the testbench may write
through the simulator's interface right after a clock edge. The value holds
for that one cycle and is replaced at the next edge.

=======================================  ====================================
probe                                    reaches
=======================================  ====================================
``g_port[p].u_voq.voq_xb_ans_desc`` and  header parity (bits 128 to 131) of
``u_mgmt_voq.voq_xb_ans_desc``           the descriptor answered in that
                                         cycle, checked by the egress that
                                         receives it
``u_sbuf.sb_egr_rd_par``                 parity of one dword lane of a cell
                                         read, 16 bits per reader, checked by
                                         the egress's cell reader
=======================================  ====================================

The Verilator builds, measured with ``make sim-top TOP_SIM=verilator`` on
eight idle cores, with the compiler cache turned off (``CCACHE_DISABLE=1``):

======  ============  =========  =========  ============
build   verilation    C++        C++        whole build
                                 files      (wall time)
======  ============  =========  =========  ============
slots4  45 s          66 MB      367        90 s
full    69 s          111 MB     622        136 s
======  ============  =========  =========  ============

Verilation runs on one thread and the compile on every core. On a machine
with two cores the compile takes about four times as long, and the two builds
overlap the unit tests.

A top-level test runs for 13,000 to 48,000 cycles of ``clk``, of which the
bring-up and enumeration take about 15,000. In the team simulator the
four-slot ``main_path`` took 25 s of wall time in all, compile included
(13,036 cycles), with the machine lightly loaded. The runner writes the
processor time of every run in the team simulator at the end of its log
(``build/top_<build>/<run>/<case>.log``). These runs were made with
``make test``'s pytest command on three workers (``-n 3``, ``nice -n 5``)
while the eight cores were shared at a load average of 20 to 30, so their
wall times are four to six times their processor times:

==========================================  ==========  ==========  ===============
runs                                        cycles      processor   cycles per
                                                        time        processor second
==========================================  ==========  ==========  ===============
42 four-slot tests, mean                    22,823      74 s        309 (270 to 418)
full build ``main_path``                    19,596      111 s       177
full build ``failover_acceptance_seed1``    51,672      275 s       188
9 harness and reference runs, in all                    489 s
==========================================  ==========  ==========  ===============

On Verilator the four-slot bench simulated about 370 cycles per second of
CPU time in ``main_path`` (14,544 cycles in 40 s) and about 330 under the
full load of ``upstream_busy_512b_writes`` (33,607 cycles in 100 s), on a
less loaded machine and after a build of 16 minutes on two cores. Per cycle
the two simulators are therefore close on a loaded machine, and the team
simulator saves mainly the switch builds. ``make test-top`` runs only the
top-level tests.

CI runs the part of the top-level tests given in Tests in CI below, and
``make test-long`` (``CS_LONG=1``) runs all of them. The others are named in
three sets of ``dv/top/test_top.py`` and report as skipped in CI:
``LONG_ONLY`` (other ports, seeds and sizes of tests that CI runs),
``LONG_ONLY_FURTHER`` (the four-slot tests moved out of CI to fit two cores)
and ``LONG_ONLY_FULL`` (the tests of the full build that CI leaves out). The unit test
``test_cfg_slots4``, which repeats four cases of ``test_cfg`` on a periphery
of four slots, is also left to the long regression. ``make test-long`` adds
``test_long``: the long tests, and ``mixed_dma``, ``failover_under_dma`` and
``reflected_split_slow_return_seeded`` again, on four seeds each. It also
runs the failover acceptance on seeds 7 to 30 (``test_acceptance_seed``),
and ``CS_SEED``, one seed or a comma list, runs it on the seeds given. Hot
reset seeds 3 to 8 (``test_hot_reset_seed``) are added in the same way.

The cases that ``make test-long`` runs beyond CI are found by collecting
``dv/top/test_top.py`` with and without ``CS_LONG=1`` and taking those that
are added or no longer skipped. With the switch in the team simulator there
are 192: 24 acceptance seeds, six hot reset seeds, 20 cases of
``test_long``, 129 four-slot tests (14 of ``LONG_ONLY`` and 115 of
``LONG_ONLY_FURTHER``) and 13 tests of the full build. Of the unit tests,
only ``test_cfg_slots4`` is long. The runs against the reference switch of
the top-level test modules are long since they left CI. The long set was
last run whole on commit ``e39bc84``, when it held 144 test cases (93 of
them four-slot tests): those and ``test_cfg_slots4`` ran with the switch
in the team simulator, ``CS_COVERAGE=0`` and six workers on six cores, and
all 145 passed in 40 minutes of wall time. ``make test`` on the same RTL,
with seven workers, passed all 309 of its cases, the seven runs against the
reference switch among them. The long set was not run with the switch on
Verilator.

With the top level on Verilator, ``.ci/run`` was run on two cores (bound to
cores 0 and 1 of the eight, with other work on the other six) in a clean
clone of commit 26dcc59 with an empty HOME. ``make test`` runs two workers
there, and every simulator run has a core of its own:

==============================  =============  ===============================
step                            wall time      note
==============================  =============  ===============================
``make lint``                   161 s          was 222 s before it ran the
                                               units in parallel
``make elab``                   35 s
switch builds, with coverage    about 16 and   four-slot and full build side
                                26 min
                                               by side, two compile jobs each
harness and reference switch    10 min         one worker, beside the full
runs (``dv/top/test_*.py``)                    build
unit tests                      18 min         both workers
top-level tests                 about 83 min   135 tests, 73 s each on
                                               average
==============================  =============  ===============================

A top-level test ran at 343 cycles of ``clk`` per second on its core, and
the median test took 72 s for 23,500 cycles. The top-level row is an
estimate from the first 46 tests. The run was ended in the test stage after
about 93 minutes, with 72 top-level tests run and none failed, and the whole
run was estimated at about 145 minutes. ``make test`` lists the 30 slowest
cases at its end.

With the top level in the team simulator, ``make test`` builds no switch
simulator. Its work comes to about 137 worker minutes: 36 for the unit tests
on Verilator (the figure of the run above), 8 for the harness and reference
runs, 87 for the 65 four-slot cases of CI (55 tests and 10 case files) and 6
for the two tests of the full build. The four-slot figure takes the processor
time of the 42 cases that logged one, and the cycles of the other 23, which
ran before the runner logged it, at the mean rate of 309 cycles per second.
On two cores that is about 69 minutes for ``make test``. This is an estimate
from processor times on a loaded machine, not a run of ``.ci/run`` on two
cores. ``main_path`` ran at about 520 cycles per second of wall time when the
machine was lightly loaded, so the top-level part may take about half as long
there.

A whole ``make test`` on eight cores with three workers (``TEST_JOBS=3``) was
started, but it was ended in the unit tests after 35 minutes at a load average
of 25 to 30, so its wall time is not measured. The top-level cases of CI and
the harness and reference runs were run instead with ``make test``'s pytest
command on three workers, in two batches, and all passed. The ten slowest by
wall time, as ``--durations`` lists them:

========================================================  =========  =========
case (pytest --durations)                                      wall  processor
========================================================  =========  =========
``test_full[failover_acceptance_seed1]``                      988 s      275 s
``test_full[main_path]``                                      395 s      111 s
``test_slots4[link_errors_acceptance]``                       334 s       95 s
``test_slots4[link_errors_tlp_flips_exact]``                  322 s       95 s
``test_slots4[failover_reads_outstanding]``                   318 s       79 s
``test_slots4[descriptor_double_bit]``                        304 s       90 s
``test_slots4[upstream_busy_64b_writes]``                     303 s      120 s
``test_slots4[sram_single_bit]``                              302 s       85 s
``test_slots4[sram_double_bit]``                              296 s       87 s
``test_slots4[descriptor_single_bit]``                        283 s       85 s
========================================================  =========  =========

Tests in CI
~~~~~~~~~~~

The test stage of that run held about 250 minutes of worker time: 16 and 26
minutes for the two switch builds, 36 for the unit tests, 10 for the
harness and reference switch runs and 164 for the top-level tests. To bring
it to about 120, CI runs 97 top-level tests and the ten failover case files
on the four-slot build. On the team simulator it also runs ``main_path``,
``failover_acceptance_seed1``, ``slot_error_message_ahead_of_posted`` and
``failover_reads_moved_twice_up0_returns`` on the full build. The four-slot
tests are:

=============================  ================================================================
group                          tests in CI
=============================  ================================================================
failover acceptance            ``failover_acceptance_seed1`` to ``seed6``, the ten case files
                               through ``failover_case_file``
failover                       ``failover_reads_outstanding``,
                               ``failover_active_active_partial``,
                               ``failover_second_down_during_transfer``,
                               ``failover_second_down_survivor_returns``,
                               ``failover_zero_credit_survivor``,
                               ``failover_reissue_last_credit``, ``failover_failback``,
                               ``failover_directed_move``, ``failover_duplicate_after_ack``,
                               ``failover_split_completions_in_order``,
                               ``failover_late_answers_beside_reissues``,
                               ``failover_split_completion_order_512``,
                               ``failover_survivor_dies_holding_copies``,
                               ``failover_survivor_dies_under_dma``,
                               ``failover_reads_moved_twice_up1_returns``,
                               ``failover_reads_moved_twice_short_gap``,
                               ``failover_sweep_reflected``,
                               ``failover_returned_dies_in_copies_up1_first``,
                               ``failover_returned_dies_in_own_held``,
                               ``failover_returned_dies_in_copies_active_active``,
                               ``failover_returned_dies_before_sending_same_returns``,
                               ``failover_returned_dies_before_sending_survivor_dies``,
                               ``failover_both_split_first_returns``
containment and hot swap       ``containment_link_loss``, ``containment_malformed``,
                               ``containment_poisoned``, ``containment_uncorrectable``,
                               ``containment_software_link_down``,
                               ``containment_default_triggers``, ``containment_throughput``,
                               ``hot_swap_under_traffic``, ``contained_uncorrectable_request``,
                               ``completer_abort_leaves_requester_live``,
                               ``peer_abort_keeps_requester_live``
link errors                    ``link_errors_acceptance``, ``link_errors_tlp_flips_exact``,
                               ``ack_latency_after_write_bursts_up0``,
                               ``nak_after_cut_short_tlp_ds1``,
                               ``ack_latency_under_full_size_transmit_mps256``
SECDED, parity and ECRC        ``sram_single_bit``, ``sram_double_bit``,
                               ``descriptor_single_bit``, ``descriptor_double_bit``,
                               ``cell_parity_poisons``, ``ecrc_failure_at_ingress``
switching and performance      ``main_path``, ``idle_latency``, ``upstream_busy``,
                               ``upstream_busy_64b_writes``, ``upstream_busy_512b_writes``,
                               ``upstream_busy_256b_completions``, ``upstream_busy_mix``,
                               ``dma_read_throughput``, ``np_request_rate``,
                               ``short_writes_start_rate``, ``short_writes_one_payload_credit``,
                               ``broadcast_burst_under_traffic``, ``cut_through_bad_tlp``,
                               ``acs_redirect``, ``type1_conversion``,
                               ``duplicate_completions_dropped``,
                               ``reflected_reissue_meets_held_read``,
                               ``reflected_split_completion_across_return``,
                               ``reflected_split_across_move_standby``,
                               ``reflected_split_across_failback_active``,
                               ``reflected_split_three_parts``,
                               ``reflected_split_across_failover``,
                               ``reflected_split_wait_ended_by_failover``,
                               ``reflected_split_reissue_across_failback``,
                               ``reflected_split_park_full``,
                               ``reflected_split_park_passing``,
                               ``reflected_split_park_dl_down_live_read``,
                               ``reflected_split_slow_return``,
                               ``reflected_split_dead_port``,
                               ``reflected_split_park_full_long_wait``,
                               ``reflected_split_kept_wait_discards_behind``
credits and ordering           ``ordering_backpressure``, ``credits_zero_then_bursts``,
                               ``one_posted_credit``, ``credit_allowance``
configuration, resets, INTx    ``config_register_map``, ``core_reset_mid_traffic``,
                               ``hot_reset_from_host``, ``hot_reset_tracked_read_tag_reused``,
                               ``locked_read_answered_with_locked_completion``,
                               ``slot_error_message_serr_gating``,
                               ``slot_error_message_ahead_of_posted``,
                               ``presetn_release_synchronized``, ``perst_release_delay``,
                               ``presence_debounce``, ``intx_aggregation``
=============================  ================================================================

These hold the acceptance test of every use case, every test behind a figure
of the README, and at least one top-level test named by every row of
doc/design_review.rst that names one:

=====  =======================================================================
case   top-level test in CI
=====  =======================================================================
DR-1   ``one_posted_credit``, ``short_writes_one_payload_credit``
DR-2   ``credit_allowance``
DR-4   ``dma_read_throughput``, case file ``failover_split_completion_lock``
DR-5   ``failover_acceptance_seed1`` to ``seed6``, case file
       ``failover_completion_races_write_off``
DR-6   ``cut_through_bad_tlp``
DR-7   ``contained_uncorrectable_request``
DR-8   ``failover_failback``, case file
       ``failover_return_dies_before_own_run_ends``
DR-9   ``broadcast_burst_under_traffic``
DR-11  ``acs_redirect``
DR-12  ``idle_latency``
DR-13  ``upstream_busy_512b_writes``, ``upstream_busy_mix``,
       ``short_writes_start_rate``, ``short_writes_one_payload_credit``
DR-15  ``failover_zero_credit_survivor``, ``failover_reissue_last_credit``,
       case file ``failover_survivor_zero_credits``
DR-17  ``core_reset_mid_traffic``
DR-18  ``type1_conversion``
DR-19  ``failover_duplicate_after_ack``
R-1    case file ``failover_late_completion_tag_reuse``
R-2    ``hot_swap_under_traffic``
R-4    ``failover_reads_outstanding``, case file
       ``failover_held_completion_deadlock``
R-5    ``failover_second_down_during_transfer``,
       ``failover_second_down_survivor_returns``, case files
       ``failover_survivor_dies_during_transfer`` and
       ``failover_second_down_frees_in_held_order``
R-6    ``descriptor_single_bit``, ``descriptor_double_bit``,
       ``contained_uncorrectable_request``
=====  =======================================================================

DR-3, DR-10, DR-14, DR-16 and R-3 name unit tests, proofs or synthesis only.
The other top-level tests that the rows name run in the long regression.

On Verilator the eight-slot build's simulator alone takes about 26 minutes
of one core on a two-core machine, so with ``TOP_SIM=verilator``
``test_build`` skips the full build without ``CS_LONG=1`` and CI runs none of
its tests. The team simulator elaborates the full build in about two seconds,
so there CI runs ``main_path``, ``failover_acceptance_seed1``,
``slot_error_message_ahead_of_posted`` and
``failover_reads_moved_twice_up0_returns`` on it (``FULL_IN_CI`` in
``dv/top/test_top.py``), and slots 4 to 7 and the full
shared buffer of 4,096 cells are tested in CI again.

``.ci/run`` was last run on clean clones with an empty HOME and a cold
compiler cache: bound to two cores with ``taskset -c 0,1`` on commit
``bcd0f2c``, which held 101 four-slot tests in CI, from 00:26 UTC on
25 December 2026 with the other six cores idle, and then alone on all eight
cores on commit ``5dd02a0``, which held 99. The two-core run passed, with
421 passed and 169 skipped in ``make test``. The eight-core run gave 419
passed and 171 skipped in ``make test`` and had passed every step up to
``make coverage`` when this page was written, while ``make formal`` was still
running, so its whole time is not known:

==================  ================  ==========================
step                two cores         eight cores
==================  ================  ==========================
``make lint``       94 s              90 s
``make elab``       25 s              30 s
``make test``       4,242 s           1,462 s
``make coverage``   6 s               6 s
``make formal``     357 s             not finished when written
``make mutants``    336 s             not reached when written
whole run           5,065 s, passed   over 1,588 s
==================  ================  ==========================

The run on two cores took about 84 minutes, over the 80 aimed at. The
eight-core run had taken 26 minutes before ``make formal``, which took 222 s
and ``make mutants`` 116 s on eight cores in the run on ``73f71f7``, so it is
expected to exceed the 30 minutes aimed at as well. Every step took longer
than in the runs on ``73f71f7`` (3,566 s and 1,142 s), ``make test`` on two
cores by 1,270 s, of which the new tests of the split paths and of later
parts account for about 700 s of one core. The longest case on two cores was
``failover_returned_dies_before_sending_survivor_dies`` (249 s). To bring CI
back within its times, ``5dd02a0`` and ``0166db0`` leave four slower tests to
the long regression (``reflected_reissue_meets_held_read_mirror``,
``failover_sweep_late_standby``, ``failover_sweep_active_active`` and
``failover_sweep_slot_stall``), which took 648 s of one core in the two-core
run, so CI now holds 97 four-slot tests. Neither run was repeated on that
selection, so its times are not measured.

Top-level tests that fail on the current RTL are marked as expected failures
in ``dv/top/test_top.py`` (``KNOWN_FAILING``), so that they run in every
``make test`` without failing it. Each is listed in the known issues with its
reason. No top-level test is marked at present.

Cover points
------------

Each test writes ``coverage_<test>.yml`` next to its trace, holding that test
alone. ``dv/top/cover_merge.py`` merges every such file below the folders it is
given into one report and lists the bins never hit::

    make coverage-top

=========================  =================================================
cover point                bins
=========================  =================================================
``top.tlp.role_dir_cls``   UP or DS, rx or tx, P, NP or Cpl, crossed
``top.tlp.kind``           MWr, MRd, CplD, Cpl, CfgRd, CfgWr, Msg, Atomic
``top.tlp.size``           payload 0, 4, 8 to 64, 68 to 256, 260 to 512 bytes
``top.tlp.attr``           received with no attribute, RO, IDO, both
``top.cpl.status``         completions sent with SC, UR, CA
``top.link.event``         upstream and slot links going up and down
``top.dll.event``          replay by the switch, nullified TLP, NAK to the
                           switch, sequence wrap, a TLP that used the
                           partner's last header credit
``top.model.event``        failover, replay, re-issue, write-off, duplicate
                           after failover, containment, release, synthesized
                           completion, stale completion, ACS redirect,
                           Unsupported Request by the switch, switch
                           configuration, data link replay, nullified TLP,
                           malformed TLP, redirected completion
=========================  =================================================

Line and branch coverage
------------------------

``make test`` builds every Verilator simulator with line coverage
(``--coverage-line``). The team simulator measures none, so while the
switch-level tests run there (the default of ``make test``), ``main_path``
and ``hot_reset_from_host`` also run on Verilator on the four-slot build
(``test_line_coverage`` of ``dv/top/test_top.py``, built as
``top_slots4_verilator``). They measure ``cs_switch.v``, which no unit
testbench instantiates: the core reset synchronizer, the hot reset register
and ``ds_hot_reset``, the gating of link-up by the free lists, the
management lookup stage and the error and header log collection. With
``TOP_SIM=verilator`` every switch-level test is measured and the two are not
repeated, and with ``COVERAGE=0`` they do not run. ``make coverage`` prints
how many unit and switch-level runs its figures count. The cover points come
from the top-level Python environment and count in either simulator.
Verilator 5.052 counts each block of statements as a line point and each arm
of an ``if``, ``case`` or conditional operator as a branch point, and has no
separate branch option. Every run writes its counts to a file of its own
below ``build/coverage/``. ``COVERAGE=0`` builds without coverage, and ``make
mutants`` always does.

``make coverage`` merges the files of the last ``make test`` with
``verilator_coverage`` into ``build/coverage/merged.dat``, writes an annotated
copy of the sources to ``build/coverage/annotated/``, and prints the figures
over ``rtl/`` and the 20 worst files. The script is ``dv/coverage/check.py``.
A point counts once however many instances and builds hold it:

==========  ===============================================================
figure      counted as hit
==========  ===============================================================
line        a source line whose innermost block or branch arm ran at least
            once in any instance
branch      a branch arm that ran at least once in any instance
==========  ===============================================================

A source that no measured build compiles has no points, and neither has a
generate branch or a function that no build elaborates. Such code is never
left out of the figures unseen: every ``.v`` and ``.vh`` file under ``rtl/``
must have points or be named in the exclusions, and so must every always
block, function and conditional continuous assignment of a file that has
points. A file listed as holding no point must hold none of these.

The target fails below 90% of lines or 90% of branches, on a source or block
without points that the exclusions do not name, when there is no coverage
data, and when a cover bin of the top-level tests is unhit and not listed in
the exclusions. It merges the cover points into ``build/coverage_top.yml`` as
``make coverage-top`` does, and notes a listed bin that is hit so that its
line can go.

``dv/coverage/exclusions.txt`` holds every exclusion with its reason, one a
line:

======================================  ======================================
excluded                                reason
======================================  ======================================
``dv/`` (testbench, checkers, macro     they check or stand in for the RTL and
models)                                 are not shipped
``cs_ram_sp``, ``cs_ram_1r1w``          behavioural RAM models that synthesis
                                        replaces, with simulation-only error
                                        injection
``cs_ram_macro_sp``,                    mapping onto PDK macros, simulated by
``cs_ram_macro_1r1w``                   the macro models at one fixed shape
                                        per build
``cs_secded64_enc``,                    no point: continuous assignments
``cs_secded64_dec``                     without a conditional operator
the include files but ``cs_dll.vh``,    no point: localparams only
``cs_ing.vh`` and ``cs_ort.vh``
======================================  ======================================

The tests of ``make test`` were run with coverage as ``pytest dv/unit`` (116
passed, one skipped) and ``pytest dv/top`` (the two runs of
``test_line_coverage``, and 74 tests passed in the team simulator), on two
workers each and not as one ``make test``. ``make coverage`` then passed with
every cover bin hit, on the RTL of commit ``0197380``:

=========  ===============  ========
figure     hit / found      share
=========  ===============  ========
lines      5,419 / 5,639    96.1%
branches   2,226 / 2,282    97.5%
=========  ===============  ========

``cs_switch.v`` has 26 of 34 lines and 11 of 16 branches. Its unhit points
choose the header for the AER header log among sources of errors that the
two tests do not raise (uncorrectable descriptors, damaged injected
completions and the management port). The unit tests alone fail the target,
because ``cs_switch.v`` then has no points. The worst files are
``cs_ort_lowest`` (0 of 7 lines), the functions of ``cs_dll.vh`` (33 of 131
lines), ``cs_sbuf_acct`` (78% of lines, 62% of branches) and
``cs_sbuf_rdarb`` (73% of lines). The lines of
``cs_ort_lowest`` are a function that only computes constant masks during
elaboration, so Verilator never counts it at run time, and part of
``cs_dll.vh`` is likely the same. A conditional operator of a continuous
assignment counts as a branch only at the top level of its right side, and a
continuous assignment without one is not counted as a line.

Coverage costs build and run time. The four-slot switch built for
``test_line_coverage``, and its two runs, took 344 s of wall time and 436 s of
processor time on two cores (``taskset -c 6,7``, two compile jobs, compiler
cache off) while the machine was shared (load average about 15 on eight
cores), of which the build took 296 s. On the idle machine the same build
took 198 s and 354 s of processor time. The other figures were measured on a
subset while the machine was shared (load average 7 to 29 on eight cores),
with the compiler cache off and two compile jobs:

=================================  ==============  ==============
run                                without         with coverage
=================================  ==============  ==============
``dv/unit/credit`` (build, tests)  21 s            45 s
``dv/unit/voq`` (build, tests)     48 s            72 s
slots4 switch build                634 s, 287 MB   731 s, 378 MB
``main_path`` on slots4            30 s            53 s
=================================  ==============  ==============

The switch build grows by about 15%, and the simulators run up to about 1.8
times as long. On these figures a whole ``make test`` that took 9 minutes on
eight idle cores would take 12 to 15 minutes with coverage. This is an
extrapolation, not a measured run.

Formal proofs
-------------

``make formal`` runs every ``formal/<unit>/*.sby`` with SymbiYosys two at a
time (``formal/run.py``), then the equivalence proofs of the waived mutants,
then the checker testbenches in the simulator. The proofs read the RTL with
Yosys's ``read_slang``. Each harness instantiates one module (two in
``dll_window``) at a small size, holds the reset in the first cycle,
constrains the inputs to the legal behaviour of the neighbouring units with
immediate assumptions, and states the property as immediate assertions. Where a property needs help to be
inductive, the harness also asserts how the module's own registers follow its
shadow state. An unbounded proof is reported as such, and any result other
than PASS fails the target.

===============  ================================  ===================  ===================  ======
proof            property                          size                 kind                 time
===============  ================================  ===================  ===================  ======
``credit_link``  the credit offered to the egress  ``cs_credit_link``,  unbounded,           59 s
                 never exceeds what the partner    three classes        k-induction of
                 advertised less what was taken,                        depth 2
                 and the limit is never passed
                 (``a_hdr_bound``,
                 ``a_data_bound``)
``sbuf_alloc``   a granted cell was free, is in    ``cs_sbuf_alloc``,   unbounded,           16 s
                 range and goes to one writer.     two writers, two     k-induction of
                 Every cell is in exactly one of   cells per bank       depth 1
                 the bitmap, a ready register, a   (64 cells)
                 grant, a writer or a free
``xbar_arb``     an egress that keeps asking one   ``cs_xbar``,         unbounded, pdr       3 s
                 source wins it after at most      ``NUM_SLOTS=1``
                 NE - 1 losses
``voq_order``    a non-posted request or           ``cs_voq``,          bounded, depth 8     50 s
                 completion is issued past an      ``NUM_SLOTS=1``, 8
                 older posted request of its       entries
                 target only where RO or IDO
                 allows (``a_issue_order_rule``)
``cont_synth``   every request a completion        ``cs_cont``,         unbounded, pdr       5 s
                 synthesizer takes (tracker        ``NUM_SLOTS=1``
                 entry, write-off, drained or
                 damaged request) gets exactly
                 one completion on its port, with
                 its requester ID and tag, marked
                 tracked exactly for a tracker
                 entry or a write-off
``fover_xfer``   no non-posted request is copied,  ``cs_fover_xfer``,   bounded, depth 10    5 s
                 copies leave whole and in held    ``W=4``, staging of
                 order, and every TLP read whole   4 beats
                 leaves unless its run is flushed
``egr_ord``      the list commits in issue order,  ``cs_egr_ord``,      bounded, depth 10    56 s
                 each entry once; a rollback       ``DEPTH=4``
                 returns every uncommitted entry
                 from its start to the tail, and
                 sends one transfer per (source,
                 class) with its oldest returned
                 descriptor
``ort_lock``     an entry is held by one ingress   ``cs_ort_tbl``, 32   bounded, depth 7     58 s
                 port at a time and locked         entries, two lookup
                 exactly while held, a lookup      and close ports
                 that meets a locked entry not
                 released in its cycle is told
                 so, and so is the later of two
                 ports meeting one entry; an
                 entry retires only while
                 occupied and by one event; a hit
                 names a keyed entry with the
                 completion's key
``dll_window``   at most 2047 TLPs are             ``cs_dll_tx`` and    bounded, depth 16,   102 s
                 unacknowledged, so                ``cs_dll_rply``,     split ports
                 NEXT_TRANSMIT_SEQ stays within    ``W=4``, 64-dword    included
                 2048 of ACKD_SEQ, held TLPs       buffer
                 included
``dll_replay``   a replay never skips an           ``cs_dll_tx`` and    bounded, depth 14    135 s
                 unacknowledged TLP: its first     ``cs_dll_rply``,
                 TLP is at or before the oldest    ``W=4``, 64-dword
                 unacknowledged one and not        buffer
                 before the oldest one when the
                 replay was asked for, and each
                 later TLP follows the one before
                 it or starts the replay again
                 at or before the oldest
``mutant 25``    the mutant of row 25 equals       ``cs_xbar``,         unbounded, paired    157 s
                 ``cs_xbar`` at every output       ``NUM_SLOTS=1``      registers
``mutant 28``    the mutant of row 28 equals       ``cs_egr``,          unbounded, paired    130 s
                 ``cs_egr`` at every output        ``NUM_SLOTS=8``,     registers, two
                                                   ``PORT=10``          cycles
``mutant 30``    the mutant of row 30 equals       ``cs_credit_link``   unbounded, pdr on a  27 s
                 ``cs_credit_link`` at every                            miter
                 output
``mutant 119``   no cell reads ``cfg_egr_ready``   ``cs_egr``, every    structural,          113 s
                                                   port but the         no reader
                                                   management port,
                                                   both builds
``mutant 121``   no cell reads                     ``cs_ing``, the      structural,          45 s
                 ``cred_ing_lim_valid``            management port,     flattened
                                                   both builds
``mutant 124``   no cell reads ``fo_dll_resume``   ``cs_dll`` at the    structural,          44 s
                                                   slots' parameters    no reader
===============  ================================  ===================  ===================  ======

The times are one run of ``formal/run.py`` with two proofs at a time, on the
shared machine at a load average of about 45 on eight cores, before
``dll_replay`` was added. The proofs and mutant equivalences took 4 minutes
42 seconds of wall time and 3 minutes 30 seconds of processor time;
``dll_replay`` adds 85 seconds of processor time, so on two idle cores the
whole set should take about 2.5 minutes. The times of mutants 119, 121 and
124 are from a later run of ``formal/run.py --jobs 2`` with rows 25 and 30 and
``credit_link``, at a load average of about 25. A run of the proofs alone after the
last merge of the main branch took 2 minutes 47 seconds of wall time and
3 minutes 2 seconds of processor time. The simulator runs of ``make
formal-sim`` take about a minute more.
``dll_window`` is bounded, because its induction with split ports (a port
that died again during its own transfer) gives no answer, as described
below.

The assumptions of each harness:

- ``credit_link``: InitFC comes only while the link is down and is at most
  127 headers and 2,047 data credits. The link comes up only after InitFC of
  every class. UpdateFC comes only while the link is up, never lowers a
  limit, and never advertises more than 127 headers or 2,047 data credits
  beyond what the partner may have received. The egress takes only the
  credit offered, at most 32 data credits a TLP and seven TLPs in flight a
  class, and gives back only what it took and did not send.
- ``sbuf_alloc``: the queues free only cells that a writer holds, each once
  and with a row in range.
- ``xbar_arb``: none beyond the held reset. Requests, bindings and holds are
  free.
- ``voq_order``: the ingress links only unicast TLPs to a real target and
  class, with every other descriptor field free, and closes each linked
  entry once. The crossbar asks only real queues. There are no drops,
  commits, rollbacks or broadcasts, so the proof covers the first eight
  cycles after reset of the issue decision. A non-posted issue with an older
  posted request open in its target is reached at step 4, which a run with
  the negated condition shows. Deeper runs grow about fivefold a step (the
  ninth step alone took 78 seconds). The proof runs on the bit-level model
  (``abc bmc3``).
- ``cont_synth``: none beyond the held reset. Every input of ``cs_cont`` is
  free, so walks, write-offs, drained and damaged requests and the
  ingress's ready come at any time.
- ``fover_xfer``: UP0 is the source and UP1 the destination, which is the
  same logic as the other way round. The source offers its held TLPs in
  order, each numbered in bits 127:124 of every beat, first beats marked
  after last beats, and a copy whose last beat is bad is offered again with
  the same number. The source is not discarded while it is read. At most 14
  TLPs are read ahead of the last copy sent, so the four-bit numbers of the
  TLPs in the unit do not wrap. A flush drops the TLP being read and every
  beat read while it is asked for. Everything else (take, flush, re-issued
  reads, credits, the egress's ready) is free. ``abc pdr`` did not finish in
  400 s and a bounded run grows about threefold a step (step 12 alone took
  30 s), so the proof is bounded at ten cycles, which carries three one-beat
  TLPs through the staging buffer after reset.
- ``egr_ord``: every entry is pushed with a tracker entry whose index is its
  position in issue order, which makes each commit, drop and returned entry
  visible; the index only travels with the entry. The arbiter pushes from
  two sources and two classes while the list has room and no rollback runs,
  and a failover TLP only when every entry is described and finished.
  Descriptors arrive in list order. The transmitter reports in list order,
  asks for a rollback and reports a drop only outside a rollback, reports a
  sent TLP only after its last beat was on offer, and offers no new TLP
  during a rollback, none at all after it asked for one. The data link layer
  commits only TLPs handed to it, a transmitter's TLP in the cycle of its
  report, and commits nothing during the walk. The link does not come back
  while a rollback runs. ``abc pdr`` did not finish in 380 s and a bounded
  run grows about threefold a step, so the proof is bounded at ten cycles,
  which hold a rollback of two entries from its trigger to its last transfer.
  A run to fourteen cycles also passed (222 s of processor time).
- ``ort_lock``: the egress writes the key of an entry it reserved and has
  not keyed, unique among the keyed entries, and rolls back only such an
  entry, once. Lookups (key, byte count, status, and whether a lookup is a
  peer's completion that yields) are free. The decision stage of ``cs_ort``
  is the environment: it grants a hit that a lower port has not taken in the
  same cycle, a locked entry only to the port that holds it and only while
  that port's newest hold of it is not the last part, a lookup that yields
  with a remaining count above its byte count only to a port that holds the
  entry beyond a hold closing in that cycle, and at most three holds of an
  entry per port. Each port closes only entries it holds, keeps the lock
  while it holds the entry again, and closes only its newest hold as the last
  part. Two ports do not close one entry in one cycle. The harness also asserts that keyed entries have distinct keys, that
  a locked entry is keyed and that a registered rollback names a reserved,
  unkeyed entry. The proof covers the table, not the decision stage, whose
  pending queues and waits are checked by the tracker checker and unit tests.
  k-induction of depth 2 had not finished after nine minutes and a bounded
  run grows about fourfold a step, so the proof is bounded at seven cycles,
  which holds a reservation, its key write, a hit, its close and a second
  lookup of the entry.
- ``dll_replay``: as ``dll_window``, without the helper assertions. The
  first replayed TLP comes after about twelve cycles (three TLPs sent, a NAK,
  the replay start), so the proof is bounded at fourteen cycles, which hold
  the first two TLPs of a replay.
- ``dll_window``: the link control clears or keeps the replay buffer only
  while the link is down, keeps it only once it is frozen and the link's
  range is empty, and gives the transmitter and the replay buffer the same
  DL_Active. The egress, the partner's ACKs and NAKs, the failover reads and
  frees and the transmitter's ready are free. The harness also asserts that
  the held range ends before the oldest unacknowledged TLP of the link and
  counts the TLP taken from the egress and not yet numbered. Split ports are included: a split
  port's last link's range must lie between its held range and the link's
  unacknowledged TLPs, and reads of that range, the port's own read among
  them, occur only while the port is split.

Each property is also a concurrent assertion in the unit's bound checker
(``a_hdr_bound`` and ``a_data_bound`` in ``cs_credit_link_chk``,
``a_alloc_cell_free``, ``a_alloc_one_writer``, ``a_alloc_row_in_range`` and
``a_free_held_cell`` in ``cs_sbuf_alloc_chk``, ``a_grant_within`` in
``cs_xbar_chk``, ``a_issue_order_rule`` in ``cs_voq_chk``,
``a_one_completion`` and ``a_completion_key`` in ``cs_cont_chk``,
``a_copy_posted`` and ``a_copy_order`` in ``cs_fover_xfer_chk``,
``a_commit_in_order``, ``a_rollback_owed`` and ``a_rollback_returns_all`` in
``cs_egr_ord_chk``, ``a_window_limit`` and ``a_replay_no_skip`` in
``cs_dll_rply_chk``,
``a_retire_occupied``, ``a_locked_told``, ``a_taken_told`` and
``a_hit_keyed`` in ``cs_ort_tbl_lock_chk``). The allocator
checker also asserts that every bank's free count is known
(``a_free_count_known``), which only a four-state simulator can fail. The checkers run in every unit and top-level test, and
``make formal-sim`` runs them, and the whole voq checker, in the simulator
against random stimulus on seeds 1, 2 and 3:

====================  ==========================================================
testbench             stimulus
====================  ==========================================================
``tb_credit_link``    200,000 cycles of links going up and down, a partner with
                      a random buffer per class (an eighth infinite) returning
                      credit as TLPs arrive, takes, sends and rollbacks
``tb_sbuf_alloc``     100,000 cycles of twelve writers at 32 cells per bank,
                      demand in phases that empty and refill the pool, random
                      exclusions and read conflicts, frees of held cells
``tb_xbar_arb``       100,000 cycles of eleven egresses asking one source until
                      accepted, half of them crowding on one hot source,
                      random bindings and holds
``tb_voq_order``      50,000 cycles of whole unicast TLPs to random targets
                      and classes with random RO, IDO and requester IDs,
                      requests of offered queues and commits in issue order
                      on the lane of the target's egress
``tb_cont_synth``     100,000 cycles of ``cs_cont`` with eight slots: slots
                      contained, drained and released at random, tracker
                      walks while the walk is enabled, drained and damaged
                      requests, write-offs on both upstream ports and a
                      random injection ready
``tb_dll_window``     60,000 cycles of ``cs_dll_tx`` and ``cs_dll_rply``
                      (x16, 32 KiB buffer) with one-beat reads back to back
                      and a partner that acknowledges in bursts every 4,000
                      cycles, one NAK in eight
====================  ==========================================================

``tb_dll_window`` passes on seeds 1 to 3 with at most 2,047 TLPs
unacknowledged. It failed ``a_window_limit`` after about 2,460 cycles while
the transmitter did not count the TLP numbered as it left the input stage in
the cycle that a new one was taken, which let two one-beat TLPs in at 2,046
unacknowledged. The ``dll_window`` proof no longer finds that case. A split
port now keeps its last link's range in registers of its own, so a free of
that range no longer moves ACKD_SEQ, and the harness lets a split port be
resumed. With split ports in, the k-induction of depth 3 and of depth 1 gave
no answer within 10 to 20 minutes with each of the three solvers, and a
property directed run none within 25 minutes, so the proof is bounded at 16
cycles (102 s). A cover run reaches a DL-down during a resumed split port's
own read of that range at cycle 8. The same proof bounded at 24 cycles passed
once in about 19 minutes, outside ``make formal``. doc/known_issues.rst lists
the missing induction.

Mutant equivalence
~~~~~~~~~~~~~~~~~~

``formal/mutants/equiv.py ROW`` applies a row of ``dv/mutants/mutants.tsv``
to a copy of its file, instantiates the original and the mutant side by side
on shared inputs, holds the reset in the first cycle and proves every output
equal in every later cycle with ``abc pdr``. Holding the reset stands in for
the reset sequence, because from an unreset state the two copies differ by
construction. A read past the end of a vector is left free in every cycle
(``setundef -anyseq``), so a proof holds whatever synthesis makes of it.
The miter of ``cs_xbar`` did not reach the proof within ten minutes, because
its descriptor paths are wide. For such a module the script pairs the outputs
and registers of both copies by name, proves each pair with ``equiv_simple``
and the rest by induction with ``equiv_induct``, and fails on any pair left
unproven. Temporaries of a loop's last pass are removed first, because no
output reads them. A register whose mutant differs only while its valid bit
is low reaches the outputs of its own module, so for row 28 (the reset value
of ``tx_done_slot`` in ``cs_egr_cfg``) the whole ``cs_egr`` is paired. The
register and the wires that copy it are left unpaired, the induction runs
over two cycles, and undriven values and reads past the end of a vector are
zero in both copies, because free values would differ between the copies at
the arbiter's class index. The same script with the slot read from the other
queue entry (a mutant that is not equivalent) left header pairs unproven and
ran into the ten-minute time-out. A mutant that changes one register of a unit too wide for
the miter, and is equivalent only under the unit's interface contracts, is
proved by a harness in ``formal/mutants/`` (the shadow method). The harness
keeps the mutant's value of the register beside the original's in the whole
unit, assumes the contracts of the unit's inputs, and proves with ``abc pdr``
that the two agree in every cycle that reads the register, so the mutant's
other registers and outputs equal the original's. Row 53 is proved this way
on ``cs_fover``, under the read stream contract of the data link layers
(``formal/mutants/fover_keep_shadow.sv``), in about 90 s. Without its
whole-TLP assumption the proof fails. ``make formal`` proves the rows in ``MUTANTS_EQUIV`` of
the Makefile (rows 25, 28, 30, 53, 113, 119, 121 and 124). Both methods report a mutant that is not equivalent: row 32
fails the miter in three cycles, and row 24 leaves four pairs unproven.

A row of ``rtl/cs_switch.v`` that changes the constant tied to one input of
a unit instance is proved by ``formal/mutants/tieoff.py ROW`` instead.
Yosys reads the unit at the parameters of every instance that the row
reaches, in the full and the four-slot build, propagates constants
(``opt -full``), removes unused logic and asserts that no cell reads the
input. A unit whose input passes into a submodule is flattened first, and
unflattened a submodule that takes the input counts as a reader. Nothing
that no cell reads can change an output, so the mutant equals the original
switch. Rows 119, 121 and 124 are proved this way. The check finds the
reader where there is one: the management port's egress reads
``cfg_egr_ready``, a slot's ingress reads ``cred_ing_lim_valid`` and an
upstream port's data link layer reads ``fo_dll_resume``.
``formal/run.py`` writes each proof's result to
``build/formal/results.txt``, where ``make mutants`` reads it.

A module with submodules is flattened for the structural method, with its
memories as registers. A read past the end of a vector gives zero in both
copies there, because two free values would differ between the copies by
construction. Row 113 is proved this way on ``cs_voq`` at ``NUM_SLOTS=1`` and
``ENTRIES=8``. Its mutant changes the default of ``bc_back_stamp``, which
reaches only ``back_rec_p1`` of ``cs_voq_bcast``, and that register is read
only in the cycle after a posted rollback of its target (``back_p1``), whose
stamp is always taken from its entry. The script adds to both copies a wire
that holds ``back_rec_p1`` where ``back_p1`` is set and zero elsewhere, pairs
the register only through that wire, and leaves unpaired the combinational
wires that carry the stamp to it. Every other register and every output is
paired and proved.

Mutants
-------

Every row of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one line
of the RTL with one operator changed, and the test that must fail with it.
``scripts/mutants.py run`` copies the tree below ``build/mutants/``, applies
the row to the copy, never to the product, and runs the row's test there
with ``pytest -x``, coverage off and ``CS_LONG=1``, so a row may name a test
of the long regression. The test column names the test that kills the row,
one pytest node wherever it is known.

A row is killed only when a cocotb test fails: an assertion of the test, a
scoreboard, a bound checker or the testbench's cycle watchdog. The runner
reads this from the cocotb summary of the run. A mutant that does not build,
whose line is gone, whose test does not run or is skipped, or that runs past
the time-out (``MUTANTS_TIMEOUT``, 600 s) fails the run and never counts as
a kill. A row listed in ``MUTANTS_EQUIV`` is not run. It counts as proved
when ``build/formal/results.txt`` of the last ``make formal`` holds a PASS
for it and is newer than the table and the RTL, and it fails the run
otherwise. A surviving row with a waiver counts as waived. The run fails on
any survivor, unproved row, mutant that does not build or test that does not
run, and when more than two rows are waived. It prints one line per row as
the row ends, then one line of counts::

    mutants: ROWS rows, K killed, P proved, W waived, S survived, U unproved, B no build, R no run, T s on J jobs with the team simulator

and writes the rows, sorted, and the counts to ``build/mutants.txt``. The
output of each row's test is kept in ``build/mutants/<id>.log``.

============  ================================================================
column        content
============  ================================================================
``id``        row number, never reused
``unit``      unit of ``rtl/units.txt``; ``switch`` is ``rtl/cs_switch.v``
``file``,     the mutated line, which must still read ``old``
``line``
``kind``      ``control`` (conditions, valids, readies, state) or ``data``
``operator``  the fault, from the list below
``old``,      the line before and after
``new``
``test``      the unit or top-level test that kills the row (pytest node or
              folder)
``waiver``    the reason a row may survive: a proof of equivalence or a
              written waiver
``draw``      the seed its line was drawn with (rows 1 to 33 were drawn
              before the column existed); ``added`` for a row that was
              not drawn
============  ================================================================

The operators are ``==`` to ``!=`` and back, ``&&`` to ``||`` and back,
``1'b1`` to ``1'b0`` and back, binary ``+`` to ``-`` and back, a dropped
``!``, bitwise ``&`` to ``|`` and back, ``<`` to ``<=`` and ``>`` to ``>=``.
Row 145 was added by hand with the operator ``index``, a changed bit
index, which the draw does not make.

``make mutants-draw`` tops up every unit to its share of rows in
``SHARES`` of ``scripts/mutants.py``, at least six a unit and more where a
fault costs a drawer: failover transfer, walk and write-off, containment and
the synthesizer, tracker lock, match and retire, the data link layer's
sequence numbers, ACK/NAK, replay and timers, credit checks, queue ordering
and rollback, egress nullification and resend, and SECDED. Half of a unit's
rows are control lines. Two thirds of the new rows of a unit come from lines
that match its ``FOCUS`` pattern. Lines are drawn with ``shuf`` from a random
source made by chaining SHA-256 over the seed text, which is
``<pool>-<unit>-<rows already drawn>`` and stands in the ``draw`` column, and
the operator is chosen with a seeded generator of the same round. No two
rows share a line. Since the second draw, reset branches, loop bounds,
system tasks, the RAMs' error injection and replication counts are left
out, because their faults either hold the design in reset, vanish in the
first cycles, or change nothing. ``mutants.py prune`` removes a row whose
line has changed, and the next draw replaces it. A row leaves the table only
that way or when it does not build.

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` runs the 29 rows of the first draw (rows 1 to 33 less the
four pruned) and row 145 (``MUTANTS_CI`` of the Makefile), and CI runs it
after ``make formal``. ``make mutants-all`` runs the whole table outside CI. Both run each
row's test in the team simulator (``CS_SIM=team``, which the
cocotb runner in ``dv/common/runner.py`` hands to the hook in tools/), one
row per core (``MUTANTS_JOBS``, by default every core), the top-level rows
first because they take longest. The team simulator compiles and runs a unit
testbench in a few seconds and the four-slot switch's ``main_path`` in under
a minute, where Verilator took about two minutes for a unit row on one core
and over ten for a top-level row, most of it building. ``MUTANTS_SIM=verilator``
runs the same table on Verilator, and ``mutants.py run --rows "ID ..."`` runs
single rows.

Run time
~~~~~~~~

``make mutants-all MUTANTS_JOBS=4`` on commit ``fa97cd4``, after a ``make
formal`` on the same tree and on eight cores beside layout and synthesis
runs, took 353 s and printed ``mutants: 128 rows, 118 killed, 8 proved, 2
waived, 0 survived, 0 unproved, 0 no build, 0 no run``. A row of the periphery or the common cells takes 3 to 9
seconds, a top-level row 20 to 110 seconds, and a row of a data link layer
build up to four minutes, because one case runs every test of that build.

Simulators
~~~~~~~~~~

The rows of the configuration space, APB bridge, error logging, hot-plug
control and common cells were run on both simulators with the same tests
(``mutants.py run --simulator team`` and ``--simulator verilator``, two rows
at a time). Each was killed on both by the test its row names. The team
simulator starts every register from a random two-state value, as Verilator
does, but keeps X where the design makes one. Row 20 is therefore killed on
the team simulator only: its extra loop pass reads past the end of the
registered frees, and the X that this makes fails ``a_free_conserved`` of
the shared buffer's checker in the first cycles, where Verilator reads a
two-state value and the row survives. Row 120 was run on both simulators
with ``config_aer_messages`` (880 s on Verilator, most of it building).
Rows 122 and 123 were run on Verilator only before the runner read cocotb's
summary, where their test failed but the run did not show why, so they are
confirmed killed on the team simulator only.

Results
~~~~~~~

Rows 1 to 33 were drawn first and rows 34 to 130 in the second draw. Rows
whose lines were rewritten left the table when they were pruned (23, 27 and
29 with the queue and egress rewrites, 61, 93, 95 and 96 with the failover
and credit changes, 82, 97, 99, 101 and 104 with the receive path change),
and rows 125 to 130 were drawn in place of the last five. Each dropped row
came back with its original fault as an extra row, on the line that does
its job now: 132 (was 27), 133 (29), 134 (61),
135 (82), 136 (93), 137 (95), 138 (96), 139 (97), 140 (99), 141 (101) and
142 (104). Row 23 did not come back, because the loop whose bound it changed
was replaced by a direct write through the queue index and no loop does its
job any more, so id 131 is unused. Rows 10, 44 and 62 left the table
with the repairs of the slot error messages and of the tracker's key check.
Row 62 came back as 143 on the error message decode of the ingress's route,
and row 44 as 144 on the initial value of the key check's direct compare.
Row 10 did not come back, because the forwarding queue whose count it
changed was removed. Row 145 was not drawn: it reads bit 1 of the levels
that differ in place of bit 0 where the configuration unit chooses the INTx
wire of its next message, a fault that passed every test in CI. Its
mutant answers an Assert_INTA with an endless stream of Deassert_INTD.
``intx_and_pme`` of ``test_cfg`` now asserts and deasserts each upstream
wire alone and kills it in 4 s, and ``intx_aggregation``, now in CI, fails
on it at the ports of ``cs_switch`` when the traffic does not drain (run
once on a copy of the tree, outside the mutant runner). No fault was rewritten and no row was
redrawn to lose a survivor.

The table now ends as follows, with ``make mutants-all MUTANTS_JOBS=3``
after ``make formal`` on the tree of commit ``42c225a``, whose RTL, tests and
table are the current ones, on eight cores shared with layout runs,
which took 887 s and printed ``mutants: 129 rows, 119 killed, 8 proved, 2
waived, 0 survived, 0 unproved, 0 no build, 0 no run``:

========  ====  ======  ======  ======
unit      rows  killed  proved  waived
========  ====  ======  ======  ======
common       6       6       0       0
ort         10      10       0       0
cont         9       9       0       0
fover       10       9       1       0
cfg          6       6       0       0
apb          6       6       0       0
err          5       5       0       0
hp           6       6       0       0
ing          9       9       0       0
egr         10       8       1       1
credit       8       7       1       0
dll         16      15       0       1
sbuf         7       7       0       0
voq          9       8       1       0
xbar         6       5       1       0
switch       6       3       3       0
all        129     119       8       2
========  ====  ======  ======  ======

Every killed row names the test that killed it. Tests and checker
assertions were added for the survivors of the second draw: rows 45
(``mark_meets_stale_last_part``, which showed the old waiver's claim of
equivalence wrong), 90, 106, 115, 125 (``a_turns``), 127 and 140
(``a_fo_rd_held`` and every ACK of ``ack_latency_by_mps``), 132 and the
periphery rows 70, 72 and 80. Rows 25, 28, 30, 53, 113, 119, 121 and 124
are proved in ``make formal`` (Equivalence of mutants, above). Two rows are
waived, the most that the table allows: row 86, which no test kills and no
proof covers, and row 100, whose test never returns to the testbench in the
team simulator. Their reasons are in the table and in doc/known_issues.rst.

Unit tests on netlists
----------------------

``make gate GATE_UNITS="<runs>"`` runs unit tests on synthesized netlists in
the team simulator, with the PDK's cell models and the RAM macro models of
``dv/macros`` (tools/README.rst describes the run). Every netlist is
synthesized with the parameters of its test, and its RAM wrappers are built
with the macros. A test runs on a netlist when it drives and reads only the
ports of its unit, or of the testbench wrapper around its units (the
periphery wrapper of ``dv/unit/cfg`` and the three-port wrapper of
``dv/unit/ing``). ``dv/gate/units.txt`` and ``dv/gate/benches.txt`` list the
runs, their parameters and the tests left out. Where the unit's pytest file
starts a simulator for every test, the netlist run does the same.

The netlists start from a random two-state value, as the tests do in
Verilator. Several testbenches read data outputs that have no reset as
integers while their valid is low (``cont_ing_inj_hdr`` of the containment
engine, for example), which stops the test at an unknown value when the
netlist starts from X. Leaving reset with known control outputs from X is
checked by the reset runs of the routed netlists.

Results
~~~~~~~

The runs below were made on the RTL of commit ``b09a8c2`` by ``make gate
GATE_UNITS=<run>``. Each run was limited to 1,800 s (``GATE_LIMIT=1800``),
except ``egr_s4_p6``, ``fover``, ``ing_ds`` and ``cfg``, which had the
default limit of 7,200 s. The machine was shared with far more
jobs than it has cores, and each simulator got about a fifth of a core, so
the times are long and several runs were stopped before their last test.
The time is the wall time of the simulator, elaboration included, summed
over the tests where each test has its own simulator. No test failed on a
netlist.

=============  ==================================  =====  ======  ======  =======  ======  ==========================================
run            netlist parameters                  tests  passed  failed  left     time    result
                                                                          out      (s)
=============  ==================================  =====  ======  ======  =======  ======  ==========================================
xbar           defaults                                5       5       0        0     533  pass
secded         ``cs_secded64_dec``                     1       1       0        0      16  pass
ram_sp         ``cs_ram_sp`` 512 x 576                 1       1       0        1      20  pass
ram_sp_shape   ``cs_ram_sp`` 32 x 576                  1       1       0        1      15  pass
ram_1r1w       ``cs_ram_1r1w`` 256 x 200               1       1       0        0      16  pass
ram_1r1w_sh    ``cs_ram_1r1w`` 256 x 360               1       1       0        0      15  pass
cont           defaults                               16      16       0        0     303  pass
cont_periph    periphery with ``cs_cont``              3       3       0        0     184  pass
credit         ``NUM_SLOTS=2``                         3       3       0        4     630  pass
fover          defaults                               33      33       0        0   4,709  pass
egr_s4_p6      ``NUM_SLOTS=4``, ``PORT=6``            30      30       0        1     115  pass
egr_s8_p2      ``NUM_SLOTS=8``, ``PORT=2``            30       3       0        1   1,800  stopped in the 4th test
                                                                                           (``test_cut_through_underrun``)
voq            ``NUM_SLOTS=8``, ``ENTRIES=32``,       17       3       0        3   1,800  stopped in the 4th test (``rollback``)
               ``NUM_FREE=2``
dll_x8         ``W=16``, ``IS_UP=0``                  30       2       0       10     566  stopped by hand in the 3rd test
                                                                                           (``mac_throttled_random``)
dll_x16        ``W=32``, ``IS_UP=1``                  34       1       0        6   1,801  stopped in the 2nd test
                                                                                           (``ingress_backpressure``)
ort            defaults                               18       0       0        4          not run (time)
ing_ds         three ports, ``PORT=2`` driven         18      18       0        0   1,745  pass
ing_up         three ports, ``PORT=0`` driven         18      17       0        0   1,801  stopped in the 18th test
                                                                                           (``test_pause_every_beat``)
ing_mgmt       three ports, ``PORT=10`` driven        18      18       0        0     841  pass
cfg            periphery, 8 slots                      7       2       0        0   5,498  stopped by hand in the 3rd test
                                                                                           (``hot_reset_from_host``)
apb            periphery, 8 slots                      3       3       0        4   1,068  pass
err            periphery, 8 slots                      7       5       0        0   1,800  stopped in the 6th test
                                                                                           (``buffer_totals_wrap``)
hp             periphery, 8 slots                      5       5       0        0     540  pass
=============  ==================================  =====  ======  ======  =======  ======  ==========================================

Tests counts the tests of the run's table entry, and passed those that
finished before the run ended. The upstream egress (``PORT=0``) and the
shared buffer have no run, because every one of their tests reads internal
registers (below). The tracker's run was not started: its netlist (846,646
cells with the macros) took 610 s to synthesize, and the other runs used the
time. The result of ``ing_ds`` was read from its ``results.xml``, because
its run of the script was stopped after the simulator had started. The
periphery netlists are those of ``cs_apb``, ``cs_cfg``, ``cs_err`` and
``cs_hp`` at the wrapper's parameters (``CMD_CYCLES=16`` and
``PERST_CYCLES=32`` for ``cs_hp``).

Top-level tests on the four-slot netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate GATE_TOP="top_tests.main_path top_failover.failover_acceptance_seed1"
SYNTH_THREADS=1`` synthesizes the four-slot build (``rtl/cs_switch_slots4.f``)
with the RAM macros, each unit built once as in ``make synth``, and then runs
the two tests on its netlist. The synthesis was stopped by hand after 76
minutes of wall time in its ``synthesize`` step, with 13.5 minutes of CPU
time and a peak of 2.2 GB, so neither test ran. The full eight-slot
synthesis takes 1,421 s of CPU time and 5.9 GB (doc/synthesis.rst). The
largest netlist that ran here (the three ingress ports, 137,052 cells)
took 1.4 GB in the simulator, so the four-slot netlist is expected to
need far more than the 8 GB that this session could use.

Tests left out
~~~~~~~~~~~~~~

==========  ================================================  ==================================================
unit        tests                                             reason
==========  ================================================  ==================================================
credit      ``test_pool_handover``,                           read the loan flag of a port
            ``test_loan_returned_with_cells``,                (``g_port[*].u_local.local_lent_q``, and
            ``test_loan_kept_for_late_receive``,              ``credit_lent_total_q``)
            ``test_loan_ends_under_injected_completions``
egr         ``test_link_down_commit``                         reads ``u_ord.head_sent`` and ``u_ord.trig_link``
egr (up)    every test                                        the scoreboard reads ``fo_mode_q`` in every cycle
                                                              of an upstream port, so the ``PORT=0`` variant
                                                              has no run
voq         ``secded_injection``                              injects through ``sim_inj_*`` of the behavioral
                                                              RAM, which the macro models lack
voq         ``broadcast_burst``,                              read ``fresh_q`` and ``flist_cnt_q``
            ``broadcast_burst_eight``
dll         ``replay_ram_single_error``,                      inject through ``sim_inj_*`` of the behavioral
            ``replay_ram_double_error``,                      RAMs (the header case also reads pointers of
            ``replay_ram_header_double_error``,               ``u_rply``)
            ``replay_table_single_error``,
            ``replay_table_double_error``,
            ``failover_read_table_double_error``
dll, x8     ``failover_read_back``,                           upstream tests, which the pytest file runs on the
            ``failover_resume_keeps_held``,                   x16 build only
            ``nak_during_held_read``,
            ``failover_split_held``,
            ``failover_split_resume``,
            ``failover_split_dies_in_own_read``,
            ``failover_split_dies_after_own_read``,
            ``nak_during_split_read``
ort         ``random_seed_1``, ``random_seed_2``              read ``u_up.g_quar.u_quar.quar_q`` for their
                                                              closing line
ort         ``row_check_slot_walk``,                          inject through ``sim_inj_*`` of the behavioral
            ``row_check_failover_walk``                       RAMs
sbuf        every test                                        the checker samples the allocator's home banks
                                                              (``u_alloc.home_q``) in every cycle, and
                                                              ``secded_injection`` injects through ``sim_inj_*``
apb         ``vsec_access``,                                  read registers of ``u_cfg`` and ``u_apb``
            ``config_and_apb_same_register``,
            ``one_bit_outputs_after_reset``,
            ``short_presetn_during_access``
common      ``ram_write_read_inject``                         injects through ``sim_inj_*``
common      ``test_clk_gate``                                 no unit instantiates the clock gate wrapper, and
                                                              no netlist of it was made
cfg         ``test_cfg_slots4``                               the four-slot variant of the long regression
==========  ================================================  ==================================================

The ingress testbench reads internal pointers of the unit only to report
traffic that did not drain, after a test has failed, so its tests run.

Design review coverage
----------------------

=====  =====================================================================
case   covering test
=====  =====================================================================
DR-1   ``one_posted_credit``, ``one_posted_credit_at_slot``, and the credit
       checks of every test
DR-2   ``credit_allowance`` (8-byte writes) and
       ``credit_allowance_completions`` (8-byte completions)
DR-3   ``cut_through_errors`` (random, not aimed at the last part of a split
       completion)
DR-4   ``main_path`` and ``mixed_dma`` (split completions at line rate);
       model: ``failover_split_completion_lock``
DR-5   ``failover_under_dma``, ``failover_write_progress``,
       ``failover_completion_races_abort``; model and top level:
       ``failover_completion_races_write_off``
DR-6   ``cut_through_errors`` (underruns from receive gaps, random flows),
       ``cut_through_bad_tlp``
DR-7   ``containment_on_link_loss`` (queued and later requests)
DR-8   ``failover_kill_return_kill`` (long); model:
       ``failover_survivor_dies_during_transfer``
DR-9   ``broadcast_under_posted``; model: broadcast routing test
DR-10  ``upstream_busy`` and ``mixed_dma`` (link-rate bursts on receive)
DR-11  ``redirected_peer_reads``; ``acs_redirect`` with both redirects;
       model: redirected peer read test
DR-12  ``idle_latency``, ``cut_through_errors`` and ``cut_through_widths``
       (reads UNDERRUN_CNT)
DR-13  ``upstream_busy``
DR-14  not a test: the synthesis timing report
DR-15  ``failover_survivor_without_credits`` (no credits),
       ``failover_survivor_replay_full``, ``failover_survivor_nak_replay``;
       model and top level: ``failover_survivor_zero_credits``
DR-16  planned: replay buffer occupancy at line rate with 1 us ACK latency
DR-17  ``apb_reset_alone``, ``core_reset_mid_traffic`` and
       ``reset_under_traffic`` (APB access in and after each reset)
DR-18  ``type1_conversion``; model: Type 1 conversion test
DR-19  accepted: the checkers allow a second completion at the host after a
       failover
R-1    model and top level: ``failover_late_completion_tag_reuse``
R-2    ``slot_reinsert``; model: test of TLPs held for a failed slot
R-3    ``upstream_busy`` (allocator under load)
R-4    model and top level: ``failover_held_completion_deadlock``
R-5    model and top level: ``failover_survivor_dies_during_transfer``;
       ``failover_second_down_during_transfer``,
       ``failover_second_down_survivor_returns``
R-6    planned: descriptor bit flips through the RAM error injection
=====  =====================================================================

Decisions where the specification is silent
-------------------------------------------

The following rules were chosen in the spirit of the PCI Express Base
Specification and are what the model checks.

- A non-posted request that violates ACS Source Validation or Translation
  Blocking gets a Completer Abort completion, and a posted one is dropped.
- A posted request with RO set may pass an older posted request of its flow.
- For a completion with IDO set, the ID compared with the older posted
  requests is its Completer ID.
- A memory request from a slot whose Bus Master Enable is clear, or whose
  address lies in its own slot's window or in the upstream bridge's window
  without a slot claiming it, gets Unsupported Request.
- A configuration request to a contained slot, or to a slot whose link is
  down, gets Unsupported Request whatever the slot's chosen status. Other
  requests to a contained slot get the chosen status.
- The poisoned TLP that triggers containment of its slot may be forwarded or
  dropped.
- An error message from a slot (ERR_COR, ERR_NONFATAL or ERR_FATAL) must be
  forwarded upstream when SERR# Enable is set in the Bridge Control of the
  upstream bridge and of the bridge whose bus range holds its requester bus,
  and must be dropped otherwise. A forwarded message keeps its place among
  the posted requests of its slot to the host, so a later posted request of
  the slot may not pass it.
- A quarantined key is released after 20,000 cycles (50 us, the short end of
  the default completion timeout range) when not every copy was answered.
- The 512-cycle failover bound is enforced only when, at DL-down, the
  survivor had a credit for the first replayed TLP, room for it in its replay
  buffer, and no NAK in the last 1,000 cycles. The room is 32 KiB less the
  TLPs not yet acknowledged on the survivor, each counted with its sequence
  number and LCRC, and less 2 KiB for TLPs already committed but not yet on
  the link, which the trace does not show. Otherwise the latency is reported.
- When a requester's request is reflected back down by the host (a peer
  request redirected by ACS), the reflected copy is the same transaction and
  owes no second completion.
- INTx messages of a slot are mapped by the Device Number of its downstream
  bridge as the PCI Express Base Specification does for a bridge, and the
  upstream bridge sends a message only when the merged state of a wire
  changes.
- A hot reset received from the host returns every bridge's registers to
  their reset values except the sticky AER registers (status, masks,
  severity, ECRC Check Enable and header log), and keeps the vendor-specific
  capability. Every TLP owed at that moment may leave or be lost, and every
  outstanding request may complete or not. The tracker tables are forgotten.

Not done
--------

- The results of the top-level tests against the four-slot switch, and the
  design failures they find, belong with the known issues.
- The rows marked planned above have no test yet.
- The model does not check completion data of reads against host memory at the
  time of the read; endpoints compare read data themselves.
- AtomicOps reach only the host, through the test's own completer; peer
  AtomicOps to an endpoint are not driven, because cocotbext-pcie's endpoints
  do not complete them.
- Directed failover, quiesce, hot-plug slot control and AER header logs are
  not modelled. The link error model runs online only, since the trace does
  not carry Bad DLLPs and ``rx_err`` cycles.
- The ordering proof of ``cs_voq`` is bounded at eight cycles and leaves out
  broadcasts, drops, commits and rollbacks. The voq testbench in the
  simulator leaves out cut-through closes, broadcasts, drops and rollbacks.
- The tracker proof covers one table (``cs_ort_tbl``) at 32 entries with the
  decision stage as its environment. ``cs_ort`` itself takes its table sizes
  (1,024 and 128 entries) from the shared include file and was not proved;
  its pending queues, waits and shared compare port are checked only by the
  tracker checker and the unit tests.
- That an unacknowledged TLP is never freed has no proof of its own. The
  replay proof shows only that no unacknowledged TLP is skipped, for the
  first fourteen cycles.
- The failover transfer and egress order proofs are bounded, and their
  checkers run only on Verilator: they have no testbench in the team
  simulator.
- The mutant of row 25 is proved equivalent with one slot only. The mutant
  of row 20 is not equivalent in a four-state simulator: its extra loop pass
  reads past the end of the registered frees as X and every bank's free
  count becomes unknown, which ``a_free_count_known`` reports in the
  simulator run of ``tb_sbuf_alloc``. The mutant runner uses the Verilator
  unit test, where the two states hide the X, so the row stays waived.
