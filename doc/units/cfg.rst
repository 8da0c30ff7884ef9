Configuration space (cs_cfg)
============================

``cs_cfg`` holds the Type 1 functions of the switch, serves every
configuration request that reaches the management port, and keeps the
vendor-specific capability. It also aggregates INTx from the slots and the
hot-plug controllers, and gathers PME_TO_Ack. The AER registers, the counters
and the service-processor interrupt live in ``cs_err``, which ``cs_cfg``
reaches over an internal register port. The register map is in
doc/registers.rst.

Design
------

The unit is four modules.

==============  ==============================================================
module          contents
==============  ==============================================================
cs_cfg          register-port arbiter and pipeline, read-data merge, wiring
cs_cfg_fn       one Type 1 function: header, power management, PCI Express
                Capability, ACS; one instance per bridge
cs_cfg_vsec     the VSEC registers owned by the configuration space
cs_cfg_mgmt     management port: decode, configuration requests and their
                completions, INTx aggregation, PME_TO_Ack, output arbiter
==============  ==============================================================

Every register access, from a configuration request or from APB, passes the
same four-stage pipeline. The arbiter in front of it takes at most one access
per cycle and gives a configuration request priority over APB. In the first
stage (``_p1``) the function index and dword address select the owner (a
function, the VSEC, or ``cs_err`` for AER and the counters), and writes take
effect at the end of the cycle. Each owner registers its read data in the
second stage with zeros when it was not selected, the third stage ORs them,
and the fourth stage hands the result to the completion builder or to the APB
bridge. Because writes land in stage one, a read that follows a write in the
next cycle sees it.

The management port stage registers an incoming TLP, decodes it in the next
cycle (kind, target function, Unsupported Request conditions, and the slot
whose secondary bus range holds the requester bus number), and acts on it from
the decoded register. A configuration request is issued to the pipeline only
when no other is in flight, and its completion waits in a register until the
MGMT ingress takes it, so at most one request is open. Messages are consumed
at one per cycle. The output arbiter gives fixed priority to the completion,
then ``cs_err`` messages, then INTx, then PME_TO_Ack, and holds its register
until ``ing_cfg_ready``.

INTx aggregation
~~~~~~~~~~~~~~~~

Each slot has four virtual wires, set and cleared by Assert_INTx and
Deassert_INTx messages from the slot and cleared while its link is down. Wire
x of slot k drives pin (x + k) mod 4 of the upstream bridge, because bridge k
is device k on the internal bus. The hot-plug interrupt of bridge k is its
INTA and drives pin k mod 4, unless its Interrupt Disable bit is set. A
register holds the level last sent upstream for each pin, and any difference
sends one Assert or Deassert message (routed local, from the upstream bridge's
ID), lowest pin first.

PME_TO_Ack gathering
~~~~~~~~~~~~~~~~~~~~

PME_Turn_Off at the management port starts a gather and records the slots
whose link is up at that moment. PME_TO_Ack from slot k marks k, including an
acknowledge that arrives before the broadcast reaches the management port. One
PME_TO_Ack leaves upstream once every recorded slot has acknowledged or lost
its link, and the marks are then cleared.

Hot reset from the host
~~~~~~~~~~~~~~~~~~~~~~~

``up_hot_reset`` (the registered OR of both upstream ports' hot reset inputs)
clears every bridge register that is not sticky, in every cycle in which it is
high, ahead of any write in the same cycle. The Target Link Speed of Link
Control 2 is sticky and kept. A write in that cycle raises no Retrain Link or
Slot Control command pulse. The management port clears the captured ID of the
upstream bridge, the INTx levels last sent upstream (without a Deassert
message, because the host's port drops its wires when its link goes down) and
a PME_TO_Ack gather in progress. The VSEC is not touched. The AER registers
are sticky and live in ``cs_err``, which only discards its pending message
requests.

Latency
-------

========================================  ======
path                                      cycles
========================================  ======
TLP taken to decoded register             2
decoded request to register write         1
decoded request to ``cfg_ing_valid``      5
register write to ``cfg_br``              1
APB access at the core side to done       4
INTx message to message valid             3
========================================  ======

Storage
-------

All registers are flip-flops, about 200 bits per function and 100 for the
VSEC. No array reaches the RAM-wrapper threshold.

Interfaces
----------

The management port follows doc/unit_interfaces.rst. The signals below are
added by this unit.

=====================  =====  ============  ================================================
signal                 dir    width         meaning
=====================  =====  ============  ================================================
apb_cfg_valid          in     1             APB access from cs_apb, held until done
apb_cfg_write          in     1             it is a write
apb_cfg_addr           in     16            APB byte address
apb_cfg_wdata          in     32            write data
apb_cfg_strb           in     4             byte strobes
cfg_apb_done           out    1             pulse: the access completed
cfg_apb_rdata          out    32            read data with ``done``
cfg_apb_err            out    1             with ``done``: PSLVERR
up_hot_reset           in     1             a hot reset received from the host, registered
dll_cfg_dl_active      in     NP            DL_Active per port, NP = NUM_SLOTS + 2
mac_cfg_link_speed     in     4*NP          speed each link trained to, the ports'
                                            ``*_link_speed`` inputs
mac_cfg_link_width     in     6*NP          width each link trained to, the ports'
                                            ``*_link_width`` inputs
cfg_br                 out    NF*200        bridge configuration, NF = NUM_SLOTS + 1
cfg_ct_en              out    NP            cut-through enable per port
cfg_int_bus            out    8             internal bus number
cfg_usp_id             out    16            captured ID of the upstream bridge
cfg_link_dis           out    NP            hold the link disabled (VSEC for UP, Link Control for DS)
cfg_retrain            out    NP            pulse: retrain the link
fo_cfg_status          in     32            FO_STS as doc/registers.rst defines it
cfg_fo_mode            out    4             MODE bits 3:0
cfg_fo_affinity        out    NUM_SLOTS     AFFINITY
cfg_fo_proceed         out    1             pulse: continue a directed failover
cfg_fo_move            out    1             pulse: directed move
cfg_fo_move_src        out    4             source of the move, numbered as the ports (MGMT is NUM_SLOTS + 2, 15 is none)
cfg_fo_move_path       out    1             target path of the move
cont_cfg_status        in     NUM_SLOTS*16  SLOT_STS per slot
cfg_cont_trig_en       out    NUM_SLOTS*4   trigger enables per slot
cfg_cont_ca            out    NUM_SLOTS     synthesized status per slot, 1 is CA
cfg_err_req_trig       out    NUM_SLOTS     TRIG_REQ per slot, to cs_err
cfg_cont_release       out    NUM_SLOTS     pulse: release the slot
cfg_cont_quiesce       out    NUM_SLOTS     pulse: quiesce the slot
hp_cfg_set             in     NUM_SLOTS*6   slot status set pulses (``CS_HP_SET_*``)
hp_cfg_state           in     NUM_SLOTS*2   MRL sensor and presence state
hp_cfg_intx            in     NUM_SLOTS     hot-plug interrupt condition of bridge k
cfg_hp_slot_ctl        out    NUM_SLOTS*16  Slot Control
cfg_hp_slot_sts        out    NUM_SLOTS*16  Slot Status
cfg_hp_ctl_wr          out    NUM_SLOTS     pulse: a Slot Control command was written
cfg_hp_debounce        out    21            HP_DEBOUNCE
cfg_err_acc_*          out    see cs_err    register port to cs_err, stage one
err_cfg_rdata          in     32            its read data, stage two
cfg_err_fn_ctl         out    NF*6          reporting enables per function (``CS_FNCTL_*``)
cfg_err_fn_id          out    NF*16         requester ID per function
err_cfg_devsts_set     in     NF*4          Device Status set pulses
err_cfg_sts_set        in     NF*4          Status and Secondary Status set pulses (``CS_STSSET_*``)
err_cfg_ecrc_chk       in     NF            AER ECRC Check Enable
err_cfg_msg_*          in     1, 128        message of cs_err to send upstream, valid/ready
cfg_err_evt            out    64            Unsupported Request or Poisoned TLP Received found by the configuration space
cfg_err_hlog_valid     out    1             with ``cfg_err_evt``
cfg_err_hlog           out    128           header of that request
=====================  =====  ============  ================================================

Decisions
---------

The completion of a configuration write to the upstream bridge carries the
bus and device numbers that the write itself supplies. The internal bus is
recognized by its bus number only once the upstream bridge's Secondary Bus
Number is non-zero, because the root port below which the switch sits always
has a non-zero secondary bus. INTx and PME_TO_Ack identify their slot by the
requester bus number and are dropped when no downstream bridge claims it.
Messages other than INTx, PME_Turn_Off and PME_TO_Ack are dropped without an
error. A slot's error messages never reach the management port, because the
slot's ingress passes them upstream itself (doc/units/ing.rst). A poisoned
configuration write is answered with Unsupported Request and not applied. The
management port raises Poisoned TLP Received for it, with its header, when the
write is otherwise supported, and Unsupported Request alone when it is also
unsupported, because Unsupported Request takes precedence (PCI Express Base
Specification, Revision 4.0, section 6.2.3.2.3). The Link Status speed and
width show what the MAC reports for the port (``mac_cfg_link_speed`` and
``mac_cfg_link_width``, registered once in cs_cfg), and the upstream bridge
shows UP0's while UP0 is active and UP1's otherwise.

Limits
------

One configuration request is open at a time, which bounds configuration
throughput to one request per about eight cycles. Coalescing of repeated
INTx transitions is by level, so a deassert and a reassert of one pin that
both happen before the first message leaves produce no message.

Verification
------------

The configuration space, the APB bridge, error logging and hot-plug control
share one testbench (``dv/unit/cfg/tb_cs_periph.v``) that joins the four
units as the top level does, and one Python register model
(``dv/unit/cfg/periph_env.py``) written from doc/registers.rst. The bound
checkers ``cs_cfg_chk``, ``cs_apb_chk``, ``cs_err_chk`` and ``cs_hp_chk`` run
in every test. With the parameter ``WITH_CONT`` set, the testbench also holds
the containment engine, which then drives SLOT_STS and the containment events
(doc/units/cont.rst). The MGMT ingress takes completions with random backpressure.
The environment writes 8 to HP_DEBOUNCE after reset, and the model holds that
value in place of the reset value.

======================  ========================================================  ======
test                    what it checks                                            result
======================  ========================================================  ======
reset_values            every implemented dword of all nine functions and the     pass
                        VSEC against the model, completer IDs
random_access           700 random reads and byte-masked writes, then a full      pass
                        read-back
unsupported_and_aer     device 1 function 1 and devices beyond the last slot,     pass
                        Type 1, long and poisoned requests get UR; AER status,
                        first error pointer, header log hold and re-arm; a
                        poisoned write to a bridge logs Poisoned TLP
                        Received, a poisoned unsupported one UR only;
                        ERR_NONFATAL with UR reporting on
intx_and_pme            swizzled INTx aggregation, link-down release, each of     pass
                        the four upstream wires asserted and deasserted alone
                        with one message each, two wires released by one link
                        drop, PME_TO_Ack gathering
reset_in_traffic        ``rst_n`` with a request in the input stage               pass
hot_reset_from_host     300 random accesses and an AER log, then a hot reset;     pass
                        every register and the VSEC against the model
slots4                  the first three tests and ``hot_reset_from_host`` on      pass
                        the four-slot build
======================  ========================================================  ======
