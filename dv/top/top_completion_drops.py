import cocotb
from cocotb.triggers import RisingEdge

from model.config import VSEC
from model.tlp import Tlp, make_completion, make_mem_read
from top.env import figure
from top.scenario import REFERENCE, bring_up
from top.traffic import HostRegions

VSEC_STALE_CNT = VSEC + 0x118
READ_BYTES = 512
READ_TAGS = (252, 253, 254, 255)
PART_SIZES = (64, 128, 192, 256)
COPY_CHANCE = 0.9
DUPLICATE_ROUNDS = 24
BAD_LCRC_ROUNDS = 8
FC_SETTLE = 5000


def credit_view(env, ports):
    """What each partner may still send to the switch, by class."""
    view = {}
    for port in ports:
        for cls, gate in enumerate(env.partners[port].gates):
            hdr = None if gate.hdr_limit is None else (gate.hdr_limit - gate.hdr_consumed) % 256
            data = None if gate.data_limit is None else (gate.data_limit - gate.data_consumed) % 4096
            view[(port, cls)] = (hdr, data)
    return view


class HeldReads:
    """Takes a slot's reads of host memory away from the root complex, and
    the completions of those reads away from the slot's endpoint, so that
    the test answers them by hand and sees what the slot receives."""

    def __init__(self, env, slot, tags):
        self.env = env
        self.requester = int(env.endpoints[slot][0].pcie_id)
        self.tags = set(tags)
        self.reads = []
        self.completions = []
        env.host_port.intercept = self.take_read
        env.ports[1 + slot].intercept = self.take_completion

    def ours(self, body):
        return int.from_bytes(body[4:6], "big") == self.requester and body[6] in self.tags

    def take_read(self, partner, body):
        if body[0] & 0xDF == 0x00 and self.ours(body):
            self.reads.append((partner.name, body))
            return True
        return False

    def take_completion(self, partner, body):
        if body[0] & 0xBF == 0x0A and int.from_bytes(body[8:10], "big") == self.requester and body[10] in self.tags:
            self.completions.append(Tlp(body))
            return True
        return False


def split_answer(env, request, memory, base, sizes):
    """Completions of one read in parts of `sizes` bytes, each with the
    remaining Byte Count and its Lower Address."""
    parts = []
    address = request.address
    remaining = request.length_dw * 4
    while remaining:
        size = min(env.rng.choice(sizes), remaining)
        payload = bytes(memory[address - base:address - base + size])
        parts.append(make_completion(request, 0x0000, payload=payload, byte_count=remaining,
                                     lower_address=address & 0x7F).raw)
        address += size
        remaining -= size
    return parts


async def send_schedule(env, port, schedule):
    """Sends (cycle offset, body) pairs from the partner of `port`, each in
    its own cycle."""
    clock = RisingEdge(env.dut.clk)
    start = env.cycle
    for offset, body in sorted(schedule, key=lambda item: item[0]):
        while env.cycle - start < offset:
            await clock
        env.partners[port].send(body)


async def issue_reads(env, held, slot, base, rounds_mark):
    for index, tag in enumerate(READ_TAGS):
        request = make_mem_read(base + 1024 * index, READ_BYTES // 4, held.requester, tag)
        env.partners[f"DS{slot}"].send(request.raw)
    await env.wait_for(lambda: len(held.reads) >= rounds_mark + len(READ_TAGS), 2000,
                       "the four reads at the host")
    return [Tlp(body) for _, body in held.reads[rounds_mark:]]


def check_answers(completions, requests, memory, base, label):
    problems = []
    for request in requests:
        got = [cpl for cpl in completions if cpl.tag == request.tag]
        counts = [cpl.byte_count for cpl in got]
        data = b"".join(cpl.payload for cpl in got)
        expected = bytes(memory[request.address - base:request.address - base + READ_BYTES])
        if counts[:1] != [READ_BYTES] or any(later >= earlier for earlier, later in zip(counts, counts[1:])) \
                or data != expected:
            problems.append(f"{label} tag {request.tag}: Byte Counts {counts}, {len(data)} bytes"
                            f"{'' if data == expected else ', data differs'}")
    return problems


@cocotb.test(skip=REFERENCE)
async def duplicate_completions_dropped(dut):
    """Slot 0 reads host memory four times at once and the host sends a
    second copy of most completions one to five cycles after the original.
    Every copy is an Unexpected Completion, dropped and counted, and every
    cell, credit and tracker entry is freed."""
    env = await bring_up(dut, "duplicate_completions_dropped", modules=[0, 1, 2, 3], max_payload=1)
    slot = 0
    regions = HostRegions(env)
    base = regions.take("duplicate_reads", 4096)
    memory = regions.regions["duplicate_reads"][1]
    memory[0:4096] = env.rng.randbytes(4096)
    await env.drain(limit=20000)
    await env.cycles(FC_SETTLE)
    ports = ["UP0", "UP1"] + [f"DS{k}" for k in range(env.slots)]
    idle_credits = credit_view(env, ports)
    stale_before = await env.apb_read(0, VSEC_STALE_CNT)
    model_before = env.model.counts["stale"]

    held = HeldReads(env, slot, READ_TAGS)
    problems = []
    copies = 0
    for round_index in range(DUPLICATE_ROUNDS):
        mark = len(held.completions)
        requests = await issue_reads(env, held, slot, base, len(held.reads))
        schedule = []
        offset = 0
        for request in requests:
            for body in split_answer(env, request, memory, base, PART_SIZES):
                schedule.append((offset, body))
                if env.rng.random() < COPY_CHANCE:
                    copy = offset + env.rng.randint(1, 5)
                    schedule.append((copy, body))
                    copies += 1
                    # odd rounds let the copies gather behind several originals
                    offset = copy if round_index % 2 == 0 else offset
                offset += env.rng.randint(1, 3)
        await send_schedule(env, "UP0", schedule)
        await env.drain(limit=20000, settle=100)
        problems += check_answers(held.completions[mark:], requests, memory, base, f"round {round_index}")

    # the same tags again, answered once, need the freed entries
    mark = len(held.completions)
    again = await issue_reads(env, held, slot, base, len(held.reads))
    await send_schedule(env, "UP0", [(0, body) for request in again
                                     for body in split_answer(env, request, memory, base, (256,))])
    await env.drain(limit=20000)
    problems += check_answers(held.completions[mark:], again, memory, base, "last round")
    await env.cycles(FC_SETTLE)

    stale = await env.apb_read(0, VSEC_STALE_CNT) - stale_before
    model_stale = env.model.counts["stale"] - model_before
    figure("duplicate_completions_dropped", f"copies={copies} stale_cnt={stale} model={model_stale}")
    if stale != copies or model_stale != copies:
        problems.append(f"STALE_CNT rose by {stale} and the model counted {model_stale} for {copies} copies")
    credits = credit_view(env, ports)
    short = {key: (idle_credits[key], value) for key, value in credits.items() if value != idle_credits[key]}
    if short:
        problems.append(f"credits not back at idle (port, class): (idle, now) {short}")
    env.host_port.intercept = None
    env.ports[1 + slot].intercept = None
    regions.report()
    env.check()
    assert not problems, "duplicate_completions_dropped: " + "; ".join(problems)


class CorruptOnce:
    """Flips one LCRC bit of the TLP with a given sequence number toward the
    switch on one port, once."""

    def __init__(self, env, port):
        self.mac = env.macs[port]
        self.target = None
        self.mac.rx_faults.hook = self.rx

    def arm(self, seq):
        self.target = seq

    def rx(self, packet):
        if packet.is_tlp and self.target is not None and packet.dwords[0] >> 16 & 0xFFF == self.target:
            self.target = None
            packet = packet.copy()
            packet.dwords[-1] ^= 1 << 7
        return [packet]


@cocotb.test(skip=REFERENCE)
async def completions_behind_bad_lcrc_dropped(dut):
    """The host answers slot 0's four reads in back-to-back 64-byte
    completions, and one early completion has a bad LCRC, so the switch
    drops the ones behind it as out of sequence until the replay. Every
    dropped TLP frees its cells and credits, and each read completes once."""
    env = await bring_up(dut, "completions_behind_bad_lcrc_dropped", modules=[0, 1, 2, 3], max_payload=1)
    slot = 0
    regions = HostRegions(env)
    base = regions.take("bad_lcrc_reads", 4096)
    memory = regions.regions["bad_lcrc_reads"][1]
    memory[0:4096] = env.rng.randbytes(4096)
    await env.drain(limit=20000)
    await env.cycles(FC_SETTLE)
    ports = ["UP0", "UP1"] + [f"DS{k}" for k in range(env.slots)]
    idle_credits = credit_view(env, ports)
    held = HeldReads(env, slot, READ_TAGS)
    corrupt = CorruptOnce(env, "UP0")
    partner = env.partners["UP0"]
    problems = []
    for round_index in range(BAD_LCRC_ROUNDS):
        mark = len(held.completions)
        requests = await issue_reads(env, held, slot, base, len(held.reads))
        bodies = [body for request in requests for body in split_answer(env, request, memory, base, (64,))]
        corrupt.arm((partner.next_transmit_seq + len(partner.upper) + 1 + round_index % 4) % 4096)
        for body in bodies:
            partner.send(body)
        await env.drain(limit=20000, settle=100)
        problems += check_answers(held.completions[mark:], requests, memory, base, f"round {round_index}")
    await env.cycles(FC_SETTLE)
    credits = credit_view(env, ports)
    short = {key: (idle_credits[key], value) for key, value in credits.items() if value != idle_credits[key]}
    if short:
        problems.append(f"credits not back at idle (port, class): (idle, now) {short}")
    figure("completions_behind_bad_lcrc_dropped", f"out_of_sequence={env.macs['UP0'].shadow.counters['out_of_sequence']}")
    env.host_port.intercept = None
    env.ports[1 + slot].intercept = None
    regions.report()
    env.check()
    assert not problems, "completions_behind_bad_lcrc_dropped: " + "; ".join(problems)
