Failover engine (cs_fover)
==========================

The failover engine binds every source of upstream traffic to one of the two
upstream paths, moves sources between live paths on command, and runs the
failover sequence when a path goes DL-down. The sources are the slots and
MGMT. The ingresses of UP0 and UP1 have no upstream traffic and stay bound to
UP0, unheld.

The engine is split into three modules.

================  ============================================================
module            contents
================  ============================================================
cs_fover          bindings, moves, holds, the failover run, status
cs_fover_xfer     staging buffer of the replay transfer, failover stream
                  output and re-issue offer
cs_fover_walk     tracker walk pipeline, re-issue header, write-off
================  ============================================================

Bindings
--------

In active/standby mode every source is bound to the active path. In
active/active mode each slot follows its bit of the affinity table and MGMT
follows ``cfg_fo_mgmt_path``. A directed move command overrides the binding of
one source, until the redundancy mode, the active path or that source's
affinity bit changes.

A source changes path through a move or through a failover. A move starts
when the source's target path differs from its binding, the target path is in
DL_Active, the old path is either in DL_Active or clean (replay buffer empty,
egress idle, and no tracked request on it), and no failover is running from
the old path. The move goes through these states.

======  =====================================================================
state   action
======  =====================================================================
STOP    Every class of the source is held on ``fo_xb_hold`` for
        ``CS_DESC_RD_LAT + 3`` cycles (SETTLE), so that the crossbar has
        answered every request of the source. One of them covers the hold
        register. At the end the old path's next sequence number
        (``dll_fo_seq_next``) and its egress's count of issued and uncommitted
        descriptors (``egr_fo_pend``) are noted.
COMMIT  Waits until the old path has taken that many more sequence numbers,
        or its egress is idle (``egr_fo_idle``). Every TLP of the source
        issued on the old path has then committed, or has been rolled back
        to its queue. The next sequence number is noted again.
WAIT    Waits until the host has acknowledged every sequence number below the
        one noted (``dll_fo_seq_acked``), or the old replay buffer is empty.
        The binding then changes and the hold is released in the same cycle.
======  =====================================================================

Traffic of other sources on the old path does not delay the move beyond the
host's acknowledgement of the TLPs sent before it. The move is abandoned, and
the binding kept, when the target changes back or the paths stop allowing it.

Failback is an ordinary move: when a dead path returns, the sources whose
target it is move back to it.

Failover run
------------

Every DL-down of an upstream port keeps its replay buffer (``fo_dll_hold`` is
high on both ports), and the port stays in DL_Inactive until the engine
pulses ``fo_dll_purge``. A dead path has work when its buffer holds
unacknowledged TLPs, when the tracker has entries on it, or when a source is
bound to it. A dead path without work is purged once its DL-down is
``DOWN_SETTLE`` (3) cycles old, and may then come back. The wait covers the
statuses that follow the DL-down late. A TLP that the data link layer numbers
in the DL-down cycle shows on ``dll_fo_unacked`` one cycle later, a path
rewrite in flight reaches ``ort_fo_path_count`` two cycles later, and
``dll_fo_split`` follows the freeze of the replay buffer, which an ACK taken in
the last live cycle delays by two cycles. A dead path is resumed, or counts as
clean for a move, only after the same wait.

The engine runs one failover at a time, from a dead path with work (the
source) onto a path in DL_Active (the destination).

=====  ===========================================================================
state  action
=====  ===========================================================================
DRAIN  Sources bound to the source path are held in all classes. The run waits
       until the source egress has rolled back (``egr_fo_idle``) and the
       source port's receive drain has ended (``dll_fo_rx_drained``) with its
       ingress empty (``ing_fo_idle``) for ``ING_DRAIN`` (3) cycles, so that
       every completion the dead port had received has reached the tracker.
       When the receive side or the ingress is still busy ``DRAIN_WAIT``
       (256) cycles after the egress rolled back, the run goes on without
       them, FO_STS bits 15:8 count the event, and ``fo_ing_discard`` tells
       the dead ingress to drop every TLP that finishes in it until the port
       is up again, except the injected write-off completions.
WAIT   Directed mode only. ``fo_err_sp_evt[1]`` pulses on entry, FO_STS bit 1
       is set, and the run waits for ``cfg_fo_proceed``. A run onto the path
       that came back after both were down skips this state, because there is
       no choice to make.
XFER   ``fo_dll_rd_start`` pulses and the held buffer is read from its oldest
       TLP. Posted requests and completions go to the destination's failover
       stream in their original order. Non-posted requests are dropped. The
       held TLPs are freed (``fo_dll_free``) in read order, each when its copy
       commits on the destination (``egr_fo_commit``) or when it is dropped.
       The read of a split source covers its last link only, and the run
       then returns to IDLE (see Both paths down).
WALK   Entered when the last TLP read has been taken by the destination
       egress, and the dead ingress, if told to discard, is empty or has had
       ``DISCARD_WAIT`` (15) cycles to drop what it held.
       In that cycle every source bound to the source path is bound to the
       destination and its posted and completion classes are released. Every
       source on the destination has its non-posted class held until the run
       ends. The tracker walk of the source path then
       re-issues every read on the failover stream and writes off every
       AtomicOp and non-posted write. The run waits until the walk has
       visited every entry of the source path and every copy sent has
       committed. When the other path still has held TLPs to send, the run
       returns to IDLE at the end of XFER instead, and its walk waits (see
       Both paths down).
END    The source path is purged, the non-posted holds are released, the
       failover count is incremented and ``fo_err_sp_evt[0]`` pulses.
=====  ===========================================================================

The run is abandoned when the destination leaves DL_Active. A TLP whose
first beat the egress has taken is still presented to its end, because the
egress must see every TLP whole, and then the staging buffer is flushed. A
read in progress is drained and discarded. The source keeps the TLPs whose
copies have not committed on the destination, and its tracker entries.
Copies that had committed are in the destination's held buffer, so every TLP
is held exactly once. This holds for a run on the path's own link too. A
destination that came back while both paths were down and still holds TLPs
of its first link keeps the copies its host has not acknowledged apart from
them when it dies (a split port). Both paths down gives the order in which
they are sent next. Sources already moved to the destination are then held
because their path is dead. Entries already rewritten to the destination
belong to it, and its own failover handles them. No run starts until every
copy sent has either committed or been rolled back by the destination's
egress.

A written-off entry stays on the dead path until its Completer Abort passes
the tracker. The path is not walked again while it stays down, and the tracker
never returns a written-off entry to a walk again, also when its path comes
back and goes down once more, so every entry is written off once. If entries
are still tracked on it
``ANSWER_WAIT`` (1024) cycles after its walk ended, FO_STS bit 6 (UP0) or 7
(UP1) is set until they are gone or the path is up again. The dead path is
purged at the end of its run in either case.

Both paths down
---------------

When no path is in DL_Active, upstream traffic is held. A path whose MAC
reports ``link_up`` while no path is in DL_Active, and that still holds work,
is resumed (``fo_dll_resume``). It trains with its held TLPs kept apart from
its new sequence numbers, and once it is in DL_Active the engine runs its own
run on it. The run reads its held TLPs and sends them on its own failover
stream, and once every transfer has ended it walks the tracker entries that
its old link carried, re-issuing
its reads onto it and writing off the rest. The tracker returns no entry whose
request was sent on a link that is still up, so the re-issues that a failover
from the other path moved onto it and the requests it sent since it came back
are not sent again. Every source bound to the path is held in all classes
until the held TLPs are across and every copy has committed and freed its held
TLP, and in the non-posted class until the walk has ended. The copies may use
the reserve of the data link layer's replay buffer, and new TLPs must not.

The TLPs held by the two paths form one list of ranges, oldest first. A
dead path holds its held range. A path that came back and died again before
its own transfer ended (split) also holds the copies kept from its last
link, its last link's range, ahead of its held range. A live path always
sends the oldest range, so a path that dies keeping unacknowledged copies of
its last link holds the oldest TLPs, and the range it keeps goes to the
front of the list. The rest of the list keeps its order. A path that keeps
nothing of its last link leaves the list as it was. The new range is placed
once the DL-down has settled.

The order is kept in ``run_ahead_q``, one bit for each pair of a range of
UP0 and a range of UP1, which is set while the UP0 range is ahead. A path's
last link's range is always ahead of its own held range, so the four bits
give every order of up to four ranges. The oldest range is the front range
(the last link's range while ``dll_fo_split`` is high) of the path whose
front range is ahead, or that of the only path with a range.

=============================  ==============================================
oldest range belongs to        next step
=============================  ==============================================
the path that came back        its own run reads the range onto its own link
the dead path                  a failover run reads the range onto the path
                               that came back, or onto a live path
=============================  ==============================================

The data link layer ends the read of a split port after its last link's
range, on either link, and frees that range first. The port stays split
until every TLP of that read has been freed. A run that reads a last link's
range therefore returns to IDLE at the end of XFER and moves no source, and
the next read takes whichever range is then the oldest. A run abandoned
before the range has crossed leaves the path split, and the next read of it
takes the rest of the range. A held range is read, walked and purged as
usual.

For example, UP0 dies holding its held range H0, and UP1 dies holding copies
of the front of H0, which become its held range H1 at the front. UP0 comes
back, takes part of H1 and dies, so its copies become its last link's range
L0 and the list is L0, H1, H0. If UP1 then comes back, takes part of L0 and
dies, both paths are split and the list is L1, L0, H1, H0. Whichever path
comes back next sends the four ranges in that order, reading its own and
taking the other path's in turn.

A split path whose last link's range is not the oldest (the other path holds
copies of its front) takes the other path's range first. If it dies during
that transfer with copies on its link that its host has not acknowledged,
its data link layer keeps them on that link, ahead of its last link's range.
They are the oldest TLPs. The engine notes the path at the settle of its
DL-down (``run_extra_q``, while ``dll_fo_seq_next`` and ``dll_fo_seq_acked``
show an unacknowledged TLP), sends them first by a failover run from it, and
does not resume it while it holds them, because its data link layer can
keep no further range. When both paths hold such copies, those of the path
that died last go first. A path that died behind the other path's range
with nothing left on its link keeps its place in the list.

Every transfer ends before either walk starts. A run whose transfer ends while
the other path still has held TLPs to send returns to IDLE without walking.
A failover run that stopped so starts its walk later directly, without DRAIN,
and ends with the purge as usual. The walks of the two paths follow the last
transfer in either order. Every source bound to the path that came back is
held in all classes until every transfer has ended, and in the non-posted
class until both walks have ended. A re-sent posted write therefore reaches
the host before any later write of its requester, and every re-issued read
follows every replayed posted write, whichever path returns and in either
mode.

Only one path is resumed at a time, so that every transfer runs on one link.
A resumed path whose link drops before it is in DL_Active is held again by
its data link layer and needs a new resume, so it never comes up holding TLPs
while the other path was resumed in the meantime. A split path is resumed
like any other. When both links report ``link_up`` in the same cycle, the
path holding the oldest range is resumed. A path is not resumed while the other one trains,
either because it was resumed (from the cycle of its ``fo_dll_resume``) or
because it held nothing and needs no resume. The path left down keeps its held TLPs, stays in DL_Inactive, and is
failed over onto the returning path like any dead path, in the order above.
No failover is started from a path that has been resumed and is still
training, because it will send its held TLPs itself.

Replay transfer
---------------

The read port of the source path is registered and written into a staging
buffer of 16 beats (``cs_ram_1r1w``, 16 x 1040 bits). A TLP becomes visible
to the output only when its last beat has arrived good, so a copy that the
data link layer marks ``dll_fo_rd_bad`` is discarded whole and the poisoned
copy read next takes its place. A TLP whose header was damaged
(``dll_fo_rd_lost``) is not read again and is lost.

The transfer relies on three properties of the read stream of each data link
layer, which its own page states and its checker asserts:

* a beat is presented only while a read runs, from ``fo_dll_rd_start`` to
  ``dll_fo_rd_done``;
* the beats form whole TLPs, so ``dll_fo_rd_sop`` is set exactly on the first
  beat presented after a last beat taken, or after the start;
* ``dll_fo_rd_done`` comes between TLPs, in a cycle without a beat.

A flush therefore leaves the staging buffer until the next run's read
presents the first beat of a TLP, and the keep decision of a later beat
always comes from that first beat.

Every TLP read leaves a token in a queue of 32, in read order: a drop token
for a non-posted request or a lost TLP, a commit token for a copy. The queue
frees the held TLP of its oldest token, a drop token at once and a commit
token once a copy has committed. The read stops while the queue has fewer
than three free places. When the run is abandoned, tokens of copies that
the egress never took, or that a dead destination rolled back, are
discarded with every token behind them, so those TLPs stay held. The
egress reports a commit one cycle after the copy leaves it, when a dead
destination may already read idle, so a commit arriving in that cycle is
counted before the tokens are discarded. No run starts, and a walk does not
end, while tokens are left.

The output register is filled from the RAM one cycle ahead, so consecutive
beats leave without gaps and a TLP of up to five beats is presented whole once
its first beat is offered.

The class of each TLP (posted, or completion for Cpl and CplLk) and its data
credits, ``ceil(Length / 4)`` for a TLP with data, go with its first beat on
``fo_egr_cls`` and ``fo_egr_dcred``. The egress takes a failover TLP ahead of
every queue once its transmitter is idle and the host has credits for it.

Re-issue and write-off
----------------------

The walk pipeline has four stages and takes one tracker entry per cycle.

=====  =======================================================================
stage  work
=====  =======================================================================
1      walk response registered (entry, header, kind, remaining bytes)
2      bytes already returned: request byte count minus remaining count
3      address of the first missing byte, low 32 bits and carry
4      new header: Length, First and Last DW BE, address (upper dword plus
       carry for a 4 DW header)
=====  =======================================================================

A read with nothing returned is re-issued with its original header. Otherwise
the new read covers exactly the bytes from the first missing byte to the last
byte of the original request, with the original requester ID, tag, TC and
attributes. A re-issued read is offered on the failover stream as a single
beat of class non-posted while the destination has a non-posted header credit
(``cred_fo_np_ok``), so the egress keeps serving its queues while the host
withholds that credit. Once offered it is held until taken. The cycle after
the egress takes it, ``fo_ort_rw_valid`` rewrites the entry to name the
destination.

The non-posted credits of the destination are reserved for the re-issued
reads. Every source bound to the destination has its non-posted class held
from the start of the run (DRAIN) when the source path has tracked requests,
and from the start of the walk otherwise, until the run ends. A directed run
waiting for PROCEED holds nothing. The first read is offered ``RSV_SETTLE``
(7) cycles after the walk starts, once every request granted before the hold
has taken its credits. No regular request can then take a credit that a re-issued read
is waiting for, so each read goes out with the first credit the host
returns.

An entry of kind non-posted write or AtomicOp is passed to the completion
synthesizer on ``fo_cont_wo_*`` with the source path as its port, and the
synthesizer injects a Completer Abort into that port's ingress. An entry
whose tracker row failed its check (``ort_fo_walk_bad``) is written off the
same way whatever its kind, and ``fo_cont_wo_bad`` tells the synthesizer to
ignore its address.

An entry can change while it waits in the pipeline, for example when a
completion of a redirected peer request retires it. Stage 4 therefore asks the
tracker again before it offers the entry. ``fo_ort_chk_idx`` names the entries
of stages 3 and 4, and one cycle later ``ort_fo_chk_live`` tells whether each
is still keyed, not quarantined, due and on the walked path, and ``ort_fo_chk_rem``
gives its remaining byte count. Stage 4 uses the stage 3 answer in its first
cycle and its own answer after that.

===============================  =============================================
answer                           action
===============================  =============================================
entry gone                       dropped, with no rewrite and no mark
read whose remaining count has   sent round the pipeline again with the new
changed                          count, through a one-entry redo register that
                                 enters stage 1 ahead of the walk
unchanged                        offered
===============================  =============================================

The answer is taken again in every cycle a read is offered, so an offered
read whose entry is gone or changed is withdrawn, until the egress takes it.
The egress commits to a failover TLP only when its first beat is taken, so
the withdrawal costs it neither a credit nor an entry. A write-off, once
shown, is kept until the synthesizer takes it.

In the cycle after a re-issue or a write-off is taken, ``fo_ort_cp_valid``
names its entry on ``fo_ort_cp_idx``, because the request now has one more
copy owed a completion, and the tracker quarantines its key until that copy
is answered.

Holds
-----

.. list-table::
   :header-rows: 1

   * - condition
     - classes held
   * - the source is moving
     - all three
   * - the source is bound to a dead path
     - all three
   * - the source is bound to the destination of a run that is walking
       the tracker, or that is draining or transferring from a path with
       tracked requests
     - non-posted
   * - the source is bound to a path that came back while both paths were
       down, and the other path still has held TLPs to send
     - all three
   * - the source is bound to a path that came back while both paths were
       down, and whose own walk has not ended
     - non-posted
   * - the source is bound to the destination of a failover whose walk waits
       for the other path's transfer
     - non-posted

When no path is up, every source is held. ``fo_xb_hold`` and ``fo_xb_bind``
leave the engine from flops, so a hold follows the conditions above one
cycle late. A binding never changes while its hold is off.

Configuration and status
------------------------

N is ``NUM_SLOTS``, and sources are numbered like the ports (slot ``k`` is
source ``2 + k``, MGMT is ``N + 2``).

====================  =====  ======  ==============================================
signal                dir    width   meaning
====================  =====  ======  ==============================================
cfg_fo_mode_aa        in     1       0 active/standby, 1 active/active
cfg_fo_auto           in     1       failover mode, 1 automatic, 0 directed
cfg_fo_active         in     1       active path in active/standby mode
cfg_fo_affinity       in     N       path of each slot in active/active mode
cfg_fo_mgmt_path      in     1       path of MGMT in active/active mode
cfg_fo_move_valid     in     1       pulse: directed move command
cfg_fo_move_src       in     4       source to move, ``2`` to ``N + 2``
cfg_fo_move_path      in     1       path to move it to
cfg_fo_proceed        in     1       pulse: continue a directed failover
fo_cfg_bind           out    N+3     binding of every source
fo_cfg_held           out    N+3     the source has a class held
fo_cfg_move_busy      out    1       a move is in progress
fo_cfg_move_done      out    1       pulse: a source was rebound by a move
fo_cfg_move_reject    out    1       pulse: a move command named no upstream
                                     source or a path not in DL_Active
fo_cfg_status         out    32      FO_STS
fo_err_sp_evt         out    2       pulses: bit 0 failover done, bit 1
                                     directed failover waits for PROCEED
mac_fo_link_up        in     2       ``link_up`` of the UP0 and UP1 MACs
dll_fo_active         in     2       the upstream path is in DL_Active
dll_fo_rply_empty     in     2       the path's replay buffer holds no
                                     unacknowledged or held TLP
dll_fo_split          in     2       the path holds copies kept from its
                                     last link ahead of its held range
dll_fo_seq_next       in     24      per path, the sequence number its next
                                     TLP will take
dll_fo_seq_acked      in     24      per path, the last sequence number the
                                     host acknowledged
egr_fo_idle           in     2       the path's egress has no issued but
                                     uncommitted descriptor
egr_fo_pend           in     10      per path, the issued and uncommitted
                                     descriptors of its egress
dll_fo_rx_drained     in     2       the path is down and its receive drain
                                     has ended
ing_fo_idle           in     2       the path's ingress holds no unfinished
                                     TLP
fo_ing_discard        out    2       the dead path's ingress drops what it
                                     holds
ort_fo_path_count     in     22      tracked entries carried per path
fo_xb_bind            out    N+3     binding of every source, to the crossbar,
                                     from a flop
fo_xb_hold            out    3(N+3)  per source and class: offer no UP head,
                                     from a flop
cred_fo_np_ok         in     2       the path's partner has a non-posted
                                     header credit
====================  =====  ======  ==============================================

The replay read port (``fo_dll_*``, ``dll_fo_*``), the failover stream
(``fo_egr_*``, ``egr_fo_ready``, ``egr_fo_commit``), the tracker walk (``fo_ort_*``,
``ort_fo_*``) and the write-off port (``fo_cont_wo_*``, ``cont_fo_wo_ready``)
are described with the units that own them. The engine has two copies of the
read port and the stream, one per upstream port, packed UP0 first.

===========  ===================================================================
FO_STS bits  value
===========  ===================================================================
0            a failover run or a move is in progress, a path that came
             back while both were down has not finished its own run, or a
             failover's walk waits for the other path's transfer
1            a directed failover waits for PROCEED
3:2          DL_Active of UP0 and UP1
5:4          the path is down and still holds unacknowledged TLPs or tracked
             requests
7:6          entries written off by the walk of the down path are still
             tracked ``ANSWER_WAIT`` cycles after the walk
15:8         runs that stopped waiting for the dead port's receive side or
             ingress after ``DRAIN_WAIT`` cycles, saturating
31:16        failover runs completed, wrapping
===========  ===================================================================

Latency
-------

The first replayed TLP is offered to the destination egress when the dead
egress has rolled back and the dead port's receive side and ingress have been
empty for ``ING_DRAIN`` cycles, or ``DRAIN_WAIT`` cycles after the rollback
at the latest, plus four cycles for the read start, the read port and the
staging buffer, plus the beats of the first TLP. The egress adds its own wait
for the transmitter and for credits, and the data link layer four cycles to
the MAC. The first re-issued read is offered ``RSV_SETTLE`` cycles after the
walk starts.

Figures measured by the unit testbench, whose stand-in egress grants a
failover TLP in the cycle it is offered, and whose stand-ins report the
receive drain ended 5 cycles after DL-down and the ingress empty 12 cycles
later:

.. list-table::
   :header-rows: 1

   * - measurement
     - test
     - result
   * - DL-down to the first replayed beat at the MAC, 32 KiB of 512-byte writes
       held
     - ``failover_first_replay_full_buffer``
     - 35 cycles
   * - transfer rate of five-beat TLPs
     - ``failover_first_replay_full_buffer``
     - 0.83 beats per cycle
   * - re-issue of 300 reads, at one TLP per two cycles of the egress
     - ``failover_300_reads``
     - 598 cycles
   * - DL-down to the read start when the dead ingress never empties
     - ``failover_stuck_ingress_given_up``
     - 258 cycles
   * - DL-down to the last of six re-issued reads, with one non-posted credit
       returned 40 cycles after each take and slots on the survivor asking for
       every credit
     - ``failover_reissue_keeps_credits``
     - 237 cycles

Limits
------

A move waits for the host's acknowledgement of every TLP sent on the old
path before the source stopped, not only of the source's own TLPs, so it
takes at least the host's ACK latency.

A path that holds the other path's copies ahead of its last link's range is
not resumed. When only its link returns, it stays down with its link up
until the other path's link returns. When the other path is then resumed,
is itself split behind them, and dies while it takes them with copies
unacknowledged on its link, both paths hold such copies and neither is
resumed, so upstream traffic stays held. That takes four DL-downs, each
during a transfer (``split_path_dies_behind_other_range`` covers the first
three).

A path that came back as the source of the last transfer takes the transfer
from the other path before its own. Its own held TLPs stay in its replay
buffer ahead of the copies, and the space of copies the host acknowledges is
not reused until the held TLPs are freed. A transfer larger than the room
left therefore waits for its own run, which comes after it. This was found
by reasoning and has not been seen in a test.

A TLP still in the receive side or the ingress of a dead port when the run
gives up on it is dropped only when it finishes in the ingress, and the run
waits at most ``DISCARD_WAIT`` cycles for that.

While a run from a path with tracked requests lasts, sources that were already
on the destination cannot send non-posted requests. With 300 reads to
re-issue the walk alone lasts about 600 cycles, longer when the host returns
non-posted credits slowly.
