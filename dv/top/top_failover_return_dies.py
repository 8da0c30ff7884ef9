from collections import namedtuple

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import Tlp as CocoTlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from common.pcie_link import CLS_NP
from top.checkers import host_order_problems
from top.scenario import REFERENCE, bar_address, bring_up
from top.top_failover import kill
from top.top_failover_survivor import end_traffic, mixed_traffic, report
from top.top_failover_sweeps import trace_problems

UP_PORTS = ("UP0", "UP1")
OWED_BEFORE_DOWN = 8
OWED_WAIT = 20000
# copies of the first path's held TLPs that leave on the survivor before
# it goes down too; the rest stay with the first path
SURVIVOR_COPIES = 4
ANCHOR_LIMIT = 3000
BOTH_DOWN_CYCLES = 800
RETURN_GAP = 800
SETTLE_CYCLES = 2500
# the returned path reached DL_Active 25 cycles after its link came up, so
# a path that has not done so after 4,000 cycles is taken to be stuck
TRAINING_LIMIT = 4000
HOST_READ_SIZES = (4, 16, 64, 256)
# reads start on 256-byte boundaries, so none crosses a 4-KB boundary
HOST_READ_ALIGN = 256
HOST_READ_TIMEOUT_NS = 30000

# one round: the path that goes down first, which path returns first
# ("first" or "survivor"), whose held TLPs the returned path is sending
# when it goes down again ("other" or "own"), how many of them it has
# sent by then, and which path returns next ("other" or "same")
Round = namedtuple("Round", "first returns dies_in sent next_up", defaults=("UP0", "first", "other", 1, "other"))


def other(port):
    return UP_PORTS[1 - UP_PORTS.index(port)]


def held(env, port):
    return [tlp.raw for _, tlp in env.model.unacked[port] if tlp.cls != CLS_NP]


async def host_reads(env, stop):
    """Host reads of the slots' BARs, one at a time, so that completions
    also go up. A read whose request is lost with a dead link times out and
    is not checked here; the switch must still deliver every completion it
    received."""
    slots = sorted(env.endpoints)
    while not stop:
        slot = env.rng.choice(slots)
        size = env.rng.choice(HOST_READ_SIZES)
        request = CocoTlp()
        request.fmt_type = TlpType.MEM_READ_64
        offset = env.rng.randrange(0, 0x4000 // HOST_READ_ALIGN) * HOST_READ_ALIGN
        request.set_addr_be(bar_address(env, slot) + offset, size)
        request.requester_id = PcieId(0, 0, 0)
        await env.rc.perform_nonposted_operation(request, HOST_READ_TIMEOUT_NS, "ns")
        await env.cycles(env.rng.randrange(20, 200))


class Anchor:
    """Counts the TLPs of a set that leave on one upstream port's transmit
    stream from now on."""

    def __init__(self, env, port, bodies):
        self.mac = env.macs[port]
        self.start = len(self.mac.switch_tlps)
        self.bodies = set(bodies)

    def count(self):
        return sum(body in self.bodies for _, body in self.mac.switch_tlps[self.start:])

    def missing(self):
        sent = {body for _, body in self.mac.switch_tlps[self.start:]}
        return len(self.bodies - sent)


async def wait_count(env, anchor, count):
    for _ in range(ANCHOR_LIMIT):
        if anchor.count() >= count:
            return True
        await RisingEdge(env.dut.clk)
    return False


async def run_round(env, number, plan, notes, results):
    first = plan.first
    survivor = other(first)
    await env.cycles(env.rng.randrange(300, 600))
    await env.wait_for(lambda: len(held(env, first)) >= OWED_BEFORE_DOWN, OWED_WAIT,
                       f"{OWED_BEFORE_DOWN} unacknowledged posted TLPs or completions on {first}")
    first_held = held(env, first)
    copies = Anchor(env, survivor, first_held)
    await kill(env, first)
    first_down = env.killed_at
    copied = await wait_count(env, copies, min(SURVIVOR_COPIES, len(first_held) - 2))
    survivor_held = held(env, survivor)
    await kill(env, survivor)
    second_down = env.killed_at
    await env.cycles(BOTH_DOWN_CYCLES)

    returning = first if plan.returns == "first" else survivor
    copied_set = set(survivor_held)
    not_copied = [body for body in first_held if body not in copied_set]
    # the held TLPs of both paths leave on one link, the survivor's copies
    # ahead of the first path's TLPs not yet copied
    if returning == first:
        own, theirs = not_copied, survivor_held
    else:
        own, theirs = survivor_held, not_copied
    target = theirs if plan.dies_in == "other" else own
    env.revive(returning)
    await env.links_active([returning], limit=20000)
    back = env.cycle
    anchor = Anchor(env, returning, target)
    anchored = await wait_count(env, anchor, plan.sent)
    untaken = anchor.missing()
    await kill(env, returning)
    third_down = env.killed_at
    notes.append(f"round {number}: {first} down at {first_down} holding {len(first_held)}, {survivor} down at "
                 f"{second_down} (+{second_down - first_down}) holding {len(survivor_held)}"
                 f"{'' if copied else ' before the copies it waited for'}; {returning} back at {back}, down again "
                 f"at {third_down} (+{third_down - back}) with {untaken} of the {len(target)} "
                 f"{plan.dies_in} held TLPs it was sending not yet sent{'' if anchored else ', anchor not reached'}")
    env.dut._log.info(notes[-1])

    await env.cycles(RETURN_GAP)
    following = other(returning) if plan.next_up == "other" else returning
    env.revive(following)
    revived = env.cycle
    try:
        await env.links_active([following], limit=TRAINING_LIMIT)
    except AssertionError:
        results.append(f"cycle {revived} {following}: link up again while {other(following)} was down, and no "
                       f"DL_Active within {TRAINING_LIMIT} cycles")
    await env.cycles(RETURN_GAP)
    for port in UP_PORTS:
        env.revive(port)
    await env.links_active(list(UP_PORTS), limit=20000)
    await env.cycles(SETTLE_CYCLES)
    return anchored and copied and untaken > 0


async def returned_path_dies(dut, name, rounds, active_active=False, active_path=0, seed=None, play=run_round):
    """Mixed DMA of every slot, peer traffic, AtomicOps and host reads, the
    host acknowledging up to 100 cycles late. In each round a path goes
    down holding unacknowledged TLPs and the other goes down while the
    first path's copies leave on it. One path returns while both are down
    and goes down again while it sends held TLPs, and the paths come back
    one after the other. The host must see every requester's posted
    writes in order, each delivered, and every request must complete
    once. Another round can be given as `play`."""
    env = await bring_up(dut, name, active_active=active_active, affinity=0b1010, active_path=active_path,
                         seed=seed)
    stop = []
    results = []
    regions, tasks = await mixed_traffic(env, stop, results)
    tasks.append(cocotb.start_soon(host_reads(env, stop)))
    notes = []
    reached = []
    for number, plan in enumerate(rounds, 1):
        reached.append(await play(env, number, plan, notes, results))
    await end_traffic(env, tasks, stop, results)
    regions.report()
    problems = env.finish()
    host = host_order_problems(env.trace.path)
    dut._log.info(f"{name}: {len(host)} problems in the host's view of order and delivery, {len(problems)} "
                  f"found by the model and checkers")
    problems = host + results + problems + trace_problems(env.trace.path)
    if not all(reached):
        problems.append("the window was not reached in every round: " + "; ".join(notes))
    report(name, problems)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_seed1(dut):
    """Active/standby on UP0: UP0 goes down, UP1 goes down while UP0's
    copies leave on it, UP0 returns, sends its first copy and goes down
    again, and UP1 returns next."""
    await returned_path_dies(dut, "failover_returned_dies_in_copies_seed1", [Round()], seed=1)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_seed2(dut):
    await returned_path_dies(dut, "failover_returned_dies_in_copies_seed2", [Round()], seed=2)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_seed3(dut):
    await returned_path_dies(dut, "failover_returned_dies_in_copies_seed3", [Round()], seed=3)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_up0_first(dut):
    """Active/standby on UP0. UP0 returns first and goes down again after
    two of the copies that UP1 holds; UP1 returns next."""
    await returned_path_dies(dut, "failover_returned_dies_in_copies_up0_first", [Round(sent=2)])


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_up1_first(dut):
    """Active/standby on UP1, so UP1 goes down first, returns first and goes
    down again after one of UP0's copies; UP0 returns next."""
    await returned_path_dies(dut, "failover_returned_dies_in_copies_up1_first", [Round(first="UP1")], active_path=1)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_same_returns(dut):
    """UP0 returns first and goes down again after one of UP1's copies, and
    UP0 returns again while UP1 is still down."""
    await returned_path_dies(dut, "failover_returned_dies_in_copies_same_returns", [Round(next_up="same")])


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_own_held(dut):
    """UP0 returns first, sends every copy that UP1 holds and goes down
    again after one of its own held TLPs; UP1 returns next."""
    await returned_path_dies(dut, "failover_returned_dies_in_own_held", [Round(dies_in="own")])


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_own_held_same_returns(dut):
    """As above, and UP0 returns again while UP1 is still down."""
    await returned_path_dies(dut, "failover_returned_dies_in_own_held_same_returns",
                             [Round(dies_in="own", next_up="same")])


@cocotb.test(skip=REFERENCE)
async def failover_survivor_returns_dies_in_own_copies(dut):
    """UP1, which holds the copies, returns first and goes down again after
    one of them; UP0 returns next."""
    await returned_path_dies(dut, "failover_survivor_returns_dies_in_own_copies",
                             [Round(returns="survivor", dies_in="own")])


@cocotb.test(skip=REFERENCE)
async def failover_survivor_returns_dies_in_first_held(dut):
    """UP1 returns first, sends its copies and goes down again after one of
    the TLPs that UP0 still holds; UP1 returns again while UP0 is still
    down."""
    await returned_path_dies(dut, "failover_survivor_returns_dies_in_first_held",
                             [Round(returns="survivor", dies_in="other", next_up="same")])


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_copies_active_active(dut):
    """Active/active with slots 1 and 3 on UP1, so the survivor holds TLPs
    of its own beside the copies. UP0 goes down first in the first round
    and UP1 in the second; the path that went down first returns, goes
    down again during the other's held TLPs, and the other returns next."""
    rounds = [Round(first="UP0"), Round(first="UP1", sent=2)]
    await returned_path_dies(dut, "failover_returned_dies_in_copies_active_active", rounds, active_active=True)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_in_own_held_active_active(dut):
    """Active/active as above with UP1 going down first. UP1 returns, goes
    down again during its own held TLPs, and UP0 returns next."""
    await returned_path_dies(dut, "failover_returned_dies_in_own_held_active_active",
                             [Round(first="UP1", dies_in="own")], active_active=True)
