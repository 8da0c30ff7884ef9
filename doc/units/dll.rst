Data link layer (cs_dll)
========================

Every MAC port has one ``cs_dll``. It turns the receive stream from the MAC
into checked TLPs for the ingress and received DLLPs for its own state, and it
turns TLPs from the egress into the transmit stream, keeping a copy of each in
its replay buffer until the link partner acknowledges it. The same module
serves the x8 slots (W = 16 dwords, 4 segments) and the x16 upstream ports
(W = 32, 8 segments).

The unit is split into these modules:

================  ============================================================
module            job
================  ============================================================
cs_dll            top level, error events
cs_dll_rxbuf      packed receive FIFO, TLP extractor, DLLP segments
cs_dll_rxchk      LCRC and sequence checks, ingress stream, ACK and NAK
                  scheduling
cs_dll_dllprx     DLLP CRC check, newest-of-kind slots
cs_dll_ctl        DL state machine, InitFC and UpdateFC, receive credit bound,
                  DLLP transmit choice
cs_dll_tx         transmit input stage, LCRC, packer, DLLP placement
cs_dll_rply       replay buffer, start table, ACK and NAK processing, replay
                  timer, replay and failover reader
cs_dll_lcrc       pipelined LCRC over one beat, used on both sides
================  ============================================================

Parameters
----------

=============  ==========  ===================================================
parameter      default     meaning
=============  ==========  ===================================================
W              16          dwords per beat, 16 for x8 and 32 for x16
IS_UP          0           upstream port, enables the failover read port and
                           the held replay buffer
RB_DW          256 x W     replay buffer size in dwords (16 or 32 KiB)
RX_HDR_CAP     3 x W / 2   header credits per class the partner may have in
                           flight beyond the TLPs already checked
RX_DATA_CAP    15 x W / 2  data credits per class, likewise
ACK_LAT_128    163, 144    Ack latency limit in symbol times at a max
                           payload size of 128 bytes (x8, x16)
ACK_LAT_256    203, 168    the same at 256 bytes
ACK_LAT_512    182         the same at 512 bytes
ACK_PIPE       10          cycles of the limit taken by the receive and
                           transmit pipelines
REPLAY_LIMIT   5000        replay timer limit in cycles
FC_TIMER       4096        UpdateFC period in cycles
CW             derived     ``$clog2(W) + 1``
=============  ==========  ===================================================

The Ack latency defaults are the limits of the PCI Express Base
Specification, Revision 4.0, section 3.6.3.1, for 8.0 GT/s and higher rates,
at x8 and x16. One cycle of 2.5 ns is five symbol times at 16.0 GT/s. The
limit is measured from the last symbol of the TLP at the receive MAC
interface to the first symbol of the ACK at the transmit MAC interface. The
ACK may also wait behind a TLP that the transmitter has just started, for the
beats of a TLP of the max payload size with a 4-dword header and a digest,
plus four cycles (see Transmit path). The ACK timer therefore runs for
ACK_LAT / 5 minus ACK_PIPE minus that wait, which is 15, 21 and 13 cycles at
128, 256 and 512 bytes on x8 and 12, 16 and 17 cycles on x16. The limit in
force follows ``cfg_dll_mps`` (the Max_Payload_Size field of the port's Device
Control register). An encoding above 512 bytes is treated as 512 bytes.

A port that supports 16.0 GT/s must use the simplified REPLAY_TIMER limit of
section 3.6.2.1 at every width, rate and payload size, which is 24,000 to
31,000 symbol times. REPLAY_LIMIT of 5,000 cycles is 25,000 symbol times, and
the pipelines on either side keep the value seen at the MAC interface inside
that range.

Interfaces
----------

The MAC, ingress, egress and credit signals are those of the Cistern-PSW
interface specification and the unit interfaces document. The failover read port and the quiesce status below
exist on every instance. On a slot port (IS_UP = 0) the read outputs stay low
and the inputs are ignored.

==================  ====  ======  ============================================
signal              dir   width   meaning
==================  ====  ======  ============================================
link_retrain        in    1       the MAC is retraining the link (Recovery)
                                  while ``link_up`` stays high
cfg_dll_mps         in    3       Max_Payload_Size field of the port's Device
                                  Control register
fo_dll_hold         in    1       keep the replay buffer over a DL-down and
                                  stay in DL_Inactive until released
fo_dll_rd_start     in    1       pulse: read the held TLPs from the oldest
                                  unacknowledged one
dll_fo_rd_valid     out   1       beat valid
dll_fo_rd_sop       out   1       first beat of a TLP
dll_fo_rd_eop       out   1       last beat of a TLP
dll_fo_rd_data      out   W*32    TLP dwords, header dword 0 in dword 0
dll_fo_rd_cnt       out   CW      valid dwords in the beat
dll_fo_rd_bad       out   1       with ``eop``: discard this copy, it is read
                                  again poisoned
dll_fo_rd_lost      out   1       with ``eop`` and ``bad``: the header of this
                                  TLP was damaged, it is not read again
fo_dll_rd_ready     in    1       the failover engine takes the beat
dll_fo_rd_done      out   1       pulse: the last TLP of the read has been
                                  read, or none was held
fo_dll_purge        in    1       pulse: discard the held TLPs and release
                                  the port
fo_dll_resume       in    1       pulse: release the port and keep the held
                                  TLPs
fo_dll_free         in    1       pulse: free the oldest held TLP, in read
                                  order
dll_fo_unacked      out   1       TLPs are held, or the port is down with
                                  unacknowledged TLPs
dll_fo_split        out   1       the port died again while it held TLPs,
                                  and keeps TLPs of its last link apart
                                  (the split range)
dll_rply_empty      out   1       no TLP is unacknowledged or held
dll_rx_drained      out   1       the port is down and its receive drain
                                  has ended
dll_link_down_req   out   1       disable the link: a replayed header was
                                  damaged
==================  ====  ======  ============================================

The read stream carries header dword 0 in dword 0 of the first beat and W
dwords in every beat but the last. Sequence and LCRC dwords are not stored, so
none are stripped. A read covers one kept range
described under Held range and Split port, on a port that is down or on one
that came back with kept TLPs. A start pulse is kept until the reader is free, and
``dll_fo_rd_done`` follows the last beat of the last TLP. A beat stays valid,
with the same marks and data, until ``fo_dll_rd_ready`` takes it. Beats are
presented only while a read runs, in whole TLPs, and ``dll_fo_rd_done`` comes
between TLPs in a cycle without a beat.

Receive path
------------

The MAC inputs are registered. In the next cycle every segment is classified
as a TLP segment (a start, or the continuation of a TLP open from an earlier
segment), a DLLP or idle. TLP segments are packed, in order, into a ring of
segments kept in S column RAMs (``cs_ram_1r1w``), so idle and DLLP segments
take no space and up to S TLP starts can be written in one cycle. The packing
moves segment numbers, not segments: each TLP segment moves down by the number
of other segments before it, one power of two per stage over log2(S) stages,
and the packed numbers are rotated onto the columns by the write pointer, so
every column selects its segment with one S-way multiplexer. A stored
segment holds its four dwords, the start mark, the end mark with the position
of the end dword, the EDB mark and the receiver error mark described below
(134 bits, ``rtl/include/cs_dll.vh``).

The extractor keeps a window of 2S segments, refilled by up to S segments a
cycle from the columns. Segment 0 of the window holds the next TLP segment.
The first beat of a TLP is window dwords 1 to W - 1, behind the sequence
dword, and every later beat is window dwords 0 to W - 1, so a beat is always S
whole segments and the choice between the two is the only shift. The end mark
is looked for in dwords 1 to W of a first beat and 0 to W of a later one. An
end found there closes the TLP, with the dword before it as the last TLP dword
and the end dword as the received LCRC. Otherwise the beat carries W - 1 or W
dwords and S segments leave the window. One TLP, or one beat of a long TLP,
leaves per cycle. A window segment that should start a TLP but carries no
start mark is dropped.

A beat that is not the last can leave only when the LCRC is known not to be
the dword right behind it. That dword is the first of the next receive beat
when the TLP started a receive beat, so the extractor also takes the end from
the header. It decodes Fmt, Length and TD of header dword 0 on the first beat,
counts the TLP dwords still to come, and hands a beat on without the dword
behind it while the LCRC lies beyond it. A TLP with a prefix or a reserved
Fmt, and the beat in which the count says the TLP ends, wait for that dword.
When a stream ends right behind such a beat, earlier than its header says (a
malformed or cut TLP), the TLP is closed by a last beat with ``cnt`` 0.

The first ingress beat is one dword short, rather than the ingress gathering
dwords across beats, because receive beats then line up with ingress beats. Every ingress beat of a TLP that starts a receive beat holds exactly
the TLP dwords of one receive beat, so a stream that pauses, or delivers one
beat in many cycles, has handed on every dword it delivered. The ingress keeps
its fixed realignment (one extra dword of shift on the first beat) and one
cell per cycle, and both CRC pipelines keep their W-dword beats. The first
beat is processed behind one zero dword from a start state taken back over
that dword (``SOP_LEAD`` of ``cs_dll_lcrc``), a constant affine map of the
sequence bytes. A beat with a variable dword count would instead need a
variable CRC advance and a rotating accumulator in the ingress.

The extracted beat enters the LCRC pipeline and reaches the ingress three
cycles later with its result. The LCRC covers the first two bytes of the
sequence dword as received, reserved nibble included, and the pipeline is the
same module as on transmit: per-segment CRCs of the beat with the dwords past
``cnt`` zeroed, folded and chained to the previous beat in the second stage,
and in the third stage the advance over the zero dwords of the last beat
undone with precomputed inverse matrices. The checks on the last beat are:

==========================================  =================================
case                                        action
==========================================  =================================
EDB and LCRC equal to the inverted value    nullified, dropped silently
other EDB, with a receiver error owed       dropped, NAK unless scheduled,
                                            no Bad TLP
other EDB, or LCRC mismatch                 Bad TLP, NAK unless scheduled
good LCRC, sequence NEXT_RCV_SEQ            delivered, ACK owed
good LCRC, NEXT_RCV_SEQ minus 1 to 2048     duplicate, dropped, ACK sent at
                                            once
good LCRC, other sequence, no NAK pending   out of sequence, Bad TLP, NAK
good LCRC, other sequence, NAK scheduled    out of sequence, dropped silently
==========================================  =================================

Bad TLP is therefore counted for every LCRC error, and for an out-of-sequence
TLP only when it schedules the NAK, following the receive rules of the PCI
Express Base Specification, Revision 4.0, section 3.6.3.1. A TLP cut short by
the Physical Layer is reported there as a Receiver Error and not again as a
Bad TLP. An ``rx_err`` while ``link_up`` is high marks every TLP on the
receive stream in that cycle: one open from an earlier beat, and every TLP
that starts or ends in the beat of that cycle. The mark is stored with the
end segment of the TLP. A marked TLP that ends with EDB and an LCRC other
than the inverted value is dropped as cut short. An ``rx_err`` in a cycle
with no TLP on the stream marks none, so it cannot excuse a later bad TLP.

A dropped TLP reaches the ingress with ``dll_ing_bad`` on its last beat. The
whole pipeline from the extractor to the ingress stalls on
``ing_dll_ready``. TLPs are checked only in DL_Init FC_INIT2 and DL_Active.

An owed ACK is sent when the ACK timer reaches the Ack latency limit in
cycles given above, which coalesces all TLPs delivered in that time. A NAK,
or the ACK for a duplicate, is sent at the first DLLP slot. Both carry NEXT_RCV_SEQ minus 1 and clear the
timer. A TLP whose check ends in the cycle in which an ACK or NAK leaves is
not covered by that DLLP, so it schedules its own ACK or NAK as in any other
cycle.

Receive FIFO bound
~~~~~~~~~~~~~~~~~~

The ingress may hold ``ing_dll_ready`` low, so the partner is held within
what the FIFO can store. For each class the unit counts the header and data
credits of TLPs it has delivered, and every InitFC and UpdateFC it sends
advertises at most that count plus RX_HDR_CAP (headers) or RX_DATA_CAP (data),
even where ``cred_dll_adv_*`` allows more. A class that the credit manager
advertises as infinite is advertised with this bound instead. A TLP needs at
most two segments for its sequence dword, header, digest and LCRC plus one
segment per data credit, so the FIFO holds
3 x (2 x RX_HDR_CAP + RX_DATA_CAP) + 2S segments, rounded up to a power of two
rows. The defaults fill exactly 128 rows in both widths (8 KiB for x8, 16 KiB
for x16). An UpdateFC is scheduled when a bounded class has delivered a
quarter of its cap since the last one. The bound still limits the partner to
this window per flow control round trip, so a port whose UpdateFC round trip
is long receives below link rate. Duplicates and bad TLPs take FIFO space without credits. A beat that does not
fit is dropped and raises the receiver overflow event.

DLLPs
~~~~~

Every DLLP segment of a beat has its CRC checked in parallel. Good ACK and NAK
DLLPs and good flow control DLLPs of VC0 go into one slot per kind (ACK/NAK,
and one per class for InitFC1, InitFC2 and UpdateFC), where a newer DLLP
overwrites an older one. One slot is processed per cycle, ACK/NAK first and
then the flow control slot written longest ago, so the credit manager sees
flow control values in the order in which they arrived. All these DLLPs are
cumulative, so no information is lost when a slot is overwritten. Bad DLLPs are counted and reported one per cycle. Other DLLP
types are ignored.

Transmit path
-------------

The input stage takes a beat from the egress, or from the replay reader while
a replay runs. A new TLP is taken only in DL_Active, outside a replay, when
its length from the header (plus one beat) fits into the free replay buffer,
and when fewer than 2047 TLPs are unacknowledged. ``dll_egr_ready`` therefore
depends on the header of a first beat. Beats of a TLP already started are
always taken. The first beat gets NEXT_TRANSMIT_SEQ, which advances when the
last beat of a TLP that is not nullified leaves the input stage. New beats are
written to the replay buffer from the input stage.

The window check counts the TLP that is numbered as it leaves the input stage
in the same cycle, so a new TLP is taken only while its own sequence number is
less than 2048 ahead of ACKD_SEQ. A port that holds TLPs of an earlier link
takes a new TLP only in a cycle in which none is numbered, because the held
range is not visible to the transmitter.

The LCRC pipeline (three stages) follows. The packer behind it keeps up to
W + 2 pending dwords. Each cycle it places the next chunk (sequence dword,
TLP dwords and, on the last beat, the LCRC dword or its complement) behind the
pending dwords, a TLP start rounded up to a segment boundary, or to the next
beat when the current beat already holds a start. It sends the first W
dwords. It takes no chunk while W or more dwords are pending, which absorbs
the two extra dwords of each TLP. Because the egress holds ``egr_dll_valid``
through a TLP and the pipeline stalls as a whole, no gap opens inside a TLP.

One DLLP per beat goes into the first whole segment of the beat that is
free. When a DLLP has waited three cycles, the next TLP start is moved one
segment back to make room. Where that leaves no whole segment in the beat, the
start is held for a cycle and the DLLP leads the next beat. ACK and NAK come
first, then InitFC in DL_Init, then UpdateFC.

Replay buffer
-------------

TLP dwords are packed without gaps into W banks of 64-bit words, 128 rows
each, every word with its (72,64) SECDED check byte. A beat touches at most
W/2 + 1 words, all in different banks, so the write and read paths each hold
W/2 + 1 word slots with one encoder or decoder per slot, and slot k is steered
to bank (first word + k) mod W. A word that is shared with the previous beat is
written whole again, with the earlier dword taken from a register. The
start table (2048 x 16 bits, indexed by the low 11 bits of the sequence
number) holds the end address of every TLP and a poison mark. A TLP starts
where the one before it ends, and the oldest unacknowledged TLP starts at the
acknowledged pointer.

==============  ==========================  ==========================
array           size                        kept in
==============  ==========================  ==========================
replay banks    W x 128 x 72 bits           ``cs_ram_1r1w``
start table     2048 x 22 bits              ``cs_ram_1r1w``
receive FIFO    S x 2^n x 134 bits          ``cs_ram_1r1w``
==============  ==========================  ==========================

A start table entry is stored with a (22,16) SECDED code whose sixteen data
columns are the first sixteen 6-bit values of weight three
(``CS_RST_ECC_COLUMNS``). Every entry read for a purge or for the replay
reader is decoded. A single flipped bit is corrected and raises the SECDED
corrected and corrected internal events. An uncorrectable entry raises the
SECDED uncorrected and uncorrectable internal events and stops the
transmitter of the port, because the TLP boundaries behind it are lost: the
entry is not used, no new TLP is taken from the egress, no replay starts, and
a replay in progress stops before the TLP of that entry. DLLPs are still
sent, and the receive side works on. ``dll_link_down_req`` rises in the next
cycle, whatever the error masks, because nothing else would end the stop,
and falls once the port has left DL_Active. The link going down clears a
slot's replay buffer, and an upstream port's is held for the failover, whose
read ends before the TLP of the bad entry. An uncorrectable entry of the held
range is treated as described in Limits.

An ACK or NAK is accepted when its sequence number lies between ACKD_SEQ and
NEXT_TRANSMIT_SEQ minus 1. Otherwise it raises a Data Link Protocol Error and
changes nothing. When it acknowledges new TLPs, ACKD_SEQ moves at once, the
end address of the acknowledged TLP is read from the start table, and the
acknowledged pointer follows two cycles later. This clears REPLAY_NUM and the
replay timer. A NAK, and a replay timer expiry, request a replay.

A replay starts once no egress TLP is open or still in the input stage (so
its sequence number is already counted), no purge is in flight and the reader
is at a TLP boundary. REPLAY_NUM is incremented at the start. The reader
prefetches up to four start table entries, so consecutive replayed TLPs follow
without a gap.

When the increment rolls REPLAY_NUM over from 3, the replay does not start:
``retrain_req`` pulses for one cycle, the rollover and replay events are
raised, a reader still running stops at the TLP boundary, and new egress TLPs
stay blocked. The replay starts from the oldest unacknowledged TLP, and is not
counted again, once the retraining has finished: ``link_retrain`` has risen
and fallen again, or it has stayed low for the first RETRAIN_WAIT (32) cycles
after the request, or RETRAIN_LIMIT (4096) cycles have passed. ACKs and NAKs
received meanwhile are processed as usual.

A NAK during a replay takes effect when the TLP being sent ends. If the reader
has already passed the oldest unacknowledged TLP, the replay restarts from
it. Otherwise the reader simply goes on, because it will reach the oldest TLP
next. ACKs during a replay purge entries, and the reader goes on through the
purged entries it has not yet sent, which the partner drops as duplicates.
Both rules keep the sequence numbers on the wire from jumping forward, and
the specification permits both (section 3.6.2.1). A NAK that takes effect
counts as a replay for REPLAY_NUM and the replay event only when the reader
had passed the oldest unacknowledged TLP, so a NAK that lets the reader go on
is not counted. A NAK that acknowledges every TLP in the buffer starts no
replay and is not counted. A replay timeout and a REPLAY_NUM rollover in the
same cycle are two events.

The replay timer follows the PCI Express Base Specification, Revision 4.0,
section 3.6.2.1. It runs while TLPs are unacknowledged and the link is in
DL_Active, is cleared by every ACK that acknowledges a TLP, and holds its
value while ``link_retrain`` is high. A NAK received outside a replay, or an
expiry, clears it and holds it until the last beat of the first TLP of the
replay has left the replay buffer, and a NAK that restarts a running replay
does the same. From there the timer runs through the rest of the replay. An
expiry during a replay waits at the limit until the replay has ended, and
then starts the next replay.

A double-bit error in the payload words of a replayed TLP nullifies it (EDB
and inverted LCRC), sets its poison mark in the start table, and restarts the
reader at that TLP. The copy sent next, and every later replay of it, has EP
set in header dword 0 and keeps its sequence number. A double-bit error in a
word that holds header dwords cannot be poisoned around, because the header
itself is damaged. The TLP is nullified, the transmitter stops as for an
uncorrectable start table entry, and ``dll_link_down_req`` rises so that the
port's link is disabled. The request falls once the port has left
DL_Active, where a slot's replay buffer is cleared and an upstream port's is
held for the failover, whose read drops that TLP (``dll_fo_rd_bad`` without
a second copy). The words checked are those of header dwords 0 to 3 on the TLP's
first beat. Every double-bit error raises the SECDED uncorrected and
uncorrectable internal events, and a corrected word raises the SECDED
corrected and corrected internal events.

``dll_egr_commit`` pulses in the cycle after the last beat of a TLP that is
not nullified is written. A nullified TLP moves the write pointer back to its
start and uses no sequence number.

Link state
----------

=============  ==============================================================
state          behaviour
=============  ==============================================================
DL_Inactive    ``dl_down`` high. Receive FIFO, check pipeline, packer and
               DLLP slots are flushed once the receive drain has ended, and
               NEXT_RCV_SEQ is then 0. Left for
               FC_INIT1 when ``link_up`` is high, the FIFO is empty and the
               replay buffer is not held or being cleared.
FC_INIT1       InitFC1 for P, NP and Cpl, with 16 idle cycles between sets.
               Received InitFC1 and InitFC2 values go to the credit manager.
               Left after a full set once all three classes were received.
FC_INIT2       InitFC2 sets. TLPs are checked. Left for DL_Active after a
               full set once an InitFC2, an UpdateFC or a good TLP arrived.
DL_Active      TLPs, ACK and NAK, UpdateFC on request, on FC_TIMER and on
               the receive bound.
=============  ==============================================================

When ``link_up`` falls the unit enters DL_Inactive in the next cycle, and
raises Surprise Down if it was in DL_Active. If the link was in FC_INIT2 or
DL_Active, the receive side first drains. No beat is taken from the MAC, but
TLPs already in the receive FIFO are still checked and passed to the ingress,
because a completion that had fully arrived before DL-down counts as received
for the failover. The drain ends once the extractor and the check pipeline have
shown no beat for three cycles, and only then is the receive side flushed. A
TLP that the ingress has begun to take and that was cut off by the link is
closed at that point with one extra beat (``eop`` and ``bad`` set, ``cnt`` = 1,
data undefined). An
egress TLP that has begun is taken to its end and dropped, so the egress is
never left inside a TLP and rolls it back because it never commits. On a slot
port, and on an upstream port whose ``fo_dll_hold`` is low at that moment, the
replay buffer is cleared (pointers reset, NEXT_TRANSMIT_SEQ 0, ACKD_SEQ 4095).
On an upstream port with ``fo_dll_hold`` high it is kept and the port stays in
DL_Inactive until ``fo_dll_purge`` pulses or ``fo_dll_hold`` falls, either of
which clears the buffer. While ``rst_n`` is asserted everything is reset and
the link stays in DL_Inactive.

Held range
----------

On an upstream port a DL-down with ``fo_dll_hold`` high turns the
unacknowledged TLPs into the held range, once no ACK purge is in flight.
ACKD_SEQ moves to NEXT_TRANSMIT_SEQ minus 1 and the write pointer returns to
the end of the last whole TLP, so a TLP cut off by the link leaves nothing
behind. The held range runs from HOLD_SEQ to HOLD_LAST and starts at the hold
pointer.

``fo_dll_free`` frees the oldest held TLP, once its copy has committed or the
failover engine has dropped it. The hold pointer follows from the start table
entry of the freed TLP, read when the table port is not used by a purge or by
the reader, so several frees in a row cost one read.

``fo_dll_resume`` releases a held port like ``fo_dll_purge`` but keeps the
held range. The new link starts with NEXT_TRANSMIT_SEQ 0 and ACKD_SEQ 4095,
and the held range is renumbered to end at sequence 4095. The start table is
indexed by the sequence number plus an offset, which grows by the old
NEXT_TRANSMIT_SEQ at the resume, so no entry moves. New TLPs are written
behind the held range. Until it is freed, the held range counts as used
replay buffer space and against the window of 2047 TLPs, and the link never
sends it on its own.

On a port in DL_Active, a read of the held range frees nothing by itself.
The failover engine sends the copies through the same replay buffer and frees
each held TLP when its copy commits. An upstream port therefore never lets its
unacknowledged TLPs take the last ``4 + 128 + 1`` dwords of the buffer (one
largest TLP), and lifts that reserve only while it reads its own held range,
so the first copy always finds room. A replay asked for by a NAK or by the
replay timer while such a read runs takes the reader at the next TLP
boundary of the read, once the last beat of the TLP being read has been
taken. No new TLP is taken from the egress from then until
the replay has started, and the read resumes after the last held TLP it had
passed on once the replay has ended. ``dll_fo_rd_done`` pulses once, at the
end of the whole read. New TLPs taken between the NAK and the end of the
held TLP being read are dropped by the partner and sent again by the replay.

Split port
----------

A port that goes down again while it still holds TLPs of an earlier link
(split, ``dll_fo_split``) keeps the unacknowledged TLPs of its last link
apart, because they are copies of TLPs older than the held range. At the
freeze they leave ACKD_SEQ and NEXT_TRANSMIT_SEQ for the split range, which
has registers of its own like the held range: the first sequence number
still kept, the last one, and a start pointer that follows from the start
table after each free. The split range lies between the held range and the
link's own TLPs in sequence numbers and in the buffer, and ``fo_dll_resume``
renumbers it together with the held range, so ACKs only ever meet the live
link's TLPs. Acknowledged TLPs of the last link are neither read nor kept.

The kept ranges are read and freed oldest first:

==================  =============================================  ==========================
range               read by ``fo_dll_rd_start`` when               freed by ``fo_dll_free``
==================  =============================================  ==========================
link range          the port is down, split, and its last link     after its read has started
                    carried copies from the other path
split range         the port is split                              after its read has started
held range          the port is not split                          otherwise
==================  =============================================  ==========================

Frees that arrive before the first read of a split port still go to the
held range, because they belong to copies of held TLPs that committed
before the death. Once the split range is freed, ``dll_fo_split`` falls and
the next read covers the held range. A read that starts before then covers
the split TLPs not yet freed. A split port whose held range empties holds
its split range as its held range.

A split port can be resumed like any held port. It trains and comes up with
both ranges, sends neither on its own, and its own read covers the split
range first. That read waits until every TLP of the new link has been
acknowledged, so that the copies of the split range are the only TLPs of
the link behind that point and follow the range one for one. The copies
may use the reserve, and a replay takes the reader at a TLP boundary of
either range, as for a read of the held range.

A port that dies during the own read of its split range is split again. Its
split range is moved back to the first TLP whose copy the host has not
acknowledged, counted from where the read started, and the new link's
copies are dropped, because the originals are still in the buffer. Frees
that arrive after the death are ignored until the next read. A port that
dies after its split range has emptied is split with its new link's
unacknowledged copies as its split range.

A port whose new link carried copies taken from the other path, and which
dies while still split, keeps those copies in its link range (unfrozen)
ahead of its split range, because they are older. The link range is read
and freed first. Such a port must not be resumed until the link range is
empty (NEXT_TRANSMIT_SEQ minus 1 equal to ACKD_SEQ on ``dll_fo_seq_next``
and ``dll_fo_seq_acked``), because the resume renumbers only the held and
split ranges. A bound assertion checks this.

Error events
------------

==============================  =============================================
event                           cause
==============================  =============================================
CS_EVT_BAD_TLP                  LCRC error, or out-of-sequence TLP that
                                schedules a NAK
CS_EVT_BAD_DLLP                 DLLP CRC error, one pulse per DLLP
CS_EVT_REPLAY_TIMEOUT           replay timer expiry
CS_EVT_REPLAY_ROLLOVER          REPLAY_NUM rollover
CS_EVT_REPLAY                   replay start
CS_EVT_RX_ERR                   ``rx_err`` while ``link_up``
CS_EVT_DLP                      ACK or NAK outside the unacknowledged range
CS_EVT_SURPRISE_DOWN            ``link_up`` fell in DL_Active
CS_EVT_RX_OVERFLOW              receive FIFO full
CS_EVT_SECDED_SBE and           corrected replay buffer word in a beat sent,
CS_EVT_COR_INTERNAL             or corrected start table entry read
CS_EVT_SECDED_DBE and           uncorrectable replay buffer word in a beat
CS_EVT_UNC_INTERNAL             sent, or uncorrectable start table entry read
==============================  =============================================

Each event is a one-cycle pulse, registered once more in cs_dll. Several
corrected words in one beat give one pulse.

Latency
-------

Latencies are counted from the cycle in which a beat is presented (and, on
the egress, accepted) to the cycle in which it is presented at the far side,
on an idle port.

=============================================  ======
path                                           cycles
=============================================  ======
``rx_*`` to ``dll_ing_*``, FIFO empty          6
``egr_dll_*`` to ``tx_*``                      4
=============================================  ======

While the segment columns are empty, the packed segments of a beat go
straight into the extractor window instead of through the RAMs, whenever the
window has room for them once the beat handed on in the same cycle has left.
A stream at link rate therefore keeps the 6 cycles for every beat of a TLP
that starts a receive beat. The extractor output is not registered, the LCRC
pipeline registers it.

Limits
------

Both paths are longer than the three cycles of the latency budget. On
receive the LCRC result must ride on the last beat, and the data waits for
the three LCRC stages. On transmit the packer adds one cycle behind the same
three stages.

A TLP that starts in segment s > 0 of a receive beat, or whose first beat
was extracted behind a backlog, has ingress beats that straddle two receive
beats. A pause then holds up to W - 4 of its delivered dwords until the next
receive beat arrives.

Framing errors inside the receive stream (a start while a TLP is open, or a
TLP that never ends) are not repaired. They are expected to arrive as
``rx_err`` with the TLP ended by EDB, which the LCRC check discards.

A beat read from the replay buffer for the failover port that holds a
double-bit error ends its TLP with ``dll_fo_rd_bad``, and the TLP is read
again poisoned. An uncorrectable start table entry of the held range, met by
a read or by the hold pointer update, ends the read before that TLP and drops
the rest of the held range, because its TLP boundaries are lost. The read
ends with ``dll_fo_rd_done`` and the link's own sequence space is untouched,
so the transmitter keeps running. The TLPs behind the entry are lost.

If a port that came back with held TLPs goes down again before they have all
been read, it keeps its new link's unacknowledged TLPs apart, ahead of the
held range (Split port, above). TLPs of the new link that were already
acknowledged are neither held again nor replayed.

Memory is reclaimed only from the front of the held range. The copies made
by the own read of a split range therefore need room beyond what the held
range, the split range and the acknowledged TLPs between them occupy, and
the copies' own space is reclaimed only once the held range is freed. When
the copies of the split range exceed the room left at the resume, the own
read stalls and the port sends nothing more. A death during an own read
whose copies met a TLP with a lost header moves the split range back too
far by one TLP for each such TLP, so that as many acknowledged copies are sent
again. The free room of the buffer stops at zero, so copies taken into the
reserve that are still unacknowledged when the reserve closes keep new
TLPs out until they are acknowledged.

As section 3.6.3.1 allows, the ACK timer starts when a TLP has been handed
to the ingress, so ``ing_dll_ready`` held low delays the ACK by as long.
