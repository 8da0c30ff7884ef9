Credit manager (cs_credit)
==========================

The credit manager holds both sides of PCI Express flow control for every
port with a link (UP0, UP1 and the slots, ``NL = NUM_SLOTS + 2``). On the
transmit side it counts the link partner's credits for the egress. On the
receive side it sets the limits that the switch advertises, asks the data
link layer for UpdateFC DLLPs and lends space of the shared pool. The
management port has neither and is not connected. Each port has one
``cs_credit_link`` and one ``cs_credit_local``, and the top level adds the
pool lending.

Partner credits
---------------

For every port and class the link module keeps CREDIT_LIMIT (8-bit header and
12-bit data counters) and CREDITS_CONSUMED. An InitFC1 or InitFC2 received
while the port is not in DL_Active sets the limit, and a zero field marks the
class infinite for that kind of credit. An UpdateFC received in DL_Active
replaces the limit of a finite class. While the port is not in DL_Active the
consumed counters stay at zero and no class offers credits.

=====================  =========================================================
output                 value
=====================  =========================================================
cred_egr_hdr_ok[c]     DL_Active, initialized, and infinite or
                       (CREDIT_LIMIT - CREDITS_CONSUMED) mod 256 is not zero
cred_egr_hdr_avail[c]  zero unless DL_Active and initialized, all ones for
                       infinite, otherwise (CREDIT_LIMIT - CREDITS_CONSUMED)
                       mod 256
cred_egr_data_avail    all ones for infinite, otherwise
                       (CREDIT_LIMIT - CREDITS_CONSUMED) mod 4096
=====================  =========================================================

A difference above half the counter range (128 headers, 2048 data credits)
can only come from a partner that lowered its limit, and is shown as no
credit. ``egr_cred_take`` adds one header and its data credits to
CREDITS_CONSUMED, ``egr_cred_give`` subtracts them after a rollback or
nullification. Both act in the cycle after they are presented, and a take and
a give of one class in the same cycle are both applied. The three outputs
are registered. Each is formed from the next values of the counters and the
link state of the current cycle, so a take or give shows in the next cycle
as before, while the offer opens and closes one cycle after DL_Active does.
The egress stops on ``dll_egr_active`` itself, so the late close offers
nothing it can take. The bound checker
asserts that the consumed counters never pass the limit of a finite class.

Local credits
-------------

Each port and class has a reservation (header and data credits, parameters
per port role) and a maximum. The space they need is
``min(D, ceil((D + 3H) / 4))`` cells, the bound of the shared buffer. After
reset the advertised limit equals the reservation. The module counts the
credits the ingress holds (``ing_cred_rx`` for a TLP it keeps, less
``voq_cred_ret`` at commit) and raises the limit by every credit that comes
back, whether by ``voq_cred_ret`` or by ``ing_cred_ret`` for a TLP that the
ingress dropped. A return with ``ing_cred_ret_held`` set is of a TLP that the
ingress reported kept before (a parked completion, Ingress (cs_ing), Park
slots), and it leaves the held count as a commit does. The outstanding credits of a queue, advertised but not yet
returned, therefore stay at its target.

While a port is not in DL_Active its limit is held at the target minus the
credits the ingress still holds, so the InitFC values after the link returns
leave room for TLPs buffered before it went down. ``cred_ing_rx_clr`` tells
the ingress to restart its received counters, and ``cred_ing_lim_*`` repeats
the advertised limits for the ingress's receiver overflow check. Local
credits are always finite.

UpdateFC requests
~~~~~~~~~~~~~~~~~

The credits returned since the last request of a class are counted. A
one-cycle ``cred_dll_upd_req`` is raised when they reach ``UPD_HDR_TH``
headers or ``UPD_DATA_TH`` data credits, when they have waited ``UPD_TIMER``
cycles, or at once when the partner is starved, that is when the credits it
was last told of are used up (no header, or fewer than 32 data credits, one
maximum payload). No request is made while the link is down, and requests of
one class are at least two cycles apart.

Pool lending
~~~~~~~~~~~~

The top level visits one (port, class) per cycle in turn. A queue asks for a
loan when its link is up, it holds no loan, and its cells in the buffer
(``sb_cred_used``) reach half the cells of its reservation. It asks for the
cells between the bound of its maximum and the bound of its reservation. The
loan is granted when it fits both the pool capacity not yet lent
(``POOL_CELLS`` less all loans) and ``sb_cred_pool_free``, and the limit rises
by the difference in header and data credits at once.

A loan is owed from the cycle it is granted. Credits freed by the queue's
commits and drops repay it first and reach the partner only once it is
repaid, so the extra credits are a burst that the partner gives back as its
cells come back, and no advertised credit is ever taken back.

The queue keeps only the cells that its debt still needs, the bound of its
reservation plus the debt less the bound of its reservation. After every
repayment the difference goes back to the pool (``local_lend_back``), two
cycles after the freed credits are presented, so a loan returns to the pool
cell by cell as the borrower's TLPs leave. When both the header and the data
debt are zero, the loan ends and the queue may borrow again on a later visit.

While the link is down nothing is advertised. Freed credits still repay the
debt, and the limit restarts at the reservation plus the debt less what the
ingress holds. The loan ends as soon as the credits the ingress holds fit the
reservation in a cycle without a received TLP, provided that no received TLP
can still be reported. That is the case when the data link layer's receive
drain is empty (``dll_cred_rx_drained``) and every received TLP that the
ingress has taken (``dll_cred_rx_start``) has been reported by
``ing_cred_rx`` or ``ing_cred_ret``. TLPs from the drain are therefore counted
against the loan, and the credits held never pass the reservation plus the
debt. Completions that the containment engine injects into the ingress are not
counted, so a contained slot that keeps receiving them still gives its loan
back as its TLPs are drained, and a slow one as they leave.

The count of open received TLPs is 5 bits wide per port. The ingress reports
nothing for a TLP that it ends silently (a nullified one), so such a TLP keeps
the count above zero until ``ing_cred_idle`` has been high for three cycles,
when the count is cleared. A full count holds its value until then. Both cases
can only hold a loan longer, never end it early.

A partner that stops sending while its link is up keeps the cells for the
borrowed credits it still holds, because advertised credits cannot be
revoked. The sum of all reservations and loans never exceeds the buffer, and a
partner can never send more than the space held for it.

Parameters
----------

============  ======================  ==========================================
parameter     default                 meaning
============  ======================  ==========================================
UP_RSV_HDR    32, 32, 32              upstream reservation, header credits of
                                      Cpl, NP, P (packed, P in the low byte)
UP_RSV_DATA   256, 32, 256            upstream reservation, data credits
UP_MAX_HDR    64, 64, 64              upstream maximum with a loan
UP_MAX_DATA   512, 64, 512            upstream maximum data credits
DS_RSV_HDR    16, 16, 16              slot reservation, header credits
DS_RSV_DATA   128, 16, 128            slot reservation, data credits
DS_MAX_HDR    32, 32, 32              slot maximum with a loan
DS_MAX_DATA   256, 32, 256            slot maximum data credits
POOL_CELLS    2848                    cells of the shared pool
UPD_HDR_TH    8                       returned headers that trigger a request
UPD_DATA_TH   64                      returned data credits that trigger one
UPD_TIMER     64                      cycles a returned credit may wait
============  ======================  ==========================================

With the defaults the reservations take 208 cells per upstream port and 104
per slot (1,248 cells), the loans at most as much again, and ``POOL_CELLS`` is
the rest of the 4,096 cells.

Ports beyond the unit interfaces
--------------------------------

All are per port, packed with port ``p`` at slice ``p``.

===================  ====  ======  ==============================================
signal               dir   width   meaning
===================  ====  ======  ==============================================
ing_cred_rx_valid    in    1       the ingress keeps a received TLP
ing_cred_rx_cls      in    2       its class
ing_cred_rx_data     in    6       its data credits
ing_cred_ret_valid   in    1       the ingress dropped a TLP, return its credits
ing_cred_ret_cls     in    2       its class
ing_cred_ret_data    in    12      its data credits
ing_cred_ret_held    in    1       the returned TLP was reported kept before
ing_cred_idle        in    1       the ingress holds no TLP it has taken and not finished
dll_cred_rx_start    in    1       the ingress takes the first beat of a TLP from
                                   the data link layer
dll_cred_rx_drained  in    1       the receive drain of the data link layer is
                                   empty after DL-down
cred_ing_lim_valid   out   1       the port is in DL_Active
cred_ing_lim_hdr     out   3*8     advertised header limit per class
cred_ing_lim_data    out   3*12    advertised data limit per class
cred_ing_inf_hdr     out   3       zero, local credits are finite
cred_ing_inf_data    out   3       zero
cred_ing_rx_clr      out   1       the port is not in DL_Active
===================  ====  ======  ==============================================

``sb_cred_used`` (``CS_NUM_CLS * CS_SB_CNT_W`` per port) carries the cells in use
per port and class from the shared buffer, and decides which queues may
borrow.

Verification
------------

dv/unit/credit runs the two-slot build with the bound checker cs_credit_chk,
which checks the partner bound per class, that every take was offered, that
the ingress never holds more than the target of a queue, and that loans stay
within the pool.

=====================  =========================================================
test                   checks
=====================  =========================================================
test_partner_credits   InitFC with finite and infinite classes, UpdateFC,
                       takes and gives, link restarts, outputs equal to the
                       specification's counters every cycle
test_local_credits     limits equal to a model of returns, drops, loans and
                       repayments, credits out never above the space of the
                       target, link restarts, at least one loan
test_update_requests   a starved partner gets a request within six cycles, a
                       single returned credit waits for the timer
test_pool_handover     with room for one slot loan, the first busy slot
                       borrows, its partner sends its whole allowance, the
                       loan is repaid from the credits of the freed cells and
                       the second busy slot borrows the same cells; the second
                       loan ends within four cycles of its link going down
test_loan_returned\_   a slot borrows 44 cells and its partner sends 24 writes
with_cells             of 8 data credits that are freed one every four
                       cycles; the cells lent fall with every free (at most
                       22 after ten frees) and reach zero when the debt is
                       repaid
test_loan_kept_for\_   a borrower loses its link with three writes still in
late_receive           the receive drain and an idle ingress; the loan stays
                       while they are in the drain and in the ingress, and
                       after their reports pass the reservation, and ends once
                       enough is freed
test_loan_ends\_       the ingress of a borrower whose link is down never goes
under_injected\_       idle; the loan ends within eight cycles of the last
completions            report of a received TLP, and a TLP that is never
                       reported holds it until the ingress settles
=====================  =========================================================

The bound checker also asserts that the credits the ingress holds never pass
the reservation plus the debt.

The local model of test_local_credits withholds freed credits while a loan is
owed, in the same way. In that test 290 loans were granted and repaid over
4,000 cycles.
