Hot-plug slot control (cs_hp)
=============================

``cs_hp`` runs the standard hot-plug controller of every downstream slot: it
synchronizes the sideband inputs, turns their changes into Slot Status events,
drives slot power, PERST# and the indicators from Slot Control, completes
commands, and raises the hot-plug interrupt of each downstream bridge. The
registers themselves are in ``cs_cfg`` (doc/registers.rst).

Design
------

The four sideband inputs of every slot pass through one ``cs_sync``.
Presence, the attention button and the MRL sensor are then debounced: each
takes a new level once the synchronized input has held it for the number of
cycles in HP_DEBOUNCE (``cfg_hp_debounce``), so a bouncing contact gives one change
and a shorter pulse none. The power fault is a logic output of the power
controller and is used as synchronized. A registered copy of each of these
levels and of each slot's DL_Active gives the edges: a rising attention button sets Attention Button Pressed, a
change of presence sets Presence Detect Changed, a change of the MRL sensor
sets MRL Sensor Changed, a rising power fault sets Power Fault Detected, and
a change of DL_Active sets Data Link Layer State Changed. For four cycles
after reset the debounce takes its inputs directly and the edges are ignored,
so the inputs found at reset are the starting state and raise no event.

Slot power is on while Power Controller Control is 0, the MRL is closed and
no power fault is latched, and never in the four cycles after reset, so a slot
whose MRL is open or whose power fault is high at reset is not powered for a
moment before its inputs have passed the synchronizer. A high power fault input sets the slot's fault
latch, which removes power at once. The latch clears when Power Controller
Control is 1 (off) and the fault input is low, so power returns only after
software has turned the slot off and on again. Power Controller Control itself
keeps the value software wrote.
PERST# is asserted whenever power is off and released ``PERST_CYCLES``
cycles after power comes on. The indicator outputs follow the indicator
control fields one cycle after a write. Every Slot Control command starts a
counter of ``CMD_CYCLES`` cycles that sets Command Completed when it
expires.

The debounced presence of every slot also goes to the containment engine as
``hp_slot_present``, where any change contains the slot until software
releases it. The error unit gets ``hp_err_present``, high while both the
synchronized and the debounced presence are high, and drops the Surprise Down
of a slot whose module is seen missing (doc/units/err.rst).

The hot-plug interrupt condition of bridge k is a level: Hot-Plug Interrupt
Enable and any status bit with its enable set (Command Completed with its own
enable). It is shown as Interrupt Status, and ``cs_cfg`` gates it with
Interrupt Disable and turns it into INTx messages.

========================  =======  =========================================
parameter                 default  meaning
========================  =======  =========================================
NUM_SLOTS                 8        slots
CMD_CYCLES                64       Slot Control write to Command Completed
PERST_CYCLES              256      power on to PERST# release
========================  =======  =========================================

HP_DEBOUNCE resets to 1,600,000 cycles, 4 ms at 400 MHz, which covers the
bounce of a mechanical contact. Every debounced line counts the cycles its
input has differed from its level in a 21-bit counter and takes the input once
the count reaches the setting less one, so a setting lowered while a count
runs ends that count at once. The setting is registered on its way to the
counters, so a write takes effect one cycle late. ``cs_switch`` passes its own
``PERST_CYCLES`` to ``cs_hp``. The shipped builds keep its default of
40,000,000 cycles, the 100 ms that the PCI Express Card Electromechanical
Specification requires from stable power to the release of PERST#, and the
top-level tests build it with 512. The unit tests use a ``PERST_CYCLES`` of
32 and write 8 to HP_DEBOUNCE after reset.

Interfaces
----------

The sideband ports are those of doc/interface.rst. The other signals:

================  =====  ============  ===========================================
signal            dir    width         meaning
================  =====  ============  ===========================================
dll_hp_dl_active  in     NUM_SLOTS     DL_Active of each slot port
cfg_hp_*          in     see cs_cfg    Slot Control, Slot Status, command pulse
cfg_hp_debounce   in     21            HP_DEBOUNCE, stable cycles before a new level
hp_cfg_set        out    NUM_SLOTS*6   status set pulses, ``CS_HP_SET_*``
hp_cfg_state      out    NUM_SLOTS*2   MRL sensor state and presence
hp_cfg_intx       out    NUM_SLOTS     hot-plug interrupt condition
hp_slot_present   out    NUM_SLOTS     debounced presence, for cs_cont
hp_err_present    out    NUM_SLOTS     synchronized and debounced presence both high
hp_err_sp_evt     out    1             pulse: any slot event
================  =====  ============  ===========================================

Limits
------

A contact that bounces for longer than the HP_DEBOUNCE setting between two
stable levels still sets its status bit more than once. The status bits are
sticky, so software sees one event either way. Debounce delays every
presence, button and MRL event and the MRL power cut by the HP_DEBOUNCE
setting. A setting of 0 acts as 1.

Verification
------------

``dv/unit/hp`` runs on the shared testbench of doc/units/cfg.rst, with
HP_DEBOUNCE at 8. The reset value of HP_DEBOUNCE, a setting written over APB
and a bouncing contact on the full switch are covered by the top-level test
``presence_debounce``, and the PERST# delay of the top level by
``perst_release_delay`` (doc/verification.rst).

==========================  ========================================================  ======
test                        what it checks                                            result
==========================  ========================================================  ======
sideband_events             presence, button, MRL, power fault and DL_Active          pass
                            events and states, power removal on MRL open
power_and_indicators        Power Controller Control, PERST# delay, indicators,       pass
                            Command Completed
hotplug_interrupt           no INTx while the enabled events have not occurred,       pass
                            INTx message on presence change, Interrupt Disable,
                            deassert on clear
reset_with_sideband         inputs present at reset raise no event, an open MRL or    pass
                            a fault at reset never lets power on
debounce_and_power_fault    short presence pulses change nothing, bounces then a      pass
                            firm insertion give one change, a fault removes power
                            with Power Controller Control on, off then on restores
                            it, a fault still present keeps it off
==========================  ========================================================  ======
