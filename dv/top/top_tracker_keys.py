import cocotb
from cocotb.triggers import RisingEdge, with_timeout

from model.tlp import Tlp, make_mem_read
from top.scenario import REFERENCE, bring_up, enumerate_and_enable
from top.top_completion_drops import HeldReads, check_answers, split_answer
from top.traffic import HostRegions

REUSED_TAG = 9
EARLIER_TAGS = (1, 2, 3, 4, 5, 6)
HOT_RESET_CYCLES = 12
ANSWERED_PARTS = 5
REUSE_ROUNDS = 8


def forget_requests(env):
    """The modules are reset with their slots, so they forget their requests."""
    for function in env._functions()[1:]:
        for queue in function.rx_cpl_queues:
            while not queue.empty():
                queue.get_nowait()
        function.tag_active = [False] * len(function.tag_active)
    for name in env.port_names[2:]:
        env.partners[name].upper.clear()


@cocotb.test(skip=REFERENCE)
async def hot_reset_tracked_read_tag_reused(dut):
    """Slot 0's read of host memory is partly answered when the host sends a
    hot reset on UP1 for 12 cycles. The rest of the answer arrives after the
    bus numbers were cleared and is dropped. After the host has numbered the
    buses again, slot 0 reuses the tag, and the new read's completions must
    update the new read's own entry and complete it."""
    name = "hot_reset_tracked_read_tag_reused"
    env = await bring_up(dut, name, modules=[0, 1, 2, 3])
    slot = 0
    regions = HostRegions(env)
    base = regions.take("tracked_read", 4096)
    memory = regions.regions["tracked_read"][1]
    memory[0:4096] = env.rng.randbytes(4096)
    held = HeldReads(env, slot, EARLIER_TAGS + (REUSED_TAG,))
    requester = held.requester
    # earlier reads outstanding beside it put the read in a tracker entry
    # other than the first free one
    for index, tag in enumerate(EARLIER_TAGS + (REUSED_TAG,)):
        env.partners[f"DS{slot}"].send(make_mem_read(base + 512 * index, 128, requester, tag).raw)
    await env.wait_for(lambda: len(held.reads) == len(EARLIER_TAGS) + 1, 2000, "the first reads at the host")
    requests = [Tlp(body) for _, body in held.reads]
    for request in requests[:-1]:
        for body in split_answer(env, request, memory, base, (256,)):
            env.partners["UP0"].send(body)
    first = requests[-1]
    parts = split_answer(env, first, memory, base, (64,))
    for body in parts[:ANSWERED_PARTS]:
        env.partners["UP0"].send(body)
    await env.wait_for(lambda: len(held.completions) == 2 * len(EARLIER_TAGS) + ANSWERED_PARTS, 2000,
                       "the earlier reads and the first parts at the slot")
    problems = check_answers(held.completions, requests[:-1], memory, base, "earlier read")

    # hot reset from the host on UP1
    await RisingEdge(dut.clk)
    env.trace.hot_reset(env.cycle, "UP1")
    dut.up_hot_reset.value = 2
    await env.cycles(HOT_RESET_CYCLES)
    dut.up_hot_reset.value = 0
    forget_requests(env)
    await env.cycles(4)
    for body in parts[ANSWERED_PARTS:]:
        env.partners["UP0"].send(body)
    await env.wait_for(lambda: not env.ds.read("hot_reset"), 4000, "ds_hot_reset released")
    await env.cycles(200)

    env.new_host()
    env.host_port.intercept = held.take_read
    await env.release_slots(range(env.slots))
    await env.links_active()
    await with_timeout(enumerate_and_enable(env), 400, "us")
    renumbered = int(env.endpoints[slot][0].pcie_id)
    assert renumbered == requester, f"slot 0 renumbered from {requester:#06x} to {renumbered:#06x}"

    # the read that reuses the tag comes after 0 to 7 other reads, so that
    # it takes tracker entries of several numbers
    for round_index in range(REUSE_ROUNDS):
        others = tuple(range(16, 16 + round_index))
        held.tags.update(others)
        mark = len(held.completions)
        reads_mark = len(held.reads)
        for index, tag in enumerate(others + (REUSED_TAG,)):
            env.partners[f"DS{slot}"].send(make_mem_read(base + 512 * (index % 8), 128, requester, tag).raw)
        await env.wait_for(lambda: len(held.reads) == reads_mark + len(others) + 1, 2000,
                           "the reads after the hot reset at the host")
        later = [Tlp(body) for _, body in held.reads[reads_mark:]]
        for request in later:
            for body in split_answer(env, request, memory, base, (64,) if request.tag == REUSED_TAG else (256,)):
                env.partners["UP0"].send(body)
        for _ in range(20):
            reused = [cpl for cpl in held.completions[mark:] if cpl.tag == REUSED_TAG]
            if reused and reused[-1].byte_count == 64:
                break
            await env.cycles(100)
        await env.cycles(100)
        problems += check_answers(held.completions[mark:], later, memory, base,
                                  f"after the hot reset, round {round_index}")
    env.host_port.intercept = None
    env.ports[1 + slot].intercept = None
    await env.drain(limit=20000)
    regions.report()
    problems += env.finish()
    assert not problems, f"{name}: " + "; ".join(problems)
