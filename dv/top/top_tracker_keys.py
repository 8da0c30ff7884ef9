import cocotb
from cocotb.triggers import RisingEdge, with_timeout

from model.config import ACS_CONTROL, ACS_CR, ACS_RR
from model.tlp import Tlp, make_mem_read
from top.env import figure
from top.scenario import REFERENCE, bring_up, enumerate_and_enable
from top.top_completion_drops import HeldReads, check_answers, split_answer
from top.top_failover import kill
from top.traffic import HostRegions

REUSED_TAG = 9
EARLIER_TAGS = (1, 2, 3, 4, 5, 6)
HOT_RESET_CYCLES = 12
ANSWERED_PARTS = 5
REUSE_ROUNDS = 8
HELD_READ_WAIT = 40000
PEER_READS = 600
PEER_WAIT = 30000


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
        # the switch may hold a read whose key is still tracked until the
        # stale entry is gone, so the wait allows for a tracker timeout
        await env.wait_for(lambda: len(held.reads) == reads_mark + len(others) + 1, HELD_READ_WAIT,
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


@cocotb.test(skip=REFERENCE)
async def redirected_peer_reads_across_failover(dut):
    """ACS P2P Request and Completion Redirect in every downstream bridge.
    Slot 0 keeps 48 to 96 reads of 128 to 1,024 bytes outstanding to slot
    1's window, which the host turns back down, with slot 1's redirected
    completions. UP0 goes DL-down after 1,500 to 3,000 cycles, so the
    re-issued reads reach slot 1 again while the first copies are live in
    slot 1's table. Every read is answered whole, once."""
    name = "redirected_peer_reads_across_failover"
    env = await bring_up(dut, name, modules=[0, 1, 2, 3])
    for slot in env.endpoints:
        await with_timeout(env.rc.config_write_dword(env.rc_dsp_id(slot), ACS_CONTROL, (ACS_RR | ACS_CR) << 16),
                           50, "us")
    source, target = 0, 1
    window = env.rc.find_device(env.endpoints[target][0].pcie_id).bar_window[0].get_absolute_address(0)
    requester = int(env.endpoints[source][0].pcie_id)

    def turned_back(body):
        if body[0] & 0xDF == 0x00:
            return Tlp(body).requester_id == requester
        return body[0] & 0xBF == 0x0A and int.from_bytes(body[8:10], "big") == requester

    env.host_port.reflect = turned_back
    received = {}

    def take(partner, body):
        if body[0] & 0xBF == 0x0A and int.from_bytes(body[8:10], "big") == requester:
            tlp = Tlp(body)
            received.setdefault(tlp.tag, []).append(tlp)
            return True
        return False

    env.ports[1 + source].intercept = take
    sizes = {}
    done = set()
    problems = []

    def finished(tag):
        parts = received.get(tag, [])
        return bool(parts) and sum(len(part.payload) for part in parts) >= sizes[tag]

    kill_at = env.cycle + env.rng.randint(1500, 3000)
    killed = None
    issued = 0
    free_tags = list(range(256))
    outstanding = []
    while issued < PEER_READS or outstanding:
        for tag in [tag for tag in outstanding if finished(tag)]:
            outstanding.remove(tag)
            parts = received.pop(tag)
            counts = [part.byte_count for part in parts]
            remaining = sizes[tag]
            for part in parts:
                if part.byte_count != remaining:
                    problems.append(f"tag {tag}: Byte Counts {counts} for {sizes[tag]} bytes")
                    break
                remaining -= len(part.payload)
            free_tags.append(tag)
            done.add(tag)
        limit = env.rng.randint(48, 96)
        while issued < PEER_READS and len(outstanding) < limit and free_tags:
            tag = free_tags.pop(0)
            size = env.rng.choice((128, 256, 512, 1024))
            sizes[tag] = size
            offset = env.rng.randrange(0, 16) * 1024
            env.partners[f"DS{source}"].send(make_mem_read(window + offset, size // 4, requester, tag).raw)
            outstanding.append(tag)
            issued += 1
        if killed is None and env.cycle >= kill_at:
            killed = env.cycle
            await kill(env, "UP0")
        if killed is not None and env.cycle - killed > PEER_WAIT:
            problems.append(f"{len(outstanding)} reads unanswered {PEER_WAIT} cycles after DL-down at cycle "
                            f"{killed}, {issued} issued")
            break
        await env.cycles(4)
    figure(name, f"issued={issued} reflected={env.host_port.reflected} killed_at={killed}")
    env.ports[1 + source].intercept = None
    env.host_port.reflect = None
    await env.drain(limit=40000)
    problems += env.finish()
    assert not problems, f"{name}: {len(problems)} problems\n  " + "\n  ".join(problems[:20])
