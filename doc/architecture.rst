Cistern-PSW microarchitecture
=============================

A TLP crosses the switch in five steps. The data link layer of the receiving
port checks its sequence number and LCRC and hands it to the ingress. The
ingress parses and checks the header, decides the route, writes the payload
into the shared buffer and the header into a descriptor of its own descriptor
store, and links the descriptor into a virtual output queue (VOQ) for its
target and class. The egress of the target port arbitrates among the VOQ heads
that name it, checks the link partner's credits, reads the descriptor and the
payload cells, and hands the TLP to its data link layer. That layer assigns the
sequence number, appends the LCRC, keeps a copy in its replay buffer and packs
the TLP onto the MAC stream.

Units
-----

==========================  ===========  =========================================
unit                        instances    job
==========================  ===========  =========================================
cs_dll                      per port     receive FIFO and extractor, LCRC and
                                         sequence checks, ACK/NAK, DLLPs, flow
                                         control DLLPs, transmit packer, replay
                                         buffer, DL state machine
cs_ing                      per port     parse, checks, route decode, ACS, Type 1
                                         to Type 0 conversion, tracker lookup,
                                         cell writes, descriptor link
cs_sbuf                     one          32 banks of cells with SECDED, write
                                         allocator, read arbiter, reservations
cs_voq                      per ingress  descriptor store, VOQ lists, ordering,
                                         broadcast queue, commit and rollback
cs_xbar                     one          candidates, request and accept,
                                         descriptor crossbar, bindings
cs_egr                      per port     arbiter, credit gate, TLP assembly,
                                         cut-through, nullify and resend, drain
cs_credit                   one          partner credits, local credits and
                                         lending
cs_ort                      one          upstream and slot request tables, stale
                                         completion filter
cs_fover                    one          path bindings, directed moves, holds
cs_cont                     one          containment state, completion synthesizer
cs_cfg, cs_err, cs_hp,      one each     configuration space, error logging,
cs_apb                                   hot-plug slot control, APB bridge
==========================  ===========  =========================================

Ports are numbered UP0 = 0, UP1 = 1, DS0 to DS7 = 2 to 9 and MGMT = 10 (6 in
the four-slot build). MGMT has an ingress, a descriptor store and an egress
but no data link layer and no cell writer or reader. Its egress hands
configuration requests and messages to cs_cfg, and its ingress takes the
switch's completions, error messages and interrupt messages.

Descriptors
-----------

Every TLP is held as one descriptor in the store of its ingress (256 entries
on x16, 128 on x8, 32 on MGMT). Payloads of more than one dword sit in 64-byte
cells of the shared buffer, and the descriptor lists them. Payloads of one
dword or less travel inline. The whole entry, 320 bits of fields and 40 bits
of check, is protected by (72,64) SECDED, so a flipped cell pointer or inline
dword is corrected before any field is used. The field positions are those of
``rtl/include/cs_desc.vh``.

=============  ========  ======================================================
field          bits      meaning
=============  ========  ======================================================
HDR            127:0     header dwords 0 to 3, dword 0 in the low bits
HPAR           131:128   even parity of each header dword
DIGEST         163:132   ECRC digest, forwarded unchanged
HASDIG         164       the TLP carries a digest
HDR4           165       four-dword header
INLINE         166       the payload is the inline dword
NCELLS         170:167   cells listed
CELLS          266:171   up to eight 12-bit cell pointers, or the inline dword
                         in the low bits
CLS            268:267   P, NP or Cpl
TGT            272:269   target
DCRED          278:273   data credits
STAMP          290:279   arrival stamp, compared modulo 4096
POISON         291       send with EP set
CT             292       cut-through, the cell list is still growing
DRAINED        293       completion synthesized for a drained request
NOCRED         294       the commit returns no local credits
spare          319:295   zero
=============  ========  ======================================================

The ingress sets NOCRED on the completions it generates itself and on the
injected ones, because it returns their credits itself or they never consumed
any. The ordering queues assign STAMP themselves when the descriptor is
linked.

Queues, commit and rollback
---------------------------

A VOQ is a linked list of descriptors for one ingress, one target and one
class. The targets are UP, DS0 to DS7 and MGMT, and UP is one logical target
for both upstream ports. Each VOQ keeps three pointers: ``head`` (oldest
uncommitted), ``issue`` (next to hand to an egress) and ``tail`` (newest). A
TLP commits when its last dword has entered the egress port's replay buffer.
Only then are its cells and descriptor freed and its local credits returned.

Each egress keeps its issued but uncommitted descriptors in issue order and
commits in that order. A rollback from descriptor X returns X and everything
the egress issued after it, in every VOQ, by setting each affected VOQ's
``issue`` back to its oldest returned descriptor. Every side effect of the
grant (partner credits, a tracker entry) is undone for the returned
descriptors. A nullified resend rolls back from the nullified TLP, failover
and containment from the oldest uncommitted descriptor.

Ordering follows the PCI Express Base Specification within a flow (one
ingress to one target). Posted, non-posted and completion VOQs are separate,
so posted requests pass the other two and completions pass non-posted
requests. A non-posted or completion head leaves only when no older posted
descriptor of its flow is unissued. A completion with RO set is exempt, and so
is a non-posted request or completion with IDO set when every unissued older
posted descriptor of its flow carries one requester ID that differs from its
own. A broadcast from the host is one descriptor with a target mask, held in
a FIFO of eight broadcast records of its ingress and ordered by arrival stamp
against the posted VOQ of each target. Each target reads the FIFO at its own
position. A target offers its oldest unissued broadcast before any younger
posted descriptor, and younger requests and completions of that flow wait
for it, except completions with RO set. The record and its descriptor are
freed once every target has committed it. A ninth pending broadcast stops
the intake of its ingress until the oldest record is freed.

Cut-through
-----------

A TLP received on a port with cut-through enabled is linked once its header is
parsed, before its LCRC is checked. An egress may start it once its first cell
is written, except that an x16 egress fed by an x8 ingress waits until at most
a quarter of the TLP remains to arrive. The ingress publishes the growing cell
list of its one open TLP on its open-TLP bus. If the egress runs out of data
inside the TLP it nullifies it, rolls back and sends it again once complete. A
TLP that turns out bad is nullified and dropped. A nullified TLP uses no
sequence number and never enters the replay buffer. The digest of a
cut-through TLP reaches its descriptor only at the close, so a TLP with a
digest must be read from the store after its close.

Credits and tracking
--------------------

The credit manager keeps each link partner's header and data credits per
class with the modular arithmetic of the specification. The egress takes
credits at the grant and gives them back when a rollback returns the
descriptor or the TLP is nullified. Local credits start from the reservation of
each port and class, come back at commit or at once for a TLP that the ingress
drops, and may be lent from the shared pool within the bound
min(D, ceil((D + 3H)/4)) cells. A loan is repaid from the credits that its
queue frees before any of them are returned to the partner, so advertised
credits are never taken back.

The request tracker holds one upstream table of 1024 entries, at most 512 of
them carried by one path, and 128 entries per slot. An entry is reserved at the
grant, its key is written at commit, and a rollback frees it. Completions are
looked up at the ingress header: a hit locks the entry, the update is written
when the TLP closes good, and the lock is released unchanged if it turns out
bad. Updates in flight are forwarded to the next lookup. A completion with a
status other than Successful Completion matches on the key alone, because it
ends the request. A later part of a redirected peer read that the host returns
on one upstream port ahead of the earlier parts on the other is set aside by
its ingress, or waits at the lookup once four are set aside, for as long as
its read is tracked. Any other miss, or a byte count that
does not match the remaining count, is a stale completion, dropped and logged.
Parts of one request that arrive on both upstream ports keep the order in
which the tracker counted them: a lookup on one upstream ingress waits while a
completion of its key from the other is queued and has not committed at its
egress.

Failover and containment
------------------------

Every source with upstream traffic is bound to one path, all of them to the
active path in active/standby mode and by the affinity table in active/active
mode. When a path goes down, its replay buffer keeps its unacknowledged TLPs
and the port stays in DL_Inactive. The failover engine rolls back the dead
egress, waits until the dead ingress is empty, replays the unacknowledged
posted requests and completions on the survivor in their original order,
re-issues every tracked read for its missing bytes, writes off every tracked
AtomicOp and non-posted write with a Completer Abort, and rebinds the sources.
The protocol models (included at the end of this document) settle the rules
for interrupted transfers and for completions that arrive after a write-off.

Once the replay transfer has ended, the sources of the dead path are bound
to the survivor and their posted and completion queues are released, while
their new non-posted requests wait until the re-issue and write-off have
ended. In directed mode the engine stops before the transfer until the
service processor sends PROCEED. When no path is in DL_Active, upstream
traffic is held.

Containment is chosen per slot from link loss, malformed or poisoned TLPs and
uncorrectable errors. A contained slot's ingress stops at a TLP boundary, its
egress drains every VOQ that targets it at full rate, posted requests and
completions are freed, and every non-posted request gets an Unsupported
Request or Completer Abort completion from the synthesizer, which also walks
the slot's tracker for requests already sent. The link is held disabled until
software releases it, and the release waits until the synthesizer has nothing
left for the slot. Every slot is contained from reset. A slot whose link is not
in DL_Active is drained the same way without being contained.

RAMs
----

===================  ==============================================  ===========
array                size                                            wrapper
===================  ==============================================  ===========
shared buffer        32 banks of 128 x 576 bits                      single port
replay buffers       W banks of 128 x 72 bits, 16 KiB (x8) and       1R1W
                     32 KiB (x16) of TLP dwords with SECDED
replay start tables  2048 x 16 bits per port                         1R1W
receive FIFOs        8 KiB (x8) and 16 KiB (x16), one column RAM     1R1W
                     of 134-bit rows per segment
descriptor stores    256, 128 and 32 entries of 360 bits             1R1W
free records         256, 128 and 32 entries of 144 bits             1R1W
tracker rows         two upstream regions of 512 x 144 bits and      1R1W
                     128 x 144 bits per slot, the request header
                     as two SECDED words
===================  ==============================================  ===========

The tracker keeps the keys, remaining counts and locks of its 1024 upstream
and 128-per-slot entries in flops, and only the request header in RAM, as
two SECDED words. The walks work out the kind from the corrected header and
take the requester ID, tag and remaining count from the flops, so a row that
cannot be corrected is still answered (with a Completer Abort).

For layout the wrappers are built with ``CS_RAM_MACRO`` defined. A single-port
array is then tiled from the PDK's one-port macros of 64 or 256 rows by 256
bits, and a 1R1W array from its register-file macros of 128 rows by 64 bits,
with the read row selected one cycle after the access. The simulation models
of these macros are in dv/macros.

Latency budget
--------------

A 64-byte posted write over an idle path was budgeted at 22 cycles in
cut-through and about 26 in store-and-forward, against the 40-cycle
requirement. The units take the following cycles for it.

==============================================  ======  ======
step                                            budget  unit
==============================================  ======  ======
receive, ``rx_*`` to ``dll_ing_*``              3       6
ingress, first beat to link, cut-through        7       4
ingress, first beat to link, store-and-forward  none    6 or 5
egress, eligible head to ``egr_dll_*``          9       11
transmit, ``egr_dll_*`` to ``tx_*``             3       4
==============================================  ======  ======

The store-and-forward ingress takes 6 cycles on a slot and 5 on an upstream
port. The ingress budget was 3 cycles for parse and route, 2 for the cell
write and 2 for the link. The egress budget was 2 for arbitration, 2 for the
descriptor read, 3 for the cell read and 2 for assembly. The cell read takes
``CS_SB_RD_LAT`` = 4 cycles.

.. include:: unit_interfaces.rst
   :start-line: 3

.. include:: protocol_models.rst
