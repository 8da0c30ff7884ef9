Link models and data link layer testbench
=========================================

Every switch port ends at the MAC, so every test drives a port through a
model of the MAC and of the link partner's data link layer. The same models
serve the unit testbench of ``cs_dll`` and the port adapters of the top-level
tests. They live in ``dv/common``:

==================  =========================================================
module              contents
==================  =========================================================
pcie_link.py        LCRC and DLLP CRC, TLP and DLLP framing, beat packer and
                    unpacker, TLP header helpers
pcie_partner.py     partner data link layer, credit gate and credit pool,
                    receiver that also runs as a shadow of the switch
pcie_mac.py         MAC model of one port and the fault injector
test_pcie_link.py   pytest checks of the models, including a loopback of two
                    partner layers, with no simulator
==================  =========================================================

The models are advanced one clock at a time and touch no signal themselves.
A harness reads and writes the ports once per cycle and hands the models
plain integers, so an adapter that packs several ports into one vector can
reuse them unchanged.

Stream framing
--------------

A TLP on the stream is the sequence dword, the TLP dwords and the LCRC dword.
The LCRC is ``zlib.crc32`` over the first two bytes of the sequence dword and
the TLP bytes, placed in its dword least significant byte first. A DLLP is the
four DLLP bytes followed by the CRC16 of cocotbext-pcie (``Dllp.pack_crc``)
and two zero bytes. The reserved nibble of the sequence dword is covered by
the LCRC, and the two zero bytes after it and after the DLLP CRC are covered
by nothing, so the fault injector never flips those bits.

The packer places packets at segment boundaries with up to S starts per beat
(4 on x8, 8 on x16). Its link rate is given in dwords per cycle: 9.84 for
x8 and 19.69 for x16, which are 15.75 and 31.5 GB/s at 400 MHz. Padding up to
the next segment costs no link time, because the framing tokens of a Gen4 link
carry the sequence number and the END of a TLP in the same eight bytes that
the sequence and LCRC dwords take here. A TLP that continues into the next
beat waits until the link has delivered enough of it to fill that beat, so a
long TLP arrives with cycles of ``rx_valid`` low inside it. Extra gaps can be
added at a fixed rate.

The unpacker rebuilds packets and records a protocol error for:

* a dword gap inside a TLP, or valid dwords outside every packet;
* a TLP and a DLLP starting in one segment;
* a DLLP without exactly two valid dwords, with an ``eop``, or followed by
  data in its segment;
* ``eop`` outside a TLP, ``edb`` without ``eop``;
* on the transmit stream, more than one TLP start in a beat, and a cycle with
  ``tx_ready`` high and no beat while a TLP is open.

MAC model
---------

Per port the MAC model drives the receive stream from the partner's packets
and takes the transmit stream into the partner. It holds ``tx_ready`` to the
link rate by a credit that grows by the link rate every cycle, is capped at
two beats, and is charged with the valid dwords of every beat taken. With the
rate set to none, ``tx_ready`` stays high.

The fault injector works on packets at fixed rates from its own seeded
``random.Random``, one injector per direction. A TLP flip inverts one bit
covered by the LCRC. A DLLP can be dropped, flipped in one bit covered by the
CRC, or duplicated. A hook ahead of the random faults lets directed tests drop,
corrupt, nullify or multiply chosen packets.

Link control is ``link_up``. Taking the link down abandons the packet in
flight in both directions, and the partner's data link layer goes to
DL_Inactive. A ``retrain_req`` pulse from the switch stops both streams for
24 cycles, as Recovery would, with no packet lost.

Every packet the MAC places on the receive stream is also fed to a shadow
receiver with the switch's receive rules. The shadow gives the expected
ingress stream of the switch and its Bad TLP count exactly, and the MAC counts
the corrupted DLLPs and ``rx_err`` cycles it delivered. On the transmit side
the MAC checks every TLP's LCRC, records ACK and NAK DLLPs, and counts a replay
whenever the sequence number goes back.

Partner data link layer
-----------------------

The partner implements the data link layer of the PCI Express Base
Specification, non-flit mode:

* DL_Inactive, DL_Init with FC_INIT1 and FC_INIT2, and DL_Active. In DL_Init
  it sends its InitFC1 or InitFC2 set every 24 cycles. On entering DL_Active
  it sends an UpdateFC of every class.
* NEXT_TRANSMIT_SEQ, ACKD_SEQ, the replay buffer, the replay timer (1,500
  cycles unless a test sets it), REPLAY_NUM and its rollover, and the
  2,048-TLP window.
* NEXT_RCV_SEQ, NAK_SCHEDULED, the ACK latency timer (24 cycles unless a test
  sets it) that coalesces ACKs, an immediate ACK for a duplicate, and silent
  discard of a nullified TLP.
* Flow control. It advertises its credits (by default 32 posted headers and
  256 posted data credits, 32 non-posted headers and 16 data credits, and
  infinite completion credits), sends an UpdateFC when its layer above frees
  credits and on a 4,000-cycle timer, and gates its own TLPs on the switch's
  credits with the modular arithmetic of the specification.

The partner records an error when an ACK or NAK names a sequence number
outside the unacknowledged range and when a received TLP exceeds the credits
it advertised. It counts every event it caused or saw: TLPs sent and
replayed, ACKs and NAKs sent and received, Bad TLPs, LCRC and sequence
errors, duplicates, Bad DLLPs, nullified TLPs, replay timeouts and rollovers.
The layer above exchanges whole TLP bodies, as bytes or cocotbext-pcie
``Tlp`` objects. The partner's replay buffer contents at link down are kept
per link epoch in ``epoch_lost``.

Data link layer testbench
-------------------------

``dv/unit/dll`` holds the unit testbench of ``cs_dll``. ``test_dll.py`` builds
two configurations and runs every test in one simulator run per build:

=========  ====  =====  ======================================================
build      W     IS_UP  role
=========  ====  =====  ======================================================
dll_x8     16    0      slot
dll_x16    32    1      upstream port with the failover read port in use
=========  ====  =====  ======================================================

``dll_harness.py`` runs one coroutine per clock. At each rising edge it
samples the outputs, updates the models and drives the inputs for the next
cycle. Besides the MAC model and the partner, it models the units around the
data link layer:

* The egress sends TLP bodies on the transmit TLP stream, holds
  ``egr_dll_valid`` through each TLP, starts no TLP while ``dll_egr_active``
  is low, and takes the partner's credits from ``dll_cred_fc_*`` as the
  credit manager would.
* The ingress takes the receive TLP stream with a random ``ing_dll_ready``,
  discards TLPs marked ``dll_ing_bad``, and frees their credits.
* The credit manager advertises 16 headers and 128 data credits for posted
  and completion traffic and 16 headers and 16 data credits for non-posted
  traffic, adds freed credits to ``cred_dll_adv_*`` and pulses
  ``cred_dll_upd_req``.
* On the upstream build the failover engine drives ``fo_dll_hold``,
  ``fo_dll_rd_start``, ``fo_dll_rd_ready`` and ``fo_dll_purge``.

Every test checks, in every cycle, that no output handshake is active in
reset, that ``dll_cred_dl_active`` equals ``dll_egr_active``, that the commit
count never exceeds the TLPs accepted, and the stream rules above. When the
traffic has drained it checks that:

* the ingress received exactly the shadow receiver's TLPs, in order;
* the partner received exactly the TLPs the egress sent without nullify, in
  order, and one commit arrived for each of them;
* every ``dll_cred_fc_*`` report matches, in order, an InitFC or UpdateFC that
  reached the switch intact;
* the partner saw no protocol or credit error.

==============================  ===========================================
test                            what it adds
==============================  ===========================================
every_size_both_ways            memory writes with every payload from 4 to
                                512 bytes, reads and completions, both ways,
                                ingress ready 70%, no event reported
ingress_backpressure            ingress ready low for 1,500 cycles while the
                                partner sends up to its credits
mac_throttled_random            random mix with receive gaps and throttling
bit_flips_drops_duplicates      2% TLP flips and DLLP flips, drops and
                                duplicates both ways, an ``rx_err`` every
                                997 cycles, event counts against the models
heavy_error_rate                the same at 8%
nullified_tlps                  30% of egress TLPs nullified, nullified
                                copies ahead of 20% of partner TLPs
sequence_wrap_nak_oldest        4,110 TLPs each way, the TLP with sequence
                                number 4,095 corrupted once in each
                                direction, so the NAK names 4,094 and the
                                replay crosses the wrap
replay_timeout                  every ACK and NAK to the switch dropped until
                                two replay timeouts
replay_num_rollover             the same until five timeouts, one rollover
                                and one ``retrain_req``
replay_ram_single_error         one bit flipped in a replay buffer row of a
                                512-byte TLP, which is then NAKed
replay_ram_double_error         two bits flipped in that row
link_down_mid_tlp               link down while both streams are inside a
                                TLP, then link up and more traffic
reset_mid_traffic               ``rst_n`` in mid-traffic, a TLP beat and link
                                up in the first cycle after it
minimum_tlp_burst               600 minimum TLPs of all classes at link rate
dllp_burst                      bursts of 31 DLLPs on an unthrottled stream
replay_buffer_at_line_rate      64-byte writes with ACKs 1 us after each TLP
                                leaves, a beat in 97% of ready cycles and
                                97% of the link rate in TLP dwords
transmit_one_tlp_per_beat       1,200 minimum reads with ``tx_ready`` high
pause_after_every_beat          writes of 1, 2, W-1, W, W+1 and 128 dwords,
                                with and without a digest, the receive
                                stream paused for 60 cycles after each of
                                their beats in turn; every ingress beat
                                within 6 cycles of the receive beat that
                                completes it
one_beat_in_48_cycles           a 512-byte write at one receive beat in 48
                                cycles, the same bound
bad_tlps_after_pause            an LCRC failure and a nullified TLP paused
                                after their second beat, each closed bad
                                within the same bound
failover_read_back              upstream build only, see below
acknak_cases                    every model-checker counterexample in
                                ``dv/tests/cases/acknak_*.yaml``
==============================  ===========================================

Event checks
~~~~~~~~~~~~

``dll_err_evt`` bits are counted every cycle. In the fault tests the switch
must report exactly as many Bad TLP events as the shadow receiver counted,
exactly one Bad DLLP per corrupted DLLP it received, and one Receiver Error
per ``rx_err`` cycle. Replays are not fully predictable, because a NAK and a
timeout can meet, so the random tests require at least one replay event per
replay seen on the wire, no more replay timeouts than replays, one
``retrain_req`` per rollover event, and no Data Link Protocol, Flow Control
Protocol or Receiver Overflow error. The directed timeout tests require
exactly one replay timeout and one replay event per replay seen on the wire,
and one rollover per four replays.

Replay buffer faults
~~~~~~~~~~~~~~~~~~~~

The replay buffer RAMs are found by walking the DUT hierarchy for instances
with ``sim_inj_arm`` whose path contains ``rply``, ``replay`` or ``retry``, so
a banked buffer is covered as a whole. The test watches their write ports
while a 512-byte TLP enters them, arms a flip of bit 5 (or bits 5 and 6) of
the middle row written, and corrupts the TLP's first copy on the wire, so the
replay reads the flipped row. The single-bit test requires an unchanged
delivery and at least one SECDED single-bit event. The double-bit test
requires the TLP to arrive once with EP set, and a double-bit and an
uncorrectable internal error event.

Failover read port
~~~~~~~~~~~~~~~~~~

With ``fo_dll_hold`` high the partner acknowledges late (300 cycles) and the
link is taken down after 40 TLPs. The test then checks that the replay buffer
was kept, that the port stays in DL_Inactive while ``link_up`` returns, and
reads the buffer with ``fo_dll_rd_ready`` high 60% of the time. The TLPs read
must be a run of the sent TLPs in order, without sequence or LCRC dwords,
ending at the last committed TLP, starting no later than the partner's last
delivery and after every TLP whose ACK reached the switch 64 cycles or more
before link down. After ``fo_dll_purge`` the buffer must be empty and the
link must come up and carry traffic again.

``failover_split_held`` resumes such a port, reads its held TLPs, sends
copies of the older half with a free for each commit, and takes the link down
once the host has acknowledged some copies and at least three copies
behind them are not. The next read must return only the copies not
acknowledged, with ``dll_fo_split`` high. After one free a read must return
the copies left and ``dll_fo_split`` must stay high. Once those copies are
freed, ``dll_fo_split`` must be low and a read must return only the held
TLPs not copied.

Decisions
---------

The specification leaves the following open. The testbench and the checker
hold the design to these decisions.

===============================  =============================================
subject                          decision
===============================  =============================================
Bad TLP                          Reported for every TLP with a bad LCRC and
                                 for every out-of-sequence TLP that is not a
                                 duplicate, also while a NAK is scheduled.
                                 A duplicate is acknowledged and is no error.
Nullified TLP received           EDB with the inverted LCRC is discarded
                                 silently. EDB with any other LCRC, or an
                                 inverted LCRC without EDB, is a Bad TLP.
REPLAY_NUM                       Incremented by every replay, NAK or timeout,
                                 and cleared by an ACK or NAK that
                                 acknowledges a TLP. The fourth replay without
                                 progress rolls it over, pulses
                                 ``retrain_req``, reports Replay Rollover, and
                                 the replay still takes place.
Replay event                     ``CS_EVT_REPLAY`` pulses once per replay,
                                 whatever started it.
Receiver Error                   Counted once for every cycle in which
                                 ``rx_err`` is high.
Replay timer                     Longer than the 1 us ACK latency that sizes
                                 the replay buffer, so a partner that
                                 acknowledges within 1 us causes no timeout.
ACK latency                      Measured from the last dword of a TLP taken
                                 by the MAC to the ACK's first beat on the
                                 receive stream.
Data Link Feature exchange       Not used. The partner never sends a Data Link
                                 Feature DLLP and ignores one it receives, so
                                 scaled flow control stays off.
Flow control reports             ``dll_cred_fc_*`` reports received InitFC and
                                 UpdateFC DLLPs in arrival order. A report may
                                 be missing only where the DLLP queue kept a
                                 newer DLLP of the same kind.
Transmit in DL_Init              No TLP starts on the transmit stream while
                                 ``dll_egr_active`` is low, and no TLP is
                                 taken from the egress, except the rest of one
                                 whose first beat was already taken.
Ingress beats                    A beat presented on ``dll_ing_*`` is held,
                                 with its data, until ``ing_dll_ready`` takes
                                 it.
Link down                        ``dl_down`` is high within two cycles of
                                 ``link_up`` falling. The transmit no-gap rule
                                 holds only while ``link_up`` is high.
Link down on a slot              TLPs unacknowledged or waiting in the receive
                                 FIFO may be lost. TLPs sent after the link is
                                 up again are never lost, and nothing is
                                 delivered twice or out of order.
Replay buffer double-bit error   The replayed TLP leaves with EP set and a
                                 good LCRC, and the port reports an
                                 uncorrectable internal error and a SECDED
                                 double-bit event.
Failover read port               ``fo_dll_rd_start`` starts one pass over the
                                 unacknowledged TLPs, oldest first, in the
                                 format of the receive TLP stream.
                                 ``dll_fo_rd_done`` pulses after the last
                                 beat. ``dll_fo_unacked`` is non-zero while
                                 unacknowledged TLPs are kept, and
                                 ``fo_dll_purge`` empties the buffer.
Upstream port held               While ``fo_dll_hold`` is high and the replay
                                 buffer holds TLPs, the port stays in
                                 DL_Inactive even when ``link_up`` returns.
===============================  =============================================

Checker
-------

``dv/checkers/cs_dll_chk.sv`` is bound into every ``cs_dll`` and sees its
ports only. Its assertions:

============================  ===============================================
assertion                     rule
============================  ===============================================
a_tx_no_gap                   a beat in every ready cycle while a TLP is open
a_tx_one_tlp_start            at most one TLP start per beat
a_tx_one_start_per_segment    no TLP and DLLP start in one segment
a_tx_start_shape              a packet's first dword is valid, a DLLP is two
                              valid dwords with no ``eop``
a_tx_edb_on_eop               ``edb`` only with ``eop``
a_tx_no_tlp_start_inactive    TLPs start only in DL_Active while ``link_up``
                              is high
a_tx_acknak_order             ACK and NAK sequence numbers never go back
                              within a link epoch
a_active_not_down             ``dll_egr_active`` and ``dl_down`` exclusive
a_down_without_link           ``dl_down`` follows ``link_up`` low
a_egr_valid_held              the egress holds valid through a TLP
a_egr_first_beat_sop          a TLP's first beat carries ``sop``
a_egr_no_start_inactive       no TLP taken from the egress outside DL_Active
a_commit_not_above_accepted   a commit only with a TLP accepted and not yet
                              committed
a_ing_held                    an ingress beat is held until taken
a_ing_sop_outside_tlp         ``sop`` exactly on the first beat of a TLP
a_ing_first_beat_cnt          a first beat carries W - 1 dwords, or 1 to
                              W - 1 when it is also the last, or none when
                              it also ends a bad TLP
a_ing_later_beat_cnt          a later beat carries W dwords, or 0 to W when
                              it is the last
============================  ===============================================

Results
-------

The model tests run with ``python3 -m pytest dv/common/test_pcie_link.py``
(15 tests, no simulator). The data link layer tests run with
``python3 -m pytest dv/unit/dll``, one simulator run per build, with the
checker bound. Every test passes on both builds. The run takes about 145 s of
CPU, of which the two Verilator builds take about 75 s and the simulation
about 70 s.

=====================================  ============  ============
measurement                            dll_x8        dll_x16
=====================================  ============  ============
replay timer period                    5,022 cycles  5,018 cycles
link use, 64-byte writes, 1 us ACKs    0.999         1.000
transmit rate of minimum TLPs          1.000/cycle   1.000/cycle
600 minimum TLPs received              700 cycles    690 cycles
TLPs lost at link down (to switch)     0             2
TLPs lost at link down (to partner)    1             2
=====================================  ============  ============

The losses at link down are TLPs that were unacknowledged or waiting in the
receive FIFO when the link went down, which the decisions above allow.
