"""cocotb tests of the failover engine cs_fover: bindings, moves and the
upstream failover sequence against stand-ins of the units around it."""

import os
import random
from pathlib import Path

import cocotb
import yaml

from fover_env import (CLS_CPL, CLS_NP, CLS_P, KIND_AT, KIND_RD, KIND_WR, MGMT, SOURCES, FoverEnv,
                       completion, data_credits, expected_replay, fetch_add, io_write,
                       mem_read_hdr, mem_write, message, request_bytes, reissue_header, tlp_class)

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"

# the egress hands a failover beat to its data link layer in the cycle it
# takes it, and the link layer needs four more cycles to the MAC
EGR_TO_MAC = 4
FIRST_REPLAY_LIMIT = 512

# cycles the engine waits for a dead port's receive side and ingress once its
# egress has rolled back, and cycles after a walk within which its write-offs
# should be answered
DRAIN_WAIT = 256
ANSWER_WAIT = 1024

# helpers


def report(name, value):
    path = os.environ.get("FOVER_FIGURES")
    line = f"{name} {value}\n"
    cocotb.log.info(line.strip())
    if path:
        with open(path, "a") as handle:
            handle.write(line)


async def bring_up(env, paths=(0, 1), cycles=30):
    for p in (0, 1):
        env.paths[p].phys = p in paths
    await env.run(cycles)
    for p in paths:
        assert env.paths[p].active, f"path {p} did not come up"


def check_bound(env):
    bind, hold = env.outputs()
    for s in SOURCES:
        target = env.mode_target(s)
        assert bind[s] == target, f"source {s} bound to {bind[s]}, not {target}"
        assert hold[s] == 0, f"source {s} still held"


def mixed_buffer(rng, count, rid=0x0200):
    """Unacknowledged TLPs of a dead path: writes, completions, messages and
    non-posted requests of every size."""
    tlps = []
    for i in range(count):
        kind = rng.choice(["wr", "wr", "cpl", "rd", "msg", "at", "io", "wr64"])
        if kind == "wr":
            n = rng.choice([1, 2, 16, 31, 32, 33, 64, 100, 128])
            tlps.append(mem_write(0x1000_0000 + 0x200 * i, [rng.getrandbits(32) for _ in range(n)], rid=rid))
        elif kind == "wr64":
            n = rng.choice([1, 28, 29, 60, 128])
            tlps.append(mem_write(0x1_2000_0000 + 0x200 * i, [rng.getrandbits(32) for _ in range(n)],
                                  rid=rid, addr64=True))
        elif kind == "cpl":
            n = rng.choice([0, 1, 16, 128])
            tlps.append(completion(0x0000, i & 0xFF, [rng.getrandbits(32) for _ in range(n)]))
        elif kind == "rd":
            tlps.append(mem_read_hdr(0x2000_0000 + 64 * i, 64, rid=rid, tag=i & 0xFF))
        elif kind == "msg":
            tlps.append(message(0x20) if rng.random() < 0.5 else message(0x7F, [1, 2, 3]))
        elif kind == "at":
            tlps.append(fetch_add(0x3000_0000 + 8 * i, rid=rid, tag=i & 0xFF))
        else:
            tlps.append(io_write(0x100 + 4 * i, rid=rid, tag=i & 0xFF))
    return tlps


def add_tracked(env, path, rng, reads, others, start_idx=0, partial=True):
    """Tracked requests of a path; some reads have had part of their bytes."""
    idx = start_idx
    for i in range(reads):
        nbytes = rng.choice([4, 64, 100, 256, 512, 4096]) if partial else 64
        addr = (0x4000_0000 + 0x2000 * i + rng.randrange(4)) if nbytes < 4096 else 0x4100_0000 + 0x1000 * i
        words = mem_read_hdr(addr, nbytes, rid=0x0200 + (i % 5), tag=i & 0x3FF,
                             addr64=rng.random() < 0.3, tc=rng.randrange(8), attr=rng.randrange(4))
        total = request_bytes(words)
        rem = total
        if partial and total >= 128 and rng.random() < 0.5:
            rem = total - 64 * rng.randrange(1, total // 64)
        env.ort.add(idx, path, words, KIND_RD, rem)
        idx += 1
    for i in range(others):
        tlp = fetch_add(0x5000_0000 + 8 * i, rid=0x0300, tag=i) if i % 2 else io_write(0x40, rid=0x0300, tag=i)
        kind = KIND_AT if i % 2 else KIND_WR
        env.ort.add(idx, path, tlp[:3], kind, 8 if kind == KIND_AT else 4)
        idx += 1
    return idx


async def fail_and_finish(env, dead, limit=20000):
    """Kill a path and wait until the engine is idle again."""
    env.kill(dead)
    await env.run(3)
    await env.run_until(lambda: not env.busy() and not env.paths[dead].held, limit, "end of the failover")
    await env.run(5)


def check_failover(env, dead, survivor, buffer, tracked, bind_before):
    """Replay, re-issue, write-off and rebind results of one failover."""
    received = env.egr[survivor].received
    replay = expected_replay(buffer)
    got = [r["tlp"] for r in received[:len(replay)]]
    assert len(received) >= len(replay), f"{len(received)} tlps on the survivor, {len(replay)} expected"
    for i, (want, have) in enumerate(zip(replay, got)):
        assert have == want, f"replayed tlp {i} differs: {have[:4]} against {want[:4]}"
        assert received[i]["cls"] == tlp_class(want), f"replayed tlp {i} has class {received[i]['cls']}"
        assert received[i]["dcred"] == data_credits(want), f"replayed tlp {i} data credits"

    # one read per tracked read for the missing bytes, after every replay
    reads = {idx: e for idx, e in tracked.items() if e["kind"] == KIND_RD}
    reissued = received[len(replay):]
    assert len(reissued) == len(reads), f"{len(reissued)} re-issued reads, {len(reads)} expected"
    want = sorted(tuple(reissue_header(e["hdr"], e["rem"])) for e in reads.values())
    have = sorted(tuple((r["tlp"] + [0])[:4]) for r in reissued)
    assert have == want, "re-issued read headers differ"
    for r in reissued:
        assert r["cls"] == CLS_NP and r["dcred"] == 0
    rewritten = {idx for idx, path in env.ort.rewrites if path == survivor}
    assert set(reads) <= rewritten, "a re-issued read was not rewritten to the survivor"

    # write-off of every AtomicOp and non-posted write
    others = {idx: e for idx, e in tracked.items() if e["kind"] != KIND_RD}
    offs = [w for w in env.write_offs if w["port"] == dead]
    assert len(offs) == len(others), f"{len(offs)} write-offs, {len(others)} expected"
    assert sorted(tuple(w["hdr"]) for w in offs) == sorted(tuple(e["hdr"]) for e in others.values())
    assert sorted(w["rem"] for w in offs) == sorted(e["rem"] for e in others.values())

    # the tracker is told of one more copy of every re-issued or written-off request
    marks = [idx for idx in env.ort.marks if idx in tracked]
    assert sorted(marks) == sorted(tracked), "re-issues and write-offs not each marked once"

    # the moved sources rebound once the last replayed tlp was taken
    moved = [s for s in SOURCES if bind_before[s] == dead]
    last_replay = received[len(replay) - 1]["cycle"] if replay else 0
    for s in moved:
        rebinds = [c for c, src, old, new in env.bind_log if src == s and old == dead and new == survivor]
        assert rebinds, f"source {s} not moved to the survivor"
        assert rebinds[0] > last_replay, f"source {s} moved before the replay ended"


# bindings


@cocotb.test()
async def bindings_by_mode(dut):
    env = FoverEnv(dut)
    await env.start()
    await bring_up(env)
    check_bound(env)

    # active/standby follows the active path
    env.active_path = 1
    await env.run(30)
    check_bound(env)
    assert env.done_pulses > 0

    # active/active follows the affinity table, MGMT its own field
    env.mode_aa = 1
    env.affinity = 0b10110010
    await env.run(30)
    check_bound(env)
    env.affinity = 0b01001101
    env.mgmt_path = 1
    await env.run(30)
    check_bound(env)


@cocotb.test()
async def directed_move(dut):
    env = FoverEnv(dut, seed=5)
    rng = random.Random(5)
    await env.start()
    await bring_up(env)
    env.paths[0].ack_delay = 10**9
    env.paths[0].buffer = [mem_write(0x100, [1])]
    env.paths[0].ack_age = [0]
    env.move = (4, 1)
    await env.run(20)
    bind, hold = env.outputs()
    assert bind[4] == 0 and hold[4] == 7, "a move waits for the replay buffer"
    assert int(dut.fo_cfg_move_busy.value) == 1
    assert all(hold[s] == 0 for s in SOURCES if s != 4)
    env.paths[0].buffer = []
    env.paths[0].ack_age = []
    await env.run(10)
    bind, hold = env.outputs()
    assert bind[4] == 1 and hold[4] == 0
    assert int(dut.fo_cfg_move_busy.value) == 0

    # random moves, then a mode change ends the overrides
    for _ in range(30):
        env.move = (rng.choice(SOURCES), rng.randrange(2))
        await env.run(rng.randint(1, 12))
    env.active_path = 1
    await env.run(40)
    check_bound(env)


@cocotb.test()
async def move_under_traffic(dut):
    """A source moves off a path whose replay buffer never empties, because
    other sources keep sending on it. It rebinds once the TLPs issued before
    it stopped have committed and the host has acknowledged them."""
    env = FoverEnv(dut, seed=103)
    await env.start()
    await bring_up(env)
    old = env.paths[0]
    old.background = 0.6
    old.ack_delay = 60
    await env.run(100)
    env.move = (4, 1)
    stopped = None
    for _ in range(400):
        await env.run(1)
        bind, hold = env.outputs()
        if stopped is None and hold[4] == 7:
            stopped = old.acked + len(old.buffer)
        if bind[4] == 1:
            break
    else:
        raise AssertionError("the move waited for the busy replay buffer to empty")
    assert old.buffer, "the old replay buffer emptied"
    assert old.acked >= stopped + env.egr_pend[0], \
        f"rebound with {old.acked} tlps acknowledged, {stopped + env.egr_pend[0]} needed"
    await env.run(5)
    bind, hold = env.outputs()
    assert bind[4] == 1 and hold[4] == 0


@cocotb.test()
async def move_rejects(dut):
    env = FoverEnv(dut)
    await env.start()
    await bring_up(env)
    for src in [0, 1] + list(range(MGMT + 1, 16)):
        before = env.outputs()
        env.move = (src, 1)
        await env.run(2)
        assert env.reject_pulses == 1, f"move of source {src} not rejected"
        env.reject_pulses = 0
        await env.run(12)
        assert env.outputs() == before
    env.kill(1)
    await env.run(3)
    env.move = (3, 1)
    await env.run(3)
    assert env.reject_pulses == 1, "a move onto a dead path is refused"


# failover


async def standard_failover(dut, seed, tlps=40, reads=24, others=6, ready_rate=0.7, read_gap=0.2,
                            walk_gap=0.3, wo_rate=0.6, dead=0):
    env = FoverEnv(dut, seed=seed)
    rng = random.Random(seed)
    await env.start()
    env.active_path = dead
    await bring_up(env)
    survivor = 1 - dead
    buffer = mixed_buffer(rng, tlps)
    env.paths[dead].buffer = [list(t) for t in buffer]
    env.paths[dead].ack_age = [0] * len(buffer)
    env.paths[dead].ack_delay = 10**9
    env.paths[dead].read_gap = read_gap
    env.egr[survivor].ready_rate = ready_rate
    env.egr[survivor].grant_delay = 2
    env.ort.walk_gap = walk_gap
    env.wo_ready_rate = wo_rate
    env.egr_idle_delay[dead] = 12
    add_tracked(env, dead, rng, reads, others)
    tracked = {idx: dict(e) for idx, e in env.ort.entries.items()}
    bind_before, _ = env.outputs()
    await fail_and_finish(env, dead)
    check_failover(env, dead, survivor, buffer, tracked, bind_before)
    return env, survivor


@cocotb.test()
async def failover_active_standby(dut):
    env, survivor = await standard_failover(dut, seed=11)
    assert env.sp_events[0] == 1 and env.sp_events[1] == 0
    assert env.status() >> 16 == 1, "failover count"
    assert env.paths[0].purges == 1, "dead path released once"
    bind, hold = env.outputs()
    assert all(bind[s] == survivor and hold[s] == 0 for s in SOURCES)


@cocotb.test()
async def failover_random_seeds(dut):
    for seed in range(20, 26):
        await standard_failover(dut, seed=seed, dead=seed % 2, tlps=random.Random(seed).randint(0, 60),
                                ready_rate=random.Random(seed).choice([0.3, 0.8, 1.0]))


@cocotb.test()
async def failover_first_replay_full_buffer(dut):
    """A dead buffer of 32 KiB of 512-byte writes, survivor idle and ready."""
    env = FoverEnv(dut, seed=3)
    await env.start()
    await bring_up(env)
    buffer = [mem_write(0x8000_0000 + 512 * i, list(range(i, i + 128))) for i in range(62)]
    assert sum(len(t) for t in buffer) * 4 <= 32 * 1024
    env.paths[0].buffer = [list(t) for t in buffer]
    env.paths[0].ack_age = [0] * len(buffer)
    env.paths[0].ack_delay = 10**9
    env.egr_idle_delay[0] = 20
    env.egr[1].grant_delay = 0
    env.kill(0)
    await env.run(1)
    env.kill_cycle = env.cycle
    await env.run(2)
    await env.run_until(lambda: not env.busy() and not env.paths[0].held, 5000, "end of the failover")
    figure = env.egr[1].first_sop_cycle + 1 + EGR_TO_MAC - env.kill_cycle
    report("first_replay_cycles_full_buffer", figure)
    assert figure <= FIRST_REPLAY_LIMIT, f"first replayed tlp at the MAC {figure} cycles after DL-down"
    assert [r["tlp"] for r in env.egr[1].received] == buffer

    # line rate: one beat per cycle while the egress is ready
    beats = sum((len(t) + 31) // 32 for t in buffer)
    span = env.egr[1].received[-1]["cycle"] - env.egr[1].first_sop_cycle + 1
    report("transfer_beats_per_cycle", f"{beats / span:.3f}")
    assert beats / span > 0.8, f"transfer ran at {beats / span:.2f} beats per cycle"


@cocotb.test()
async def failover_waits_for_ingress(dut):
    """The transfer starts only once the dead port's receive side has drained
    and its ingress has stayed empty, when that happens within the bounded
    wait."""
    for delay in (0, 200):
        env = FoverEnv(dut, seed=71 + delay)
        await env.start()
        await bring_up(env)
        env.ing_idle_delay[0] = delay
        env.paths[0].buffer = [mem_write(0x80 * i, [i]) for i in range(4)]
        env.paths[0].ack_age = [0] * 4
        env.paths[0].ack_delay = 10**9
        await fail_and_finish(env, 0)
        idle = env.ing_idle_cycle[0]
        start = env.paths[0].read_start_cycle
        assert idle is not None and start is not None
        wait = start - idle
        report(f"read_start_after_ingress_idle_{delay}", wait)
        assert 3 <= wait <= 6, f"read started {wait} cycles after the ingress went idle"
        assert [r["tlp"] for r in env.egr[1].received] == env_writes(4)


@cocotb.test()
async def failover_stuck_ingress_given_up(dut):
    """A dead ingress that never empties delays the transfer by the bounded
    wait only. The run goes on, FO_STS counts the wait that ran out, and the
    first replayed TLP still leaves within 512 cycles of DL-down."""
    env = FoverEnv(dut, seed=79)
    await env.start()
    await bring_up(env)
    env.ing_idle_delay[0] = 10**9
    writes = env_writes(4)
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * 4
    env.paths[0].ack_delay = 10**9
    env.kill(0)
    await env.run(1)
    kill_cycle = env.cycle
    await env.run_until(lambda: not env.busy() and not env.paths[0].held, 3000, "end of the failover")
    assert [r["tlp"] for r in env.egr[1].received] == writes
    wait = env.paths[0].read_start_cycle - kill_cycle
    report("read_start_after_stuck_ingress", wait)
    assert DRAIN_WAIT <= wait <= DRAIN_WAIT + 8, f"read started {wait} cycles after DL-down"
    figure = env.egr[1].first_sop_cycle + 1 + EGR_TO_MAC - kill_cycle
    assert figure <= FIRST_REPLAY_LIMIT, f"first replayed tlp at the MAC {figure} cycles after DL-down"
    assert (env.status() >> 8) & 0xFF == 1, "FO_STS does not count the given-up drain"
    await env.run(1)
    bind, hold = env.outputs()
    assert all(bind[s] == 1 and hold[s] == 0 for s in SOURCES)


@cocotb.test()
async def failover_write_off_never_answered(dut):
    """The run ends once the walk has visited every entry, even when the
    Completer Aborts of its write-offs never reach the tracker. The entries
    are not written off again, and FO_STS flags the path until they go."""
    env = FoverEnv(dut, seed=83)
    rng = random.Random(83)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 4, 3)
    env.wo_free_delay = 10**9
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: not env.busy(), 3000, "end of the failover")
    assert len(env.write_offs) == 3
    assert len(env.egr[1].received) == 4
    assert env.ort.count(0) == 3
    await env.run(1)
    bind, hold = env.outputs()
    assert all(bind[s] == 1 and hold[s] == 0 for s in SOURCES)
    await env.run(ANSWER_WAIT + 10)
    assert len(env.write_offs) == 3, "a write-off was made again"
    assert not env.busy()
    assert (env.status() >> 6) & 3 == 0b01, "FO_STS does not flag the unanswered write-offs"
    for idx in [i for i, e in env.ort.entries.items() if e["path"] == 0]:
        env.ort.entries.pop(idx)
    await env.run(5)
    assert (env.status() >> 6) & 3 == 0


def env_writes(count):
    return [mem_write(0x80 * i, [i]) for i in range(count)]


@cocotb.test()
async def failover_300_reads(dut):
    """Three hundred reads outstanding on the dead path are all re-issued."""
    env = FoverEnv(dut, seed=7)
    rng = random.Random(7)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 300, 0)
    tracked = {idx: dict(e) for idx, e in env.ort.entries.items()}
    bind_before, _ = env.outputs()
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: not env.busy(), 5000, "end of the failover")
    check_failover(env, 0, 1, [], tracked, bind_before)
    cycles = env.egr[1].received[-1]["cycle"] - env.egr[1].received[0]["cycle"]
    report("reissue_cycles_for_300_reads", cycles)
    assert env.ort.count(0) == 0 and env.ort.count(1) == 300


@cocotb.test()
async def failover_new_np_waits_for_reissue(dut):
    """Moved sources get their posted and completion queues back after the
    transfer, while their non-posted queue waits for the re-issues."""
    env = FoverEnv(dut, seed=13)
    rng = random.Random(13)
    await env.start()
    await bring_up(env)
    env.paths[0].buffer = [mem_write(0x100 * i, [i] * 8) for i in range(6)]
    env.paths[0].ack_age = [0] * 6
    env.paths[0].ack_delay = 10**9
    add_tracked(env, 0, rng, 10, 2)
    env.egr[1].credits[CLS_NP] = 1
    env.egr[1].np_return_delay = 60
    env.kill(0)
    await env.run(3)
    seen_split = False
    while env.busy():
        await env.run(1)
        if not env.busy():
            break
        bind, hold = env.outputs()
        for s in SOURCES:
            if bind[s] == 1:
                assert hold[s] & (1 << CLS_NP), f"source {s} may send non-posted requests during the walk"
                if hold[s] == 1 << CLS_NP:
                    seen_split = True
    assert seen_split, "posted and completion queues were not released during the walk"
    assert env.egr[1].np_offered_without_credit == 0, "re-issue offered without a non-posted credit"
    await env.run(5)
    bind, hold = env.outputs()
    assert all(bind[s] == 1 and hold[s] == 0 for s in SOURCES)


@cocotb.test()
async def failover_directed(dut):
    env = FoverEnv(dut, seed=17)
    await env.start()
    env.auto = 0
    await bring_up(env)
    buffer = [mem_write(0x40 * i, [i, i + 1]) for i in range(5)]
    env.paths[0].buffer = [list(t) for t in buffer]
    env.paths[0].ack_age = [0] * 5
    env.paths[0].ack_delay = 10**9
    env.kill(0)
    await env.run(200)
    assert env.status() & 0b10, "FO_STS shows the wait for PROCEED"
    assert env.status() & 1, "FO_STS shows the failover in progress"
    assert (env.status() >> 4) & 3 == 0b01, "FO_STS shows the dead path holding TLPs"
    assert (env.status() >> 2) & 3 == 0b10, "FO_STS shows DL_Active"
    assert env.sp_events[1] == 1
    assert not env.egr[1].received, "nothing replayed before PROCEED"
    env.proceed = True
    await env.run_until(lambda: not env.busy(), 2000, "end of the directed failover")
    assert [r["tlp"] for r in env.egr[1].received] == buffer
    assert env.sp_events[0] == 1
    await env.run(5)
    assert env.status() & 0x33 == 0


@cocotb.test()
async def failover_active_active(dut):
    """Only the slots bound to the dead path move. The others keep their
    posted and completion queues, and only their non-posted queue waits
    while the walk re-issues reads."""
    env = FoverEnv(dut, seed=19)
    rng = random.Random(19)
    await env.start()
    env.mode_aa = 1
    env.affinity = 0b10100110
    env.mgmt_path = 1
    await bring_up(env)
    check_bound(env)
    buffer = mixed_buffer(rng, 20)
    env.paths[1].buffer = [list(t) for t in buffer]
    env.paths[1].ack_age = [0] * 20
    env.paths[1].ack_delay = 10**9
    add_tracked(env, 1, rng, 12, 3)
    add_tracked(env, 0, rng, 5, 0, start_idx=500)
    tracked = {idx: dict(e) for idx, e in env.ort.entries.items() if e["path"] == 1}
    bind_before, _ = env.outputs()
    stay = [s for s in SOURCES if bind_before[s] == 0]
    env.kill(1)
    await env.run(3)
    while env.busy():
        await env.run(1)
        if not env.busy():
            break
        _, hold = env.outputs()
        assert all(hold[s] & ~(1 << CLS_NP) == 0 for s in stay), "a source of the survivor was held"
    check_failover(env, 1, 0, buffer, tracked, bind_before)
    assert all(env.ort.entries[i]["path"] == 0 for i in range(500, 505))


@cocotb.test()
async def failover_reissue_keeps_credits(dut):
    """Slots on the survivor ask for every non-posted credit the host returns.
    The walk holds their non-posted queues, so each returned credit goes to
    a re-issued read and none waits for a later UpdateFC."""
    env = FoverEnv(dut, seed=89)
    rng = random.Random(89)
    await env.start()
    env.mode_aa = 1
    env.affinity = 0b11001010
    await bring_up(env)
    add_tracked(env, 0, rng, 6, 0, partial=False)
    survivor = env.egr[1]
    survivor.credits[CLS_NP] = 1
    survivor.np_return_delay = 40
    survivor.regular_np_rate = 1.0
    await env.run(20)
    assert survivor.regular_takes, "the slots on the survivor send no requests"
    env.kill(0)
    await env.run(1)
    kill_cycle = env.cycle
    await env.run_until(lambda: not env.busy(), 6 * 40 + 200, "re-issue of six reads on one credit")
    reissued = [r["cycle"] for r in survivor.received]
    assert len(reissued) == 6
    span = reissued[-1] - kill_cycle
    report("six_reissues_on_one_credit_cycles", span)
    stolen = [c for c in survivor.regular_takes if reissued[0] <= c <= reissued[-1]]
    assert not stolen, f"slots took non-posted credits between re-issues at cycles {stolen}"
    await env.run(100)
    assert survivor.regular_takes[-1] > reissued[-1], "slot requests did not resume"


@cocotb.test()
async def failover_reissue_credit_kept_from_drain(dut):
    """The survivor has one non-posted credit at DL-down and returns none. A
    slot on the survivor asks for it from ten cycles after DL-down, while the
    dead port still drains: the credit is kept for the re-issued read."""
    env = FoverEnv(dut, seed=107)
    await env.start()
    env.mode_aa = 1
    env.affinity = 0b11001010
    await bring_up(env)
    env.ort.add(0, 0, mem_read_hdr(0x7000_0000, 64, rid=0x0200, tag=5), KIND_RD, 64)
    survivor = env.egr[1]
    survivor.credits[CLS_NP] = 1
    survivor.np_return_delay = 10**6
    env.kill(0)
    await env.run(10)
    survivor.regular_np_rate = 1.0
    await env.run_until(lambda: not env.busy(), 400, "re-issue on the one credit")
    assert len(survivor.received) == 1, "the read was not re-issued"
    assert not survivor.regular_takes, "a slot took the credit kept for the re-issue"


@cocotb.test()
async def failover_reissue_rechecks_entry(dut):
    """Reads wait for non-posted credits after the walk has picked them. Two
    of their entries are freed and two get part of their bytes meanwhile: the
    freed ones are not re-issued, and the others ask only for what is still
    missing."""
    env = FoverEnv(dut, seed=97)
    await env.start()
    await bring_up(env)
    for i in range(8):
        env.ort.add(i, 0, mem_read_hdr(0x6000_0000 + 0x1000 * i, 512, rid=0x0200, tag=i), KIND_RD, 512)
    survivor = env.egr[1]
    survivor.credits[CLS_NP] = 1
    survivor.np_return_delay = 80
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: survivor.received, 500, "first re-issue")
    sent = {tuple((r["tlp"] + [0])[:4]) for r in survivor.received}
    waiting = [i for i in sorted(env.ort.returned) if tuple(env.ort.entries[i]["hdr"]) not in sent]
    assert len(waiting) >= 4, f"only {len(waiting)} picked entries wait for a credit"
    freed, changed = waiting[:2], waiting[2:4]
    for idx in freed:
        env.ort.entries.pop(idx)
    for idx in changed:
        env.ort.entries[idx]["rem"] = 448
    expect = {tuple(reissue_header(e["hdr"], e["rem"])) for e in env.ort.entries.values()}
    await env.run_until(lambda: not env.busy(), 2000, "end of the failover")
    have = [tuple((r["tlp"] + [0])[:4]) for r in survivor.received]
    assert len(have) == len(expect) and set(have) == expect, "re-issued reads differ"
    assert not set(freed) & set(env.ort.marks), "a freed entry was marked"
    assert not set(freed) & {idx for idx, _ in env.ort.rewrites}, "a freed entry was rewritten"
    assert sorted(env.ort.marks) == sorted(env.ort.entries), "each re-issue marked once"


@cocotb.test()
async def failover_bad_copy_read_again(dut):
    """A copy read with an uncorrectable error is discarded and the poisoned
    copy that follows is replayed in its place."""
    env = FoverEnv(dut, seed=23)
    await env.start()
    await bring_up(env)
    buffer = [mem_write(0x80 * i, list(range(40))) for i in range(6)]
    env.paths[0].buffer = [list(t) for t in buffer]
    env.paths[0].ack_age = [0] * 6
    env.paths[0].ack_delay = 10**9
    env.paths[0].bad_plan = {2}
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: not env.busy(), 2000, "end of the failover")
    got = [r["tlp"] for r in env.egr[1].received]
    want = [list(t) for t in buffer]
    want[2][0] |= 1 << 14
    assert got == want


@cocotb.test()
async def failover_survivor_dies(dut):
    """The survivor dies during the transfer: the stream stops, and the
    sources stay held until a path returns."""
    env = FoverEnv(dut, seed=29)
    await env.start()
    await bring_up(env)
    buffer = [mem_write(0x80 * i, list(range(64))) for i in range(30)]
    env.paths[0].buffer = [list(t) for t in buffer]
    env.paths[0].ack_age = [0] * 30
    env.paths[0].ack_delay = 10**9
    env.paths[1].ack_delay = 10**9
    env.egr[1].ready_rate = 0.5
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: len(env.egr[1].received) >= 5, 2000, "part of the transfer")
    env.kill(1)
    await env.run(100)
    count = len(env.egr[1].received)
    _, hold = env.outputs()
    assert all(hold[s] == 7 for s in SOURCES)
    assert env.status() & 0x30 == 0x30, "both paths hold untransferred TLPs"
    await env.run(50)
    assert len(env.egr[1].received) == count


@cocotb.test()
async def failover_kill_return_kill(dut):
    """UP0 dies and fails over, returns and takes its sources back, then UP1
    dies with reads outstanding and fails over onto UP0."""
    env = FoverEnv(dut, seed=31)
    rng = random.Random(31)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 20, 2)
    await fail_and_finish(env, 0)
    bind, _ = env.outputs()
    assert all(bind[s] == 1 for s in SOURCES)
    await env.run_until(lambda: env.ort.count(0) == 0, 200, "completions of the write-offs")

    # failback once UP0 is back
    env.revive(0)
    await env.run(60)
    check_bound(env)

    # UP1 dies with the re-issued reads still tracked on it
    reads = {idx: dict(e) for idx, e in env.ort.entries.items() if e["path"] == 1}
    env.egr[0].received = []
    env.ort.rewrites = []
    env.ort.marks = []
    env.write_offs = []
    bind_before, _ = env.outputs()
    await fail_and_finish(env, 1)
    check_failover(env, 1, 0, [], reads, bind_before)
    assert env.status() >> 16 == 2


@cocotb.test()
async def failover_both_down_one_returns(dut):
    env = FoverEnv(dut, seed=37)
    rng = random.Random(37)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 8, 0)
    env.kill(0)
    env.kill(1)
    await env.run(100)
    _, hold = env.outputs()
    assert all(hold[s] == 7 for s in SOURCES), "no path up: everything held"
    env.revive(1)
    await env.run_until(lambda: not env.busy() and env.paths[1].active and env.ort.count(0) == 0, 3000,
                        "failover onto the returning path")
    await env.run(5)
    bind, hold = env.outputs()
    assert all(bind[s] == 1 and hold[s] == 0 for s in SOURCES)
    assert len(env.egr[1].received) == 8


@cocotb.test()
async def failover_directed_both_down(dut):
    """In directed mode a failover onto the only path that came back after
    both were down does not wait for PROCEED, while one between two live
    paths still does."""
    env = FoverEnv(dut, seed=73)
    await env.start()
    env.auto = 0
    await bring_up(env)
    writes = [mem_write(0xB000 + 0x40 * i, [i]) for i in range(5)]
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * 5
    env.paths[0].ack_delay = 10**9
    env.kill(0)
    env.kill(1)
    await env.run(100)
    env.revive(1)
    await env.run_until(lambda: env.paths[1].active and not env.busy() and env.status() & 0x30 == 0, 3000,
                        "failover onto the returning path without PROCEED")
    assert env.sp_events[1] == 0, "a directed failover with no choice waited for PROCEED"
    assert [r["tlp"] for r in env.egr[1].received] == writes

    # both paths live again: the next failover waits for PROCEED
    env.revive(0)
    await env.run(60)
    env.paths[1].buffer = [mem_write(0xC000, [7])]
    env.paths[1].ack_age = [0]
    env.paths[1].ack_delay = 10**9
    env.kill(1)
    await env.run(200)
    assert env.status() & 2, "directed failover between two live paths did not wait"
    env.proceed = True
    await env.run_until(lambda: not env.busy(), 3000, "end of the directed failover")


@cocotb.test()
async def reset_during_failover(dut):
    env = FoverEnv(dut, seed=41)
    rng = random.Random(41)
    await env.start()
    await bring_up(env)
    env.paths[0].buffer = [mem_write(0x80 * i, list(range(64))) for i in range(20)]
    env.paths[0].ack_age = [0] * 20
    env.paths[0].ack_delay = 10**9
    add_tracked(env, 0, rng, 5, 1)
    env.kill(0)
    await env.run(60)
    assert env.busy()
    await env.reset()
    assert int(dut.fo_egr_valid.value) == 0
    assert int(dut.fo_ort_walk_en.value) == 0
    assert int(dut.fo_cont_wo_valid.value) == 0
    assert env.status() >> 16 == 0

    # first cycle after reset: a move command is taken
    env.ort.entries = {}
    env.paths[0].buffer = []
    env.paths[0].phys = True
    env.move = (MGMT, 1)
    await env.run(1)
    assert env.reject_pulses == 0
    await bring_up(env)


# case files


def load_case(name):
    return yaml.safe_load((CASES / f"{name}.yaml").read_text())


def case_writes(case):
    """Posted writes W1.. of DS0 named by the case, in order."""
    writes = []
    for event in case["events"]:
        write = event.get("write") if isinstance(event, dict) else None
        if write:
            values = write.get("values", [write.get("value")])
            for value in values:
                writes.append(mem_write(0xA000, [value]))
    return writes


def replay_order(case):
    for key, value in case["check"].items():
        if key.startswith("replay_order_on_"):
            return int(key[-1]), [int(name[1:]) - 1 for name in value]
    raise AssertionError("case has no replay order")


@cocotb.test()
async def case_failover_replay_after_later_write(dut):
    case = load_case("failover_replay_after_later_write")
    env = FoverEnv(dut, seed=43)
    await env.start()
    await bring_up(env)
    writes = case_writes(case)
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * len(writes)
    env.paths[0].ack_delay = 10**9
    await fail_and_finish(env, 0)
    port, order = replay_order(case)
    assert [r["tlp"] for r in env.egr[port].received] == [writes[i] for i in order]


@cocotb.test()
async def case_failover_survivor_zero_credits(dut):
    case = load_case("failover_survivor_zero_credits")
    env = FoverEnv(dut, seed=47)
    await env.start()
    await bring_up(env)
    writes = case_writes(case)
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * len(writes)
    env.paths[0].ack_delay = 10**9
    env.egr[1].credits[CLS_P] = 0
    delay = [e["delay"] for e in case["events"] if e.get("host") == "update_fc"][0]
    env.kill(0)
    await env.run(delay)
    assert not env.egr[1].received
    env.egr[1].credits[CLS_P] = None
    credit_cycle = env.cycle
    await env.run_until(lambda: not env.busy(), 2000, "end of the failover")
    port, order = replay_order(case)
    assert [r["tlp"] for r in env.egr[port].received] == [writes[i] for i in order]
    figure = env.egr[1].first_sop_cycle + 1 - credit_cycle + EGR_TO_MAC
    report("first_replay_cycles_after_credit", figure)
    assert figure <= case["check"]["first_replay_within_cycles_of_credit"]


@cocotb.test()
async def case_failover_held_completion_deadlock(dut):
    """The unit part of the case: with one non-posted credit, the re-issues
    take turns on it while the moved sources' completion queues are free."""
    load_case("failover_held_completion_deadlock")
    env = FoverEnv(dut, seed=53)
    await env.start()
    await bring_up(env)
    env.ort.add(0, 0, mem_read_hdr(0x9000, 64, rid=0x0200, tag=0), KIND_RD, 64)
    env.ort.add(1, 0, mem_read_hdr(0x9100, 64, rid=0x0200, tag=1), KIND_RD, 64)
    env.egr[1].credits[CLS_NP] = 1
    env.egr[1].np_return_delay = 200
    env.kill(0)
    await env.run(3)
    cpl_free = False
    while env.busy():
        await env.run(1)
        if not env.busy():
            break
        bind, hold = env.outputs()
        if bind[2] == 1 and not hold[2] & (1 << CLS_CPL):
            cpl_free = True
    assert cpl_free, "DS0 completions held until the end of the failover"
    assert len(env.egr[1].received) == 2
    assert env.egr[1].np_offered_without_credit == 0


@cocotb.test()
async def case_failover_survivor_dies_during_transfer(dut):
    case = load_case("failover_survivor_dies_during_transfer")
    env = FoverEnv(dut, seed=59)
    await env.start()
    await bring_up(env)
    writes = case_writes(case)
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * len(writes)
    env.paths[0].ack_delay = 10**9
    env.paths[1].ack_delay = 10**9
    after = [e["after_transferred"] for e in case["events"] if "after_transferred" in e][0]
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: len(env.egr[1].received) >= after, 2000, "partial transfer")
    env.kill(1)
    env.kill(0)
    await env.run(50)
    env.egr[0].received = []
    env.revive(0)
    await env.run_until(lambda: env.paths[0].active and not env.busy() and env.status() & 0x30 == 0,
                        5000, "transfer onto the returning path")
    port, order = replay_order(case)
    got = [r["tlp"] for r in env.egr[port].received]
    assert got == [writes[i] for i in order], f"UP{port} carried {len(got)} writes, {order} expected"


@cocotb.test()
async def bad_rows_written_off(dut):
    """Entries whose tracker row failed its check are written off with the bad
    flag whatever their kind, and only the good reads are re-issued."""
    env = FoverEnv(dut, seed=67)
    rng = random.Random(67)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 20, 6, partial=False)
    for idx in list(env.ort.entries)[::4]:
        env.ort.entries[idx]["bad"] = 1
    tracked = {idx: dict(e) for idx, e in env.ort.entries.items()}
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: not env.busy(), 5000, "end of the failover")

    good_reads = [e for e in tracked.values() if e["kind"] == KIND_RD and not e["bad"]]
    reissued = env.egr[1].received
    assert sorted(tuple((r["tlp"] + [0])[:4]) for r in reissued) == \
        sorted(tuple(reissue_header(e["hdr"], e["rem"])) for e in good_reads), "re-issued reads differ"
    offs = [w for w in env.write_offs if w["port"] == 0]
    want = [e for e in tracked.values() if e["kind"] != KIND_RD or e["bad"]]
    assert sorted((tuple(w["hdr"]), w["rem"], w["bad"]) for w in offs) == \
        sorted((tuple(e["hdr"]), e["rem"], e["bad"]) for e in want), "write-offs differ"
    assert sorted(idx for idx in env.ort.marks if idx in tracked) == sorted(tracked)


@cocotb.test()
async def write_offs_at_one_per_cycle(dut):
    """The walk feeds write-offs at one entry per cycle while the
    synthesizer takes them."""
    env = FoverEnv(dut, seed=61)
    rng = random.Random(61)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 0, 100)
    env.wo_free_delay = 400
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: not env.busy(), 3000, "end of the failover")
    cycles = [w["cycle"] for w in env.write_offs]
    assert len(cycles) == 100
    span = cycles[-1] - cycles[0] + 1
    report("write_off_cycles_for_100_entries", span)
    assert span <= 105, f"100 write-offs took {span} cycles"


@cocotb.test()
async def survivor_dies_during_write_off(dut):
    """UP1 goes DL-down while the walk of UP0's failover offers a write-off
    that the synthesizer has not taken, so the run is abandoned with the
    write-off shown. Once UP1 is back every AtomicOp and non-posted write of
    UP0 has been written off and its entry freed."""
    env = FoverEnv(dut, seed=73)
    rng = random.Random(73)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 0, 60)
    others = {tuple(entry["hdr"]) for entry in env.ort.entries.values()}
    env.wo_ready_rate = 0.5
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: len(env.write_offs) >= 8, 2000, "write-offs of the walk")
    env.wo_ready_rate = 0.0
    await env.run_until(lambda: int(dut.fo_cont_wo_valid.value), 100, "a write-off waiting")
    env.kill(1)
    await env.run_until(lambda: not int(dut.fo_ort_walk_en.value), 200, "the walk abandoned")
    assert env.ort.count(0) > 0, "the walk wrote off every entry before UP1 went down"
    env.wo_ready_rate = 0.5
    await env.run(100)
    env.revive(1)
    await env.run_until(lambda: env.paths[1].active and not env.busy() and env.ort.count(0) == 0, 20000,
                        "write-off of the rest onto the returned path")
    assert {tuple(w["hdr"]) for w in env.write_offs} == others, "written-off requests differ from the tracked ones"
    assert all(w["port"] == 0 for w in env.write_offs)


@cocotb.test()
async def survivor_dies_and_returns_first(dut):
    """UP0 dies holding W1 to W4, UP1 dies after taking W1 and W2, and UP1
    comes back first: UP0's buffer is replayed onto UP1 whole."""
    env = FoverEnv(dut, seed=67)
    await env.start()
    await bring_up(env)
    writes = [mem_write(0xA000, [value]) for value in (1, 2, 3, 4)]
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * 4
    env.paths[0].ack_delay = 10**9
    env.paths[1].ack_delay = 10**9
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: len(env.egr[1].received) >= 2, 2000, "partial transfer")
    env.kill(1)
    await env.run(50)
    env.egr[1].received = []
    env.revive(1)
    await env.run_until(lambda: env.paths[1].active and not env.busy() and env.status() & 0x30 == 0,
                        5000, "transfer onto the returning path")
    assert [r["tlp"] for r in env.egr[1].received] == writes
    await env.run(1)
    bind, hold = env.outputs()
    assert all(bind[s] == 1 and hold[s] == 0 for s in SOURCES)


async def survivor_dies_as_copy_commits(dut, seed, first):
    """Path first dies holding W1 to W4, and the survivor dies in the cycle
    in which the copy of W1 commits on it. The copy is held by the survivor,
    which reports it as unacknowledged only a cycle after its DL-down. When
    the first path returns it carries the copy of W1 and then W2 to W4."""
    env = FoverEnv(dut, seed=seed)
    await env.start()
    env.active_path = first
    env.number_at_down = True
    survivor = 1 - first
    await bring_up(env)
    writes = [mem_write(0xD000, [value]) for value in (1, 2, 3, 4)]
    env.paths[first].buffer = [list(t) for t in writes]
    env.paths[first].ack_age = [0] * 4
    env.paths[first].ack_delay = 10**9
    env.paths[survivor].ack_delay = 10**9
    env.egr[survivor].commit_delay = 3
    env.kill(first)
    await env.run(3)
    await env.run_until(lambda: len(env.egr[survivor].received) >= 1, 2000, "first copy taken")
    await env.run(2)
    env.kill(survivor)
    await env.run(1)
    assert env.paths[survivor].numbering == [writes[0]], "the copy of W1 did not commit in the DL-down cycle"
    await env.run(50)
    assert env.paths[survivor].frozen == [writes[0]], f"UP{survivor} lost the copy of W1 it held"
    env.egr[first].received = []
    env.revive(first)
    await env.run_until(lambda: env.paths[first].active and not env.busy() and env.status() & 0x30 == 0,
                        5000, "transfer onto the returning path")
    got = [r["tlp"] for r in env.egr[first].received]
    assert got == writes, f"UP{first} carried {[t[-1] for t in got]}, W1 to W4 expected"


@cocotb.test()
async def survivor_dies_as_first_copy_commits(dut):
    await survivor_dies_as_copy_commits(dut, 127, 0)
    await survivor_dies_as_copy_commits(dut, 131, 1)


@cocotb.test()
async def both_down_reads_reissued_once(dut):
    """UP0 dies with 30 reads tracked, and UP1 dies while the walk re-issues
    them. UP0 returns: the failover from UP1 re-issues the reads moved onto
    UP1, and UP0's own run the reads not yet walked. Every read goes out once
    on UP0, and a read UP0 sends on its new link is not re-issued."""
    env = FoverEnv(dut, seed=137)
    rng = random.Random(137)
    await env.start()
    await bring_up(env)
    add_tracked(env, 0, rng, 30, 0, partial=False)
    tracked = {idx: dict(e) for idx, e in env.ort.entries.items()}
    env.egr[1].credits[CLS_NP] = 4
    env.egr[1].np_return_delay = 30
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: len(env.ort.rewrites) >= 8, 3000, "part of the walk")
    env.kill(1)
    await env.run(100)
    moved = {idx for idx, path in env.ort.rewrites if path == 1}
    assert 0 < len(moved) < 30, f"{len(moved)} reads moved to UP1 before it went down"
    env.egr[0].received = []
    env.revive(0)
    await env.run_until(lambda: env.paths[0].active, 200, "UP0 back")
    env.ort.add(900, 0, mem_read_hdr(0x7000, 64, rid=0x0400, tag=9), KIND_RD, 64, sent=True)
    await env.run_until(lambda: not env.busy() and env.status() & 0x10 == 0, 10000, "both runs on UP0")
    await env.run(20)
    got = [tuple((r["tlp"] + [0])[:4]) for r in env.egr[0].received]
    want = [tuple(reissue_header(e["hdr"], e["rem"])) for e in tracked.values()]
    assert sorted(got) == sorted(want), \
        f"{len(got)} reads on UP0, {len(want)} expected, {len(got) - len(set(got))} sent twice"


async def transfers_before_walks(dut, seed, mode_aa, returning, copies):
    """UP0 dies holding W1 to W4 and UP1 dies once it has taken copies of the
    first of them. In active/active mode UP1 also holds V1 and V2 of its own
    slots, sent before the copies. Both paths have reads tracked. When
    returning comes back it sends UP1's held TLPs, then UP0's not yet
    copied, and only then re-issues the reads of both paths."""
    env = FoverEnv(dut, seed=seed)
    rng = random.Random(seed)
    await env.start()
    env.mode_aa = mode_aa
    env.affinity = 0b1010 if mode_aa else 0
    await bring_up(env)
    writes = [mem_write(0xE800 + 0x40 * i, [i]) for i in range(4)]
    own = [mem_write(0xF800 + 0x40 * i, [0x10 + i], rid=0x0500) for i in range(2)] if mode_aa else []
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * len(writes)
    env.paths[1].buffer = [list(t) for t in own]
    env.paths[1].ack_age = [0] * len(own)
    for p in (0, 1):
        env.paths[p].ack_delay = 10**9
        add_tracked(env, p, rng, 3, 1, start_idx=100 * p, partial=False)
    reads = [e for e in env.ort.entries.values() if e["kind"] == KIND_RD]
    env.egr[1].ready_rate = 0.3
    env.kill(0)
    await env.run(3)
    if copies:
        await env.run_until(lambda: len(env.paths[1].buffer) >= len(own) + copies, 2000, "partial transfer")
    else:
        await env.run(3)
    env.kill(1)
    await env.run(50)
    assert env.status() & 0x30 == 0x30, "both paths hold work"
    for e in env.egr:
        e.received = []
    env.revive(returning)
    await env.run_until(lambda: env.paths[returning].active and not env.busy() and env.status() & 0x30 == 0,
                        5000, f"both runs on UP{returning}")
    got = env.egr[returning].received
    posted = [r["tlp"] for r in got if r["cls"] != CLS_NP]
    assert posted == own + writes, \
        f"UP{returning} replayed {[t[-1] for t in posted]}, {[t[-1] for t in own + writes]} expected"
    first_read = min((i for i, r in enumerate(got) if r["cls"] == CLS_NP), default=len(got))
    last_posted = max(i for i, r in enumerate(got) if r["cls"] != CLS_NP)
    assert last_posted < first_read, f"a re-issued read left on UP{returning} before a replayed write"
    assert sorted(tuple((r["tlp"] + [0])[:4]) for r in got[first_read:]) == \
        sorted(tuple(reissue_header(e["hdr"], e["rem"])) for e in reads), "re-issued reads differ"


@cocotb.test()
async def both_down_transfers_before_walks(dut):
    """Every order of return, in both modes, also when UP1 dies before any
    copy has left."""
    await transfers_before_walks(dut, 151, 0, 1, 2)
    await transfers_before_walks(dut, 157, 0, 0, 2)
    await transfers_before_walks(dut, 163, 1, 0, 2)
    await transfers_before_walks(dut, 167, 1, 1, 2)
    await transfers_before_walks(dut, 173, 1, 0, 0)
    await transfers_before_walks(dut, 179, 1, 1, 0)


async def both_paths_return(dut, seed, lead):
    """UP0 dies holding W1 to W4 and UP1 dies holding the copies of W1 and
    W2. Both links return, the lead one first by one cycle (or together when
    lead is None). Exactly one path comes back, carries all four writes in
    order, and the other stays down until they have crossed."""
    env = FoverEnv(dut, seed=seed)
    await env.start()
    await bring_up(env)
    writes = [mem_write(0xE000, [value]) for value in (1, 2, 3, 4)]
    env.paths[0].buffer = [list(t) for t in writes]
    env.paths[0].ack_age = [0] * 4
    env.paths[0].ack_delay = 10**9
    env.paths[1].ack_delay = 10**9
    env.egr[1].ready_rate = 0.3
    env.kill(0)
    await env.run(3)
    await env.run_until(lambda: len(env.paths[1].buffer) >= 2, 2000, "partial transfer")
    env.kill(1)
    await env.run(50)
    assert len(env.paths[0].frozen) == 2 and len(env.paths[1].frozen) == 2, "both paths hold two writes"
    for e in env.egr:
        e.received = []
    if lead is None:
        env.revive(0)
        env.revive(1)
    else:
        env.revive(lead)
        await env.run(1)
        env.revive(1 - lead)
    first_up = None
    for _ in range(3000):
        await env.run(1)
        for p in (0, 1):
            if first_up is None and env.paths[p].active:
                first_up = p
        if env.paths[0].active and env.paths[1].active and not env.busy() and env.status() & 0x30 == 0:
            break
    else:
        raise AssertionError("both paths did not settle")
    carrier = env.egr[first_up]
    assert [r["tlp"] for r in carrier.received] == writes, f"the writes did not cross on UP{first_up} in order"
    assert not env.egr[1 - first_up].received, f"UP{1 - first_up} sent held TLPs on its own link"
    assert env.paths[1 - first_up].resumes == 0, "both paths were resumed"
    return first_up


@cocotb.test()
async def both_paths_return_together(dut):
    """Both links return in the same cycle: UP1, which holds the older
    copies, comes back alone."""
    assert await both_paths_return(dut, 101, None) == 1


@cocotb.test()
async def both_paths_return_one_cycle_apart(dut):
    """UP0 reports link-up one cycle before UP1, and UP1 one before UP0:
    the path that reported first comes back alone either way."""
    assert await both_paths_return(dut, 109, 0) == 0
    assert await both_paths_return(dut, 113, 1) == 1


async def return_dies_again(dut, seed, first, mode_aa, back, copies, then, flap=False):
    """Path first dies holding W1 to W6, and the other path dies once it
    holds the copies of W1 and W2, behind V1 and V2 of its own slots in
    active/active mode. Path back returns and dies again once copies TLPs
    have committed on its new link (none: as soon as it is up). With flap,
    path then returns, dies while the first copy it takes is on its way,
    and returns again. Path then carries every held write once and in the
    original order, and only then the re-issued reads of both paths."""
    env = FoverEnv(dut, seed=seed)
    rng = random.Random(seed)
    await env.start()
    survivor = 1 - first
    env.active_path = first
    env.mode_aa = mode_aa
    env.affinity = (0b1010 if first == 0 else 0b0101) if mode_aa else 0
    await bring_up(env)
    writes = [mem_write(0x1_0000 + 0x40 * i, [i], rid=0x0600) for i in range(6)]
    own = [mem_write(0x2_0000 + 0x40 * i, [0x10 + i], rid=0x0500) for i in range(2)] if mode_aa else []
    for path, held in ((first, writes), (survivor, own)):
        env.paths[path].buffer = [list(t) for t in held]
        env.paths[path].ack_age = [0] * len(held)
    for p in (0, 1):
        env.paths[p].ack_delay = 10**9
        add_tracked(env, p, rng, 2, 1, start_idx=100 * p, partial=False)
        env.egr[p].ready_rate = 0.3
    reads = [e for e in env.ort.entries.values() if e["kind"] == KIND_RD]

    env.kill(first)
    await env.run(3)
    await env.run_until(lambda: len(env.paths[survivor].buffer) >= len(own) + 2, 2000, "two copies")
    env.kill(survivor)
    await env.run(50)
    assert env.status() & 0x30 == 0x30, "both paths hold work"

    env.revive(back)
    await env.run_until(lambda: env.paths[back].active, 500, f"UP{back} back")
    if copies:
        await env.run_until(lambda: len(env.paths[back].buffer) >= copies, 3000, f"{copies} copies on UP{back}")
    env.kill(back)
    await env.run(50)

    if flap:
        env.egr[then].commit_delay = 40
        env.revive(then)
        await env.run_until(lambda: len(env.egr[then].received) >= 1, 3000, f"first copy taken by UP{then}")
        assert not env.paths[then].buffer, "the copy committed before the link fell"
        env.kill(then)
        await env.run(50)
        env.egr[then].commit_delay = 3
    for e in env.egr:
        e.received = []
    env.revive(then)
    await env.run_until(lambda: env.paths[then].active and not env.busy() and env.status() & 0x30 == 0,
                        8000, f"every run on UP{then}")
    got = env.egr[then].received
    posted = [r["tlp"] for r in got if r["cls"] != CLS_NP]
    want = own + writes
    assert posted == want, \
        f"UP{then} carried {[hex(t[-2]) for t in posted]}, {[hex(t[-2]) for t in want]} expected"
    first_read = min((i for i, r in enumerate(got) if r["cls"] == CLS_NP), default=len(got))
    assert all(r["cls"] == CLS_NP for r in got[first_read:]), f"a re-issued read left on UP{then} before a write"
    assert sorted(tuple((r["tlp"] + [0])[:4]) for r in got[first_read:]) == \
        sorted(tuple(reissue_header(e["hdr"], e["rem"])) for e in reads), "re-issued reads differ"
    await env.run(2)
    bind, hold = env.outputs()
    assert all(bind[s] == then and hold[s] == 0 for s in SOURCES), \
        f"sources bound to {bind[2:]} with holds {hold[2:]}, all on UP{then} and free expected"


@cocotb.test()
async def return_dies_in_survivor_transfer(dut):
    """The path that returns takes the survivor's held TLPs first and dies
    with copies of some of them on its new link. The survivor returns and
    carries those copies, then the TLPs it still held, then the returned
    path's own held writes. Both modes, either path first to die."""
    await return_dies_again(dut, 401, 0, 0, 0, 1, 1)
    await return_dies_again(dut, 409, 1, 0, 1, 2, 0)
    await return_dies_again(dut, 419, 0, 1, 0, 1, 1)
    await return_dies_again(dut, 421, 1, 1, 1, 3, 0)


@cocotb.test()
async def return_dies_before_survivor_copy(dut):
    """The path that returns dies before any copy of the survivor's TLPs has
    committed on its new link. It then holds only its own writes, which go
    after the survivor's, whichever path returns next."""
    await return_dies_again(dut, 431, 0, 0, 0, 0, 1)
    await return_dies_again(dut, 433, 0, 0, 0, 0, 0)
    await return_dies_again(dut, 439, 1, 1, 1, 0, 0)
    await return_dies_again(dut, 443, 1, 1, 1, 0, 1)


@cocotb.test()
async def return_dies_in_own_transfer(dut):
    """The path that returns dies while it sends its own held TLPs, either
    after the survivor's transfer onto it (the returned path held the newer
    TLPs) or as the first transfer (it held the older copies), or dies
    during the other path's transfer after its own. The next path carries
    every write in order."""
    await return_dies_again(dut, 449, 0, 0, 0, 3, 1)
    await return_dies_again(dut, 457, 1, 1, 1, 5, 0)
    await return_dies_again(dut, 461, 0, 0, 1, 1, 0)
    await return_dies_again(dut, 463, 1, 1, 0, 1, 1)
    await return_dies_again(dut, 467, 0, 0, 1, 3, 0)
    await return_dies_again(dut, 479, 1, 1, 0, 5, 1)


@cocotb.test()
async def survivor_returns_and_dies_in_split_read(dut):
    """After the returned path died with copies of the survivor's TLPs ahead
    of its own held writes, the survivor returns and dies while the first
    of those copies is on its way, before it commits. On its next return
    the order is still the copies, the survivor's held TLPs, then the
    returned path's own writes."""
    await return_dies_again(dut, 487, 0, 0, 0, 1, 1, flap=True)
    await return_dies_again(dut, 491, 1, 1, 1, 2, 0, flap=True)


async def held_ranges(dut, seed, first, steps, then, split, survivor_copies=2, survivor_work=True, mode_aa=0,
                      waiting=None):
    """Path first dies holding W0 to W7, and the survivor dies once it holds
    survivor_copies of their copies (at once when none, and with no tracked
    requests unless survivor_work). Each step (path, copies, cycles) brings a
    path back and kills it again once copies TLPs have committed on its new
    link, or cycles after it is up. Path then returns last and must carry
    every held write once and in the original order, then the re-issued
    reads of both paths. split gives the paths expected to be split before
    the last return. The link of path waiting returns before it, and that
    path must stay down."""
    env = FoverEnv(dut, seed=seed)
    rng = random.Random(seed)
    await env.start()
    survivor = 1 - first
    env.active_path = first
    env.mode_aa = mode_aa
    env.affinity = (0b1010 if first == 0 else 0b0101) if mode_aa else 0
    await bring_up(env)
    writes = [mem_write(0x3_0000 + 0x40 * i, [i], rid=0x0600) for i in range(8)]
    own = [mem_write(0x4_0000 + 0x40 * i, [0x10 + i], rid=0x0500) for i in range(2)] if mode_aa else []
    for path, held in ((first, writes), (survivor, own)):
        env.paths[path].buffer = [list(t) for t in held]
        env.paths[path].ack_age = [0] * len(held)
    for p in (0, 1):
        env.paths[p].ack_delay = 10**9
        env.egr[p].ready_rate = 0.3
        if p == first or survivor_work:
            add_tracked(env, p, rng, 2, 1, start_idx=100 * p, partial=False)
    reads = [e for e in env.ort.entries.values() if e["kind"] == KIND_RD]

    env.kill(first)
    await env.run(3)
    if survivor_copies:
        await env.run_until(lambda: len(env.paths[survivor].buffer) >= len(own) + survivor_copies, 2000,
                            "copies on the survivor")
    env.kill(survivor)
    await env.run(50)

    for path, copies, cycles in steps:
        env.revive(path)
        await env.run_until(lambda: env.paths[path].active, 1000, f"UP{path} back")
        if copies:
            await env.run_until(lambda: len(env.paths[path].buffer) >= copies, 3000,
                                f"{copies} copies on UP{path}")
        await env.run(cycles)
        env.kill(path)
        await env.run(50)
    held = [(len(env.paths[p].extra), len(env.paths[p].front), len(env.paths[p].frozen)) for p in (0, 1)]
    cocotb.log.info(f"seed {seed}: last link and held ranges {held}")
    assert [p for p in (0, 1) if env.paths[p].front] == list(split), f"split paths {held}, {split} expected"

    if waiting is not None:
        resumes = env.paths[waiting].resumes
        env.revive(waiting)
        await env.run(400)
        assert not env.paths[waiting].active and env.paths[waiting].resumes == resumes, \
            f"UP{waiting} came back holding the other path's copies"

    for e in env.egr:
        e.received = []
    # the host acknowledges on the last link, because a split path reads its
    # own last link's range only once its new link holds no copy unacknowledged
    env.paths[then].ack_delay = 80
    env.revive(then)
    await env.run_until(lambda: env.paths[then].active and not env.busy() and env.status() & 0x30 == 0,
                        10000, f"every run on UP{then}")
    got = env.egr[then].received
    posted = [r["tlp"] for r in got if r["cls"] != CLS_NP]
    want = own + writes
    assert posted == want, \
        f"UP{then} carried {[hex(t[-2]) for t in posted]}, {[hex(t[-2]) for t in want]} expected"
    first_read = min((i for i, r in enumerate(got) if r["cls"] == CLS_NP), default=len(got))
    assert all(r["cls"] == CLS_NP for r in got[first_read:]), f"a re-issued read left on UP{then} before a write"
    assert sorted(tuple((r["tlp"] + [0])[:4]) for r in got[first_read:]) == \
        sorted(tuple(reissue_header(e["hdr"], e["rem"])) for e in reads), "re-issued reads differ"
    assert env.paths[0].resumes + env.paths[1].resumes >= 1, "no path was resumed"
    if waiting is not None:
        # the waiting path comes back once every run has ended, and its
        # sources move back to it

        def settled():
            bind, hold = env.outputs()
            return env.paths[waiting].active and not env.busy() and \
                all(hold[s] == 0 and bind[s] == env.mode_target(s) for s in SOURCES)

        await env.run_until(settled, 3000, f"sources back on their targets with UP{waiting} up")
        return env
    await env.run(2)
    bind, hold = env.outputs()
    assert all(bind[s] == then and hold[s] == 0 for s in SOURCES), \
        f"sources bound to {bind[2:]} with holds {hold[2:]}, all on UP{then} and free expected"
    return env


@cocotb.test()
async def split_path_resumed_alone(dut):
    """The returned path dies in its own transfer while the other path holds
    nothing, and returns alone: its last link's range, then its held range."""
    env = await held_ranges(dut, 503, 0, [(0, 3, 0)], 0, [0], survivor_copies=0, survivor_work=False)
    assert env.paths[0].resumes == 2, "UP0 was not resumed twice"
    env = await held_ranges(dut, 509, 1, [(1, 2, 0)], 1, [1], survivor_copies=0, survivor_work=False, mode_aa=1)
    assert env.paths[1].resumes == 2, "UP1 was not resumed twice"


@cocotb.test()
async def split_path_resumed_late(dut):
    """The returned path dies while it takes the survivor's held TLPs, so its
    held range goes after theirs, and it returns alone: its last link's range,
    the survivor's held TLPs, then its own held range."""
    await held_ranges(dut, 521, 0, [(0, 1, 0)], 0, [0])
    await held_ranges(dut, 523, 1, [(1, 1, 0)], 1, [1], mode_aa=1)
    await held_ranges(dut, 541, 0, [(0, 2, 0)], 0, [0])


@cocotb.test()
async def split_path_behind_other_copies(dut):
    """The split path's last link's range is partly taken by the other path,
    which dies a few cycles after its first copy. The split path returns: the
    other path's copies of the first part go first, then the rest of its last
    link's range, then its held range."""
    for seed, cycles, work in ((547, 2, False), (557, 5, False), (563, 12, True), (569, 9, True)):
        await held_ranges(dut, seed, 0, [(0, 6, 0), (1, 1, cycles)], 0, [0], survivor_copies=0,
                          survivor_work=work)
    await held_ranges(dut, 571, 1, [(1, 2, 0), (0, 1, 0)], 1, [1], survivor_copies=0, survivor_work=False)


@cocotb.test()
async def both_paths_split(dut):
    """Both paths come back and die in turn while they hold TLPs of an earlier
    link, so both are split: the last link's range of the path that died
    last, the other one's, then the two held ranges. Either path returns."""
    await held_ranges(dut, 577, 0, [(0, 2, 0), (1, 1, 0)], 0, [0, 1], survivor_copies=3)
    await held_ranges(dut, 587, 0, [(0, 2, 0), (1, 1, 0)], 1, [0, 1], survivor_copies=3)
    await held_ranges(dut, 593, 1, [(1, 2, 0), (0, 1, 0)], 0, [0, 1], mode_aa=1)
    await held_ranges(dut, 599, 1, [(1, 2, 0), (0, 1, 0)], 1, [0, 1], mode_aa=1)


@cocotb.test()
async def split_path_dies_in_own_split_read(dut):
    """A resumed split path dies while it sends its own last link's range.
    It keeps that range from the first copy not acknowledged, and the next
    path to return carries every write once and in order."""
    await held_ranges(dut, 601, 0, [(0, 3, 0), (0, 1, 0)], 0, [0], survivor_copies=0, survivor_work=False)
    await held_ranges(dut, 607, 0, [(0, 1, 0), (0, 1, 0)], 1, [0])
    await held_ranges(dut, 613, 1, [(1, 2, 0), (1, 1, 0)], 0, [1], mode_aa=1)


@cocotb.test()
async def split_path_dies_behind_other_range(dut):
    """A split path returns behind the other path's copies and dies while it
    takes them, so it holds copies of the other path's TLPs ahead of its last
    link's range. It is not resumed while it holds them, and the other path,
    once back, sends them first, then the rest in order."""
    await held_ranges(dut, 617, 0, [(0, 6, 0), (1, 1, 2), (0, 1, 0)], 1, [0], survivor_copies=0,
                      survivor_work=False, waiting=0)
    await held_ranges(dut, 619, 0, [(0, 6, 0), (1, 1, 2), (0, 1, 0)], 1, [0], survivor_copies=0)
    await held_ranges(dut, 631, 1, [(1, 2, 0), (0, 1, 0), (1, 1, 0)], 0, [1], waiting=1, mode_aa=1)


@cocotb.test()
async def random_kill_and_return(dut):
    """Paths die and return at random, also during transfers and walks. The
    checker's assertions hold throughout, and every source ends bound to its
    target and unheld."""
    for seed in range(200, 216):
        rng = random.Random(seed)
        env = FoverEnv(dut, seed=seed)
        await env.start()
        env.mode_aa = rng.randrange(2)
        env.affinity = rng.getrandbits(8)
        await bring_up(env)
        for p in (0, 1):
            env.paths[p].ack_delay = rng.choice([30, 300])
        for step in range(6):
            dead = rng.randrange(2)
            if env.paths[dead].active:
                buffer = mixed_buffer(rng, rng.randint(0, 30))
                env.paths[dead].buffer = buffer
                env.paths[dead].ack_age = [0] * len(buffer)
                add_tracked(env, dead, rng, rng.randint(0, 20), rng.randint(0, 4),
                            start_idx=50 * step + 400 * dead)
                env.kill(dead)
            await env.run(rng.randint(5, 300))
            if rng.random() < 0.4:
                env.kill(1 - dead)
                await env.run(rng.randint(5, 200))
            env.revive(rng.randrange(2))
            await env.run(rng.randint(5, 300))
            env.revive(0)
            env.revive(1)

        def settled():
            bind, hold = env.outputs()
            return env.paths[0].active and env.paths[1].active and not env.busy() and \
                all(hold[s] == 0 and bind[s] == env.mode_target(s) for s in SOURCES)

        await env.run_until(settled, 20000, f"seed {seed}: sources back on their targets")
