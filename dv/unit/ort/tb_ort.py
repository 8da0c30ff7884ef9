"""cocotb tests of the request tracker cs_ort."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from unit.ort.ort_bench import DSW, PEND_DEPTH, OrtBench, split_completions
from unit.ort.ort_model import (
    CPL_CA, CPL_SC, CPL_UR, FMT_3DW_D, TYPE_FETCHADD, completion_header, mem_read,
    request_bytes, request_header, request_laddr)
from unit.ort.ort_traffic import Traffic

UP0, UP1, DS0 = 0, 1, 2


async def commit_now(bench, egress, hdr):
    idx = bench.reserve(egress)
    assert idx is not None, f"egress {egress} has no free entry"
    await bench.tick()
    bench.commit(egress, idx, hdr)
    await bench.tick()
    return idx


def finish(bench):
    assert not bench.errors, "\n".join(bench.errors[:10])


@cocotb.test()
async def reserve_commit_free(dut):
    bench = OrtBench(dut)
    await bench.start()

    # fill slot 0 in consecutive cycles, commit most and roll back the rest
    taken = []
    for _ in range(140):
        idx = bench.reserve(DS0)
        if idx is not None:
            taken.append(idx)
        await bench.tick()
    assert len(taken) == 128 and len(set(taken)) == 128
    assert not bench.rsv_ok[DS0]
    for n, idx in enumerate(taken):
        if n % 5 == 4:
            bench.rollback(DS0, idx)
        else:
            bench.commit(DS0, idx, mem_read(0x0300 + n, n, 1))
        await bench.tick()
    await bench.tick()
    assert bench.rsv_ok[DS0]

    # one path never carries more than 512 entries
    count = 0
    for _ in range(530):
        if bench.reserve(UP0) is not None:
            count += 1
        if bench.reserve(UP1) is not None:
            count += 1
        await bench.tick()
    assert count == 1024
    assert not bench.rsv_ok[UP0] and not bench.rsv_ok[UP1]
    # an offer holds while lower entries are freed after it
    for eg, table in ((UP0, bench.up), (UP1, bench.up)):
        freed = sorted(e.idx for e in table.slots.values() if e.path == eg)[:3][::-1]
        for idx in freed:
            bench.rollback(eg, idx)
            await bench.tick()
        await bench.tick()
        assert bench.rsv_ok[eg] and bench.rsv_idx[eg] == freed[0]
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def slot_outstanding_count(dut):
    """The per-slot count follows every reservation, rollback and last
    completion; the bench compares it with the model after every cycle."""
    bench = OrtBench(dut)
    await bench.start()
    slot = 3
    port = DS0 + slot
    taken = []
    for _ in range(132):
        idx = bench.reserve(port)
        if idx is not None:
            taken.append(idx)
        await bench.tick()
    assert len(taken) == 128
    assert (int(dut.ort_cont_count.value) >> (11 * slot)) & 0x7FF == 128

    keys = {}
    for n, idx in enumerate(taken):
        if n % 4 == 3:
            bench.rollback(port, idx)
        else:
            keys[idx] = (0x0500 + n, n)
            bench.commit(port, idx, mem_read(0x0500 + n, n, 1))
        await bench.tick()
    await bench.tick()
    assert (int(dut.ort_cont_count.value) >> (11 * slot)) & 0x7FF == len(keys) == 96

    # one single-part completion per request, closed two cycles after its lookup
    order = list(keys.values())
    for i in range(len(order) + 2):
        if i < len(order):
            rid, tag = order[i]
            bench.lookup(port, completion_header(rid, tag, 4, 1))
        if i >= 2:
            bench.close(port, True)
        await bench.tick()
    await bench.tick()
    assert int(dut.ort_cont_count.value) == 0
    finish(bench)


async def back_to_back(bench, ports, reads):
    """Present the parts of each port's read on consecutive cycles, closing
    every part in the cycle its answer is seen."""
    parts = {}
    for port, hdr in zip(ports, reads):
        total = request_bytes(hdr)
        rid, tag = hdr >> 48 & 0xFFFF, ((hdr >> 23 & 1) << 9) | ((hdr >> 19 & 1) << 8) | \
            (hdr >> 40 & 0xFF)
        parts[port] = [completion_header(rid, tag, bc, dw, CPL_SC, la)
                       for bc, dw, la in split_completions(total, request_laddr(hdr))]
    n = max(len(p) for p in parts.values())
    answers = {port: [] for port in ports}
    for i in range(n + 3):
        for port in ports:
            if i < len(parts[port]):
                bench.lookup(port, parts[port][i])
            if 2 <= i < len(parts[port]) + 2:
                bench.close(port, True)
        await bench.tick()
        for port in ports:
            if port in bench.last_answers:
                answers[port].append(bench.last_answers[port])
    return answers


@cocotb.test()
async def split_back_to_back(dut):
    bench = OrtBench(dut)
    await bench.start()
    reads = [mem_read(0x0100, 5, 128, addr=0x4000), mem_read(0x0101, 0x2A7, 128, addr=0x8040),
             mem_read(0x0102, 9, 128, addr=0xC000)]
    for egress, hdr in zip((UP0, UP1, DS0), reads):
        await commit_now(bench, egress, hdr)
    answers = await back_to_back(bench, (UP0, UP1, DS0), reads)
    for port, got in answers.items():
        assert got == ["hit"] * 8, f"port {port}: {got}"
    assert not bench.up.slots and not bench.ds[0].slots
    await bench.check_state()
    finish(bench)


# x16 Gen4 link: 31.5 GB/s at 400 MHz, and a completion with a 3 DW header
# takes its payload plus 20 bytes of framing, header and LCRC on the link
LINK_BYTES_PER_CYCLE = 31.5e9 / 400e6
CPL_OVERHEAD = 20


def completion_parts(hdr, size):
    """Completions of a read returned in parts of at most `size` bytes."""
    total = request_bytes(hdr)
    rid = hdr >> 48 & 0xFFFF
    tag = ((hdr >> 23 & 1) << 9) | ((hdr >> 19 & 1) << 8) | (hdr >> 40 & 0xFF)
    return [completion_header(rid, tag, bc, dw, CPL_SC, la)
            for bc, dw, la in split_completions(total, request_laddr(hdr), rcb=size)]


async def drive_parts(bench, parts, spacing=1.0, lag=0, bad=()):
    """Present each port's completions with `spacing` cycles between starts
    and close every hit `lag` cycles after its answer, in order, like an
    ingress whose link stage trails the lookup. Parts listed in `bad` (port,
    index) close bad. Returns the answers per port and the cycles from the
    first lookup to the last answer."""
    due = {port: [int(i * spacing) for i in range(len(p))] for port, p in parts.items()}
    sent = {port: 0 for port in parts}
    answered = {port: [] for port in parts}
    in_flight = {port: [] for port in parts}
    closes = {port: [] for port in parts}
    forced = 0
    start = bench.cycle
    end = start
    step = 0
    while True:
        for port in parts:
            if closes[port] and closes[port][0][0] <= step:
                _, good = closes[port].pop(0)
                forced += int(good and bench.head_void(port))
                bench.close(port, good)
            if sent[port] < len(parts[port]) and due[port][sent[port]] <= step:
                bench.lookup(port, parts[port][sent[port]])
                in_flight[port].append(sent[port])
                sent[port] += 1
        await bench.tick()
        step += 1
        for port in parts:
            if port in bench.last_answers and in_flight[port]:
                index = in_flight[port].pop(0)
                answer = bench.last_answers[port]
                answered[port].append(answer)
                end = bench.cycle
                if answer == "hit":
                    closes[port].append((step + lag, (port, index) not in bad))
        if all(sent[p] == len(parts[p]) and not in_flight[p] and not closes[p] for p in parts):
            break
        assert step < 20000, "parts do not finish"
    await bench.tick()
    return answered, end - start, forced


async def line_rate_run(bench, size, per_port, spacing, lag, tag_base):
    """Reads on UP0, UP1 and two slots, each returned in parts of `size`
    bytes; with several reads per port their parts are interleaved, so
    consecutive lookups meet different entries."""
    ports = (UP0, UP1, DS0, DS0 + 5)
    parts = {}
    for n, port in enumerate(ports):
        streams = []
        for r in range(per_port):
            length = 1024 // per_port
            hdr = mem_read(0x0140 + n, tag_base + r, length, addr=0x10000 * (n + 1) + 0x1000 * r)
            await commit_now(bench, port, hdr)
            streams.append(completion_parts(hdr, size))
        parts[port] = [p for group in zip(*streams) for p in group]
    answers, cycles, _ = await drive_parts(bench, parts, spacing, lag)
    for port, got in answers.items():
        assert got == ["hit"] * len(parts[port]), f"size {size} port {port}: {got}"
    count = len(parts[UP0])
    return count, cycles


@cocotb.test()
async def split_line_rate(dut):
    """Split completions of 64, 128 and 256 bytes pass at one per cycle and at
    x16 line rate, for one entry and for interleaved entries, on four ingresses
    at once, with the closes trailing the answers by six cycles."""
    bench = OrtBench(dut)
    await bench.start()
    tag = 0
    for size in (64, 128, 256):
        link = (size + CPL_OVERHEAD) / LINK_BYTES_PER_CYCLE
        for per_port in (1, 4):
            for spacing in (1.0, link):
                count, cycles = await line_rate_run(bench, size, per_port, spacing, 6, tag)
                tag += per_port
                # the last answer comes one cycle after the last lookup's tick
                assert cycles <= int((count - 1) * spacing) + 2, f"{count} parts in {cycles}"
                rate = count / (cycles - 1)
                dut._log.info(
                    f"{size}-byte parts, {per_port} entries per ingress, offered every "
                    f"{spacing:.2f} cycles: {count} parts in {cycles} cycles, "
                    f"{rate:.2f} parts per cycle, {rate * size * 0.4:.1f} GB/s per ingress "
                    f"against {LINK_BYTES_PER_CYCLE * size / (size + CPL_OVERHEAD) * 0.4:.1f} "
                    f"GB/s of payload at x16 line rate")
    assert not bench.up.slots and not any(t.slots for t in bench.ds)
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def split_bad_part_voids_later_parts(dut):
    """A part that closes bad while later parts of its read hold the entry
    voids them: they close bad, the count stays at the last good part, and the
    replayed parts then pass."""
    bench = OrtBench(dut)
    await bench.start()
    for port in (UP1, DS0):
        hdr = mem_read(0x0150 + port, 0x33, 128, addr=0x6000)
        await commit_now(bench, port, hdr)
        parts = completion_parts(hdr, 64)
        answers, _, forced = await drive_parts(bench, {port: parts}, 1.0, 4, bad={(port, 1)})
        got = answers[port]
        assert got[:2] == ["hit", "hit"], got
        assert forced >= 1 and "wait" in got, got
        entry = bench.table(port).find((0x0150 + port) << 10 | 0x33)
        assert entry is not None and entry.remaining == 512 - 64 and not entry.locked
        # the replay from the bad part on passes and frees the entry
        answers, _, _ = await drive_parts(bench, {port: parts[1:]}, 1.0, 4)
        assert answers[port] == ["hit"] * 7, answers[port]
        assert bench.table(port).find((0x0150 + port) << 10 | 0x33) is None
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def hold_queue_full(dut):
    """A lookup that meets a full queue of holds waits and leaves the holds as
    they were. Each hold then closes with its own count and last flag, and the
    lookup passes once the queue has room."""
    bench = OrtBench(dut)
    await bench.start()
    for port in (UP0, UP1, DS0):
        rid = 0x0160 + port
        long_read = mem_read(rid, 0x40, 256, addr=0xA000)
        short_read = mem_read(rid, 0x41, 16, addr=0xB000)
        await commit_now(bench, port, long_read)
        await commit_now(bench, port, short_read)
        parts = completion_parts(long_read, 64)[:PEND_DEPTH]
        single = completion_parts(short_read, 64)
        assert len(single) == 1

        # eight parts fill the queue, the last part of the short read meets it
        answers = []
        for part in parts + single + [None, None]:
            if part is not None:
                bench.lookup(port, part)
            await bench.tick()
            if port in bench.last_answers:
                answers.append(bench.last_answers[port])
        assert answers == ["hit"] * PEND_DEPTH + ["wait"], answers

        for _ in range(PEND_DEPTH):
            bench.close(port, True)
            await bench.tick()
        entry = bench.table(port).find(rid << 10 | 0x40)
        assert entry is not None and entry.remaining == 1024 - 64 * PEND_DEPTH
        assert not entry.locked

        bench.lookup(port, single[0])
        await bench.tick()
        await bench.tick()
        assert bench.last_answers[port] == "hit"
        bench.close(port, True)
        await bench.tick()
        assert bench.table(port).find(rid << 10 | 0x41) is None
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def lock_and_bad_close(dut):
    bench = OrtBench(dut)
    await bench.start()
    hdr = mem_read(0x0110, 0x12, 64, addr=0x2000)
    await commit_now(bench, DS0, hdr)
    first = completion_header(0x0110, 0x12, 256, 16, CPL_SC, 0)
    second = completion_header(0x0110, 0x12, 192, 48, CPL_SC, 0x40)
    wrong = completion_header(0x0110, 0x12, 100, 48, CPL_SC, 0x40)

    async def ask(cpl):
        bench.lookup(DS0, cpl)
        await bench.tick()
        await bench.tick()
        return bench.last_answers[DS0]

    assert await ask(first) == "hit"
    assert await ask(first) == "wait"
    bench.close(DS0, False)
    await bench.tick()
    assert bench.ds[0].slots, "bad close must leave the entry"
    assert await ask(first) == "hit"
    bench.close(DS0, True)
    await bench.tick()
    assert await ask(wrong) == "stale"
    assert bench.stale_counted[DS0] == 1
    assert await ask(second) == "hit"
    bench.close(DS0, True)
    await bench.tick()
    assert not bench.ds[0].slots
    assert await ask(second) == "stale"
    await bench.tick()
    assert bench.stale_counted[DS0] == 2
    finish(bench)


@cocotb.test()
async def stale_completions(dut):
    bench = OrtBench(dut)
    await bench.start()
    rng = random.Random(7)
    await commit_now(bench, UP0, mem_read(0x0120, 1, 4))
    expect = [0] * bench.ports
    for _ in range(300):
        for port in range(bench.ports):
            if rng.random() < 0.5:
                bench.lookup(port, completion_header(rng.randrange(0x0400, 0x0500),
                                                     rng.randrange(1024), 16, 4),
                             port >= 2 and rng.random() < 0.3)
                expect[port] += 1
        await bench.tick()
    await bench.tick()
    await bench.tick()
    counts = int(dut.ort_stale_count.value)
    for port in range(bench.ports):
        assert (counts >> (16 * port)) & 0xFFFF == expect[port] == bench.stale_counted[port]
    finish(bench)


@cocotb.test()
async def redirected_peer_reads(dut):
    bench = OrtBench(dut)
    await bench.start()
    total = 1100
    done = 0
    tag = 0
    slots = [1, 4]
    while done < total:
        batch = []
        for slot in slots:
            if done + len(batch) >= total:
                break
            hdr = mem_read(0x0500 + slot, tag & 0x3FF, 1, addr=0x100)
            tag += 1
            up_idx = bench.reserve(UP0 if slot == 1 else UP1)
            ds_idx = bench.reserve(DS0 + slot)
            assert up_idx is not None and ds_idx is not None
            batch.append((slot, hdr, up_idx, ds_idx))
        await bench.tick()
        for slot, hdr, up_idx, ds_idx in batch:
            bench.commit(UP0 if slot == 1 else UP1, up_idx, hdr)
            bench.commit(DS0 + slot, ds_idx, hdr)
        await bench.tick()
        waiting = {}
        for slot, hdr, _, _ in batch:
            rid, tg = 0x0500 + slot, ((hdr >> 23 & 1) << 9) | ((hdr >> 19 & 1) << 8) | \
                (hdr >> 40 & 0xFF)
            waiting[DS0 + slot] = completion_header(rid, tg, 4, 1)
        asked = {}
        for _ in range(40):
            for port, cpl in waiting.items():
                if port not in asked:
                    bench.lookup(port, cpl, upalso=True)
                    asked[port] = bench.cycle
            await bench.tick()
            for port in list(asked):
                answer = bench.last_answers.get(port)
                if answer == "hit":
                    bench.close(port, True)
                    del waiting[port]
                    del asked[port]
                elif answer == "wait":
                    del asked[port]
                elif answer is not None:
                    assert False, f"port {port}: {answer}"
            if not waiting:
                break
        assert not waiting
        for _ in range(2):
            await bench.tick()
        done += len(batch)
    assert not bench.up.slots
    counts = int(dut.ort_fo_path_count.value)
    assert counts == 0, f"upstream table leaked {counts & 0x7FF} + {counts >> 11}"
    finish(bench)


@cocotb.test()
async def completion_races_synthesized(dut):
    bench = OrtBench(dut)
    await bench.start()
    port = DS0 + 3

    async def answer_of(cpl):
        bench.lookup(port, cpl)
        await bench.tick()
        await bench.tick()
        return bench.last_answers[port]

    async def tracked(tag, length=16):
        hdr = mem_read(0x0600, tag, length, addr=0x3000)
        await commit_now(bench, port, hdr)
        return hdr

    def synth(tag, remaining):
        return completion_header(0x0600, tag, remaining, 0, CPL_UR, cid=0x0118)

    # the real last completion wins, the synthesized one is stale
    await tracked(1)
    assert await answer_of(completion_header(0x0600, 1, 64, 16)) == "hit"
    bench.close(port, True)
    await bench.tick()
    assert await answer_of(synth(1, 64)) == "stale"

    # the synthesized one wins, the real one is stale
    await tracked(2)
    assert await answer_of(synth(2, 64)) == "hit"
    bench.close(port, True)
    await bench.tick()
    assert await answer_of(completion_header(0x0600, 2, 64, 16)) == "stale"

    # a partial real completion first, then the synthesized one with an old count
    await tracked(3, 32)
    assert await answer_of(completion_header(0x0600, 3, 128, 16)) == "hit"
    bench.close(port, True)
    await bench.tick()
    assert await answer_of(synth(3, 128)) == "hit"
    bench.close(port, True)
    await bench.tick()
    assert not bench.ds[3].slots

    # the synthesized one meets the locked entry, waits, and loses
    await tracked(4)
    bench.lookup(port, completion_header(0x0600, 4, 64, 16))
    await bench.tick()
    bench.lookup(port, synth(4, 64))
    await bench.tick()
    assert bench.last_answers[port] == "hit"
    await bench.tick()
    assert bench.last_answers[port] == "wait"
    bench.close(port, True)
    await bench.tick()
    assert await answer_of(synth(4, 64)) == "stale"
    assert not bench.ds[3].slots
    finish(bench)


QUAR_TICK = 10000


async def held(bench, key):
    """Ask both upstream egresses whether a key is quarantined."""
    bench.d_qk = {0: key, 1: key}
    await bench.tick()
    holds = int(bench.dut.ort_egr_qk_hold.value) & 3
    assert holds in (0, 3), f"the two query ports disagree: {holds}"
    return holds == 3


async def mark_copy(bench, idx, path=None):
    """The failover engine's mark of one more copy, with the path rewrite of a
    re-issue."""
    bench.d_walk = {"cp_valid": 1, "cp_idx": idx}
    if path is not None:
        bench.d_walk.update(rw_valid=1, rw_idx=idx, rw_path=path)
        bench.up.slots[idx].path = path
        bench.up.slots[idx].sent = bool(bench.path_up >> path & 1)
    else:
        bench.up.slots[idx].marks.append(bench.cycle)
        bench.up.slots[idx].sent = True
        bench.up.slots[idx].written_off = True
    await bench.tick()
    bench.d_walk = None


async def pass_cpl(bench, port, hdr, expect="hit"):
    bench.lookup(port, hdr)
    await bench.tick()
    await bench.tick()
    answer = bench.last_answers[port]
    assert answer == expect, f"{answer}, expected {expect}"
    if answer == "hit":
        bench.close(port, True)
        await bench.tick()


async def idle(bench, cycles):
    """Let the clock run with nothing presented."""
    bench.apply()
    await ClockCycles(bench.dut.clk, cycles)
    await FallingEdge(bench.dut.clk)
    bench.cycle += cycles
    bench.prev_lookups = {}


@cocotb.test()
async def quarantine_write_off(dut):
    """A written-off AtomicOp: the synthesized Completer Abort ends the request
    and quarantines its key, which holds a new request of that key until the
    real completion arrives and is dropped as stale."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0160, 0x241
    key = rid << 10 | tag
    hdr = request_header(FMT_3DW_D, TYPE_FETCHADD, rid, tag, 2, 0xF, 0xF, 0x100)
    idx = await commit_now(bench, UP0, hdr)
    await mark_copy(bench, idx)
    await pass_cpl(bench, UP0, completion_header(rid, tag, 8, 0, CPL_CA))
    assert await held(bench, key), "written-off key not quarantined"
    assert int(dut.ort_fo_path_count.value) == 0, "a quarantined entry is counted on its path"
    await bench.check_state()
    assert await held(bench, key)

    # the real completion is dropped and ends the quarantine
    stale = bench.stale_counted[UP1]
    await pass_cpl(bench, UP1, completion_header(rid, tag, 8, 2, CPL_SC), "stale")
    assert bench.stale_counted[UP1] == stale + 1
    await bench.tick()
    assert not await held(bench, key), "quarantine not ended by the real completion"

    # the key is free again: a new request of it is tracked and completes
    await commit_now(bench, UP1, mem_read(rid, tag, 1))
    await pass_cpl(bench, UP1, completion_header(rid, tag, 4, 1, CPL_SC))
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def quarantine_reissue(dut):
    """A read re-issued after its first part: the re-issue completes the
    request and quarantines the key, the original's late parts are dropped as
    stale, and its last part ends the quarantine."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0161, 0x42
    key = rid << 10 | tag
    hdr = mem_read(rid, tag, 64, addr=0x8000)
    idx = await commit_now(bench, UP0, hdr)
    parts = completion_parts(hdr, 64)
    await pass_cpl(bench, UP0, parts[0])
    await mark_copy(bench, idx, path=1)
    await bench.tick()
    assert int(dut.ort_fo_path_count.value) >> 11 == 1
    # the re-issued copy's parts, with a late part of the original among them
    await pass_cpl(bench, UP1, parts[1])
    await pass_cpl(bench, UP1, parts[1], "stale")
    await pass_cpl(bench, UP1, parts[2])
    await pass_cpl(bench, UP1, parts[3])
    assert await held(bench, key), "re-issued key not quarantined"
    assert int(dut.ort_fo_path_count.value) == 0
    await pass_cpl(bench, UP0, parts[2], "stale")
    assert await held(bench, key), "a part that is not the last ended the quarantine"
    await pass_cpl(bench, UP0, parts[3], "stale")
    await bench.tick()
    assert not await held(bench, key), "the original's last part did not end the quarantine"
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def quarantine_key_reused(dut):
    """A key granted again without asking the quarantine: completions meet the
    live entry of the key, never the quarantined one."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0163, 0x17
    key = rid << 10 | tag
    hdr = request_header(FMT_3DW_D, TYPE_FETCHADD, rid, tag, 1, 0xF, 0, 0x100)
    idx = await commit_now(bench, UP0, hdr)
    await mark_copy(bench, idx)
    await pass_cpl(bench, UP0, completion_header(rid, tag, 4, 0, CPL_CA))
    assert await held(bench, key)
    again = await commit_now(bench, UP0, mem_read(rid, tag, 2))
    assert again != idx
    await pass_cpl(bench, UP1, completion_header(rid, tag, 4, 1, CPL_SC), "stale")
    await pass_cpl(bench, UP1, completion_header(rid, tag, 8, 2, CPL_SC))
    assert bench.up.find(key) is None
    assert await held(bench, key), "the live entry's completion ended the quarantine"
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def quarantine_timeout(dut):
    """A quarantined key whose late copy never arrives is released 20,000 to
    30,000 cycles after the copy was sent, and a second copy restarts the
    time."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0162, 0x3FF
    key = rid << 10 | tag
    hdr = request_header(FMT_3DW_D, TYPE_FETCHADD, rid, tag, 1, 0xF, 0, 0x100)
    idx = await commit_now(bench, UP1, hdr)
    await mark_copy(bench, idx)
    marked = bench.cycle
    await idle(bench, QUAR_TICK)
    await mark_copy(bench, idx)
    marked = bench.cycle
    await pass_cpl(bench, UP1, completion_header(rid, tag, 4, 0, CPL_CA))
    await idle(bench, 2 * QUAR_TICK - (bench.cycle - marked) - 10)
    assert await held(bench, key), f"released after {bench.cycle - marked} cycles"
    released = None
    while bench.cycle - marked <= 3 * QUAR_TICK + 100:
        if not await held(bench, key):
            released = bench.cycle - marked
            break
        await idle(bench, 50)
    assert released is not None, "quarantine never ends"
    dut._log.info(f"quarantine released {released} cycles after the last copy was sent")
    assert 2 * QUAR_TICK < released <= 3 * QUAR_TICK + 60
    await commit_now(bench, UP0, hdr)
    await pass_cpl(bench, UP0, completion_header(rid, tag, 4, 1, CPL_SC))
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def walk_and_rewrite(dut):
    bench = OrtBench(dut)
    await bench.start()
    rng = random.Random(3)
    for n in range(30):
        eg = UP0 if n < 20 else UP1
        hdr = mem_read(0x0700, n, rng.randint(1, 64), addr=0x100 * n)
        await commit_now(bench, eg, hdr)
    hdr = request_header(FMT_3DW_D, TYPE_FETCHADD, 0x0701, 1, 2, 0xF, 0xF, 0x80)
    await commit_now(bench, UP0, hdr)
    seen = await bench.walk_path(0, lambda n: rng.random() < 0.6)
    assert seen == bench.expected_walk(bench.up, 0)
    assert len(seen) == 21
    for idx in sorted(seen)[:5]:
        bench.d_walk = {"rw_valid": 1, "rw_idx": idx, "rw_path": 1}
        bench.up.slots[idx].path = 1
        await bench.tick()
    await bench.tick()
    counts = int(dut.ort_fo_path_count.value)
    assert (counts & 0x7FF, counts >> 11) == (16, 15)
    seen = await bench.walk_path(1)
    assert len(seen) == 15
    await bench.check_state()
    finish(bench)


async def walk_once(bench, path, expect, what):
    seen = await bench.walk_path(path)
    assert set(seen) == set(expect), \
        f"{what}: walk of path {path} returned {sorted(set(seen) - set(expect))} too many, " \
        f"{sorted(set(expect) - set(seen))} missing"
    assert set(seen) == set(bench.expected_walk(bench.up, path))
    return seen


@cocotb.test()
async def walk_after_both_paths_down(dut):
    """UP0 dies and its reads are re-issued on UP1, UP1 dies, and UP0 returns.
    The failover from UP1 re-issues UP1's reads on UP0, and UP0 sends new
    reads. The walk of UP0's own entries then returns only the requests its
    old link carried, never the re-issues moved onto it or its new requests.
    A write-off is not walked again while its path stays down, and a third
    DL-down makes every entry of the path due again."""
    bench = OrtBench(dut)
    await bench.start()
    bench.set_path_up(0b11)
    await bench.tick()
    old0 = [await commit_now(bench, UP0, mem_read(0x0900, n, 16, addr=0x1000 * n)) for n in range(12)]
    atomic = await commit_now(bench, UP0, request_header(FMT_3DW_D, TYPE_FETCHADD, 0x0901, 1, 2, 0xF, 0xF, 0x80))
    old1 = [await commit_now(bench, UP1, mem_read(0x0700, n, 16, addr=0x2000 * n)) for n in range(8)]

    # UP0 dies: its run re-issues six reads on UP1 and writes the AtomicOp off
    bench.set_path_up(0b10)
    await bench.tick()
    await walk_once(bench, 0, old0 + [atomic], "first failover")
    for idx in old0[:6]:
        await mark_copy(bench, idx, path=1)
    await mark_copy(bench, atomic)
    await bench.tick()
    await walk_once(bench, 0, old0[6:], "walk after the write-off")

    # UP1 dies before the run has ended, then UP0 returns
    bench.set_path_up(0b00)
    await bench.tick()
    await walk_once(bench, 1, old1 + old0[:6], "UP1 after both went down")
    bench.set_path_up(0b01)
    await bench.tick()

    # the failover from UP1 moves its reads onto UP0, which then sends new reads
    for idx in old1 + old0[:6]:
        await mark_copy(bench, idx, path=0)
    new0 = [await commit_now(bench, UP0, mem_read(0x0500, n, 16, addr=0x3000 * n)) for n in range(5)]
    await bench.tick()
    await walk_once(bench, 0, old0[6:], "own run of the returned UP0")
    for idx in old0[6:]:
        await mark_copy(bench, idx, path=0)
    await bench.tick()
    await walk_once(bench, 0, [], "UP0 after its own run")

    # a third DL-down: every request on UP0 but the write-off is due again
    bench.set_path_up(0b00)
    await bench.tick()
    await walk_once(bench, 0, old0 + old1 + new0, "UP0 down again")
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def write_off_never_walked_again(dut):
    """UP0 dies: its reads are re-issued on UP1 and its AtomicOp is written
    off. UP0 returns, sends new reads and dies again before the Completer
    Abort has passed, then UP1 dies too. The written-off entry is never
    returned by a walk again, while the new reads and the re-issues are."""
    bench = OrtBench(dut)
    await bench.start()
    bench.set_path_up(0b11)
    await bench.tick()
    rid, tag = 0x0901, 3
    reads0 = [await commit_now(bench, UP0, mem_read(0x0900, n, 16, addr=0x1000 * n)) for n in range(4)]
    atomic = await commit_now(bench, UP0, request_header(FMT_3DW_D, TYPE_FETCHADD, rid, tag, 2, 0xF, 0xF, 0x80))
    reads1 = [await commit_now(bench, UP1, mem_read(0x0700, n, 16, addr=0x2000 * n)) for n in range(2)]

    bench.set_path_up(0b10)
    await bench.tick()
    await walk_once(bench, 0, reads0 + [atomic], "first failover")
    for idx in reads0:
        await mark_copy(bench, idx, path=1)
    await mark_copy(bench, atomic)
    await bench.tick()
    await walk_once(bench, 0, [], "UP0 after its walk")

    # UP0 returns and dies again with the Completer Abort still unanswered
    bench.set_path_up(0b11)
    await bench.tick()
    new0 = [await commit_now(bench, UP0, mem_read(0x0500, n, 16, addr=0x3000 * n)) for n in range(2)]
    bench.set_path_up(0b10)
    await bench.tick()
    await walk_once(bench, 0, new0, "UP0 down again")
    bench.set_path_up(0b00)
    await bench.tick()
    await walk_once(bench, 1, reads1 + reads0, "UP1 down")
    await walk_once(bench, 0, new0, "UP0 with both down")

    # the Completer Abort ends the request
    await pass_cpl(bench, UP0, completion_header(rid, tag, 8, 0, CPL_CA))
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def region_short_after_rewrite(dut):
    """Entries of UP0's region rewritten to UP1 keep UP0 short by exactly their
    number until they finish; neither path ever exceeds 512."""
    bench = OrtBench(dut)
    await bench.start()
    moved = 300
    keys = []
    for n in range(moved):
        idx = bench.reserve(UP0)
        assert idx is not None
        await bench.tick()
        bench.commit(UP0, idx, mem_read(0x0900 + (n >> 8), n & 0xFF, 1))
        keys.append((idx, 0x0900 + (n >> 8), n & 0xFF))
    await bench.tick()
    for idx, _, _ in keys:
        bench.d_walk = {"rw_valid": 1, "rw_idx": idx, "rw_path": 1}
        bench.up.slots[idx].path = 1
        await bench.tick()
    await bench.tick()
    counts = int(dut.ort_fo_path_count.value)
    assert (counts & 0x7FF, counts >> 11) == (0, moved)

    # both paths reserve as long as they can
    taken = {UP0: 0, UP1: 0}
    for _ in range(560):
        for eg in (UP0, UP1):
            if bench.reserve(eg) is not None:
                taken[eg] += 1
        await bench.tick()
    dut._log.info(f"after {moved} entries moved to UP1: UP0 took {taken[UP0]}, UP1 {taken[UP1]}")
    assert taken[UP0] == 512 - moved, taken
    assert taken[UP1] == 512 - moved, taken
    assert not bench.rsv_ok[UP0] and not bench.rsv_ok[UP1]

    # the moved requests finish, one completion each, and UP0's region refills
    for i in range(len(keys) + 2):
        if i < len(keys):
            _, rid, tag = keys[i]
            bench.lookup(UP1, completion_header(rid, tag, 4, 1))
        if i >= 2:
            bench.close(UP1, True)
        await bench.tick()
    for _ in range(4):
        await bench.tick()
    more = 0
    for _ in range(moved + 20):
        if bench.reserve(UP0) is not None:
            more += 1
        await bench.tick()
    assert more == moved, more
    counts = int(dut.ort_fo_path_count.value)
    assert (counts & 0x7FF, counts >> 11) == (512, 512 - moved)
    finish(bench)


async def walk_while_filling(bench, rng, path, slot, rid):
    """Run the path walk and the walk of one slot from the current cycle,
    committing entries to both paths and the slot meanwhile."""
    dut = bench.dut
    ds = DS0 + slot
    plan = {UP0: 9, UP1: 9, ds: 11}
    held = {eg: None for eg in plan}
    up_seen, ds_seen = {}, {}
    tag = 0
    quiet = 0
    for _ in range(400):
        # take responses
        fo_ready = int(rng.random() < 0.6)
        cont_ready = int(rng.random() < 0.6)
        if int(dut.ort_fo_walk_valid.value) and fo_ready:
            i = int(dut.ort_fo_walk_idx.value)
            bench.check(i not in up_seen, f"path walk returned entry {i} twice")
            up_seen[i] = (int(dut.ort_fo_walk_hdr.value), int(dut.ort_fo_walk_kind.value),
                          int(dut.ort_fo_walk_rem.value))
        if int(dut.ort_cont_walk_valid.value) >> slot & 1 and cont_ready:
            i = (int(dut.ort_cont_walk_idx.value) >> (DSW * slot)) & 0x7F
            bench.check(i not in ds_seen, f"slot walk returned entry {i} twice")
            ds_seen[i] = ((int(dut.ort_cont_walk_hdr.value) >> (128 * slot)) & ((1 << 128) - 1),
                          (int(dut.ort_cont_walk_kind.value) >> (2 * slot)) & 3,
                          (int(dut.ort_cont_walk_rem.value) >> (13 * slot)) & 0x1FFF)

        # commit or roll back last cycle's reservation, reserve the next entry
        for eg in plan:
            if held[eg] is not None:
                if rng.random() < 0.15:
                    bench.rollback(eg, held[eg])
                else:
                    bench.commit(eg, held[eg], mem_read(rid, tag, rng.randint(1, 64),
                                                       addr=rng.randrange(0x10000) & ~3))
                    tag += 1
                held[eg] = None
            if plan[eg] and rng.random() < 0.7:
                held[eg] = bench.reserve(eg)
                plan[eg] -= 1

        idle = int(dut.ort_fo_walk_idle.value) and int(dut.ort_cont_walk_idle.value) >> slot & 1
        busy = any(plan.values()) or any(v is not None for v in held.values())
        quiet = quiet + 1 if idle and not busy else 0
        if quiet > 3:
            break
        bench.d_walk = {"fo_en": 1, "fo_path": path, "fo_ready": fo_ready,
                        "cont_en": 1 << slot, "cont_ready": cont_ready << slot}
        await bench.tick()
    assert quiet > 3, "walks do not end"
    assert up_seen == bench.expected_walk(bench.up, path), \
        f"path {path} walk {sorted(up_seen)} vs {sorted(bench.expected_walk(bench.up, path))}"
    assert ds_seen == bench.expected_walk(bench.ds[slot]), \
        f"slot {slot} walk {sorted(ds_seen)} vs {sorted(bench.expected_walk(bench.ds[slot]))}"


@cocotb.test()
async def walk_from_reset(dut):
    bench = OrtBench(dut)
    rng = random.Random(17)
    slot = 5

    # both walks enabled through reset, from the power-on state
    walk = {"fo_en": 1, "fo_path": 1, "cont_en": 1 << slot}
    await bench.start(walk=walk)
    await walk_while_filling(bench, rng, 1, slot, 0x0801)

    # again after a reset, with the response queues holding old entries
    walk = {"fo_en": 1, "fo_path": 0, "cont_en": 1 << slot}
    await bench.reset(walk=walk)
    await walk_while_filling(bench, rng, 0, slot, 0x0802)
    await bench.tick()
    await bench.check_state()
    finish(bench)


async def random_run(dut, seed, cycles):
    bench = OrtBench(dut)
    await bench.start()
    traffic = Traffic(bench, random.Random(seed))
    await traffic.run(cycles)
    await traffic.drain()
    await bench.check_state()
    hits = sum(1 for _, a in bench.answers if a == "hit")
    waits = sum(1 for _, a in bench.answers if a == "wait")
    secondary = sum(1 for h in bench.history if "sec Entry" in h[3])
    dut._log.info(f"seed {seed}: {len(bench.answers)} answers, {hits} hits, {waits} waits, "
                  f"{secondary} redirected, {sum(bench.stale_counted)} stale counted, "
                  f"{bench.voided} voided, {traffic.marked} copies marked, "
                  f"{bin(int(dut.u_up.g_quar.u_quar.quar_q.value)).count('1')} entries quarantined")
    assert waits > 0 and secondary > 0 and bench.voided > 0
    assert hits > cycles // 4
    finish(bench)


@cocotb.test()
async def random_seed_1(dut):
    await random_run(dut, 1, 1500)


@cocotb.test()
async def random_seed_2(dut):
    await random_run(dut, 2, 1500)


@cocotb.test()
async def reset_in_traffic(dut):
    bench = OrtBench(dut)
    await bench.start()
    traffic = Traffic(bench, random.Random(11))
    await traffic.run(600)
    await bench.reset(cycles=3)
    traffic.reset()

    # first cycle after reset: a reservation and a lookup are taken
    assert bench.rsv_ok[UP0] and bench.rsv_idx[UP0] == 0
    idx = bench.reserve(UP0)
    bench.lookup(UP1, completion_header(0x0201, 3, 4, 1))
    await bench.tick()
    bench.commit(UP0, idx, mem_read(0x0202, 4, 1))
    await bench.tick()
    assert bench.last_answers[UP1] == "stale"
    await bench.check_state()
    await traffic.run(600)
    await traffic.drain()
    await bench.check_state()
    finish(bench)


# requester ID and tag bits of a request header
KEY_FIELDS = (0xFFFF << 48) | (0xFF << 40) | (1 << 23) | (1 << 19)
UP_ROW_BITS = 9


class RowEvents:
    """Counts the row-check pulses of every table, one sample per cycle."""

    def __init__(self, dut, tables):
        self.dut = dut
        self.sbe = [0] * tables
        self.dbe = [0] * tables
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            sbe = int(self.dut.ort_err_sbe.value)
            dbe = int(self.dut.ort_err_dbe.value)
            for table in range(len(self.sbe)):
                self.sbe[table] += sbe >> table & 1
                self.dbe[table] += dbe >> table & 1


async def flip_row(bench, ram, row, bits):
    ram.sim_inj_addr.value = row
    ram.sim_inj_mask.value = sum(1 << b for b in bits)
    ram.sim_inj_arm.value = 1
    await bench.tick()


def check_walk(seen, expected, bad, walk_bad):
    assert set(seen) == set(expected)
    assert walk_bad == bad, f"bad rows {sorted(walk_bad)}, expected {sorted(bad)}"
    for idx, (hdr, kind, rem) in expected.items():
        if idx in bad:
            assert seen[idx][0] & KEY_FIELDS == hdr & KEY_FIELDS, f"entry {idx}: key fields"
            assert seen[idx][2] == rem, f"entry {idx}: remaining count"
        else:
            assert seen[idx] == (hdr, kind, rem), f"entry {idx} not corrected"


@cocotb.test()
async def row_check_slot_walk(dut):
    """Single flips in a slot's rows are corrected and counted once per row
    read; a row with two flips in one word is marked bad and keeps the
    requester ID and tag of its key."""
    bench = OrtBench(dut)
    await bench.start()
    events = RowEvents(dut, bench.slots + 1)
    entries = []
    for n in range(8):
        hdr = mem_read(0x0A00 + n, 0x2F0 + n, 4, addr=0x2000 + 0x40 * n)
        entries.append(await commit_now(bench, DS0, hdr))

    ram = dut.g_slot[0].u_slot.g_region[0].u_row_ram
    flips = [
        [66],          # address bit 2, corrected
        [130],         # a check bit, corrected
        [0, 64],       # one flip in each word, one event for the row
        [5, 6],        # two flips in one word
        [40, 48],      # tag and requester ID bits
        [5, 6, 70],    # a bad word beside a corrected one counts as bad only
    ]
    for idx, bits in zip(entries, flips):
        await flip_row(bench, ram, idx, bits)
    bad = set(entries[3:6])
    expected = bench.expected_walk(bench.ds[0])

    for walk in (1, 2):
        bench.walk_bad = set()
        seen = await bench.walk_slot(0)
        await ClockCycles(dut.clk, 4)
        check_walk(seen, expected, bad, bench.walk_bad)
        assert events.sbe == [0, 3 * walk] + [0] * (bench.slots - 1), events.sbe
        assert events.dbe == [0, 3 * walk] + [0] * (bench.slots - 1), events.dbe
    finish(bench)


@cocotb.test()
async def row_check_failover_walk(dut):
    """The upstream table checks its rows in both regions; the failover walk
    counts on the upstream table's event bits."""
    bench = OrtBench(dut)
    await bench.start()
    events = RowEvents(dut, bench.slots + 1)
    entries = {UP0: [], UP1: []}
    for n in range(6):
        egress = UP0 if n % 2 == 0 else UP1
        hdr = mem_read(0x0B00, 0x100 + n, 16, addr=0x8000 + 0x40 * n)
        entries[egress].append(await commit_now(bench, egress, hdr))

    def row_ram(idx):
        return dut.u_up.g_region[idx >> UP_ROW_BITS].u_row_ram

    up0, up1 = entries[UP0], entries[UP1]
    await flip_row(bench, row_ram(up0[0]), up0[0] & ((1 << UP_ROW_BITS) - 1), [66])
    await flip_row(bench, row_ram(up0[1]), up0[1] & ((1 << UP_ROW_BITS) - 1), [100, 101])
    await flip_row(bench, row_ram(up1[0]), up1[0] & ((1 << UP_ROW_BITS) - 1), [141])

    bench.walk_bad = set()
    seen = await bench.walk_path(0)
    await ClockCycles(dut.clk, 4)
    check_walk(seen, bench.expected_walk(bench.up, 0), {up0[1]}, bench.walk_bad)
    assert (events.sbe[0], events.dbe[0]) == (1, 1)

    bench.walk_bad = set()
    seen = await bench.walk_path(1)
    await ClockCycles(dut.clk, 4)
    check_walk(seen, bench.expected_walk(bench.up, 1), set(), bench.walk_bad)
    assert (events.sbe[0], events.dbe[0]) == (2, 1)
    assert sum(events.sbe[1:]) + sum(events.dbe[1:]) == 0
    finish(bench)


@cocotb.test()
async def stale_part_of_live_key(dut):
    """A last part whose byte count does not match the live request of its key
    is stale and leaves the request as it was: the real completion still
    finds it and ends it."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0170, 0x133
    await commit_now(bench, UP0, mem_read(rid, tag, 1))
    await pass_cpl(bench, UP0, completion_header(rid, tag, 8, 2, CPL_SC), "stale")
    await bench.check_state()
    await pass_cpl(bench, UP0, completion_header(rid, tag, 4, 1, CPL_SC))
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def mark_meets_stale_last_part(dut):
    """A stale last part lowers the copy count only when the mark was presented
    in an earlier cycle than its lookup. Each key's real completion then
    shows the count: one copy left quarantines the key, none frees it."""
    bench = OrtBench(dut)
    await bench.start()
    for n, offset in enumerate(range(-2, 3)):
        rid, tag = 0x0171, 0x200 + n
        key = rid << 10 | tag
        idx = await commit_now(bench, UP0, mem_read(rid, tag, 1))

        # the mark in cycle 0, the stale last part's lookup in cycle offset
        for cycle in range(min(0, offset), max(0, offset) + 1):
            if cycle == 0:
                bench.d_walk = {"cp_valid": 1, "cp_idx": idx}
            if cycle == offset:
                bench.lookup(UP0, completion_header(rid, tag, 8, 2, CPL_SC))
            await bench.tick()
        for _ in range(3):
            await bench.tick()

        await pass_cpl(bench, UP0, completion_header(rid, tag, 4, 1, CPL_SC))
        await bench.tick()
        counted = offset > 0
        assert await held(bench, key) != counted, \
            f"lookup {offset} cycles after the mark: late copy counted {not counted}"
        if not counted:
            await pass_cpl(bench, UP1, completion_header(rid, tag, 8, 2, CPL_SC), "stale")
            await bench.tick()
            assert not await held(bench, key), "the late copy did not end the quarantine"
    await bench.check_state()
    finish(bench)


async def expect_answer(bench, port, hdr, expect):
    """One lookup and its answer, then the two cycles a wait holds back."""
    bench.lookup(port, hdr)
    await bench.tick()
    await bench.tick()
    answer = bench.last_answers[port]
    assert answer == expect, f"port {port}: {answer}, expected {expect}"
    if answer == "hit":
        bench.close(port, True)
    await bench.tick()
    await bench.tick()


async def close_with(bench, port, hdr, beside):
    """Pass a hit and present `beside` (drives of the failover ports) in the
    cycle before its close, so that a registered rewrite or a rollback meets
    the close in the tracker."""
    bench.lookup(port, hdr)
    await bench.tick()
    await bench.tick()
    assert bench.last_answers[port] == "hit"
    bench.d_walk = beside
    await bench.tick()
    bench.close(port, True)
    await bench.tick()


@cocotb.test()
async def split_parts_on_both_ingresses(dut):
    """Parts of one read counted on one upstream ingress hold back the next
    part on the other until each has left its egress or closed bad. A link
    that waits for the queues holds it back as well, and another key passes."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0180, 0x044
    read = mem_read(rid, tag, 64, addr=0x2000)
    other = mem_read(rid, tag + 1, 16, addr=0x3000)
    await commit_now(bench, UP0, read)
    await commit_now(bench, UP0, other)
    parts = completion_parts(read, 64)

    # the first part, counted and queued on UP0
    await expect_answer(bench, UP0, parts[0], "hit")
    bench.link(UP0, 17, parts[0])
    await bench.tick()
    for _ in range(3):
        await expect_answer(bench, UP1, parts[1], "wait")
    await expect_answer(bench, UP1, completion_parts(other, 64)[0], "hit")
    bench.leave(UP0, 17, lane=DS0)
    await bench.tick()
    await expect_answer(bench, UP1, parts[1], "hit")

    # the second part waits for the queues on UP1, then closes bad there
    for _ in range(3):
        bench.link(UP1, 40, parts[1], taken=False)
        await bench.tick()
    bench.link(UP1, 40, parts[1])
    bench.lookup(UP0, parts[2])
    await bench.tick()
    await bench.tick()
    assert bench.last_answers[UP0] == "wait", "a part passed a link waiting for the queues"
    await bench.tick()
    await bench.tick()
    await expect_answer(bench, UP0, parts[2], "wait")
    bench.leave(UP1, 40, bad=True)
    await bench.tick()
    await expect_answer(bench, UP0, parts[2], "hit")
    await expect_answer(bench, UP0, parts[3], "hit")
    assert not bench.up.slots
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def count_retire_meets_rewrite(dut):
    """The last completion of an entry closes in the cycle in which its path
    rewrite takes effect, with and without a copy owed: the entry leaves its
    old path once and is not counted on the new one."""
    bench = OrtBench(dut)
    await bench.start()
    for n, copied in enumerate((False, True)):
        rid, tag = 0x0180, 0x10 + n
        key = rid << 10 | tag
        idx = await commit_now(bench, UP0, mem_read(rid, tag, 1))
        if copied:
            await mark_copy(bench, idx)
        bench.up.slots[idx].path = 1
        await close_with(bench, UP0, completion_header(rid, tag, 4, 1, CPL_SC),
                         {"rw_valid": 1, "rw_idx": idx, "rw_path": 1})
        await bench.tick()
        assert int(dut.ort_fo_path_count.value) == 0, \
            f"path counts {int(dut.ort_fo_path_count.value):#x} after the entry left"
        assert await held(bench, key) == copied
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def count_rollback_meets_rewrite(dut):
    """A path rewrite that takes effect in the cycle of a rollback of its entry
    leaves the counts as the rollback alone does."""
    bench = OrtBench(dut)
    await bench.start()
    idx = bench.reserve(UP0)
    await bench.tick()
    bench.d_walk = {"rw_valid": 1, "rw_idx": idx, "rw_path": 1}
    bench.rollback(UP0, idx)
    await bench.tick()
    await bench.tick()
    assert int(dut.ort_fo_path_count.value) == 0, "rollback and rewrite miscounted"
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def count_reserve_meets_rewrite(dut):
    """A path rewrite of a free entry that takes effect in the cycle in which
    an egress reserves it changes neither the entry's path nor the counts."""
    bench = OrtBench(dut)
    await bench.start()
    head = bench.rsv_idx[UP0]
    bench.d_walk = {"rw_valid": 1, "rw_idx": head, "rw_path": 1}
    await bench.tick()
    assert bench.reserve(UP0) == head
    await bench.tick()
    bench.commit(UP0, head, mem_read(0x0181, 1, 1))
    await bench.tick()
    await bench.check_state()
    await pass_cpl(bench, UP0, completion_header(0x0181, 1, 4, 1, CPL_SC))
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def stale_key_superseded(dut):
    """An upstream entry whose answer can no longer arrive (its requester was
    reset) is superseded by a new request that reuses its key: the new request
    is the only live entry of the key and its completions update it. While a
    completion of the old entry is in flight the new request is held."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0900, 9
    key = rid << 10 | tag
    old_hdr = mem_read(rid, tag, 64, addr=0x2000)
    old = await commit_now(bench, UP1, old_hdr)
    await pass_cpl(bench, UP1, completion_parts(old_hdr, 64)[0])

    # a part of the old request locks the entry in the cycle of the check,
    # and while it is locked the key is held
    bench.lookup(UP1, completion_parts(old_hdr, 64)[1])
    await bench.tick()
    assert await held(bench, key), "a reused key met an entry locked meanwhile"
    assert bench.last_answers[UP1] == "hit"
    assert await held(bench, key), "a reused key met a locked entry and was not held"
    bench.close(UP1, True)
    await bench.tick()

    # then the old request is given up and its key reused
    assert not await held(bench, key), "a reused key of an unlocked entry was held"
    bench.up.supersede(key)
    await bench.tick()
    new_hdr = mem_read(rid, tag, 32, addr=0x6000)
    new = await commit_now(bench, UP1, new_hdr)
    assert new != old
    await bench.check_state()
    for part in completion_parts(new_hdr, 64):
        await pass_cpl(bench, UP1, part)
    assert bench.up.find(key) is None
    await pass_cpl(bench, UP1, completion_parts(old_hdr, 64)[2], "stale")
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def slot_key_twice_in_order(dut):
    """A slot receives a second read with the key of one still live in its
    table (a failover re-issue that the host reflects back down). The second
    read is held until the first is answered, then tracked and answered on
    its own entry."""
    bench = OrtBench(dut)
    await bench.start()
    slot = 3
    port = DS0 + slot
    rid, tag = 0x0200, 0x5A
    key = rid << 10 | tag
    first = mem_read(rid, tag, 32, addr=0x9000)
    second = mem_read(rid, tag, 16, addr=0x9000 + 0x50)
    await commit_now(bench, port, first)

    async def slot_held():
        bench.d_qk = {port: key}
        await bench.tick()
        return bool(int(dut.ort_egr_qk_hold.value) >> port & 1)

    parts = completion_parts(first, 64)
    for part in parts:
        assert await slot_held(), "a key live in the slot table was not held"
        await pass_cpl(bench, port, part)
    await bench.tick()
    assert not await slot_held(), "the key was held after its request was answered"
    idx = await commit_now(bench, port, second)
    for part in completion_parts(second, 64):
        await pass_cpl(bench, port, part)
    assert idx not in bench.ds[slot].slots
    await bench.check_state()
    finish(bench)


async def check_key(bench, port, key, idx=None, walk=None):
    """One key check of egress `port`, of a new request with its entry or a
    poll without one, while `walk` drives the failover ports. Returns whether
    the tracker holds the request."""
    bench.d_qk = {port: key if idx is None else (key, idx)}
    bench.d_walk = walk
    await bench.tick()
    return bool(int(bench.dut.ort_egr_qk_hold.value) >> port & 1)


async def reserve_now(bench, egress, walk=None):
    idx = bench.reserve(egress)
    assert idx is not None, f"egress {egress} has no free entry"
    bench.d_walk = walk
    await bench.tick()
    return idx


async def answer_read(bench, port, hdr):
    for part in completion_parts(hdr, 64):
        await pass_cpl(bench, port, part)
    await bench.tick()


@cocotb.test()
async def slot_key_checked_in_ring(dut):
    """Reads with one key reach a slot's egress while the first is still
    waiting to be sent (a reflected re-issue behind a stalled link). A check
    in the next cycle and one some cycles later are both held, because the
    first read's key counts from its own check, and after the first read is
    answered the key passes again."""
    bench = OrtBench(dut)
    await bench.start()
    slot = 0
    port = DS0 + slot
    rid, tag = 0x0600, 0x060
    key = rid << 10 | tag
    first_hdr = mem_read(rid, tag, 32, addr=0x4000)
    first = await reserve_now(bench, port)
    second = await reserve_now(bench, port)
    third = await reserve_now(bench, port)
    assert not await check_key(bench, port, key, first), "the first read of a key was held"
    assert await check_key(bench, port, key, second), \
        "a read checked in the cycle after one of its key was not held"
    for _ in range(3):
        await bench.tick()
    assert await check_key(bench, port, key, third), \
        "a read checked while one of its key waits to be sent was not held"

    # the held reads go back to their queues and the first is sent
    bench.rollback(port, second)
    await bench.tick()
    bench.rollback(port, third)
    await bench.tick()
    bench.commit(port, first, first_hdr)
    await bench.tick()
    await answer_read(bench, port, first_hdr)
    again = await reserve_now(bench, port)
    assert not await check_key(bench, port, key, again), "the key was held after its read was answered"
    bench.commit(port, again, mem_read(rid, tag, 16, addr=0x4800))
    await bench.tick()
    await answer_read(bench, port, mem_read(rid, tag, 16, addr=0x4800))
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def slot_key_checked_at_commit(dut):
    """The first read of a key commits while polls and a new read of the key
    are checked: in the cycle the commit is presented, the one after and
    later, every check is held until the read is answered."""
    bench = OrtBench(dut)
    await bench.start()
    port = DS0 + 5
    rid, tag = 0x0500, 0x092
    key = rid << 10 | tag
    hdr = mem_read(rid, tag, 64, addr=0x1000)
    first = await reserve_now(bench, port)
    assert not await check_key(bench, port, key, first)
    await bench.tick()
    bench.commit(port, first, hdr)
    for n in range(3):
        assert await check_key(bench, port, key), f"a poll {n} cycles after the commit was not held"
    second = await reserve_now(bench, port)
    assert await check_key(bench, port, key, second), "a read checked after the commit was not held"
    bench.rollback(port, second)
    await bench.tick()

    # a read checked in the cycle its key commits
    other_key = key + 1
    other_hdr = mem_read(rid, tag + 1, 8, addr=0x1800)
    third = await reserve_now(bench, port)
    fourth = await reserve_now(bench, port)
    assert not await check_key(bench, port, other_key, third)
    for _ in range(2):
        await bench.tick()
    bench.commit(port, third, other_hdr)
    assert await check_key(bench, port, other_key, fourth), "a read checked beside a commit was not held"
    bench.rollback(port, fourth)
    await bench.tick()

    await answer_read(bench, port, hdr)
    await answer_read(bench, port, other_hdr)
    assert not await check_key(bench, port, key), "a poll was held after the read was answered"
    assert not await check_key(bench, port, other_key)
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def key_check_after_rollback(dut):
    """A checked read that its egress rolls back frees its key with its entry,
    also when the rollback comes in the cycle of the check. A read of the
    key from another queue then passes, and the first read, sent again on a
    new entry, is held behind it."""
    bench = OrtBench(dut)
    await bench.start()
    port = DS0 + 1
    rid, tag = 0x0300, 0x011
    key = rid << 10 | tag
    hdr = mem_read(rid, tag, 16, addr=0x2000)
    first = await reserve_now(bench, port)
    assert not await check_key(bench, port, key, first)
    bench.rollback(port, first)
    await bench.tick()
    for _ in range(2):
        await bench.tick()
    other = await reserve_now(bench, port)
    assert not await check_key(bench, port, key, other), "a rolled-back read still held its key"
    again = await reserve_now(bench, port)
    assert await check_key(bench, port, key, again), \
        "a read sent again after its rollback passed a read of its key checked meanwhile"
    bench.rollback(port, again)
    await bench.tick()
    bench.commit(port, other, hdr)
    await bench.tick()
    await answer_read(bench, port, hdr)

    # the rollback presented in the cycle of the check
    rolled = await reserve_now(bench, port)
    bench.rollback(port, rolled)
    assert not await check_key(bench, port, key, rolled)
    for _ in range(3):
        await bench.tick()
    last = await reserve_now(bench, port)
    assert not await check_key(bench, port, key, last), "a read rolled back at its check kept its key"
    bench.commit(port, last, hdr)
    await bench.tick()
    await answer_read(bench, port, hdr)
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def upstream_key_on_both_egresses(dut):
    """Requests with one key on UP0 and UP1 before either is keyed: in one
    cycle the UP0 request passes and the UP1 request is held, and so is a
    request checked in the next cycle or later on either egress. Once the
    first is keyed, a poll of the held key supersedes it, and the request
    sent again is the only live entry of the key."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0700, 0x0AA
    key = rid << 10 | tag
    hdr = mem_read(rid, tag, 32, addr=0x5000)

    # one cycle
    first = bench.reserve(UP0)
    second = bench.reserve(UP1)
    await bench.tick()
    bench.d_qk = {UP0: (key, first), UP1: (key, second)}
    await bench.tick()
    holds = int(dut.ort_egr_qk_hold.value) & 3
    assert holds == 2, f"holds {holds:#b} for one key checked on both egresses in one cycle"
    bench.rollback(UP1, second)
    await bench.tick()

    # the next cycle, and later, on the other egress
    for n, (lead, late, gap) in enumerate(((UP1, UP0, 0), (UP0, UP1, 4))):
        other_key = key + 1 + n
        early = await reserve_now(bench, lead)
        later = await reserve_now(bench, late)
        assert not await check_key(bench, lead, other_key, early)
        for _ in range(gap):
            await bench.tick()
        assert await check_key(bench, late, other_key, later), \
            f"a key checked on egress {lead} was not held on egress {late} {gap + 1} cycles later"
        bench.rollback(lead, early)
        await bench.tick()
        bench.rollback(late, later)
        await bench.tick()

    # the first is keyed, and the held key's poll supersedes it
    bench.commit(UP0, first, hdr)
    await bench.tick()
    await bench.tick()
    assert not await check_key(bench, UP1, key), "the poll of a key whose request was keyed was held"
    bench.up.supersede(key)
    await bench.tick()
    again = await reserve_now(bench, UP1)
    assert not await check_key(bench, UP1, key, again)
    new_hdr = mem_read(rid, tag, 8, addr=0x7000)
    bench.commit(UP1, again, new_hdr)
    await bench.tick()
    await bench.check_state()
    await answer_read(bench, UP1, new_hdr)
    assert bench.up.find(key) is None
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def reissue_beside_new_request(dut):
    """A new request reuses the key of an upstream read while the failover
    walk runs over its path and re-issues it. The new request is held, and
    does not supersede the read, during the walk, in the cycles after it
    until the copy is counted, while the re-issue is owed its answer and
    while the key is quarantined. The late copy's last part releases it."""
    bench = OrtBench(dut)
    await bench.start()
    rid, tag = 0x0900, 0x096
    key = rid << 10 | tag
    hdr = mem_read(rid, tag, 64, addr=0x3000)
    read = await commit_now(bench, UP0, hdr)
    walk = {"fo_en": 1, "fo_path": 0, "fo_ready": 0}
    newer = await reserve_now(bench, UP1, walk)
    assert await check_key(bench, UP1, key, newer, walk), \
        "a request checked during the walk superseded a read that the walk may re-issue"
    bench.rollback(UP1, newer)
    bench.d_walk = walk
    await bench.tick()

    # the walk re-issues the read on UP1 and then ends
    bench.d_walk = dict(walk, cp_valid=1, cp_idx=read, rw_valid=1, rw_idx=read, rw_path=1)
    bench.up.slots[read].path = 1
    await bench.tick()
    for n in range(6):
        assert await check_key(bench, UP1, key), f"a poll {n} cycles after the walk was not held"
    parts = completion_parts(hdr, 64)
    for part in parts:
        assert await check_key(bench, UP1, key), "a poll was held off while the re-issue is answered"
        await pass_cpl(bench, UP1, part)
    assert await check_key(bench, UP1, key), "the quarantined key was not held"
    for part in parts[:-1]:
        await pass_cpl(bench, UP0, part, "stale")
    await pass_cpl(bench, UP0, parts[-1], "stale")
    await bench.tick()
    assert not await check_key(bench, UP1, key), "the late copy did not release the key"
    last = await reserve_now(bench, UP1)
    assert not await check_key(bench, UP1, key, last)
    new_hdr = mem_read(rid, tag, 8, addr=0x9000)
    bench.commit(UP1, last, new_hdr)
    await bench.tick()
    await answer_read(bench, UP1, new_hdr)
    await bench.check_state()
    finish(bench)


# bus range below the upstream bridge in the peer tests, and completers on
# either side of it
BUS_RANGE = (2, 9)
PEER_CID = 0x0400
HOST_CID = 0x0000
RETRY = 3


def from_completer(hdr, cid):
    """A completion header with another Completer ID."""
    return hdr & ~(0xFFFF << 48) | cid << 48


class UpIngress:
    """An upstream ingress that presents its completions in order, up to
    `window` lookups in flight, like the ingress's lookup pipeline. After a
    wait it drops the lookups behind the waiting one and presents it again
    once they have answered, `retry` cycles after the wait at the earliest.
    A hit closes good `lag` cycles after its answer, is linked to the queues
    in the cycle of its close and leaves its egress `leave` cycles later."""

    def __init__(self, bench, port, parts, start=0, window=1, retry=RETRY, lag=4, leave=20):
        self.bench = bench
        self.port = port
        self.parts = list(parts)
        self.window = window
        self.retry = retry
        self.lag = lag
        self.leave_lag = leave
        self.step = 0
        self.paused = False
        self.due = start
        self.issued = 0
        self.in_flight = []
        self.dropped = set()
        self.answers = []
        self.waits = 0
        self.first_wait = None
        self.closes = []
        self.leaves = []
        self.desc = 16 * (port + 1)

    @property
    def done(self):
        return (self.issued == len(self.parts) and not self.in_flight and not self.closes
                and not self.leaves)

    def drive(self):
        bench = self.bench
        if self.closes and self.closes[0][0] <= self.step:
            _, hdr = self.closes.pop(0)
            bench.close(self.port, True)
            bench.link(self.port, self.desc, hdr)
            self.leaves.append((self.step + self.leave_lag, self.desc))
            self.desc += 1
        if self.leaves and self.leaves[0][0] <= self.step:
            bench.leave(self.port, self.leaves.pop(0)[1], lane=DS0)
        if (self.issued < len(self.parts) and len(self.in_flight) < self.window and self.due <= self.step
                and not self.dropped and not self.paused):
            bench.lookup(self.port, self.parts[self.issued])
            self.in_flight.append(self.issued)
            self.issued += 1

    def answered(self):
        self.step += 1
        answer = self.bench.last_answers.get(self.port)
        if not self.in_flight or answer is None:
            return
        index = self.in_flight.pop(0)
        if index in self.dropped:
            assert answer == "wait", f"a lookup behind a wait answered {answer}"
            self.dropped.discard(index)
            return
        if answer == "wait":
            self.waits += 1
            if self.first_wait is None:
                self.first_wait = self.step
            self.dropped = set(self.in_flight)
            self.issued = index
            self.due = self.step + self.retry
            return
        self.answers.append((answer, self.step))
        if answer == "hit":
            self.closes.append((self.step + self.lag, self.parts[index]))


async def run_ingresses(bench, ingresses, cycles=None, limit=10000):
    """Step the upstream ingresses until each has answered and moved every
    completion it holds, or for `cycles` cycles and until their lookups in
    flight have answered."""
    step = 0
    for ing in ingresses:
        ing.paused = False
    while not all(ing.done for ing in ingresses):
        if step == cycles:
            for ing in ingresses:
                ing.paused = True
        if cycles is not None and step >= cycles and not any(ing.in_flight for ing in ingresses):
            break
        for ing in ingresses:
            ing.drive()
        await bench.tick()
        step += 1
        for ing in ingresses:
            ing.answered()
        assert step < limit, "the completions do not finish"
    await bench.tick()
    await bench.tick()
    return step


async def peer_read(bench, egress, rid, tag, length, cid=PEER_CID, size=64):
    """A tracked read and its completion parts, from completer `cid`."""
    hdr = mem_read(rid, tag, length, addr=0x7000)
    idx = await commit_now(bench, egress, hdr)
    return idx, [from_completer(part, cid) for part in completion_parts(hdr, size)]


def stale_counts(bench):
    counts = int(bench.dut.ort_stale_count.value)
    return [counts >> (16 * port) & 0xFFFF for port in (UP0, UP1)]


async def peer_bench(dut, path_up=None):
    bench = OrtBench(dut)
    bench.bus_range = BUS_RANGE
    if path_up is not None:
        bench.set_path_up(path_up)
    await bench.start()
    return bench


async def later_first(bench, port, later_parts, earlier_parts, start):
    """The later parts come back on `port` and the earlier ones on the other
    upstream port `start` cycles later."""
    later = UpIngress(bench, port, later_parts)
    earlier = UpIngress(bench, UP1 if port == UP0 else UP0, earlier_parts, start=start)
    await run_ingresses(bench, [later, earlier])
    return later, earlier


async def left_waiting(bench, port, part):
    """A later part presented for 100 cycles, which waits throughout."""
    later = UpIngress(bench, port, [part])
    await run_ingresses(bench, [later], cycles=100)
    assert later.waits >= 15 and not later.answers
    return later


@cocotb.test()
async def peer_later_part_waits(dut):
    """A redirected peer read of 128 bytes answered in two parts, the first
    sent up on UP1 and the second on UP0 after its completer moved. The host
    turns the second part down UP0 first and the first part down UP1 300
    cycles later. The second part waits at UP0's lookup until the first has
    left toward the requester, then passes, and nothing is stale."""
    bench = await peer_bench(dut)
    for egress in (UP0, UP1):
        rid, tag = 0x0300 + egress, 0x011
        _, parts = await peer_read(bench, egress, rid, tag, 32)
        later, earlier = await later_first(bench, UP0, [parts[1]], [parts[0]], 300)
        assert earlier.answers[0][0] == "hit", earlier.answers
        assert later.answers == [("hit", later.answers[0][1])], later.answers
        waited = later.answers[0][1] - later.first_wait
        dut._log.info(f"egress {egress}: the later part waited {waited} cycles in {later.waits} waits")
        assert waited > 300 and later.answers[0][1] > earlier.answers[0][1] + earlier.leave_lag
        assert bench.up.find(rid << 10 | tag) is None
    assert stale_counts(bench) == [0, 0]
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def peer_parts_split_one_and_two(dut):
    """Three parts of a redirected peer read split across the upstream ports
    by a move of the completer, 1 | 2,3 and 1,2 | 3. The parts after the move
    come back first, the first of them waits for the parts before the move
    that arrive 200 cycles later on the other port, and all three pass in
    order."""
    bench = await peer_bench(dut)
    for cut, tag in ((1, 0x021), (2, 0x022)):
        rid = 0x0310
        _, parts = await peer_read(bench, UP1, rid, tag, 48)
        after, before = await later_first(bench, UP0, parts[cut:], parts[:cut], 200)
        assert [a for a, _ in before.answers] == ["hit"] * cut, before.answers
        assert [a for a, _ in after.answers] == ["hit"] * (3 - cut), after.answers
        assert after.answers[0][1] > before.answers[-1][1] + before.leave_lag
        assert after.first_wait is not None and after.first_wait < 10
        assert bench.up.find(rid << 10 | tag) is None
    assert stale_counts(bench) == [0, 0]
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def host_later_part_stale(dut):
    """The same shape from a completer that is not below the upstream bridge
    (the host's bus 0, and a bus above the subordinate bus), and a peer's
    completer while no bus range is set: the later part is stale at once, as
    it always was, and the first part then passes alone."""
    bench = await peer_bench(dut)
    cases = ((HOST_CID, BUS_RANGE, 0x031), ((BUS_RANGE[1] + 1) << 8, BUS_RANGE, 0x032),
             (PEER_CID, (0, 0), 0x033))
    for n, (cid, bus_range, tag) in enumerate(cases):
        bench.bus_range = bus_range
        rid = 0x0320
        _, parts = await peer_read(bench, UP0, rid, tag, 32, cid=cid)
        later, earlier = await later_first(bench, UP0, [parts[1]], [parts[0]], 300)
        assert later.answers[0][0] == "stale" and later.waits == 0, later.answers
        assert later.answers[0][1] == 2, later.answers
        assert earlier.answers[0][0] == "hit"
        entry = bench.up.find(rid << 10 | tag)
        assert entry is not None and entry.remaining == 64
        assert stale_counts(bench) == [n + 1, 0]
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def peer_later_part_waits_long(dut):
    """A later part whose earlier part the host returns 6,000 cycles later
    waits that long and then passes behind it. The ingress keeps three
    lookups in flight, so the two behind each wait are forced to wait. The
    completions behind the later part pass after it, and nothing is stale."""
    bench = await peer_bench(dut)
    rid = 0x0330
    _, parts = await peer_read(bench, UP1, rid, 0x041, 32)
    _, others = await peer_read(bench, UP0, rid, 0x042, 32)
    later = UpIngress(bench, UP1, [parts[1], others[0], others[1]], window=3, retry=1)
    earlier = UpIngress(bench, UP0, [parts[0]], start=6000)
    await run_ingresses(bench, [later, earlier], limit=8000)
    assert [a for a, _ in later.answers] == ["hit"] * 3, later.answers
    waited = later.answers[0][1] - later.first_wait
    dut._log.info(f"the later part passed {waited} cycles after its first wait, {later.waits} waits in all")
    assert waited > 6000, waited
    assert later.answers[0][1] > earlier.answers[0][1] + earlier.leave_lag
    assert stale_counts(bench) == [0, 0]
    assert bench.up.find(rid << 10 | 0x041) is None and bench.up.find(rid << 10 | 0x042) is None
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def peer_wait_across_walk_and_write_off(dut):
    """A later part waits while its entry is live. A failover walk that
    re-issues the read leaves it waiting, and it passes behind the earlier
    part. A write-off, whose Completer Abort then quarantines the key, and a
    completion with another status that ends the read end the wait, and the
    part is then stale."""
    bench = await peer_bench(dut, path_up=0b11)
    rid = 0x0340

    # re-issued by the walk of UP1 after UP1 went down
    idx, parts = await peer_read(bench, UP1, rid, 0x051, 32)
    later = await left_waiting(bench, UP0, parts[1])
    bench.set_path_up(0b01)
    seen = await bench.walk_path(1)
    assert idx in seen
    await mark_copy(bench, idx, path=0)
    earlier = UpIngress(bench, UP1, [parts[0]], start=100)
    await run_ingresses(bench, [later, earlier])
    assert earlier.answers[0][0] == "hit" and later.answers[0][0] == "hit", (earlier.answers, later.answers)

    # written off, the Completer Abort quarantines the key
    idx, parts = await peer_read(bench, UP0, rid, 0x052, 32)
    later = await left_waiting(bench, UP1, parts[1])
    await mark_copy(bench, idx)
    await pass_cpl(bench, UP0, completion_header(rid, 0x052, 128, 0, CPL_CA))
    await run_ingresses(bench, [later])
    assert later.answers[0][0] == "stale", later.answers

    # ended by an Unsupported Request from the completer
    _, parts = await peer_read(bench, UP0, rid, 0x053, 32)
    later = UpIngress(bench, UP1, [parts[1]])
    ending = UpIngress(bench, UP0, [from_completer(completion_header(rid, 0x053, 128, 0, CPL_UR), PEER_CID)],
                       start=150)
    await run_ingresses(bench, [later, ending])
    assert ending.answers[0][0] == "hit" and later.answers[0][0] == "stale", (ending.answers, later.answers)
    assert later.waits >= 15
    assert bench.up.find(rid << 10 | 0x053) is None
    assert stale_counts(bench) == [0, 2]
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def peer_part_other_status(dut):
    """A peer's completion with a status other than Successful Completion
    that comes up ahead of the earlier parts matches on the key alone and ends
    the read at once, as every such completion does. The earlier part is then
    stale."""
    bench = await peer_bench(dut)
    rid = 0x0350
    for status, tag in ((CPL_CA, 0x061), (CPL_UR, 0x062)):
        _, parts = await peer_read(bench, UP0, rid, tag, 32)
        ending = from_completer(completion_header(rid, tag, 64, 0, status, 0x40), PEER_CID)
        later, earlier = await later_first(bench, UP1, [ending], [parts[0]], 100)
        assert later.answers[0][0] == "hit" and later.waits == 0, later.answers
        assert earlier.answers[0][0] == "stale", earlier.answers
        assert bench.up.find(rid << 10 | tag) is None
    assert stale_counts(bench) == [2, 0]
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def peer_part_of_reissue_waits(dut):
    """The answer to a read that the failover walk re-issued is split across
    the upstream ports like any other: its later part waits on the entry that
    owes the original's answer as a copy and passes after the earlier part.
    The entry is then quarantined, and the original's late answer is stale
    and releases it."""
    bench = await peer_bench(dut, path_up=0b11)
    rid, tag = 0x0360, 0x071
    key = rid << 10 | tag
    idx, parts = await peer_read(bench, UP0, rid, tag, 32)
    bench.set_path_up(0b10)
    seen = await bench.walk_path(0)
    assert idx in seen
    await mark_copy(bench, idx, path=1)
    await idle(bench, 4)
    later, earlier = await later_first(bench, UP0, [parts[1]], [parts[0]], 200)
    assert earlier.answers[0][0] == "hit" and later.answers[0][0] == "hit", (earlier.answers, later.answers)
    assert later.waits >= 30
    assert bench.up.find(key) is None
    assert await held(bench, key), "the re-issued key was not quarantined"
    late = from_completer(completion_header(rid, tag, 128, 32, CPL_SC), PEER_CID)
    await pass_cpl(bench, UP1, late, "stale")
    await bench.tick()
    assert not await held(bench, key), "the original's answer did not release the key"
    assert stale_counts(bench) == [0, 1]
    await bench.check_state()
    finish(bench)


async def ask(bench, port, hdr, retry=False, final=False):
    """One lookup of `port` and its answer."""
    bench.lookup(port, hdr, retry=retry, final=final)
    await bench.tick()
    await bench.tick()
    answer = bench.last_answers.get(port)
    for _ in range(3):
        await bench.tick()
    return answer


@cocotb.test()
async def peer_later_part_parks(dut):
    """With room at its upstream ingress, a later part of a redirected peer
    read is answered park instead of wait, takes no hold and starts no wait
    count. A second later part in the cycle after a park answer waits,
    because the room it was judged on is a cycle old. Retries of the parked
    part park again until the earlier part on the other ingress has left,
    and then hit. A parked part still parks 5,000 cycles later, and without
    room the later part waits as before. Every park answer gives the path
    its read is tracked on, which the bench compares."""
    bench = await peer_bench(dut)
    bench.room = [1, 1]
    rid, tag = 0x0330, 0x041
    _, parts = await peer_read(bench, UP1, rid, tag, 48)

    # two later parts in consecutive cycles
    bench.lookup(UP0, parts[1])
    await bench.tick()
    bench.lookup(UP0, parts[2])
    await bench.tick()
    first = bench.last_answers.get(UP0)
    await bench.tick()
    second = bench.last_answers.get(UP0)
    assert (first, second) == ("park", "wait"), (first, second)
    for _ in range(4):
        await bench.tick()
    assert await ask(bench, UP0, parts[2]) == "park"
    assert await ask(bench, UP0, parts[1], retry=True) == "park"
    assert bench.up.find(rid << 10 | tag).locked is False

    # the first part passes on UP1, then the parked parts hit in order
    earlier = UpIngress(bench, UP1, [parts[0]])
    await run_ingresses(bench, [earlier])
    for _ in range(earlier.leave_lag + 4):
        await bench.tick()
    for part in parts[1:]:
        assert await ask(bench, UP0, part, retry=True) == "hit"
        bench.close(UP0, True)
        await bench.tick()
    assert bench.up.find(rid << 10 | tag) is None
    assert stale_counts(bench) == [0, 0]

    # retries park again for as long as the entry is live
    tag = 0x042
    _, parts = await peer_read(bench, UP1, rid, tag, 32)
    assert await ask(bench, UP1, parts[1]) == "park"
    await idle(bench, 5000)
    assert await ask(bench, UP1, parts[1], retry=True) == "park"
    assert stale_counts(bench) == [0, 0]

    # no room: the later part waits
    bench.room = [0, 0]
    tag = 0x043
    _, parts = await peer_read(bench, UP0, rid, tag, 32)
    assert await ask(bench, UP0, parts[1]) == "wait"
    for _ in range(4):
        await bench.tick()
    bench.room = [1, 1]
    await bench.tick()
    assert await ask(bench, UP0, parts[1]) == "park"
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def peer_part_given_up(dut):
    """A lookup that its ingress gives up is stale and counted, whatever it
    meets: the retry of a parked part whose earlier part has left and that
    would hit, a later part that waits for a park slot, and a part that
    would hit outright. The entry keeps its count, so the parts the ingress
    does not give up pass afterwards, and no copy is taken as answered."""
    bench = await peer_bench(dut, path_up=0b11)
    bench.room = [1, 1]
    rid, tag = 0x0370, 0x081
    key = rid << 10 | tag
    idx, parts = await peer_read(bench, UP1, rid, tag, 48)
    assert await ask(bench, UP0, parts[1]) == "park"
    await pass_cpl(bench, UP1, parts[0])
    for _ in range(4):
        await bench.tick()
    assert await ask(bench, UP0, parts[1], retry=True, final=True) == "stale"
    assert bench.up.find(key).remaining == 128
    bench.room = [0, 0]
    assert await ask(bench, UP0, parts[2]) == "wait"
    assert await ask(bench, UP0, parts[2], final=True) == "stale"
    assert await ask(bench, UP0, parts[1], final=True) == "stale"
    assert stale_counts(bench) == [3, 0]
    assert bench.up.find(key).remaining == 128
    await pass_cpl(bench, UP0, parts[1])
    await pass_cpl(bench, UP0, parts[2])
    assert bench.up.find(key) is None
    assert not await held(bench, key), "a stale part of a given-up lookup was taken as a late copy"

    # a re-issued entry is answered with the moved flag
    idx, parts = await peer_read(bench, UP0, rid, 0x082, 32)
    bench.set_path_up(0b10)
    seen = await bench.walk_path(0)
    assert idx in seen
    await mark_copy(bench, idx, path=1)
    await idle(bench, 4)
    bench.lookup(UP0, parts[1])
    await bench.tick()
    await bench.tick()
    assert bench.last_answers[UP0] == "wait"
    moved = int(bench.dut.ort_ing_lk_moved.value)
    path = int(bench.dut.ort_ing_lk_path.value)
    assert moved & 1 and path & 1, f"moved {moved:#x}, path {path:#x}"
    await bench.check_state()
    finish(bench)


@cocotb.test()
async def reuse_keys_shown(dut):
    """Every key checked at UP0 and UP1, of a new request or a poll, is shown
    to the upstream ingresses on ort_ing_reuse_* in the next cycle, and keys
    checked at a slot's egress are not."""
    bench = await peer_bench(dut)
    shown = []
    for port, key in ((UP0, 0x12345), (UP1, 0x0ABCD), (DS0, 0x11111)):
        bench.d_qk = {port: key}
        await bench.tick()
        valid = int(bench.dut.ort_ing_reuse_valid.value)
        keys = int(bench.dut.ort_ing_reuse_key.value)
        shown.append([(keys >> (26 * p)) & ((1 << 26) - 1) if valid >> p & 1 else None for p in range(2)])
    assert shown == [[0x12345, None], [None, 0x0ABCD], [None, None]], shown
    finish(bench)
