import cocotb

from model.config import SLOT_CPL_CA, SLOT_TRIG_REQ, VSEC, VSEC_SLOT_CTL
from model.tlp import CPL_CA, CPL_UR, make_mem_read, make_mem_write
from top.scenario import REFERENCE, bar_address, bring_up
from top.traffic import HostRegions

VSEC_SLOT_STS = VSEC + 0x060
SLOT_CONTAINED = 1 << 0
CAUSE_SHIFT = 4
DEFAULT_TRIGGERS = 0x0F
TRIG_POISONED = 1 << 2
TRIG_UNCORRECTABLE = 1 << 3
AER_UNCORRECTABLE_STATUS = 0x104
UNC_COMPLETER_ABORT = 1 << 15
UNC_UNSUPPORTED = 1 << 20
QUIET_CYCLES = 400


async def own_window_read(env, slot, tag, answered=True):
    """A read from the slot's module to the slot's own window, which the
    switch answers with Unsupported Request. A slot that the answer's error
    contains may never receive the answer."""
    module = env.partners[f"DS{slot}"]
    requester = int(env.endpoints[slot][0].pcie_id)
    seen = len(module.received)
    module.send(make_mem_read(bar_address(env, slot) + 0x40, 1, requester, tag).raw)
    if answered:
        await env.wait_for(lambda: len(module.received) > seen, 4000, f"slot {slot}: the answer to its read")
        answer = module.received[seen]
        assert answer[6] >> 5 == CPL_UR, f"slot {slot}: own-window read answered with status {answer[6] >> 5}"
    await env.cycles(QUIET_CYCLES)
    aer = await env.apb_read(1 + slot, AER_UNCORRECTABLE_STATUS)
    assert aer & UNC_UNSUPPORTED, f"slot {slot}: Uncorrectable Status {aer:#x}"
    return await env.apb_read(0, VSEC_SLOT_STS + 4 * slot)


@cocotb.test(skip=REFERENCE)
async def containment_default_triggers(dut):
    """With SLOT_CTL at reset an Unsupported Request answered to a slot's
    own request leaves the slot live and a poisoned write contains it. With
    the request-error trigger written the same request contains the slot."""
    env = await bring_up(dut, "containment_default_triggers", modules=[0, 1])
    for slot in (0, 1):
        value = await env.apb_read(0, VSEC_SLOT_CTL + 4 * slot)
        assert value == DEFAULT_TRIGGERS, f"SLOT_CTL[{slot}] reads {value:#x} after reset"

    # default policy
    status = await own_window_read(env, 1, 0x21)
    assert not status & SLOT_CONTAINED, f"slot 1 contained by an Unsupported Request, SLOT_STS {status:#x}"
    requester = int(env.endpoints[1][0].pcie_id)
    raw = bytearray(make_mem_write(bar_address(env, 0) + 0x100, bytes(range(32)), requester, 0).raw)
    raw[2] |= 0x40
    env.partners["DS1"].send(bytes(raw))
    await env.cycles(QUIET_CYCLES)
    status = await env.apb_read(0, VSEC_SLOT_STS + 4)
    assert status & SLOT_CONTAINED, f"slot 1 not contained by a poisoned write, SLOT_STS {status:#x}"
    assert status >> CAUSE_SHIFT & TRIG_POISONED, f"slot 1: cause in SLOT_STS {status:#x}"

    # request errors enabled by software
    await env.apb_write(0, VSEC_SLOT_CTL, DEFAULT_TRIGGERS | SLOT_TRIG_REQ, 0x1)
    status = await own_window_read(env, 0, 0x22, answered=False)
    assert status & SLOT_CONTAINED, f"slot 0 not contained by an enabled request error, SLOT_STS {status:#x}"
    assert status >> CAUSE_SHIFT & TRIG_UNCORRECTABLE, f"slot 0: cause in SLOT_STS {status:#x}"
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def peer_abort_keeps_requester_live(dut):
    """Slot 1 chooses Completer Abort for its synthesized completions and is
    contained by a malformed TLP. A read of slot 0 to slot 1's window is
    answered with Completer Abort, which slot 0's bridge logs, and slot 0
    stays live with SLOT_CTL at its reset value."""
    env = await bring_up(dut, "peer_abort_keeps_requester_live", modules=[0, 1])
    await env.apb_write(0, VSEC_SLOT_CTL + 4, DEFAULT_TRIGGERS | SLOT_CPL_CA, 0x1)
    regions = HostRegions(env)
    victim = int(env.endpoints[1][0].pcie_id)
    env.partners["DS1"].send(make_mem_write(regions.take("malformed", 4096), bytes(1024), victim).raw)
    await env.wait_for(lambda: env.ds.read("link_disable") >> 1 & 1, 400, "slot 1 contained")
    await env.cycles(50)

    module = env.partners["DS0"]
    requester = int(env.endpoints[0][0].pcie_id)
    seen = len(module.received)
    module.send(make_mem_read(bar_address(env, 1) + 0x100, 1, requester, 0x31).raw)
    await env.wait_for(lambda: len(module.received) > seen, 4000, "the answer to slot 0's read")
    answer = module.received[seen]
    assert answer[6] >> 5 == CPL_CA, f"read of a contained slot answered with status {answer[6] >> 5}"
    await env.cycles(QUIET_CYCLES)
    aer = await env.apb_read(1, AER_UNCORRECTABLE_STATUS)
    assert aer & UNC_COMPLETER_ABORT, f"slot 0: Uncorrectable Status {aer:#x}"
    status = await env.apb_read(0, VSEC_SLOT_STS)
    assert not status & SLOT_CONTAINED, f"slot 0 contained by a Completer Abort to its read, SLOT_STS {status:#x}"
    await env.drain()
    regions.report()
    env.check()
