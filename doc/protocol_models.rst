Protocol models
===============

The ACK/NAK replay of the data link layer and the upstream failover handoff
are checked with Rumur before their RTL is written. Both models are explicit
state models at the smallest size at which requests collide. ``make model``
generates the verifiers in ``build/model``, compiles them with
``cc -O2 -mcx16`` and runs them with a limit of 300 s each. The target fails
if a model reports an error, leaves a cover property unhit, or runs out of
time, and also if the deliberate test fault described below is not reported.
Deadlock detection runs in the ``stuck`` mode, and each model has a
final rule that is enabled only when all work is finished, so a state with
no enabled rule is a deadlock.

ACK/NAK replay model
--------------------

The model (``model/acknak.m``) holds one transmitting and one receiving data
link layer joined by a lossy wire. The transmitter keeps NEXT_TRANSMIT_SEQ,
ACKD_SEQ, REPLAY_NUM, the replay timer and a replay buffer. The receiver keeps
NEXT_RCV_SEQ, NAK_SCHEDULED and a pending ACK, and hands good TLPs to the
transaction layer, which checks their order. The sequence arithmetic is the
12-bit arithmetic of the specification reduced to three bits.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - model
     - switch
   * - sequence number space
     - 8
     - 4096
   * - replay buffer
     - 3 TLPs
     - 16 or 32 KiB
   * - TLPs sent
     - 10 (wraps once)
     - unbounded
   * - TLPs on the wire
     - 2
     - link dependent
   * - DLLPs on the wire
     - 2
     - link dependent
   * - REPLAY_NUM
     - 2 bits
     - 2 bits

The wire corrupts or drops any TLP and drops or duplicates any DLLP. The
replay timer may expire whenever the buffer holds a TLP and no replay is in
progress, which also covers a timer that expires before a slow ACK. The
receiver sends an ACK or a NAK at any time after it owes one, which covers
every amount of ACK coalescing.

The transmitter replays as the data link layer does. Entries that an ACK or
NAK acknowledges during a replay, and that the replay has not yet resent,
stay in the buffer as held entries, and the replay resends them before it
reaches the oldest unacknowledged entry. A NAK during a replay restarts it
from the oldest unacknowledged entry unless held entries are still ahead of
it, in which case the replay goes on. A REPLAY_NUM rollover stops the replay,
drops the held entries and retrains, and the replay starts from the oldest
unacknowledged entry when retraining completes.

The model checks that every TLP reaches the receiving transaction layer
exactly once and in order, that an entry is purged from the replay buffer
only after its TLP was delivered, that the buffer always holds exactly the
TLPs between ACKD_SEQ and NEXT_TRANSMIT_SEQ besides the held entries, that
held entries exist only ahead of a running replay, and that from every state
all TLPs can still be delivered and acknowledged. Three cover properties must
be hit: a NAK whose replay starts at the oldest entry while the buffer spans
the wrap, a REPLAY_NUM rollover, and an entry acknowledged during a replay
that the replay still has to resend.

The model leaves out LCRC and DLLP CRC values (a corrupted packet is simply
marked bad), flow control, the DL state machine beyond retraining, and the
timer value. The link does not reorder packets, so none are reordered.

Failover handoff model
----------------------

The model (``model/failover.m``) contains the upstream side of the switch
step by step: the VOQs of one requesting slot (DS0) and one completing slot
(DS1), the egress grant and commit of both upstream paths, their replay
buffers and host credits, the upstream request tracker with its carrying-path
field, the ingress completion pipeline of both paths, the failover engine and
the completion synthesizer for the write-off. The host receives TLPs in
order, acknowledges them, returns credits and answers requests on the path
they came from while it is up, otherwise on the other one.

DS0 issues, in order: a posted write W1, a peer read R1 that ACS redirects to
the host and the host reflects to DS1, a read R1b answered in two
completions, an 8-byte FetchAdd F, a posted write W2 to the same address as
W1, and a read R2 that reuses the tag of F once F has completed. DS1 answers
each reflected read with a completion that travels upstream on its own bound
path. Both slots start on UP0 and always move together, as in active/standby
mode.

Each rule is one step of one unit (a grant, a commit, a header lookup, a
close, a tracker write, one step of the failover engine, one host action), and
the steps of different units interleave freely. This covers every relative
timing of the pipeline stages. The only stalls are the ones the architecture
states: the grant checks ordering, credits and a free tracker key, the commit
needs replay buffer room, a lookup that meets a locked entry waits, and the
failover stream has priority on the survivor while it transfers. The only
bypass is the forwarding of an in-flight tracker update to the next lookup of
the same port.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - model
     - switch
   * - upstream paths
     - 2
     - 2
   * - slots
     - 2 (DS0 requests, DS1 completes)
     - 8
   * - replay buffer per path
     - 2 TLPs (3 in the third run)
     - 32 KiB
   * - host credits per path and class
     - 1 posted header, 1 non-posted header
     - advertised by the host
   * - completions in flight per path
     - 1
     - link dependent
   * - ingress completion stages
     - header lookup, open, tracker write
     - per the pipeline
   * - DL-down events
     - 1, at any step (2 in the second run, 3 in the third)
     - any
   * - path returns
     - 1, at any step (2 in the second and third runs)
     - any
   * - held TLPs per path
     - 4
     - the replay buffer

The model checks that every non-posted request gets exactly one completion
and that it is the completion of that request, that only an AtomicOp is
written off, that a read returns at least the value of every earlier write of
its requester, that an AtomicOp runs at most once, that memory ends with the
last write, and that from every state every request can complete and every
tracker entry can be freed. The host checks the order of the posted writes
of DS0 as the testbench does. The first copies of the writes must land in
their original order, and a write must never land after a later write of
which no copy is still on its way to the host. A replayed write can thus land
again after a later write only while that later write is also being sent
again behind it.

``make model`` runs the model three times, each run made from the same file
with ``RB_SLOTS``, ``DOWNS``, ``RETURNS`` and ``PROGRAM`` changed. A DL-down
after the first is allowed only while a failover runs.

.. list-table:: Runs
   :header-rows: 1

   * - run
     - DL-downs
     - returns
     - replay buffer
     - program of DS0
   * - ``failover``
     - 1
     - 1
     - 2 TLPs
     - W1, R1, R1b, F, W2, R2
   * - ``failover_twice``
     - 2
     - 2
     - 2 TLPs
     - W1, R1b in one part, F, W2
   * - ``failover_thrice``
     - 3
     - 2
     - 3 TLPs
     - W1, W2, W3, F, R

In the second run the survivor can die during a transfer, and a path can
come back and die again. The peer read and the tag reuse are left out of it,
because with them the state space did not finish within 300 s. The third run
lets a path come back while both are down, take the transfer of the other
path's older TLPs and die again before it ends, after which either path
returns. Its three writes fill the replay buffer, so the path that dies again
can hold copies of the other path's oldest writes ahead of its own held writes
while the other path still holds the writes between them. W3 is a third
write to the address of W1 and W2, and R is a read with its own tag that must
return the value of W3.

Five cover properties must be hit in every run: a re-issued read, a
written-off AtomicOp, a survivor that dies during a transfer, a path that dies
in its own run holding copies ahead of its held TLPs, and a path that dies
while it takes the other path's TLPs, holding copies of them ahead of its own
held TLPs. A cover that needs more DL-downs than a run allows counts as hit
in that run.

The run ``failover_fault`` is a deliberate test fault. ``make model``
generates it from the file of the third run with one line changed, so that a
path that dies again always sends its whole buffer first, and the run passes
only if Rumur reports that a re-sent write landed after a later write.

Every held TLP leaves the dead buffer on its own, oldest first, when its copy
commits on the destination or when it is dropped as a non-posted request.
A path that dies again keeps the unacknowledged TLPs of its replay buffer,
followed by the held TLPs it had not yet sent, and the host has acknowledged
none of them. The model notes how many of them came from its last link. A
path that still holds TLPs comes up only while the other path does not also
hold TLPs, which an invariant checks. When the survivor dies during a
failover, both held buffers are sent before any read is re-issued or any
request written off. When the source of the running failover comes back and
dies again, the run starts again. A DL-down loses the completions on the
link, but not the Completer Aborts that the write-off injected into the
ingress, so no request is written off twice.

The model leaves out partial TLPs and nullification, MGMT traffic, directed
failover, active/active mode, the 512-cycle bound, the stale-completion
handling of more than one tag at once, and link training. A path comes back
in one step, so a resumed path that loses its link while training is
modelled as a path that dies again after its return. A path that comes back
carries traffic only as the destination of a failover. One that comes back
while its own failover runs on the other path therefore stands for the
switch keeping it in DL_Inactive and resuming it if the other path dies. The
model also lets a path that died again holding TLPs come back while the
other path is down, which the switch never resumes.

Results
-------

Measured by ``make model`` on the shared 8-core machine at a load average
that rose from 9 to 30 during the run, from other work.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - ACK/NAK replay (``acknak``)
     - 4,469,650
     - 30,635,379
     - 82 s
     - no error, all three covers hit
   * - failover handoff, one DL-down (``failover``)
     - 2,295,001
     - 11,403,542
     - 172 s
     - no error, all five covers hit
   * - failover handoff, two DL-downs (``failover_twice``)
     - 1,369,615
     - 5,979,041
     - 118 s
     - no error, all five covers hit
   * - failover handoff, three DL-downs (``failover_thrice``)
     - 626,911
     - 2,657,917
     - 54 s
     - no error, all five covers hit
   * - deliberate test fault (``failover_fault``)
     - 14,518
     - 38,653
     - 1 s
     - order error reported, as required

Most of the run time is the liveness proof, which runs on one thread, so a
two-core machine takes about as long. At a load average of about 70 neither
the first nor the second failover run finished its liveness proof within the
300 s limit, so the one-DL-down run is close to the limit on a busy machine.
The test fault runs on several threads and stops at the first error, so the
number of states it explores differs from run to run (up to about 21,000).
Before the restart of a run whose source dies again, the second run stopped
at a deadlock after 506,289 states (the case
``model_return_dies_during_write_off`` in ``dv/tests/cases``, which no test
runs, because only ``failover_*`` and ``acknak_*`` cases have scenarios).

Design rules
------------

Sequence numbers
^^^^^^^^^^^^^^^^

A received TLP whose sequence number is NEXT_RCV_SEQ minus 1 to 2048 (modulo
4096) is a duplicate. It is discarded and an ACK for NEXT_RCV_SEQ minus 1 is
scheduled. Any other sequence number that is not NEXT_RCV_SEQ is out of
sequence and schedules a NAK unless one is already scheduled. An ACK or NAK
whose sequence number lies outside ACKD_SEQ to NEXT_TRANSMIT_SEQ minus 1 is a
DLLP protocol error and changes nothing. The transmitter stops taking new
TLPs while NEXT_TRANSMIT_SEQ minus ACKD_SEQ is 2048 or more.

Replay and retraining
^^^^^^^^^^^^^^^^^^^^^

A NAK first purges the TLPs it acknowledges and then replays the rest from the
oldest. An ACK or NAK during a replay purges entries, but the replay still
resends those it has not yet reached, so the partner receives them as
duplicates and the sequence numbers on the wire never skip forward. A NAK
during a replay restarts it from the oldest unacknowledged entry once the TLP
being sent ends, unless the replay has not yet reached that entry, in which
case it goes on. REPLAY_NUM counts replays without forward progress and is
cleared by any ACK or NAK that purges an entry. When it rolls over, the replay
stops and the link retrains. Retraining loses every packet on the wire but
keeps the sequence numbers, the replay buffer and NAK_SCHEDULED, and the
replay starts from the oldest unacknowledged entry once the link is back.

Tracker lock
^^^^^^^^^^^^

A tracker entry is locked while a completion that hit it is in any stage
between the header lookup and the tracker write, on any port. A lookup on
another port that meets the lock waits. The next lookup on the same port uses
the forwarded count and keeps the lock, so the write of the earlier part does
not release it. A completion that closes bad gives up only its own hold.
Releasing the lock at the tracker write let a late part on the other path
match the same byte count, and the requester received two completions.

Replayed writes
^^^^^^^^^^^^^^^

Every unacknowledged posted write and completion of the dead replay buffer is
replayed in its original order, including those the host may already hold. A
replayed write can therefore land after a later write of its requester, but
only when the later write is also in the replayed run behind it, so the host
never keeps an older value. A check of the host must allow this and must not
require that every replayed write land before every later one.

Late completions and tag reuse
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

When a request is written off or a read is re-issued, its tracker entry is
quarantined once the requester has its completion. The entry keeps its key,
a completion that meets it is dropped and logged as unexpected, and a new
request with the same requester ID and tag is not granted. The quarantine
ends when every copy of the request that was sent has been answered, or when
the maximum host completion time has passed since the last copy was sent.
For a written-off AtomicOp or non-posted write there is one copy, so its
real completion ends the quarantine.

Held sources during failover
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Once the transfer of the dead replay buffer (step 4) has finished, the held
sources are bound to the survivor and their posted and completion queues are
released. Only their new non-posted requests stay held until the re-issue and
write-off (steps 5 and 6) have finished. While the failover stream waits for
non-posted credits, the egress serves the other queues. Holding completions
until the end deadlocked the failover: a re-issued peer read took the host
non-posted credit, the host returned it only when the reflected read
completed, and that completion was held behind the re-issue of the next read.

Survivor lost during a transfer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The transfer frees each entry of the dead buffer when its copy commits on the
survivor. If the survivor goes DL-down before the failover ends, its own
replay buffer holds the older TLPs. The engine then transfers that buffer
first and the rest of the earlier dead buffer after it, onto whichever path
comes back, and only then re-issues and writes off the requests of both
paths, so that no re-issued read passes a replayed write. A path that comes
back with its own untransferred buffer takes it after any older buffer, not
before.

A held TLP is freed by its own event, never by a count: its copy committing
on the destination, or its drop as a non-posted request. Freeing the oldest
held TLPs by count while the staging buffer drops the reads among them left
TLPs held whose copies had been sent.

Path lost again after its return
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A path that came back with held TLPs and dies again before all of them have
been sent keeps every TLP that the host has not acknowledged, in the original
order: the unacknowledged TLPs of its new link, then the held TLPs it had not
yet sent. It sends none that the host has acknowledged. When that path was
the source of the running failover, the run starts again. The Completer
Aborts of its write-off that are still in its ingress were injected there
and are not lost with the link, so each request is written off once and its
Completer Abort still answers it.

The next run sends the TLPs of such a path and those of the other path in
the original order, which depends on whose buffer was going first when the
path died again. When the other path's buffer was going first, the copies on
the new link are copies of the other path's oldest TLPs, and the held TLPs of
the path that died again are younger than every TLP the other path still
holds. The next run then sends the copies of the new link first, then the
TLPs that the other path holds, and then the held TLPs of the path that died
again. This also applies when the new link holds no copy, because the path
died before it sent the first one or after the host acknowledged all of them.
When the path's own buffer was going first, its whole buffer still goes first,
because every TLP of the other path is younger. Sending the whole buffer first
in both cases, and sending the three groups in both cases, each let a held
write reach the host after an older re-sent write.

A path that still holds TLPs does not come up while the other path is up and
also holds TLPs. It stays down, and its TLPs are failed over onto the other
path, so no two links send held TLPs at once.
