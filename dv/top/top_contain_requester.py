import cocotb
from cocotb.triggers import RisingEdge

from model.config import SLOT_CPL_CA, VSEC_SLOT_CTL
from model.tlp import CPL_CA, Tlp, make_mem_read, make_mem_write
from top.scenario import REFERENCE, bar_address, bring_up
from top.top_contain import SLOT_CONTAINED, slot_status
from top.traffic import HostRegions

TRIGGERS_ALL = 0x0F
REQUESTER, TARGET = 0, 1
HELD_TAGS = (1, 2, 3)
LATE_TAG = 4


async def watch_disable(env, disabled):
    """The first cycle of ds_link_disable of every slot, from now on."""
    clock = RisingEdge(env.dut.clk)
    while True:
        bits = env.ds.read("link_disable")
        for slot in range(env.slots):
            if bits >> slot & 1:
                disabled.setdefault(slot, env.cycle)
        await clock


@cocotb.test(skip=REFERENCE)
async def completer_abort_leaves_requester_live(dut):
    """Slot 0 has three reads outstanding to slot 1, which holds its
    answers. Slot 1 chooses Completer Abort, sends a malformed TLP and is
    contained, and slot 0 then reads slot 1 once more. All four reads of
    slot 0 end with Completer Abort, which answers slot 0's own requests
    and so leaves slot 0 live."""
    env = await bring_up(dut, "completer_abort_leaves_requester_live", modules=[0, 1, 2, 3])
    await env.apb_write(0, VSEC_SLOT_CTL + 4 * TARGET, TRIGGERS_ALL | SLOT_CPL_CA, 0x1)
    regions = HostRegions(env)
    requester = int(env.endpoints[REQUESTER][0].pcie_id)
    window = bar_address(env, TARGET)
    held, answers = [], []

    def hold(partner, body):
        if body[0] & 0xDF == 0x00 and int.from_bytes(body[4:6], "big") == requester:
            held.append(body)
            return True
        return False

    def take(partner, body):
        if body[0] & 0xBF == 0x0A and int.from_bytes(body[8:10], "big") == requester:
            answers.append(Tlp(body))
            return True
        return False

    env.ports[1 + TARGET].intercept = hold
    disabled = {}
    cocotb.start_soon(watch_disable(env, disabled))
    env.ports[1 + REQUESTER].intercept = take
    for tag in HELD_TAGS:
        env.partners[f"DS{REQUESTER}"].send(make_mem_read(window + 0x100 * tag, 16, requester, tag).raw)
    await env.wait_for(lambda: len(held) == len(HELD_TAGS), 2000, "slot 1 holding three reads")

    # the Length field says 8 dwords while 16 follow
    malformed = bytearray(make_mem_write(regions.take("malformed", 4096), bytes(64),
                                         int(env.endpoints[TARGET][0].pcie_id)).raw)
    malformed[3] = 8
    env.partners[f"DS{TARGET}"].send(bytes(malformed))
    await env.wait_for(lambda: env.ds.read("link_disable") >> TARGET & 1, 2000, "slot 1 contained")
    contained_at = env.cycle
    env.partners[f"DS{REQUESTER}"].send(make_mem_read(window + 0x100 * LATE_TAG, 16, requester, LATE_TAG).raw)
    for _ in range(40):
        if len(answers) > len(HELD_TAGS):
            break
        await env.cycles(100)
    await env.cycles(200)

    problems = []
    statuses = {answer.tag: answer.status for answer in answers}
    if statuses != {tag: CPL_CA for tag in HELD_TAGS + (LATE_TAG,)}:
        problems.append(f"slot 0's reads ended with statuses {statuses}, Completer Abort expected")
    env.ports[1 + TARGET].intercept = None
    env.ports[1 + REQUESTER].intercept = None
    status = await slot_status(env, REQUESTER)
    if status & SLOT_CONTAINED or env.ds.read("link_disable") >> REQUESTER & 1:
        problems.append(f"slot 0 contained, SLOT_STS {status:#010x}, slot 1 contained at cycle "
                        f"{contained_at}, slot 0's link disabled at cycle {disabled.get(REQUESTER)}")
    else:
        data = env.rng.randbytes(64)
        address = regions.take("after", 4096)
        endpoint = env.endpoints[REQUESTER][0]
        await endpoint.mem_write(address, data)
        if await endpoint.mem_read(address, 64) != data:
            problems.append("slot 0 read back other data after the Completer Aborts")
    await env.drain(limit=20000)
    regions.report()
    env.check()
    assert not problems, "completer_abort_leaves_requester_live: " + "; ".join(problems)
