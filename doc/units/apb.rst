APB bridge (cs_apb)
===================

``cs_apb`` is the APB slave of the service processor. It carries each access
from the ``pclk`` domain into the ``clk`` domain with a four-phase
request/acknowledge handshake built on ``cs_sync``, and hands it to the
register port of ``cs_cfg``. The address map, and what each reset does to an
access, are specified in doc/registers.rst.

Design
------

On the APB side a state machine starts a request in the setup phase of a
transfer. It captures the address, data and strobes, raises ``req``, and holds
PREADY low until the synchronized acknowledge rises. It then returns the read
data and error captured by the core side, drops ``req``, completes the
transfer, and waits for the acknowledge to fall before it accepts the next
transfer. Reads carry zero strobes.

On the core side a second state machine accepts a request when the
synchronized ``req`` is high, the synchronized ``alive`` flag of the APB side
is high, and it has seen ``alive`` low at least once since its own reset.
``alive`` is high while the APB side is out of reset and sees the core up.
It copies the held payload, presents it to ``cs_cfg`` until ``cfg_apb_done``,
stores the result, raises the acknowledge, and lowers it when ``req`` falls.
A third flag, ``held``, is high from the acceptance until the acknowledge
falls, and crosses back like the acknowledge. The APB side raises ``req`` only
while both are low.

========  =====================  ============================================
state     APB side (``pclk``)    core side (``clk``)
========  =====================  ============================================
0         idle                   idle
1         request raised         access presented to cs_cfg
2         response (PREADY)      acknowledge high, waiting for ``req`` low
3         waiting for ack low    (unused)
========  =====================  ============================================

Resets
------

``rst_n`` clears ``cs_rst_sync`` (``u_core_up``) in the ``pclk`` domain
asynchronously, so a pulse of any length is caught, and its output passes a
``cs_sync`` (``u_core_up_sync``) before any state reads it. The APB side
therefore sees the core reset on the second ``pclk`` edge after ``rst_n``
falls and its release on the fourth edge after ``rst_n`` rises, and every
flop sees the same value. While the core is seen in reset, the APB side
answers every transfer with PSLVERR and zero data and abandons a request that
waits for the core. A transfer that starts in the two cycles before the reset
is seen raises ``req`` and is abandoned like that. The core side resets its
acknowledge, so the APB side finds it low when it next looks.

The synchronizer of ``alive`` resets to one, and the core side arms only
once it has seen ``alive`` low. The APB side drops ``alive`` and ``req`` on
the same edge when it sees the core reset, and raises ``req`` again only
with ``alive`` high, so a request raised before the core reset, or after a
short one that the APB side had not yet seen, is never executed. The read data and error that the core side returns have no
reset, so a core reset in the cycle the APB side takes them cannot change
them.

``presetn`` reaches the bridge through ``u_apb_rst``, a ``cs_rst_sync`` in
``cs_switch``, so the APB flops leave reset together on the second ``pclk``
edge after its release. It resets the APB state machine, ``req`` and ``alive``.
The payload registers are not reset, so a request that the core has already
accepted keeps its payload and completes whole, and one that it has not
accepted is no longer offered. After the release the APB side answers no
transfer for six ``pclk`` cycles, long enough for a request that the core
took during a short reset to show on ``held`` and for the state of the core
reset to cross, and then waits until ``held`` and the acknowledge are low
before it raises a new request. Without that wait a ``presetn`` pulse
shorter than the core's access let the next transfer take the answer of the
access still in the core.

On the core side ``rst_n`` clears ``apb_cfg_valid`` and ``apb_cfg_write``.
The address, data and strobes toward ``cs_cfg`` keep their last value and are
only read while ``apb_cfg_valid`` is high.

Latency
-------

An access takes two ``clk`` edges to synchronize the request, four cycles in
``cs_cfg``, two ``pclk`` edges to synchronize the acknowledge and one
``pclk`` cycle for the response, about eight ``pclk`` cycles at 100 MHz.
The next transfer waits another four ``clk`` and two ``pclk`` edges for the
handshake to return to zero.

Interfaces
----------

The APB ports are those of doc/interface.rst. The core side is the
``apb_cfg_*`` group of ``cs_cfg`` (doc/units/cfg.rst).

Limits
------

``pclk`` must not be faster than ``clk``, because the core side must see
``req`` low between two requests and the wait after ``presetn`` counts
``pclk`` cycles for the core's. Only one access is in flight.

Verification
------------

``dv/unit/apb`` runs on the shared testbench of doc/units/cfg.rst.

================================  ================================================  ======
test                              what it checks                                    result
================================  ================================================  ======
vsec_access                       160 random VSEC accesses with cocotbext-apb,      pass
                                  the read-only window, PSLVERR cases, one
                                  release or quiesce pulse per write
presetn_in_traffic                ``presetn`` at 14 points of a write while         pass
                                  configuration reads continue; the register is
                                  old or new, never mixed; an access in the first
                                  cycle after the reset
rst_n_in_traffic                  ``rst_n`` at five points of a write, PSLVERR      pass
                                  during the reset and in the first cycle after
                                  it, reset values afterwards
config_and_apb_same_register      a configuration write and an APB write to         pass
                                  CT_EN at 60 relative offsets, including
                                  same-cycle meetings; the later grant wins
short_presetn_during_access       a 3.3 ns ``presetn`` while the core holds a       pass
                                  write, then a read in the first cycle after it;
                                  the read returns the written value
short_rst_n_during_request        a 1 ns ``rst_n`` just after the request rises,    pass
                                  at ``pclk`` 11.1 ns: PSLVERR, and the core
                                  executes nothing after the release
access_at_core_reset_edge         ``rst_n`` 100 ps before the edge that samples a   pass
                                  write's setup phase, with ``req_q`` set as the
                                  request branch sets it: PSLVERR, and the next
                                  two reads after the release complete within 20
                                  wait states
request_after_short_core_reset    a 2 ns ``rst_n`` ending 8 ns before the edge      pass
                                  that samples a write's setup phase: PSLVERR,
                                  the core executes nothing, and the register
                                  keeps its reset value
one_bit_outputs_after_reset       a write and then a read to an error register,     pass
                                  each followed by both resets; every one-bit
                                  output of ``cs_apb`` and ``cs_cfg`` is the
                                  same after the two resets
================================  ================================================  ======
