import os

import cocotb
from cocotb.triggers import RisingEdge

from model.tlp import Tlp, make_completion, make_mem_read, make_mem_write
from top.env import figure
from top.scenario import REFERENCE, bar_address, bring_up
from top.top_completion_drops import credit_view
from top.top_failover import VSEC_FO_STS, kill
from top.traffic import HostRegions

READS_PER_SLOT_TOTAL = 60
READ_SIZES = (64, 128, 256, 512)
FO_DEAD = 0x3 << 4
FO_UNANSWERED = 0x3 << 6
STATUS_POLLS = 40
FC_SETTLE = 5000


class HostReads:
    """Every memory read of the slots at the host, on either path, with its
    path and arrival cycle, kept from the root complex so that the test
    answers them; and every completion toward the slots, kept from their
    endpoints, which did not send those reads."""

    def __init__(self, env, requesters):
        self.env = env
        self.requesters = set(requesters)
        self.reads = []
        self.completions = {}
        env.host_port.intercept = self.take_read
        for slot in env.endpoints:
            env.ports[1 + slot].intercept = self.take_completion

    def take_read(self, partner, body):
        if body[0] & 0xDF == 0x00 and int.from_bytes(body[4:6], "big") in self.requesters:
            self.reads.append((partner.name, self.env.cycle, Tlp(body)))
            return True
        return False

    def take_completion(self, partner, body):
        requester = int.from_bytes(body[8:10], "big")
        if body[0] & 0xBF == 0x0A and requester in self.requesters:
            tlp = Tlp(body)
            self.completions.setdefault(tlp.key, []).append(tlp)
            return True
        return False

    def release(self):
        self.env.host_port.intercept = None
        for slot in self.env.endpoints:
            self.env.ports[1 + slot].intercept = None


def whole_answer(request, memory, base):
    start = request.address - base
    return make_completion(request, 0x0000, payload=bytes(memory[start:start + request.request_byte_count()])).raw


async def answer_when(env, port, due):
    """Sends (cycle, body) pairs of `due`, which may grow, each at its cycle."""
    clock = RisingEdge(env.dut.clk)
    while True:
        ready = [item for item in due if item[0] <= env.cycle]
        for item in ready:
            due.remove(item)
            env.partners[port].send(item[1])
        await clock


@cocotb.test(skip=REFERENCE)
async def failover_late_answers_beside_reissues(dut):
    """Every slot has reads of host memory outstanding on UP0, about 60 in
    all, when UP0 goes DL-down. The host answers the reads it took on UP0
    late on UP1, next to the answers of their re-issues. Each read gets one
    answer, and afterwards FO_STS shows no dead path and no unanswered
    request, the upstream credits are back at their idle values and every
    slot can read again."""
    name = "failover_late_answers_beside_reissues"
    slots = int(os.environ.get("CS_NUM_SLOTS", "8"))
    env = await bring_up(dut, name, modules=list(range(slots)))
    regions = HostRegions(env)
    base = regions.take("failover_reads", 64 * 1024)
    memory = regions.regions["failover_reads"][1]
    memory[0:64 * 1024] = env.rng.randbytes(64 * 1024)
    await env.drain(limit=20000)
    await env.cycles(FC_SETTLE)
    idle_credits = credit_view(env, ["UP1"])
    requesters = {slot: int(env.endpoints[slot][0].pcie_id) for slot in env.endpoints}
    host = HostReads(env, requesters.values())

    per_slot = READS_PER_SLOT_TOTAL // len(requesters)
    for tag in range(per_slot):
        for slot, requester in requesters.items():
            size = env.rng.choice(READ_SIZES)
            address = base + (slot * per_slot + tag) * 512
            env.partners[f"DS{slot}"].send(make_mem_read(address, size // 4, requester, tag).raw)
    total = per_slot * len(requesters)
    await env.wait_for(lambda: len(host.reads) == total, 6000, f"{total} reads at the host")
    killed = env.cycle
    await kill(env, "UP0")

    # the host answers the reads of the dead path on UP1, while the
    # re-issues arrive beside them and are answered a few cycles after
    due = []
    answering = cocotb.start_soon(answer_when(env, "UP1", due))
    originals = [request for _, _, request in host.reads[:total]]
    env.rng.shuffle(originals)
    moment = env.cycle
    for request in originals:
        moment += env.rng.randint(1, 4)
        due.append((moment, whole_answer(request, memory, base)))
    seen = total
    for _ in range(4000):
        while seen < len(host.reads):
            port, cycle, request = host.reads[seen]
            seen += 1
            due.append((cycle + env.rng.randint(1, 8), whole_answer(request, memory, base)))
        if seen >= 2 * total and not due:
            break
        await RisingEdge(dut.clk)
    await env.drain(limit=40000)
    answering.cancel()
    reissued = seen - total

    problems = []
    for slot, requester in requesters.items():
        for tag in range(per_slot):
            got = host.completions.get((requester, tag), [])
            if len(got) != 1:
                problems.append(f"slot {slot} tag {tag}: {len(got)} completions")
    host.release()

    # every slot reads again, which needs tracker room on the survivor
    for slot in env.endpoints:
        endpoint = env.endpoints[slot][0]
        address = regions.take(("after", slot), 4096)
        data = env.rng.randbytes(64)
        await endpoint.mem_write(address, data)
        if await endpoint.mem_read(address, 64) != data:
            problems.append(f"slot {slot}: read after the failover returned other data")
    await env.drain(limit=20000)
    status = None
    for _ in range(STATUS_POLLS):
        status = await env.apb_read(0, VSEC_FO_STS)
        if not status & (FO_DEAD | FO_UNANSWERED):
            break
        await env.cycles(500)
    if status & (FO_DEAD | FO_UNANSWERED):
        problems.append(f"FO_STS {status:#010x} at cycle {env.cycle}, DEAD or UNANSWERED still set "
                        f"{env.cycle - killed} cycles after DL-down")
    await env.cycles(FC_SETTLE)
    credits = credit_view(env, ["UP1"])
    if credits != idle_credits:
        problems.append(f"UP1 credits (port, class): idle {idle_credits}, now {credits}")
    figure(name, f"reads={total} reissued={reissued} fo_sts={status:#x}")
    regions.report()
    problems += env.finish()
    assert not problems, f"{name}: {len(problems)} problems\n  " + "\n  ".join(problems[:20])


def parts_of(request, memory, base, size=64):
    """The answer to a read in parts of `size` bytes, each with the
    remaining Byte Count and its Lower Address."""
    parts = []
    address = request.address
    remaining = request.request_byte_count()
    while remaining:
        length = min(size, remaining)
        payload = bytes(memory[address - base:address - base + length])
        parts.append(make_completion(request, 0x0000, payload=payload, byte_count=remaining,
                                     lower_address=address & 0x7F).raw)
        address += length
        remaining -= length
    return parts


class PathCompletions:
    """Good completions of one key that the switch received on each port."""

    def __init__(self, env, key):
        self.key = key
        self.received = {"UP0": 0, "UP1": 0}
        env.sink.targets.append(self)

    def tlp(self, cycle, port, direction, data, seq=None, status="good"):
        if direction == "rx" and status == "good" and port in self.received and data[0] & 0xBF == 0x0A:
            if Tlp(data).key == self.key:
                self.received[port] += 1


async def split_completion_order(dut, name, size, cut):
    env = await bring_up(dut, name, modules=[0, 1, 2, 3])
    rng = env.rng
    slot, tag = 1, 5
    regions = HostRegions(env)
    base = regions.take("split_read", 4096)
    memory = regions.regions["split_read"][1]
    memory[0:4096] = rng.randbytes(4096)
    requester = int(env.endpoints[slot][0].pcie_id)
    host = HostReads(env, [requester])
    paths = PathCompletions(env, (requester, tag))
    window = bar_address(env, slot)
    await env.drain(limit=20000)

    env.partners[f"DS{slot}"].send(make_mem_read(base, size // 4, requester, tag).raw)
    await env.wait_for(lambda: host.reads, 2000, "the read at the host")
    request = host.reads[0][2]
    env.block(f"DS{slot}")
    blocked_at = env.cycle
    for index in range(rng.randint(5, 10)):
        env.partners["UP0"].send(make_mem_write(window + 0x1000 + 64 * index, rng.randbytes(64), 0).raw)
    parts = parts_of(request, memory, base)
    state = {"count": 0}

    def die_after_cut(packet):
        if packet.is_tlp and packet.dwords[1] >> 24 & 0xBF == 0x0A:
            state["count"] += 1
            if state["count"] == cut:
                env.kill("UP0")
        return [packet]

    env.macs["UP0"].rx_faults.hook = die_after_cut
    for body in parts:
        env.partners["UP0"].send(body)
    await env.wait_for(lambda: not env.macs["UP0"].link_up, 2000, "UP0 DL-down")
    await env.cycles(2)
    env.partners["UP0"].upper.clear()
    env.macs["UP0"].rx_faults.hook = None
    taken = paths.received["UP0"]
    for body in parts[taken:]:
        env.partners["UP1"].send(body)

    # a read asked again for the missing bytes is answered on UP1 as well
    seen = 1
    while env.cycle < blocked_at + 400:
        while seen < len(host.reads):
            for body in parts_of(host.reads[seen][2], memory, base):
                env.partners["UP1"].send(body)
            seen += 1
        await env.cycles(1)
    env.block(f"DS{slot}", False)
    for _ in range(3000):
        while seen < len(host.reads):
            for body in parts_of(host.reads[seen][2], memory, base):
                env.partners["UP1"].send(body)
            seen += 1
        await env.cycles(1)
    await env.drain(limit=20000)

    got = host.completions.get((requester, tag), [])
    counts = [completion.byte_count for completion in got]
    remaining = size
    problems = []
    for completion in got:
        if completion.byte_count != remaining:
            problems.append(f"Byte Count {completion.byte_count} while {remaining} bytes remain "
                            f"(part {counts.index(completion.byte_count)} of {counts})")
            break
        remaining -= len(completion.payload)
    data = b"".join(completion.payload for completion in got)
    if not problems and (remaining or data != bytes(memory[0:size])):
        problems.append(f"the slot received Byte Counts {counts}, {len(data)} bytes"
                        f"{'' if data == bytes(memory[0:len(data)]) else ' with other data'}")
    figure(name, f"cut={cut} taken_on_up0={taken} reissued={seen - 1} counts={counts}")
    host.release()
    regions.report()
    problems += env.finish()
    assert not problems, f"{name}: " + "; ".join(problems)


@cocotb.test(skip=REFERENCE)
async def failover_split_completion_order_512(dut):
    """A 512-byte read of slot 1 is answered in 64-byte parts on UP0 behind
    posted writes, while slot 1's transmitter is held for 400 cycles. UP0
    goes DL-down after six parts, and the host sends the rest on UP1. The
    slot receives the parts in order, each with the remaining Byte Count."""
    await split_completion_order(dut, "failover_split_completion_order_512", 512, 6)


@cocotb.test(skip=REFERENCE)
async def failover_split_completion_order_1024(dut):
    """The same with a read of 1,024 bytes and DL-down after ten parts."""
    await split_completion_order(dut, "failover_split_completion_order_1024", 1024, 10)
