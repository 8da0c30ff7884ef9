import cocotb

from model.tlp import Tlp, bdf, make_completion, make_mem_read, make_mem_write
from top.scenario import REFERENCE, bar_address, bring_up
from top.top_failover import completions, kill

HOST = bdf(0, 0, 0)
PART = 64
# cycles the requesting slots' links are held stopped
STALL_CYCLES = 400
# (slot, bytes read, parts answered on UP0 before its DL-down, posted writes ahead)
READS = ((0, 1024, 5, 7), (1, 512, 3, 5))
TAG = 0x21


def parts(request, memory, base, completer):
    """The answer to a read in 64-byte completions, each with the Byte Count
    of the bytes still owed."""
    offset = request.address - base
    size = request.request_byte_count()
    answer = []
    for done in range(0, size, PART):
        payload = memory[offset + done:offset + done + PART]
        answer.append(make_completion(request, completer, payload=payload, byte_count=size - done,
                                      lower_address=(request.address + done) & 0x7F).raw)
    return answer


@cocotb.test(skip=REFERENCE)
async def failover_split_completions_in_order(dut):
    """Two slots read host memory while their links are stopped. The host
    sends posted writes to each slot and then part of each read's answer
    on UP0, in 64-byte completions, and UP0 goes DL-down. The rest arrives
    on UP1 as the answer to the re-issued read. When the slots' links run
    again, each requester gets the parts in address order, every Byte
    Count the bytes still owed."""
    env = await bring_up(dut, "failover_split_completions_in_order", modules=[0, 1, 2, 3])
    address, memory = env.rc.alloc_region(4096)
    memory[0:4096] = env.rng.randbytes(4096)
    held = []

    def intercept(partner, body):
        tlp = Tlp(body)
        if tlp.is_completion or tlp.has_data or tlp.tag != TAG:
            return False
        held.append((partner, tlp))
        return True

    env.host_port.intercept = intercept
    requests = []
    for index, (slot, size, _, _) in enumerate(READS):
        env.block(f"DS{slot}")
        requester = bdf(env.endpoints[slot][0].pcie_id.bus, 0, 1)
        start = address + 1024 * index
        env.partners[f"DS{slot}"].send(make_mem_read(start, size // 4, requester, TAG).raw)
        requests.append((slot, requester, size))
    blocked_at = env.cycle
    await env.wait_for(lambda: len(held) == len(READS), 4000, "both reads at the host")

    up0 = env.partners["UP0"]
    for slot, _, _, writes in READS:
        window = bar_address(env, slot)
        for index in range(writes):
            up0.send(make_mem_write(window + PART * index, env.rng.randbytes(PART), HOST).raw)
    for (_, request), (_, _, before, _) in zip(held, READS):
        for body in parts(request, memory, address, HOST)[:before]:
            up0.send(body)
    await env.cycles(150)
    await kill(env, "UP0")

    # the survivor carries a re-issue for the bytes still owed by each read
    await env.wait_for(lambda: len(held) == 2 * len(READS), 4000, "both re-issued reads at the host")
    for partner, request in held[len(READS):]:
        for body in parts(request, memory, address, HOST):
            partner.send(body)
    await env.cycles(blocked_at + STALL_CYCLES - env.cycle)
    for slot, _, _, _ in READS:
        env.block(f"DS{slot}", False)

    for slot, requester, size in requests:
        partner = env.partners[f"DS{slot}"]
        await env.wait_for(lambda: sum(len(tlp.payload) for tlp in completions(partner, requester, TAG)) >= size,
                           8000, f"the whole answer at DS{slot}")
    await env.drain(limit=60000)
    for index, (slot, requester, size) in enumerate(requests):
        received = completions(env.partners[f"DS{slot}"], requester, TAG)
        counts = [tlp.byte_count for tlp in received]
        owed = size
        expected = []
        for tlp in received:
            expected.append(owed)
            owed -= len(tlp.payload)
        assert counts == expected, f"DS{slot}: Byte Counts {counts}, the bytes owed were {expected}"
        data = b"".join(tlp.payload for tlp in received)
        assert data == bytes(memory[1024 * index:1024 * index + size]), f"DS{slot}: data out of order"
    env.check()
