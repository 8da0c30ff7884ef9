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
synchronized ``req`` is high, the synchronized out-of-reset flag of the APB
side is high, and it has seen ``req`` low at least once since its own reset.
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

``rst_n`` reaches the ``pclk`` domain through ``cs_rst_sync``, so its
assertion is seen at once and its release two ``pclk`` edges later. While it
is seen, the APB side answers every transfer with PSLVERR and abandons a
request that waits for the core. The core side resets its acknowledge, so the
APB side finds it low when it next looks. The synchronizer of ``req`` resets
to one, and the core side waits to see ``req`` low before it arms, so a
request that was raised before the core reset is never executed after it.

``presetn`` resets the APB state machine, ``req`` and the out-of-reset flag.
The payload registers are not reset, so a request that the core has already
accepted keeps its payload and completes whole, and one that it has not
accepted is no longer offered. After the release the APB side waits six
``pclk`` cycles, long enough for a request that the core took during a short
reset to show on ``held``, and then until ``held`` and the acknowledge are
low before it raises a new request. Without that wait a ``presetn`` pulse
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
one_bit_outputs_after_reset       a write and then a read to an error register,     pass
                                  each followed by both resets; every one-bit
                                  output of ``cs_apb`` and ``cs_cfg`` is the
                                  same after the two resets
================================  ================================================  ======
