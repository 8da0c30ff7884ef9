import cocotb

from model.switch import PEER_PARK_SLOTS
from model.tlp import make_mem_read
from top.scenario import REFERENCE, bar_address
from top.top_failover import kill
from top.top_failover_corners import move
from top.top_failover_deaths import drain_timeouts
from top.top_split_reflected import (COMPLETER_SLOT, HOST_DELAY, PART_BYTES, PROMPT_COMPLETE, PROMPT_DROP,
                                     REQUESTER_SLOT, SplitPeerRead, WriteBehind, bring_up_redirected,
                                     every_part_in_order, finish, idle_engine, stale_count)

READ_SLOT = 2
HOST_TAG = 0xE5


class ReadBehind:
    """A host read of slot 2 sent on one upstream link, to see when it
    passes that port's ingress."""

    def __init__(self, env, split, port):
        self.env = env
        self.port = port
        self.body = make_mem_read(bar_address(env, READ_SLOT) + 0x800, 1, 0, HOST_TAG).raw
        split.arrivals.watch("read out", self.body, (f"DS{READ_SLOT}",), direction="tx")

    def send(self):
        self.env.partners[self.port].send(self.body)


async def moved_split(env, parts, keep):
    """Slot 3 sends the first part of slot 0's read up on its own path, which
    the host keeps, and the others up on the other path after a MOVE."""
    split = SplitPeerRead(env, [PART_BYTES] * parts, keep=keep)
    split.install()
    first_path = env.model.bound_path(f"DS{COMPLETER_SLOT}")
    await split.issue()
    await split.send(0)
    await move(env, COMPLETER_SLOT, 1 - first_path)
    await split.send(*range(1, parts))
    return split, f"UP{1 - first_path}"


@cocotb.test(skip=REFERENCE)
async def reflected_split_park_full(dut):
    """Active/standby on UP0 with both links up. Slot 0 reads 384 bytes of
    slot 3's window, answered in six parts: the first up on UP0, which the
    host keeps, and five up on UP1 after a MOVE. The host turns the five
    down on UP1 with a host write to slot 1 behind the fourth and another
    behind the fifth. The first four later parts are set aside and the
    write behind them passes, and the fifth stops UP1's ingress with the
    second write behind it. Once the host turns the first part down on UP0,
    all six reach slot 0 in address order and the second write leaves."""
    env = await bring_up_redirected(dut, "reflected_split_park_full")
    stale_before = await stale_count(env)
    split, port = await moved_split(env, 6, keep=set(range(6)))
    passing = WriteBehind(env, split, port, name="passing write out")
    stopped = WriteBehind(env, split, port)
    for index in range(1, 5):
        split.give_back(index)
    passing.send()
    split.give_back(5)
    stopped.send()
    await split.wait_arrived(*range(1, 6))
    await env.cycles(HOST_DELAY)
    problems = []
    seen = split.arrivals.seen
    if split.at_requester:
        problems.append(f"{len(split.at_requester)} parts reached slot 0 before the first part came back")
    if PEER_PARK_SLOTS >= 4 and "passing write out" not in seen:
        problems.append("the write behind the fourth set-aside part did not pass it")
    if "write out" in seen:
        problems.append("the write behind the fifth later part left while the part waited")
    returned = env.cycle
    split.give_back(0)
    await split.wait_complete(2000)
    if seen.get("write out", returned) < returned:
        problems.append("the write behind the fifth later part left before the first part came back")
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_park_passing(dut):
    """Active/standby on UP0 with both links up. Slot 3 sends the first part
    of slot 0's read on UP0, which the host keeps, and the second on UP1
    after a MOVE, which comes straight back down and is set aside. Behind
    it the host sends a write to slot 1 and a read of slot 2 on UP1, and
    both reach their slots within 200 cycles, long before the part goes on.
    The host turns the first part down on UP0 600 cycles later, and slot 0
    receives both parts in address order."""
    env = await bring_up_redirected(dut, "reflected_split_park_passing")
    stale_before = await stale_count(env)
    split, port = await moved_split(env, 2, keep={0, 1})
    write = WriteBehind(env, split, port)
    read = ReadBehind(env, split, port)
    split.give_back(1)
    write.send()
    read.send()
    await split.wait_arrived(1)
    arrived = split.arrived(1)
    await env.cycles(HOST_DELAY)
    problems = []
    seen = split.arrivals.seen
    for name, what in (("write out", "write to slot 1"), ("read out", "read of slot 2")):
        passed = seen.get(name)
        if passed is None or passed - arrived > PROMPT_DROP:
            problems.append(f"the host {what} behind the set-aside part left "
                            f"{None if passed is None else passed - arrived} cycles after the part arrived, "
                            f"expected at most {PROMPT_DROP}")
    if split.at_requester:
        problems.append("the second part reached slot 0 before the first")
    split.give_back(0)
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_park_dl_down(dut):
    """Active/active with slot 0 on UP1 and slot 3 on UP0. Slot 0's read goes
    up on UP1. Slot 3 sends the first part on UP0, which the host keeps
    for good, and the second and third on UP1 after a MOVE, which come
    straight back down and wait there. UP1 goes down. The waiting parts
    keep its ingress busy, so the run stops waiting for it (FO_STS bits
    15:8 count once) and they are discarded. The walk re-issues the read on
    UP0 for all 192 bytes, and slot 3's one-part answer to the re-issue
    alone completes slot 0's read."""
    env = await bring_up_redirected(dut, "reflected_split_park_dl_down", active_active=True,
                                    affinity=1 << REQUESTER_SLOT)
    stale_before = await stale_count(env)
    split, port = await moved_split(env, 3, keep={0})
    await split.wait_arrived(1, 2)
    await env.cycles(HOST_DELAY)
    problems = []
    if split.at_requester:
        problems.append("a later part reached slot 0 before the first")
    timeouts = await drain_timeouts(env)
    await kill(env, port)
    for _ in range(100):
        if await drain_timeouts(env) != timeouts:
            break
    else:
        problems.append("FO_STS bits 15:8 did not count a drain timeout, so the waiting parts did not keep the "
                        "dead ingress busy")
    env.trace.write({"ev": "drain_timeout", "cycle": env.cycle, "port": port})
    await env.wait_for(lambda: len(split.at_completer) == 2, 4000, "the re-issued read at slot 3")
    split.answer_again()
    await split.wait_complete(4000)
    await idle_engine(env, f"the failover from {port}")
    await env.cycles(PROMPT_COMPLETE)
    split.report()
    problems += split.reissue_problems()
    if await stale_count(env) != stale_before:
        problems.append("STALE_CNT counted the discarded parts")
    await finish(env, split, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_park_dl_down_live_read(dut):
    """Active/standby on UP0 with both links up. Slot 0's read goes up on
    UP0. Slot 3 sends the first part on UP0, which the host keeps, and the
    second on UP1 after a MOVE, which comes straight back down and is set
    aside. UP1 goes down, which leaves slot 0's read on the live path, so
    the part is kept and no walk re-issues the read. The host turns the
    first part down on UP0 600 cycles later, and slot 0 must receive both
    parts in address order."""
    env = await bring_up_redirected(dut, "reflected_split_park_dl_down_live_read")
    split, port = await moved_split(env, 2, keep={0})
    await split.wait_arrived(1)
    await env.cycles(100)
    timeouts = await drain_timeouts(env)
    await kill(env, port)
    await idle_engine(env, f"the failover from {port}")
    if await drain_timeouts(env) != timeouts:
        env.trace.write({"ev": "drain_timeout", "cycle": env.cycle, "port": port})
    await env.cycles(HOST_DELAY)
    split.give_back(0)
    await split.wait_complete(2000)
    split.report()
    problems = split.problems()
    if len(split.at_completer) > 1:
        problems.append("the read was re-issued, although it was tracked on the live path")
    await finish(env, split, problems)
