import os
import random

import cocotb

from top.scenario import REFERENCE, SEED, bring_up
from top.top_failover import kill
from top.top_failover_deaths import drain_timeouts
from top.top_split_parked import moved_split
from top.top_split_reflected import (COMPLETER_SLOT, HOST_DELAY, KEEP_CYCLES, PART_BYTES, PROMPT_COMPLETE,
                                     SplitPeerRead, WriteBehind, bring_up_redirected, every_part_in_order,
                                     failback, finish, idle_engine, path_problems, redirect_peers, slot_port,
                                     stale_count)

FULL_BUILD = int(os.environ.get("CS_NUM_SLOTS", "8")) > 4

# slow return: slot 3 reads slot 5 on the full build, and slot 1 stands in
# for slot 5 on the four-slot build
SLOW_REQUESTER = 3
SLOW_COMPLETER = 5 if FULL_BUILD else 1
SLOW_TAG = 38
SLOW_OFFSET = 0xB000
SLOW_DELAY = 6879
SLOW_DELAY_RANGE = (4500, 9000)

# dead port: slot 1 reads slot 0, six reads 1 KiB apart
DEAD_REQUESTER = 1
DEAD_COMPLETER = 0
DEAD_TAGS = (156, 65, 73, 47, 137, 16)
DEAD_STRIDE = 0x400
# cycles from the last second part back at the switch to UP0's DL-down,
# and from the DL-down to the host's return of the first parts
DEAD_KILL_DELAY = 120
DEAD_RETURN_DELAY = 3041


async def bring_up_slots(dut, name, *slots, **options):
    env = await bring_up(dut, name, modules=sorted({0, 1, 2, 3, *slots}), **options)
    await redirect_peers(env)
    return env


async def reached(env, condition, limit, what, problems):
    try:
        await env.wait_for(condition, limit, what)
    except AssertionError as error:
        problems.append(str(error))


async def slots_on(env, path, slots, what):
    await env.wait_for(lambda: all(env.model.bound_path(f"DS{slot}") == path for slot in slots), 4000,
                       f"slots {', '.join(str(slot) for slot in slots)} on UP{path}")
    await idle_engine(env, what)


class PeerReads:
    """Several split peer reads of one requester and completer at once, each
    told apart by its tag."""

    def __init__(self, reads):
        self.reads = list(reads)
        first = self.reads[0]
        self.env = first.env
        self.requester_slot = first.requester_slot
        self.completer_slot = first.completer_slot

    def install(self):
        env = self.env
        env.host_port.intercept = lambda partner, body: any(read._at_host(partner, body) for read in self.reads)
        env.host_port.reflect = lambda body: any(read._reflect(body) for read in self.reads)
        slot_port(env, self.completer_slot).intercept = (
            lambda partner, body: any(read._at_completer(partner, body) for read in self.reads))
        slot_port(env, self.requester_slot).intercept = (
            lambda partner, body: any(read._at_requester(partner, body) for read in self.reads))

    def remove(self):
        self.reads[0].remove()

    def report(self):
        for read in self.reads:
            read.report()

    def problems(self):
        found = []
        for read in self.reads:
            found += read.problems()
            if len(read.at_completer) > 1:
                found.append(f"read tag {read.tag} was re-issued, although it was tracked on a live path")
        return found

    async def wait_complete(self, limit):
        try:
            await self.env.wait_for(lambda: all(read.received() >= read.total for read in self.reads), limit,
                                    "every part of every read at the requester")
        except AssertionError:
            pass


async def slow_return(dut, name, delay):
    env = await bring_up_slots(dut, name, SLOW_REQUESTER, SLOW_COMPLETER)
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0, 1}, requester_slot=SLOW_REQUESTER,
                          completer_slot=SLOW_COMPLETER, tag=SLOW_TAG, function=0, offset=SLOW_OFFSET)
    split.install()
    await kill(env, "UP0")
    await slots_on(env, 1, (SLOW_REQUESTER, SLOW_COMPLETER), "the failover to UP1")
    stale_before = await stale_count(env)

    await split.issue()
    await split.send(0)
    await failback(env)
    await split.send(1)
    problems = path_problems(split, ["UP1", "UP0"])

    split.give_back(1)
    returned = env.cycle
    await split.wait_arrived(1)
    await env.cycles(returned + delay - env.cycle)
    if split.at_requester:
        problems.append(f"{len(split.at_requester)} parts reached slot {SLOW_REQUESTER} before the first part "
                        f"came back")
    split.give_back(0)
    env.dut._log.info(f"{name}: the host returned the second part at cycle {returned} and the first "
                      f"{env.cycle - returned} cycles later")
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_slow_return(dut):
    """Active/standby on UP0 under both redirects. UP0 goes DL-down and every
    slot moves to UP1. Slot 3 (function 0) reads 128 bytes at offset B000h
    of slot 5's window with tag 38, and the read goes up and back down on
    UP1. Slot 5 sends the first part up on UP1, and the host keeps it. UP0
    returns, and after the failback slot 5 sends the second part up on UP0,
    which the host turns straight back down UP0. The host returns the first
    part on UP1 6,879 cycles later. Slot 3 must receive both parts in
    address order. On the four-slot build slot 1 takes the place of slot
    5."""
    await slow_return(dut, "reflected_split_slow_return", SLOW_DELAY)


@cocotb.test(skip=REFERENCE)
async def reflected_split_slow_return_seeded(dut):
    """The slow return, with the host returning the first part 4,500 to
    9,000 cycles after the second, drawn from the seed."""
    delay = random.Random(SEED).randint(*SLOW_DELAY_RANGE)
    await slow_return(dut, "reflected_split_slow_return_seeded", delay)


@cocotb.test(skip=REFERENCE)
async def reflected_split_dead_port(dut):
    """Active/standby on UP0 under both redirects. UP0 goes DL-down and every
    slot moves to UP1. Slot 1 (function 0) sends six reads of 128 bytes,
    1 KiB apart from the start of slot 0's window, with tags 156, 65, 73,
    47, 137 and 16. Each goes up and back down on UP1, and slot 0 sends
    each first part up on UP1, where the host keeps it. UP0 returns, and
    after the failback slot 0 sends the six second parts up on UP0, which
    the host turns straight back down UP0. Four are set aside and the
    fifth and sixth wait behind the full park. UP0 goes DL-down 120 cycles
    later, and the host returns the six first parts on UP1 3,041 cycles
    after that. The reads are tracked on UP1, which stays up, so none may
    be re-issued, and slot 1 must receive every read in address order."""
    env = await bring_up_slots(dut, "reflected_split_dead_port", DEAD_REQUESTER, DEAD_COMPLETER)
    reads = PeerReads(SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0, 1}, requester_slot=DEAD_REQUESTER,
                                    completer_slot=DEAD_COMPLETER, tag=tag, function=0, offset=DEAD_STRIDE * index)
                      for index, tag in enumerate(DEAD_TAGS))
    reads.install()
    await kill(env, "UP0")
    await slots_on(env, 1, (DEAD_REQUESTER, DEAD_COMPLETER), "the failover to UP1")
    stale_before = await stale_count(env)

    for read in reads.reads:
        await read.issue()
    for read in reads.reads:
        await read.send(0)
    await failback(env)
    for read in reads.reads:
        await read.send(1)
    problems = []
    for read in reads.reads:
        problems += path_problems(read, ["UP1", "UP0"], f"the parts of tag {read.tag}")

    timeouts = await drain_timeouts(env)
    for read in reads.reads:
        read.give_back(1)
    for read in reads.reads:
        await read.wait_arrived(1)
    await env.cycles(DEAD_KILL_DELAY)
    if any(read.at_requester for read in reads.reads):
        problems.append("a second part reached slot 1 before its first part came back")
    await kill(env, "UP0")
    killed = env.cycle
    await slots_on(env, 1, (DEAD_REQUESTER, DEAD_COMPLETER), "the failover from UP0")
    if await drain_timeouts(env) != timeouts:
        env.trace.write({"ev": "drain_timeout", "cycle": env.cycle, "port": "UP0"})

    await env.cycles(killed + DEAD_RETURN_DELAY - env.cycle)
    for read in reads.reads:
        read.give_back(0)
    await reads.wait_complete(PROMPT_COMPLETE)
    reads.report()
    problems += reads.problems()
    stale = await stale_count(env) - stale_before
    if stale:
        problems.append(f"STALE_CNT rose by {stale}")
    await finish(env, reads, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_park_full_long_wait(dut):
    """Active/standby on UP0 with both links up. Slot 0 reads 384 bytes of
    slot 3's window, answered in six parts: the first up on UP0, which the
    host keeps, and five up on UP1 after a MOVE, which the host turns
    straight back down with a host write to slot 1 behind them. Four are
    set aside, and the fifth waits at the lookup of the live port with the
    write behind it. The host returns the first part on UP0 10,000 cycles
    later. Until then nothing reaches slot 0 or slot 1, and afterwards slot
    0 receives all six parts in address order and the write leaves."""
    env = await bring_up_redirected(dut, "reflected_split_park_full_long_wait")
    stale_before = await stale_count(env)
    split, port = await moved_split(env, 6, keep=set(range(6)))
    stopped = WriteBehind(env, split, port)
    for index in range(1, 6):
        split.give_back(index)
    stopped.send()
    await split.wait_arrived(*range(1, 6))
    waiting = split.arrived(5)
    await env.cycles(waiting + KEEP_CYCLES - env.cycle)
    problems = []
    seen = split.arrivals.seen
    if split.at_requester:
        problems.append(f"{len(split.at_requester)} parts reached slot 0 before the first part came back")
    if "write out" in seen:
        problems.append("the write behind the waiting fifth later part left while the part waited")
    if await stale_count(env) != stale_before:
        problems.append(f"STALE_CNT counted a part within {KEEP_CYCLES} cycles, while its read was tracked")
    split.give_back(0)
    await split.wait_complete(PROMPT_COMPLETE)
    await reached(env, lambda: "write out" in seen, PROMPT_COMPLETE, "the write behind the parts at slot 1",
                  problems)
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_kept_wait_discards_behind(dut):
    """Active/standby on UP0 with both links up. Slot 0's read of 384 bytes
    of slot 3's window goes up on UP0. Slot 3 sends the first part on UP0,
    which the host keeps, and five later parts on UP1 after a MOVE, which
    the host turns straight back down with a host write to slot 1 behind
    them. Four are set aside and the fifth waits with the write behind it.
    UP1 goes DL-down, and the parts are kept, because the read is tracked
    on UP0. The write that the dead link delivered is discarded. UP1
    returns, and the host sends another write to slot 1 on it. Once the
    host returns the first part on UP0, slot 0 receives all six parts in
    address order, and the new write reaches slot 1."""
    env = await bring_up_redirected(dut, "reflected_split_kept_wait_discards_behind")
    stale_before = await stale_count(env)
    split, port = await moved_split(env, 6, keep=set(range(6)))
    old = WriteBehind(env, split, port, name="old write out")
    split.arrivals.watch("old write in", old.body, (port,))
    for index in range(1, 6):
        split.give_back(index)
    old.send()
    await split.wait_arrived(*range(1, 6))
    seen = split.arrivals.seen
    await env.wait_for(lambda: "old write in" in seen, 2000, f"the old write at {port}")
    await env.cycles(HOST_DELAY)
    problems = []
    if split.at_requester or "old write out" in seen:
        problems.append("a part or the write behind the waiting part left before the first part came back")

    timeouts = await drain_timeouts(env)
    await kill(env, port)
    await slots_on(env, 0, (COMPLETER_SLOT,), f"the failover from {port}")
    if await drain_timeouts(env) != timeouts:
        env.trace.write({"ev": "drain_timeout", "cycle": env.cycle, "port": port})
    env.revive(port)
    await env.links_active([port], limit=20000)
    await idle_engine(env, f"the return of {port}")
    new = WriteBehind(env, split, port, name="new write out")
    new.send()
    await env.cycles(HOST_DELAY)

    split.give_back(0)
    await split.wait_complete(PROMPT_COMPLETE)
    await reached(env, lambda: "new write out" in seen, PROMPT_COMPLETE, "the new write at slot 1", problems)
    await env.cycles(HOST_DELAY)
    if "old write out" in seen:
        problems.append(f"the write that the dead link delivered behind the waiting part reached slot 1 at "
                        f"cycle {seen['old write out']}")
    await every_part_in_order(env, split, stale_before, problems)

