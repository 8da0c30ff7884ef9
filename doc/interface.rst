Cistern-PSW interface specification
===================================

Cistern-PSW is a PCI Express 4.0 switch with two x16 upstream ports (UP0,
UP1) on redundant paths to one host and eight x8 downstream slots (DS0 to
DS7). It implements the transaction and data link layers in non-flit mode and
ends at the MAC of every port. The host sees one switch: one upstream virtual
bridge, reachable over either upstream link, and eight downstream virtual
bridges on its internal bus. This document specifies what is seen at the ports
and registers of the top level, ``cs_switch``.

Parameters
----------

==============  ==========  ====================================================
parameter       default     meaning
==============  ==========  ====================================================
NUM_SLOTS       8           downstream slots, 8 for the full build, 4 for layout
SB_CELLS        4096        shared buffer cells of 64 bytes
PERST_CYCLES    40,000,000  ``clk`` cycles from slot power on to the release of
                            PERST#, 100 ms at 400 MHz
==============  ==========  ====================================================

Ports
-----

All ports except the APB group and the slot sideband inputs are synchronous to
``clk``. Each MAC port group below exists once per upstream port (prefix
``up_``, index ``p`` = 0 or 1, W = 32 dwords, S = 8 segments) and once per
slot (prefix ``ds_``, index ``k``, W = 16, S = 4). The signals of port ``p`` of
a group occupy slice ``p`` of the packed vector (for example
``up_rx_data[1024*p +: 1024]``).

Clocks and resets
~~~~~~~~~~~~~~~~~

==========  ====  =========================================================
port        dir   meaning
==========  ====  =========================================================
clk         in    core and MAC interface clock, 400 MHz
rst_n       in    core reset, active low, asserted asynchronously
pclk        in    APB clock, asynchronous to ``clk``
presetn     in    APB reset, active low, asserted asynchronously
==========  ====  =========================================================

Receive stream (MAC to switch)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ====  ======  ==========================================
port                dir   width   meaning
==================  ====  ======  ==========================================
\*_rx_valid         in    1       the beat is valid
\*_rx_data          in    W*32    dwords of the beat
\*_rx_dw_valid      in    W       the dword carries packet data
\*_rx_sop           in    S       a TLP starts at the first dword of segment
\*_rx_dllp          in    S       a DLLP starts at the first dword of segment
\*_rx_eop           in    W       the dword is the last of a TLP
\*_rx_edb           in    W       with ``eop``: the TLP ended with EDB
\*_rx_err           in    1       the PHY detected a receiver error
==================  ====  ======  ==========================================

Transmit stream (switch to MAC)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ====  ======  ==========================================
port                dir   width   meaning
==================  ====  ======  ==========================================
\*_tx_valid         out   1       the beat is valid
\*_tx_ready         in    1       the MAC takes the beat
\*_tx_data          out   W*32    dwords of the beat
\*_tx_dw_valid      out   W       the dword carries packet data
\*_tx_sop           out   S       a TLP starts at the first dword of segment
\*_tx_dllp          out   S       a DLLP starts at the first dword of segment
\*_tx_eop           out   W       the dword is the last of a TLP
\*_tx_edb           out   W       with ``eop``: end the TLP with EDB
==================  ====  ======  ==========================================

Link control
~~~~~~~~~~~~

==================  ====  ===================================================
port                dir   meaning
==================  ====  ===================================================
\*_link_up          in    the physical layer reports the link up (LinkUp)
\*_link_retrain     in    the physical layer is retraining the link
                          (Recovery), with LinkUp still high
\*_link_speed       in    4 bits per port: the speed the link trained to,
                          coded as Current Link Speed (1 is 2.5 GT/s, 4 is
                          16 GT/s), held while ``*_link_up`` is high
\*_link_width       in    6 bits per port: the width the link trained to,
                          coded as Negotiated Link Width (8 is x8, 16 is x16),
                          held while ``*_link_up`` is high
\*_dl_down          out   the data link layer is in DL_Down (DL_Inactive)
\*_retrain_req      out   pulse: retrain the link (REPLAY_NUM rollover,
                          Retrain Link)
\*_link_disable     out   hold the link disabled (Link Disable, containment)
ds_hot_reset        out   propagate a hot reset to the slot (Secondary Bus
                          Reset, or a hot reset received from the host)
up_hot_reset        in    pulse: the MAC received a hot reset from the host
==================  ====  ===================================================

Slot sideband (one bit per slot unless noted)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inputs are asynchronous and pass through synchronizers.

==================  ====  ======  ==========================================
port                dir   width   meaning
==================  ====  ======  ==========================================
ds_present          in    N       a module is present (Presence Detect State)
ds_attn_button      in    N       attention button pressed
ds_mrl_open         in    N       the manually operated retention latch is open
ds_pwr_fault        in    N       the power controller detected a fault
ds_pwr_en           out   N       slot power on
ds_perst_n          out   N       PERST# to the module, active low
ds_attn_ind         out   2N      attention indicator, 01 on, 10 blink, 11 off
ds_pwr_ind          out   2N      power indicator, same encoding
==================  ====  ======  ==========================================

Management
~~~~~~~~~~

APB is synchronous to ``pclk``. ``paddr`` is a byte address, and accesses are
32 bits wide.

==========  ====  ======  ====================================================
port        dir   width   meaning
==========  ====  ======  ====================================================
psel        in    1       APB select
penable     in    1       APB enable
pwrite      in    1       APB write
paddr       in    16      APB byte address
pwdata      in    32      APB write data
pstrb       in    4       APB byte strobes
prdata      out   32      APB read data
pready      out   1       APB ready
pslverr     out   1       APB error
sp_irq      out   1       service-processor interrupt, level, ``clk`` domain
==========  ====  ======  ====================================================

MAC stream contract
-------------------

Dword ``i`` of a beat is carried in bits ``32*i+31:32*i`` of ``*_data``. A
dword holds four stream bytes, the first of them in bits 31:24, so headers
appear exactly as the PCI Express Base Specification draws them. A beat is
divided into segments of four dwords. Every packet starts at the first dword of
a segment, and at most one packet starts in a segment.

A TLP on the stream is one sequence dword, the TLP dwords, and one LCRC dword.
The sequence dword carries ``{4'b0000, seq[11:0]}`` in its first two bytes
(bits 31:16) and zero in the other two. The LCRC is the 32-bit CRC of the
specification (the CRC-32 of IEEE 802.3, reflected, initial value all ones,
final complement) over the two sequence bytes and the TLP bytes, and its dword
carries the CRC's four bytes least significant byte first. A nullified TLP
carries the bitwise complement of that dword and is marked with ``edb`` on its
last dword.

A DLLP on the stream is two dwords. The first holds the four DLLP bytes. The
second holds the 16-bit DLLP CRC, least significant byte first, in its first two
bytes and zero in the other two. The DLLP CRC is the specification's 16-bit CRC
(polynomial 100Bh, reflected as D008h, initial value FFFFh, final complement).

``*_dw_valid`` marks every dword that belongs to a packet. Dwords between
packets carry no data and their ``dw_valid`` is low. ``sop`` and ``dllp`` bits
are only meaningful on valid beats.

Receive
~~~~~~~

The receive stream has no ready, because a link cannot be stalled. A beat may
carry up to S packet starts, so the stream can deliver any mix of TLPs and
DLLPs at link rate. ``rx_valid`` may drop between beats of one TLP. A TLP may
span beats, a DLLP never does. ``rx_err`` reports a framing or symbol error of
the physical layer, which the switch counts as a Receiver Error. A TLP cut
short after a receiver error may end at any dword after its sequence dword.

Transmit
~~~~~~~~

The switch starts at most one TLP per beat. DLLPs take free segments, so one
beat may hold a TLP start, the end of an earlier TLP and several DLLPs. Once a
TLP has started, the switch presents a beat in every cycle in which
``tx_ready`` is high, until the TLP's last dword has been taken. ``tx_ready``
may drop at any time, and the MAC takes a beat only in a cycle in which both
``tx_valid`` and ``tx_ready`` are high.

Because one TLP starts per beat, a port carries at most 400 million TLPs per
second. TLPs shorter than about 80 bytes on an x16 port, or 40 bytes on an x8
port, are therefore limited by the TLP rate and not by the link.

Link errors
~~~~~~~~~~~

Every port runs the ACK/NAK protocol of the PCI Express Base Specification,
Revision 4.0, sections 3.6.2 and 3.6.3, in non-flit mode at 16.0 GT/s, where
one cycle is five symbol times. Times below are measured at the MAC interface.

An ACK for a TLP that arrived in sequence leaves no later than the Ack latency
limit of section 3.6.3.1 after the last dword of that TLP was received. The
limit follows the link width and the Max_Payload_Size field of the port's
Device Control register (the upstream ports use the upstream bridge, each slot
its own downstream bridge):

=====================  ================  ================
Max_Payload_Size       x8 (slots)        x16 (upstream)
=====================  ================  ================
128 bytes              163 symbols       144 symbols
256 bytes              203 symbols       168 symbols
512 bytes              182 symbols       182 symbols
=====================  ================  ================

A port uses the simplified REPLAY_TIMER limit of section 3.6.2.1 at every
width and payload size. The first symbol of a replay caused by the timer
leaves 24,000 to 31,000 symbol times after the last symbol of the oldest
unacknowledged TLP, of the last ACK or NAK that acknowledged a TLP, or of the
first TLP of the previous replay, whichever is latest.

A replay resends the unacknowledged TLPs in order from the oldest, each once,
with their original sequence numbers. The link never carries a sequence
number that skips forward. The duplicates the link may carry are these:

* every TLP resent by a replay that the partner had already received;
* TLPs acknowledged by an ACK or NAK that arrives during a replay. The replay
  goes on through them, as the specification permits, so each is still sent
  at most once by that replay;
* the TLPs resent again when a NAK arrives during a replay that has already
  passed the oldest unacknowledged TLP. That replay ends with the TLP being
  sent and a new one starts from the oldest unacknowledged TLP. A NAK that
  arrives before the replay has reached the oldest unacknowledged TLP lets it
  go on unchanged.

When a replay would roll REPLAY_NUM over from 3 to 0, the port pulses
``*_retrain_req``, presents the beats already in its transmit pipeline (at
most five cycles of them), and starts no further TLP until the retraining has
finished, which the port learns from ``*_link_retrain``: the MAC raises it
within 32 cycles of ``*_retrain_req`` and lowers it when the link is back in
L0. The replay then starts from the oldest unacknowledged TLP. A MAC that
leaves ``*_link_retrain`` low for those 32 cycles is taken to have retrained at
once, and in no case does the port wait more than 4,096 cycles. ``*_link_up``
stays high through retraining. If it falls, the link goes down as usual.

Each of these events is reported once to the port's AER correctable status
and counters:

=========================  ===================================================
event                      counted for
=========================  ===================================================
Receiver Error             every cycle in which ``*_rx_err`` and
                           ``*_link_up`` are high
Bad TLP                    every TLP, received in DL_Init (FC_INIT2) or
                           DL_Active, whose LCRC is wrong, including one
                           ended with ``edb`` whose LCRC is not the
                           complement, and every TLP with a good LCRC whose
                           sequence number is neither NEXT_RCV_SEQ nor one of
                           the 2,048 numbers before it, when it schedules
                           the NAK (while a NAK is scheduled such a TLP is
                           dropped silently, following section 3.6.3.1)
Bad DLLP                   every DLLP with a wrong CRC, received outside
                           DL_Inactive
Replay Timer Timeout       every expiry of the replay timer
REPLAY_NUM Rollover        every replay that rolls REPLAY_NUM over, where
                           REPLAY_NUM counts replays started by the timer or
                           by a NAK and is cleared by every ACK or NAK that
                           acknowledges a TLP
=========================  ===================================================

A nullified TLP (``edb`` and the complemented LCRC) and a duplicate TLP are
not errors. A TLP that the MAC cuts short after a receiver error must end with
``edb`` and a LCRC that is not the complement. It is dropped, NAKed unless a
NAK is already scheduled, and counted as the Receiver Error only.

.. include:: registers.rst

Resets
------

``rst_n`` resets the core and every MAC interface, and ``presetn`` resets the
APB side of the management bridge. Each is asserted asynchronously and
released through a two-stage synchronizer in its own clock domain.

While ``rst_n`` is asserted, every port holds its link in DL_Inactive
(``*_dl_down`` high, ``*_tx_valid`` low), receive beats are ignored, every slot
has ``ds_link_disable`` high and ``ds_perst_n`` low, and an APB access
completes with ``pslverr`` high and ``prdata`` zero. The APB side sees the
release two ``clk`` cycles and four ``pclk`` edges after it, and an access
that starts before then also completes with ``pslverr`` high. The free lists
of the shared buffer are ready when the core leaves reset, and a port whose
``*_link_up`` is high leaves DL_Inactive four cycles after ``rst_n`` is
released, so a receive beat in the first cycle after the release is ignored
and the link comes up only through the normal InitFC exchange. Every slot
starts contained and stays so until software releases it.

At reset the containment policy of every slot is the one drawer firmware
expects. A released slot is contained again by link loss, a malformed or
poisoned TLP, or any other unmasked uncorrectable error of its downstream
bridge (an Uncorrectable Internal Error included). An Unsupported Request,
ACS Violation or Completer Abort that the switch answers to the slot's own
request is logged but leaves the slot live unless software sets TRIG_REQ in
SLOT_CTL.

While ``presetn`` alone is asserted, the core keeps switching. An APB write
whose request had crossed into the core before ``presetn`` was asserted is
applied whole, and one whose request had not crossed is not applied at all.
After ``presetn`` is released, the APB side waits until the acknowledge of the
bridge is low before it starts a request, so the first access after the
release completes with extra wait states but with its normal result.

A hot reset received from the host on either upstream port
(``up_hot_reset``) is a conventional reset of the switch's configuration
state, as the PCI Express Base Specification, Revision 4.0, section 6.6.1,
treats a hot reset received on the upstream port of a switch. Every virtual
bridge returns its Type 1 header, PCI Express Capability, power management,
ACS and AER registers to their reset values, except the bits that the Base
Specification marks sticky (RWS, ROS, RW1CS). In this switch those are the
Target Link Speed of Link Control 2 and every AER register but the capability
header. The captured bus and device number of the upstream bridge return to
zero, and error messages not yet sent are discarded. The vendor-specific
capability (modes, affinity, slot policy, counters) and every register reached
only over APB keep their values. The hot reset is passed on to every slot on
``ds_hot_reset`` for as long as ``up_hot_reset`` is held, one cycle later, and
each slot is contained as on a Secondary Bus Reset. TLPs in flight may be
delivered or lost, on any port and whatever the binding of their source, and
a configuration write in the cycles of the hot reset is applied whole or not
at all. A request that a slot sent upstream before the hot reset and whose
completion is dropped as unroutable stays tracked until its requester uses the
same tag again, and the new request is then tracked and answered in its
place. The hot reset of one upstream port leaves the other upstream port's
link, flow control and sequence numbers as they are. The host must number the buses again before it
reaches a downstream bridge or a slot.

A link that goes down resets that port's receive sequencing and data link
state. An upstream port keeps its replay buffer and the TLPs its ingress has
already buffered until the failover engine has transferred them. A slot port
purges its replay buffer and receive FIFO before its link may leave
DL_Inactive, so no old TLP reaches a newly inserted module.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - figure
     - requirement
   * - 64-byte posted write, idle path, first beat at the receive MAC
       interface to first beat at the transmit MAC interface
     - at most 40 cycles, cut-through and store-and-forward
   * - upstream egress busy (a beat taken in a MAC-ready cycle) while offered
       more than it can carry, MAC throttled to the Gen4 x16 link rate
     - at least 97% of MAC-ready cycles
   * - first replayed TLP after DL-down of an upstream path
     - within 512 cycles
   * - throughput of the other slots while one is contained
     - at least 95% of their own

The 512-cycle failover bound holds when the survivor's replay buffer has room
for the first replayed TLP, no NAK replay is in progress on the survivor (from
the NAK until the last TLP of its replay has left), and the survivor has at
least one credit of each class the first replayed TLP needs. A survivor whose replay buffer is full first waits for its
ACKs, one in a NAK replay first finishes the replay, and one without credits
first waits for the host's UpdateFC, and each of these adds its own delay.

Upstream failover
-----------------

When an upstream path goes DL-down, the posted requests and completions that
its host had not acknowledged are sent again on the other path, in their
original order and with that link's sequence numbers, before any newer TLP of
the sources that move. Tracked memory reads are re-issued for their missing
bytes, and AtomicOps and non-posted writes are completed with Completer
Abort. The rules below say what is seen at the ports when a second DL-down,
a return or a fault meets that sequence.

Every TLP owed to the host is held by exactly one upstream port. A copy sent
again on the survivor is held there from the moment it is on that link, and
the dead path no longer holds it. A non-posted request dropped from the
transfer is owed only as its re-issue or its Completer Abort. When the
survivor goes down before the failover has ended, the path that carries
upstream traffic next therefore sends the survivor's unacknowledged TLPs
first and then the TLPs of the first dead path that were not yet copied,
together in the original order, and re-issues or writes off the requests
still tracked on either path.

A path that came back while both were down sends its own held TLPs before
any new TLP. If it goes down again before all of them have been sent and
acknowledged, it keeps the copies sent on its new link that its host has not
acknowledged and the held TLPs not yet copied, including copies still inside
the switch. Copies that its host has acknowledged are not kept, within the
rule on late ACKs below. The next run sends them in the original order.

The held TLPs of both paths are sent on one link, the older copies first.
This also holds when a path that was resumed loses its link during training
and returns while the other path trains.

Such a path is resumed once its link is up, as any path that returns, also
when the other path stays down and when both paths hold copies from their
last links. It sends what it kept in the original order, then new TLPs, and
re-issues or writes off the requests still tracked. The one exception is a
path that died while it took the other path's older TLPs, before its own
copies from an earlier link were across: it keeps the copies of the other
path's TLPs from its last link ahead of its own, and is resumed only once the
other path has taken them.

A TLP is never sent again with a new sequence number once its host has
acknowledged it, unless the ACK reached the switch 64 cycles or less before
the DL-down of its link. Such a TLP may reach the host once more.

A held TLP whose header the replay buffer cannot correct is not sent again.
It is lost, and the uncorrectable internal error of the port is reported. It
changes nothing for the TLPs behind it, which are sent as usual, each once,
also when the survivor goes down after it.

The TLPs that a path received before its DL-down reach their targets as
usual, unless the dead port's ingress is still busy 256 cycles after its
egress rolled back. The run then goes on without it, FO_STS bits 15:8 count
the event, and the TLPs of the dead link still in that ingress are
discarded, also once the port's link has returned. A completion discarded so
is covered by the re-issue of its read, and no completion received on the
dead path leaves for the requester after its read has been re-issued for
those bytes. Every part of a read that the dead path received and did not
discard reaches the requester before any part of that read received on the
survivor, except that a later part set aside follows the earlier parts of
its read.

Later parts of redirected peer reads at the dead port are kept when their
reads are tracked on the other path, which is up and owes no copy of them,
whether they are set aside or wait at the lookup because the port has set
aside four already. They are not discarded and do not hold the run. They
stay also once the dead port's link returns, and go to the requester once
the earlier parts of their reads have left, as any part set aside. A later
part whose read is tracked on the dead path is waited for and discarded with
that port's TLPs. If the path on which a kept part's read is tracked goes
DL-down as well before the part has left, the part is waited for and
discarded by that path's run, like a TLP still in that path's ingress,
before the read is re-issued.

A read whose last completion has passed the tracker is not re-issued. A
completion passes the tracker when its last dword has arrived at the receive
interface and, if it arrived on the survivor, every part of its read that the
dead path received has left for the requester. A part that arrives on the
survivor while a part of its read that the dead path received has not yet left
for the requester may instead be dropped as stale, together with the later
parts of that read on the survivor, and the read is then re-issued for their
bytes. A re-issue that the survivor's egress had already taken then still
leaves, at the latest 32 cycles later, and its answer is dropped as stale.

Cut-through
-----------

Cut-through is enabled per receiving port in CT_EN. A TLP received on an
enabled port is linked once its header is parsed, and an egress may start it
once its first cell is written to the shared buffer. An idle egress starts a
cut-through TLP within 40 cycles of the TLP's first beat at the receive
interface. The exception is an x16 egress fed by an x8 slot, which waits until
at most a quarter of the TLP (sequence number and LCRC included) remains to
arrive, because the slot delivers data at half the rate the egress sends it.
Its 40 cycles count from the receive beat after which that quarter remains. An egress that runs out of data inside
the TLP nullifies it and sends it again once it is complete. A TLP that turns
out bad is nullified and dropped.

Requests with a damaged header
------------------------------

Every non-posted request gets exactly one completion wherever its requester
ID and tag can still be trusted. An egress checks the parity of each header
dword and the descriptor's SECDED result when it reads the descriptor. The
requester ID, tag, type, length and byte enables sit in dwords 0 and 1, so
they are trusted when the descriptor was correctable and both dwords pass
their parity. A double-bit error cannot be located within the row, so an
uncorrectable descriptor is never trusted.

===========================================  =====================================================
request at the egress                        outcome
===========================================  =====================================================
posted request or completion, any header     dropped, uncorrectable internal error, header logged
error
non-posted request, dwords 0 and 1 good,     not sent; completed by the switch with Completer
error in dword 2 or 3 only                   Abort, uncorrectable internal error, header logged
non-posted request, error in dword 0 or 1,   dropped, uncorrectable internal error, header
or uncorrectable descriptor                  logged; the requester's completion timeout ends it
drained non-posted request, dwords 0 and 1   completed by the synthesizer as any drained request
good
drained non-posted request, error in dword   dropped
0 or 1, or uncorrectable descriptor
===========================================  =====================================================

The completion of a damaged request is built like that of a drained request:
no data, TC, attributes and tag copied from the request, Byte Count for the
whole request, Completer ID of the bridge above the egress port (the
downstream bridge of a slot, the upstream bridge for UP0 and UP1). Its Lower
Address comes from the request's address when dwords 2 and 3 are intact and
is 0 otherwise. The request was never committed, so it has no tracker entry,
and its completion is injected into the ingress of the egress's own port
without the tracker lookup, from where it routes by ID to the requester. A
request to the switch's own configuration space that fails its header check
at the management egress is dropped. The AER header log records the header
as read, including the damaged dword.

A tracked request whose tracker row fails its SECDED check when the
containment or failover walk reads it is answered with a Completer Abort
whatever the slot's status policy, and never sent again. Only the requester
ID and tag (the key) and the remaining byte count are held in flops and
trusted. The completion takes TC 0, attributes 0, Lower Address 0 and the
type Cpl in place of the row's fields, the remaining count as Byte Count,
and the Completer ID of the bridge that answers (the downstream bridge of the
slot, the upstream bridge for a failover write-off). The error is logged as
an Uncorrectable Internal Error in that bridge when the completion enters the
ingress, with the completion's header in the header log, because the row's
own header cannot be trusted (PCI Express Base Specification, Revision 4.0,
section 6.2.7, which lets the detecting function log the header of a TLP
associated with an Uncorrectable Internal Error). The SECDED double-bit count
rises once for every read of the row.

Requests that meet
------------------

================================================  ================================================
resource and requests                             outcome
================================================  ================================================
one host address reached through UP0 and UP1      order free: the two upstream ports are different
                                                  flows, and the switch orders nothing across them
one flow (ingress to target)                      the ordering rules of the PCI Express Base
                                                  Specification, with relaxed and ID-based
                                                  ordering as stated in the architecture
two egresses requesting one source in one cycle   the source accepts one, rotating among the
                                                  egresses, and the other asks again
egresses taking broadcasts of one source in one   every egress that takes the oldest of the
cycle                                             broadcasts asked for is served in that cycle,
                                                  beside the request the source accepts; the
                                                  others ask again
one tracker key, a real completion and its        serialized at the ingress's tracker lookup:
synthesized completion                            exactly one passes, the other is dropped as
                                                  stale and counted
split completions of one request                  in order, each seeing the update of the one
                                                  before, one per cycle on each ingress
split completions of one request received on UP0  in the order the tracker counted them: a part
and UP1                                           waits at the lookup while a part of its request
                                                  counted on the other upstream port has not left
                                                  toward the requester
the parts of a redirected peer read (Completer    the later part is set aside at its upstream
ID bus within the upstream bridge's secondary to  port, the TLPs behind it pass, and it goes to
subordinate range, Successful Completion) that    the requester once the earlier parts of its read
went up on UP0 and UP1, the later part returned   have left toward it. Up to four TLPs are set
first                                             aside per port, and beyond that the port stops
                                                  at the later part as for any wait. A part set
                                                  aside or waiting is kept, with no time bound,
                                                  while its read is tracked. It is dropped as
                                                  stale once the read has been answered or written
                                                  off, or once a new request with the read's
                                                  requester ID and tag has been checked at an
                                                  upstream egress, and it never passes as a part
                                                  of that request. A DL-down of the port keeps the
                                                  parts set aside or waiting whose reads are
                                                  tracked on a path that is up (Upstream failover)
one received completion that fails its ECRC       dropped, and ECRC Check Failed is reported
check and matches no outstanding request          with its header, not Unexpected Completion,
                                                  after the precedence of PCI Express Base
                                                  Specification, Revision 4.0, section 6.2.3.2.3
one received completion that fails its LCRC and   dropped by the data link layer, and no
matches no outstanding request                    Unexpected Completion is reported
a late completion of a re-issued or written-off   dropped as an Unexpected Completion, and a new
request, and a new request with its key           request with that key is held until the late
                                                  copy is answered or 20,000 to 30,000 cycles
                                                  after the last copy was sent
a request toward the host, and a new request      the new request is sent and the older one is
with its requester ID and tag from a requester    no longer tracked, so completions with that ID
that gave the older one up (after a reset, such   and tag go to the new request. While the older
as a hot reset whose completions were dropped     one has not left the switch, a completion of
as unroutable, or a Completion Timeout)           it is being received or a failover moves
                                                  requests, the new request waits
two requests to one slot with one requester ID    the later one waits in its queue until the
and tag (a re-issue that the host routes back     slot has answered the earlier one, so the
down after a failover)                            slot receives and answers them in order
one shared buffer bank, a read and a write        the read wins, the write takes another bank
one partner credit counter, a grant, a rollback   all applied in the same cycle
and an UpdateFC
one register reached by a configuration request   serialized at the one register port: the
and an APB access in the same cycle               configuration request first, the APB access in
                                                  the next cycle; where their enabled bytes
                                                  overlap the APB value remains, and a read sees
                                                  all of a write or none of it
one slot, a trigger or presence change and a      the slot stays contained: the trigger or
release or quiesce                                presence change cancels a waiting release and
                                                  ends a quiesce without the quiesced state
one SLOT_CTL write with RELEASE and QUIESCE       the release is taken and the quiesce ignored
a slot's trigger and the TLPs behind the          those whose last beat reaches the receive
triggering TLP on its receive stream              interface within 32 cycles of the triggering
                                                  TLP's last beat may pass or be dropped, later
                                                  ones are dropped
completions of the switch queued toward a slot    may leave or be freed; none crosses after the
when the slot is contained                        release
a tracked read's last completion and the          the completion first: no re-issue is owed; the
failover walk of its entry                        walk first: the read is re-issued and the answer
                                                  to the re-issue is dropped as stale
a read taken by a dead path and committed to its  outstanding on the dead path; its first copy on
replay buffer but never sent on its link          the survivor is its re-issue, after the replayed
                                                  TLPs
a configuration request from the host and a       the request completes once the management
failover or MOVE that holds the management        source is released
source
================================================  ================================================
