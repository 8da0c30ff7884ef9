import random
from collections import namedtuple

import cocotb
from cocotb.triggers import RisingEdge

from top.scenario import REFERENCE
from top.top_failover import kill
from top.top_failover_return_dies import (ANCHOR_LIMIT, BOTH_DOWN_CYCLES, OWED_BEFORE_DOWN, OWED_WAIT, RETURN_GAP,
                                          SETTLE_CYCLES, SURVIVOR_COPIES, TRAINING_LIMIT, UP_PORTS, Anchor, held,
                                          other, returned_path_dies, wait_count)
from top.top_failover_survivor import first_tlp_begins

READS_BEFORE_DOWN = 8
# cycles that a path which returned alone is watched for its kept TLPs and
# then new ones before the other path comes back
ALONE_CYCLES = 1500

# how a path ends a stay: ("starts", n) goes down n cycles after the first
# TLP begins on the new link, and every TLP on that link is lost with it, so
# that its host receives none; ("active", n) goes down n cycles after
# DL_Active; ("sent", n) goes down once n of the other path's held TLPs have
# left on it, while some of its own are still held
#
# one round: the first path down, when the other follows it (("cycles", n)
# after it, or ("copies", n) once n copies have left on it), how the first
# path's return ends, how a return of the other path in between ends (None
# for no such return), and which path then returns alone
Rerun = namedtuple("Rerun", "first second_down first_stay other_stay alone",
                   defaults=("UP0", ("cycles", 20), ("starts", 0), None, "UP0"))


class Holdings:
    """The posted requests and completions that each upstream path owes its
    host, followed through the deaths of a round from what left on each
    link and what the model saw unacknowledged there."""

    def __init__(self, env):
        self.env = env
        self.owed = {port: set() for port in UP_PORTS}
        self.marks = {port: len(env.macs[port].switch_tlps) for port in UP_PORTS}

    def mark(self, port):
        self.marks[port] = len(self.env.macs[port].switch_tlps)

    def sent(self, port):
        return {body for _, body in self.env.macs[port].switch_tlps[self.marks[port]:]}

    def down(self, port):
        sent = self.sent(port)
        for name in UP_PORTS:
            self.owed[name] -= sent
        self.owed[port] |= set(held(self.env, port))

    def kept(self):
        # an ACK just before the DL-down lets a TLP go either way
        return (self.owed["UP0"] | self.owed["UP1"]) - self.env.model.late_acked


def tracked_reads(env, port):
    path = UP_PORTS.index(port)
    return sum(entry.path == path and entry.kind == "RD" and not entry.quarantined
               for entry in env.model.tables["UP"].values())


def dl_down(env, port):
    return env.up.read("dl_down") >> UP_PORTS.index(port) & 1


def lost_with_link(packet):
    return [] if packet.is_tlp else [packet]


async def tlp_start(env, port):
    index = UP_PORTS.index(port)
    for _ in range(ANCHOR_LIMIT):
        if first_tlp_begins(env, index):
            return True
        await RisingEdge(env.dut.clk)
    return False


async def stay(env, port, plan, holdings, results):
    """One return of a path while the other is down, ended as the plan
    says. Returns a note and whether the round reached its case."""
    kind, count = plan
    env.revive(port)
    revived = env.cycle
    try:
        await env.links_active([port], limit=TRAINING_LIMIT)
    except AssertionError:
        results.append(f"cycle {revived} {port}: link up while {other(port)} was down, and no DL_Active within "
                       f"{TRAINING_LIMIT} cycles (up_dl_down {dl_down(env, port)})")
        holdings.mark(port)
        await kill(env, port)
        return f"{port} up at {revived} and never active", False
    back = env.cycle
    holdings.mark(port)
    received = len(env.partners[port].received)

    if kind == "sent":
        target = holdings.owed[other(port)]
        reached = await wait_count(env, Anchor(env, port, target), count)
    elif kind == "starts":
        # a TLP of one beat would otherwise reach the host in the cycle it begins
        env.macs[port].tx_faults.hook = lost_with_link
        reached = await tlp_start(env, port)
        await env.cycles(count)
    else:
        await env.cycles(count)
        reached = True
    own_left = len(holdings.owed[port] - holdings.sent(port))

    holdings.down(port)
    await kill(env, port)
    env.macs[port].tx_faults.hook = None
    delivered = len(env.partners[port].received) - received
    if kind == "starts":
        reached = reached and delivered == 0
    elif kind == "sent":
        reached = reached and own_left > 0
    note = (f"{port} active at {back}, down at {env.killed_at} (+{env.killed_at - back}) after {delivered} TLPs "
            f"reached its host, with {own_left} of its own held TLPs not sent")
    return note, reached


async def return_alone(env, port, holdings, results):
    """The path returns while the other stays down. It must reach DL_Active,
    send every TLP still owed to the host and then carry new TLPs."""
    kept = holdings.kept()
    anchor = Anchor(env, port, kept)
    received = len(env.partners[port].received)
    env.revive(port)
    revived = env.cycle
    try:
        await env.links_active([port], limit=TRAINING_LIMIT)
    except AssertionError:
        results.append(f"cycle {revived} {port}: link up again while {other(port)} was down, and no DL_Active "
                       f"within {TRAINING_LIMIT} cycles (up_dl_down {dl_down(env, port)}, {len(kept)} TLPs kept)")
        return
    back = env.cycle

    await env.cycles(ALONE_CYCLES)
    fresh = sum(body not in kept for body in env.partners[port].received[received:])
    missing = anchor.missing()
    if missing or not fresh:
        results.append(f"cycle {back} {port}: active alone, and {ALONE_CYCLES} cycles later {missing} of the "
                       f"{len(kept)} kept TLPs not sent and {fresh} new TLPs at the host")


async def rerun_round(env, number, plan, notes, results):
    first = plan.first
    survivor = other(first)
    holdings = Holdings(env)

    # both paths down
    await env.cycles(env.rng.randrange(300, 600))
    await env.wait_for(lambda: len(held(env, first)) >= OWED_BEFORE_DOWN
                       and tracked_reads(env, first) >= READS_BEFORE_DOWN, OWED_WAIT,
                       f"{OWED_BEFORE_DOWN} unacknowledged posted TLPs or completions and {READS_BEFORE_DOWN} "
                       f"tracked reads on {first}")
    first_held = held(env, first)
    reads = tracked_reads(env, first)
    copies = Anchor(env, survivor, first_held)
    holdings.down(first)
    holdings.mark(survivor)
    await kill(env, first)
    first_down = env.killed_at
    kind, count = plan.second_down
    if kind == "copies":
        copied = await wait_count(env, copies, min(count, len(first_held) - 2))
    else:
        await env.cycles(count - (env.cycle - first_down))
        copied = True
    uncopied = copies.missing()
    holdings.down(survivor)
    await kill(env, survivor)
    second_down = env.killed_at
    await env.cycles(BOTH_DOWN_CYCLES)
    reached = copied and uncopied > 0
    text = (f"round {number}: {first} down at {first_down} holding {len(first_held)} with {reads} reads tracked, "
            f"{survivor} down at {second_down} (+{second_down - first_down}) with {uncopied} not yet copied")

    # returns while the other path is down
    note, stayed = await stay(env, first, plan.first_stay, holdings, results)
    text += f"; {note}"
    reached = reached and stayed
    await env.cycles(RETURN_GAP)
    if plan.other_stay is not None:
        note, stayed = await stay(env, survivor, plan.other_stay, holdings, results)
        text += f"; {note}"
        reached = reached and stayed
        await env.cycles(RETURN_GAP)
    notes.append(text)
    env.dut._log.info(text)

    await return_alone(env, plan.alone, holdings, results)
    for port in UP_PORTS:
        env.revive(port)
    try:
        await env.links_active(list(UP_PORTS), limit=20000)
    except AssertionError as error:
        # the traffic cannot drain without an upstream path, so the test ends here
        raise AssertionError("; ".join(results + [f"{error} with both links up"])) from None
    await env.cycles(SETTLE_CYCLES)
    return reached


async def rerun(dut, name, rounds, seed=None):
    await returned_path_dies(dut, name, rounds, seed=seed, play=rerun_round)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_same_returns(dut):
    """Active/standby on UP0. UP0 goes down with reads tracked, UP1 20
    cycles later, UP0 returns and goes down again as the first TLP begins on
    the new link, before its host has received any, and UP0 returns while
    UP1 stays down."""
    await rerun(dut, "failover_returned_dies_before_sending_same_returns", [Rerun()])


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_survivor_dies(dut):
    """As above, and UP1 returns before UP0 does, takes UP0's kept TLPs and
    goes down again 2, 12, 23 and 40 cycles after DL_Active, one round each.
    UP0 then returns while UP1 stays down."""
    rounds = [Rerun(other_stay=("active", delay)) for delay in (2, 12, 23, 40)]
    await rerun(dut, "failover_returned_dies_before_sending_survivor_dies", rounds)


@cocotb.test(skip=REFERENCE)
async def failover_both_split_first_returns(dut):
    """UP0 goes down, UP1 goes down once four of UP0's copies have left on
    it, UP0 returns and goes down again after two of UP1's copies. UP1
    returns, sends one of UP0's kept copies and goes down again while it
    still holds TLPs of its own. UP0 then returns alone."""
    plan = Rerun(second_down=("copies", SURVIVOR_COPIES), first_stay=("sent", 2), other_stay=("sent", 1))
    await rerun(dut, "failover_both_split_first_returns", [plan])


@cocotb.test(skip=REFERENCE)
async def failover_both_split_survivor_returns(dut):
    """The same, and UP1 returns alone."""
    plan = Rerun(second_down=("copies", SURVIVOR_COPIES), first_stay=("sent", 2), other_stay=("sent", 1),
                 alone="UP1")
    await rerun(dut, "failover_both_split_survivor_returns", [plan])


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_seed1(dut):
    """The first test above on the slots' traffic of seed 1, with UP1 down
    10 to 60 cycles after UP0 as the seed draws it."""
    await rerun_seeded(dut, 1)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_seed2(dut):
    await rerun_seeded(dut, 2)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_seed3(dut):
    await rerun_seeded(dut, 3)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_seed4(dut):
    await rerun_seeded(dut, 4)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_seed5(dut):
    await rerun_seeded(dut, 5)


@cocotb.test(skip=REFERENCE)
async def failover_returned_dies_before_sending_seed6(dut):
    await rerun_seeded(dut, 6)


async def rerun_seeded(dut, seed):
    gap = random.Random(seed).randrange(10, 61)
    plan = Rerun(second_down=("cycles", gap))
    await rerun(dut, f"failover_returned_dies_before_sending_seed{seed}", [plan], seed=seed)
