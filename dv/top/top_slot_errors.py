import cocotb

from model.config import BRIDGE_CONTROL
from model.tlp import CPL_UR, MRT_TO_RC, TYPE_CPL_LK, TYPE_MEM_LK, Tlp, make_mem_read, make_message
from top.scenario import REFERENCE, bring_up
from top.top_config import ERR_NONFATAL, dsp_requester, mark, messages
from top.traffic import HostRegions

SECONDARY_STATUS = 0x01C
RECEIVED_SYSTEM_ERROR = 1 << 30
BRIDGE_SERR_ENABLE = 1 << 17
LOCKED_TAG = 7
MESSAGE_WAIT = 600


class SlotCompletions:
    """Completions toward one slot for the given tags, taken before they
    reach the slot's endpoint, which did not send those requests."""

    def __init__(self, env, slot, tags):
        self.requester = int(env.endpoints[slot][0].pcie_id)
        self.tags = set(tags)
        self.seen = []
        env.ports[1 + slot].intercept = self.take

    def take(self, partner, body):
        if body[0] & 0x1E == 0x0A and int.from_bytes(body[8:10], "big") == self.requester and body[10] in self.tags:
            self.seen.append(Tlp(body))
            return True
        return False


@cocotb.test(skip=REFERENCE)
async def locked_read_answered_with_locked_completion(dut):
    """A slot's one-dword MRdLk to host memory is a request the switch does
    not forward, and its Unsupported Request answer is a CplLk, as the
    completion of a locked read must be."""
    env = await bring_up(dut, "locked_read_answered_with_locked_completion", modules=[0, 1])
    slot = 0
    regions = HostRegions(env)
    answers = SlotCompletions(env, slot, [LOCKED_TAG])
    request = bytearray(make_mem_read(regions.take("locked", 4096) + 0x40, 1, answers.requester, LOCKED_TAG).raw)
    request[0] = request[0] & 0xE0 | TYPE_MEM_LK
    env.partners[f"DS{slot}"].send(bytes(request))
    await env.wait_for(lambda: answers.seen, 2000, "the answer to the MRdLk")
    await env.cycles(100)
    env.ports[1 + slot].intercept = None
    completion = answers.seen[0]
    found = (completion.raw[0], completion.status, completion.completer_id, len(answers.seen))
    wanted = (TYPE_CPL_LK, CPL_UR, dsp_requester(slot), 1)
    problems = []
    if found != wanted:
        problems.append(f"MRdLk answered with (type byte, status, completer, count) ({found[0]:#04x}, {found[1]}, "
                        f"{found[2]:#06x}, {found[3]}), expected ({wanted[0]:#04x}, {wanted[1]}, {wanted[2]:#06x}, 1)")
    await env.drain()
    regions.report()
    problems += env.finish()
    assert not problems, "locked_read_answered_with_locked_completion: " + "; ".join(problems)


async def set_serr(env, bridge, enabled):
    control = await env.rc.config_read_dword(bridge, BRIDGE_CONTROL)
    control = control | BRIDGE_SERR_ENABLE if enabled else control & ~BRIDGE_SERR_ENABLE
    await env.rc.config_write_dword(bridge, BRIDGE_CONTROL, control)


async def clear_received_system_error(env, bridge):
    # the low half (I/O Base and Limit) is written back unchanged
    value = await env.rc.config_read_dword(bridge, SECONDARY_STATUS)
    await env.rc.config_write_dword(bridge, SECONDARY_STATUS, value & 0xFFFF | RECEIVED_SYSTEM_ERROR)


@cocotb.test(skip=REFERENCE)
async def slot_error_message_serr_gating(dut):
    """A slot's ERR_NONFATAL under every combination of SERR# Enable in the
    Bridge Control of the slot's bridge and of the upstream bridge: it is
    forwarded only when both are set, it sets Received System Error in the
    slot's bridge every time, and in the upstream bridge when the slot's
    bridge forwards it."""
    env = await bring_up(dut, "slot_error_message_serr_gating", modules=[0, 1])
    slot = 1
    function = 1 + slot
    dsp, usp = env.rc_dsp_id(slot), env.rc_usp_id()
    requester = int(env.endpoints[slot][0].pcie_id)
    problems = []
    for slot_serr in (False, True):
        for upstream_serr in (False, True):
            await set_serr(env, dsp, slot_serr)
            await set_serr(env, usp, upstream_serr)
            await clear_received_system_error(env, dsp)
            await clear_received_system_error(env, usp)
            start = mark(env)
            env.partners[f"DS{slot}"].send(make_message(ERR_NONFATAL, MRT_TO_RC, requester).raw)
            await env.cycles(MESSAGE_WAIT)
            forwarded = len(messages(env, ERR_NONFATAL, start, requester))
            slot_status = await env.apb_read(function, SECONDARY_STATUS)
            upstream_status = await env.apb_read(0, SECONDARY_STATUS)
            found = (forwarded, bool(slot_status & RECEIVED_SYSTEM_ERROR),
                     bool(upstream_status & RECEIVED_SYSTEM_ERROR))
            wanted = (int(slot_serr and upstream_serr), True, slot_serr)
            if found != wanted:
                problems.append(f"SERR# Enable slot {int(slot_serr)} upstream {int(upstream_serr)}: "
                                f"(forwarded, Received System Error in bridge {function}, in the upstream bridge) "
                                f"{found}, expected {wanted}")
    await env.drain()
    env.check()
    assert not problems, "slot_error_message_serr_gating: " + "; ".join(problems)
