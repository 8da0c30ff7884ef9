Crossbar (cs_xbar)
==================

The crossbar joins the ordering queues of all ``NS = NUM_SLOTS + 3`` sources
to all ``NE = NUM_SLOTS + 3`` egresses. It carries candidates from the queues
to the egresses, requests from the egresses to the queues, descriptors back,
and commits and rollbacks to the source that owns the entry. It also fans out
the open-TLP bus of every ingress (``ing_xb_ct`` to ``xb_egr_ct``). It holds
no descriptor state. Egress e serves target 0 (UP) for e = 0 and 1, and
target e - 1 otherwise.

Candidates
----------

Egress e sees, for every source and class, the registered candidate of that
source's queue for its target. An upstream egress sees a source only while
``fo_xb_bind`` binds the source to it and ``fo_xb_hold`` does not hold that
source and class. The gating is combinational, so the candidate vector that
an egress sees in cycle r+1 already reflects a request accepted in cycle r and
a queue can be requested in consecutive cycles.

Requests and answers
--------------------

==========  ================================================================
cycle       action
==========  ================================================================
r           egress requests (source, class), the source's arbiter picks one
            egress, the queue accepts or refuses
r+1         the source reads and corrects the descriptor
r+2         ``xb_egr_req_done`` to every egress that asked in cycle r,
            ``xb_egr_req_acc`` and the descriptor to the winner
==========  ================================================================

Each source has a round-robin arbiter over the egresses that ask it in a
cycle. The winner is forwarded to the source as ``xb_voq_req_*``. The losers
and the requests that an upstream egress makes for a source that is not bound
to it, or that is held, are answered with ``done`` and no ``acc`` in the same
cycle as the winner. Binding and holds never refuse a request of a slot or
MGMT egress. Answers therefore come in order per egress, exactly
``CS_DESC_RD_LAT`` cycles after the request. The descriptor crosses with its
header parity field unchanged and is checked at the egress.

A posted request for a source that offers the egress's target a broadcast in
that cycle (``voq_xb_bc_offer``) skips the arbiter and goes to the source's
take port as one bit of ``xb_voq_bc_req``. The take port accepts any number of
targets in a cycle and answers on ``voq_xb_bc_acc``, ``voq_xb_bc_idx`` and
``voq_xb_bc_desc`` with the same latency, so the egress sees the same answer
timing on either path. A broadcast answer is never uncorrectable.

Commits and rollbacks
---------------------

A commit or rollback of egress e for source s appears on port e of source s
(``xb_voq_commit_*`` and ``xb_voq_rb_*``) in the same cycle. Every source has
one commit and one rollback port per egress, so no transfer waits.

Ports
-----

The egress side follows the unit interfaces, with egress e at slice e of every
vector and ``xb_egr_cand`` of egress e holding source s, class c at bit
3s + c. The queue side is described with the ordering queues, with source s at
slice s and commit port e of source s at slice ``s*NE + e``.

==================  =====================  ====================================
signal              width                  meaning
==================  =====================  ====================================
ing_xb_ct           NS*CS_CT_W             open-TLP bus of every ingress
xb_egr_ct           NS*CS_CT_W             the same, to every egress
==================  =====================  ====================================

Limits
------

The request path from the egress register through the source arbiter to the
accept of the queue is combinational in cycle r. It contains an 11-way
round-robin choice and the candidate lookup of the queue.

Verification
------------

The testbench in dv/unit/xbar models the sources in Python (random candidate
vectors and answers two cycles after each forwarded request) and checks the
egress side. The bound checker ``cs_xbar_chk`` checks one forwarded request per
source, the answer latency and order, that a descriptor comes only with
``acc``, and that an upstream egress is served only by bound sources.

=====================  =======================================================
test                   what it shows
=====================  =======================================================
candidates             per-egress candidate vectors and data credits, binding
                       and holds, the open-TLP fan-out
requests               random requests from every egress, forwarding, answers in
                       order with their descriptors, round-robin share
commits_rollbacks      routing of commits and rollbacks to their source port
refused_unbound        requests of an upstream egress for unbound or held
                       sources are refused, those of other egresses are
                       forwarded
broadcast_takes        posted requests for an offered broadcast reach the take
                       port beside a forwarded request, and each taker gets
                       the take port's answer
=====================  =======================================================
