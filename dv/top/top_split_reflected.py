import cocotb

from model.config import ACS_CONTROL, ACS_CR, ACS_RR, VSEC
from model.tlp import Tlp, bdf, make_completion, make_mem_read, make_mem_write
from top.scenario import CT_ALL, REFERENCE, bar_address, bring_up
from top.top_failover import FO_BUSY, VSEC_FO_STS, kill
from top.top_failover_corners import move

VSEC_STALE_CNT = VSEC + 0x118
REQUESTER_SLOT = 0
COMPLETER_SLOT = 3
WRITE_SLOT = 1
FUNCTION = 4
TAG = 2
PART_BYTES = 64
# cycles the host keeps the earlier part after the later one has come back
HOST_DELAY = 600
# cycles after UP0's return by which the failback of the slots has started
FAILBACK_START = 1000
ANSWER_WAIT = 4000
# cycles within which a host completion is dropped without waiting
PROMPT_DROP = 200
# cycles within which a read completes once all its parts are back
PROMPT_COMPLETE = 2048
# cycles for which a set-aside part is watched to show that it is kept
KEEP_CYCLES = 10000


def is_read(body):
    return body[0] & 0xDF == 0x00


def is_completion(body):
    return body[0] & 0xBF == 0x0A


def requester_of(body):
    return int.from_bytes(body[8:10] if is_completion(body) else body[4:6], "big")


def tag_of(body):
    return body[10] if is_completion(body) else body[6]


def slot_port(env, slot):
    # env.ports holds the modules in the order they were added
    return next(port for port in env.ports[1:] if port.partner.name == f"DS{slot}")


class Arrivals:
    """Cycles at which chosen TLPs first cross chosen ports of the switch, fed
    from the port events like the trace."""

    def __init__(self, env):
        self.watched = {}
        self.seen = {}
        env.sink.targets.append(self)

    def watch(self, name, body, ports, direction="rx"):
        self.watched[(bytes(body), direction)] = (name, ports)

    def tlp(self, cycle, port, direction, data, seq=None, status="good"):
        item = self.watched.get((bytes(data), direction))
        if item is not None and status == "good" and port in item[1] and item[0] not in self.seen:
            self.seen[item[0]] = cycle


async def stale_count(env):
    return await env.apb_read(0, VSEC_STALE_CNT)


async def redirect_peers(env):
    for slot in env.endpoints:
        await env.rc.config_write_dword(env.rc_dsp_id(slot), ACS_CONTROL, (ACS_RR | ACS_CR) << 16)


async def bring_up_redirected(dut, name, **options):
    env = await bring_up(dut, name, modules=[0, 1, 2, 3], **options)
    await redirect_peers(env)
    return env


async def failback(env, port="UP0"):
    env.revive(port)
    await env.links_active([port], limit=20000)
    await env.cycles(FAILBACK_START)
    await idle_engine(env, f"the failback to {port}")


async def idle_engine(env, what):
    for _ in range(400):
        if not await env.apb_read(0, VSEC_FO_STS) & FO_BUSY:
            return
    raise AssertionError(f"{what} never finished")


async def fail_over_to_up1(env, slot):
    await kill(env, "UP0")
    await env.wait_for(lambda: env.model.bound_path(f"DS{slot}") == 1, 4000, f"slot {slot} on UP1")
    await idle_engine(env, "the failover to UP1")


class SplitPeerRead:
    """One read of the completer slot's window under ACS P2P Request and
    Completion Redirect. The host turns the read and every part straight
    back down on the link it came up on, except the parts listed in `keep`,
    which it holds until the test gives them back, and with `keep_others`
    every other completion of the read, which it never gives back. The
    completer answers by hand, and the requester's parts stop at its port.
    With `host` the read goes to host memory instead, and the test sends
    the host's parts."""

    def __init__(self, env, sizes, keep=(), host=False, keep_others=False, requester_slot=REQUESTER_SLOT,
                 completer_slot=COMPLETER_SLOT, tag=TAG, function=FUNCTION, offset=0):
        self.env = env
        self.sizes = list(sizes)
        self.total = sum(self.sizes)
        self.keep = set(keep)
        self.keep_others = keep_others
        self.host = host
        self.requester_slot = requester_slot
        self.completer_slot = completer_slot
        self.tag = tag
        self.requester = bdf(env.endpoints[requester_slot][0].pcie_id.bus, 0, function)
        if host:
            self.completer = 0
            self.address = env.rc.alloc_region(4096)[0]
        else:
            self.completer = int(env.endpoints[completer_slot][0].pcie_id)
            self.address = bar_address(env, completer_slot) + offset
        self.data = env.rng.randbytes(self.total)
        self.read = make_mem_read(self.address, self.total // 4, self.requester, tag)
        self.parts = []
        offset = 0
        for size in self.sizes:
            self.parts.append(make_completion(self.read, self.completer, payload=self.data[offset:offset + size],
                                              byte_count=self.total - offset,
                                              lower_address=(self.address + offset) & 0x7F))
            offset += size
        self.bodies = [part.raw for part in self.parts]
        self.up = {}
        self.kept = {}
        self.at_completer = []
        self.at_host = []
        self.others = []
        self.at_requester = []
        self.arrivals = Arrivals(env)
        for index, body in enumerate(self.bodies):
            self.arrivals.watch(f"part {index + 1}", body, ("UP0", "UP1"))

    def install(self):
        env = self.env
        env.host_port.intercept = self._at_host
        env.host_port.reflect = self._reflect
        slot_port(env, self.completer_slot).intercept = self._at_completer
        slot_port(env, self.requester_slot).intercept = self._at_requester

    def remove(self):
        env = self.env
        env.host_port.intercept = None
        env.host_port.reflect = None
        slot_port(env, self.completer_slot).intercept = None
        slot_port(env, self.requester_slot).intercept = None

    def _ours(self, body):
        return (requester_of(body) == self.requester and (is_read(body) or is_completion(body))
                and tag_of(body) == self.tag)

    def _reflect(self, body):
        return self._ours(body) and not self.host

    def _at_host(self, partner, body):
        if not self._ours(body):
            return False
        if self.host:
            self.at_host.append((partner.name, body))
            return True
        if is_completion(body) and body in self.bodies:
            index = self.bodies.index(body)
            self.up.setdefault(index, (partner.name, self.env.cycle))
            if index in self.keep:
                self.kept[index] = (partner.name, body)
                return True
        elif is_completion(body) and self.keep_others:
            self.others.append((partner.name, self.env.cycle))
            return True
        return False

    def _at_completer(self, partner, body):
        if is_read(body) and self._ours(body):
            self.at_completer.append((self.env.cycle, body))
            return True
        return False

    def _at_requester(self, partner, body):
        if is_completion(body) and self._ours(body):
            self.at_requester.append((self.env.cycle, Tlp(body)))
            return True
        return False

    async def issue(self):
        self.env.partners[f"DS{self.requester_slot}"].send(self.read.raw)
        if self.host:
            await self.env.wait_for(lambda: self.at_host, 2000, "the read at the host")
        else:
            await self.env.wait_for(lambda: self.at_completer, 2000, "the reflected read at the completer")

    async def send(self, *indexes):
        """The completer sends parts, which the host takes or turns back."""
        for index in indexes:
            self.env.partners[f"DS{self.completer_slot}"].send(self.bodies[index])
        await self.env.wait_for(lambda: all(index in self.up for index in indexes), 2000,
                                f"parts {', '.join(str(index + 1) for index in indexes)} at the host")

    def answer_again(self):
        """The completer answers the newest copy of the read in one part, which
        differs from every part of the first answer."""
        read = Tlp(self.at_completer[-1][1])
        offset = read.address - self.address
        size = read.request_byte_count()
        answer = make_completion(read, self.completer, payload=self.data[offset:offset + size],
                                 byte_count=size, lower_address=read.address & 0x7F)
        self.env.partners[f"DS{self.completer_slot}"].send(answer.raw)

    def give_back(self, index, port=None):
        """The host turns a kept part down, on the link it came up on unless
        told otherwise, or sends a host part on `port`."""
        if self.host:
            self.env.partners[port].send(self.bodies[index])
            return
        came, body = self.kept.pop(index)
        self.env.partners[port or came].send(body)

    def arrived(self, index):
        return self.arrivals.seen.get(f"part {index + 1}")

    async def wait_arrived(self, *indexes):
        await self.env.wait_for(lambda: all(self.arrived(index) is not None for index in indexes), 2000,
                                f"parts {', '.join(str(index + 1) for index in indexes)} at the switch")

    def received(self):
        return sum(len(tlp.payload) for _, tlp in self.at_requester)

    async def wait_complete(self, limit=ANSWER_WAIT):
        try:
            await self.env.wait_for(lambda: self.received() >= self.total, limit, "every part at the requester")
        except AssertionError:
            pass

    def report(self):
        parts = ", ".join(f"Byte Count {tlp.byte_count} at cycle {cycle}" for cycle, tlp in self.at_requester)
        up = ", ".join(f"part {index + 1} on {port} by cycle {cycle}"
                       for index, (port, cycle) in sorted(self.up.items()))
        arrived = ", ".join(f"{name} at cycle {cycle}" for name, cycle in sorted(self.arrivals.seen.items()))
        self.env.dut._log.info(f"{self.env.name}: up: {up or 'nothing'}; back at the switch: {arrived or 'nothing'}; "
                               f"at the requester: {parts or 'nothing'}")

    def problems(self, expected=None):
        """The requester must have received the parts named, in address
        order, each once."""
        expected = list(range(len(self.parts))) if expected is None else expected
        counts = [tlp.byte_count for _, tlp in self.at_requester]
        wanted = [self.parts[index].byte_count for index in expected]
        received = b"".join(tlp.payload for _, tlp in self.at_requester)
        data = b"".join(self.parts[index].payload for index in expected)
        if counts != wanted or received != data:
            return [f"read {self.requester:04x} tag {self.tag}: the requester received Byte Counts {counts} and "
                    f"{len(received)} bytes, expected {wanted} in address order"]
        return []

    def reissue_problems(self):
        """The answer to the re-issue must have completed the read alone."""
        counts = [tlp.byte_count for _, tlp in self.at_requester]
        received = b"".join(tlp.payload for _, tlp in self.at_requester)
        if counts != [self.total] or received != self.data:
            return [f"slot 0 received Byte Counts {counts} and {len(received)} bytes, expected the "
                    f"re-issue's answer alone"]
        return []

    def end_outstanding(self):
        """The part that the switch dropped leaves the read outstanding, and
        the requester's Completion Timeout ends it."""
        self.env.completion_timeout(f"DS{self.requester_slot}", self.requester, self.tag)


async def finish(env, split, problems):
    split.remove()
    await env.drain(limit=20000)
    problems = problems + env.finish()
    assert not problems, f"{env.name}: " + "\n  ".join(problems[:20])


async def first_part_last(split, between):
    """The completer sends the first part, which the host keeps, then the
    others after `between`, and the host turns the first down once the
    others are back at the switch."""
    later = range(1, len(split.parts))
    await split.send(0)
    await between
    await split.send(*later)
    await split.wait_arrived(*later)
    await split.env.cycles(HOST_DELAY)
    split.give_back(0)


def path_problems(split, expected, what="the parts"):
    ports = [split.up[index][0] for index in (0, 1)]
    return [] if ports == expected else [f"{what} went up on {ports}"]


async def every_part_in_order(env, split, stale_before, problems=()):
    await split.wait_complete()
    split.report()
    problems = list(problems) + split.problems()
    stale = await stale_count(env) - stale_before
    if stale:
        problems.append(f"STALE_CNT rose by {stale}")
    if env.model.counts.get("peer_wait", 0) < 1:
        problems.append("the model saw no part wait for an earlier one")
    await finish(env, split, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_completion_across_return(dut):
    """Active/standby on UP0. With UP0 down, slot 0 reads 128 bytes of slot
    3's window, and the host turns the read back down on UP1. Slot 3
    answers in two parts. The first goes up on UP1 and the host keeps it.
    UP0 returns, and the second part goes up on UP0 once slot 3 has moved
    back there and comes straight back down. The host turns the first part
    down on UP1 600 cycles later. Slot 0 must receive both parts, in
    address order."""
    env = await bring_up_redirected(dut, "reflected_split_completion_across_return")
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0})
    split.install()
    await kill(env, "UP0")
    await env.wait_for(lambda: env.model.bound_path(f"DS{COMPLETER_SLOT}") == 1
                       and env.model.bound_path(f"DS{REQUESTER_SLOT}") == 1, 4000, "the slots on UP1")
    await env.cycles(1000)
    stale_before = await stale_count(env)

    await split.issue()
    await first_part_last(split, failback(env))
    await every_part_in_order(env, split, stale_before)


async def across_move(dut, name, active_active, affinity, part=PART_BYTES, cut_through=False):
    """The service processor moves slot 3 to the other path between the
    parts of slot 0's read."""
    env = await bring_up_redirected(dut, name, active_active=active_active, affinity=affinity)
    if cut_through:
        await env.set_cut_through(CT_ALL)
    split = SplitPeerRead(env, [part, part], keep={0})
    split.install()
    stale_before = await stale_count(env)
    first_path = env.model.bound_path(f"DS{COMPLETER_SLOT}")

    await split.issue()
    await first_part_last(split, move(env, COMPLETER_SLOT, 1 - first_path))
    problems = path_problems(split, [f"UP{first_path}", f"UP{1 - first_path}"])
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_across_move_standby(dut):
    """Active/standby on UP0 with both links up. Slot 0 reads 128 bytes of
    slot 3's window, and slot 3 sends the first part on UP0, which the host
    keeps. A MOVE takes slot 3 to UP1, where the second part goes up and
    comes straight back down. The host turns the first part down on UP0
    600 cycles later, and slot 0 must receive both parts in address
    order."""
    await across_move(dut, "reflected_split_across_move_standby", False, 0)


@cocotb.test(skip=REFERENCE)
async def reflected_split_across_move_active(dut):
    """Active/active with slot 3 alone on UP1: slot 0's read goes up on UP0,
    slot 3's first part goes up on UP1 and the host keeps it, and a MOVE
    takes slot 3 to UP0 for the second part, which comes back first."""
    await across_move(dut, "reflected_split_across_move_active", True, 1 << COMPLETER_SLOT)


@cocotb.test(skip=REFERENCE)
async def reflected_split_across_move_cut_through(dut):
    """The active/standby MOVE with cut-through on every port and a read of
    512 bytes in two parts of 256, so the waiting part is linked to no
    egress before its lookup lets it go."""
    await across_move(dut, "reflected_split_across_move_cut_through", False, 0, part=256, cut_through=True)


@cocotb.test(skip=REFERENCE)
async def reflected_split_across_failback_active(dut):
    """Active/active with slot 0 on UP1 and slot 3 on UP0. With UP0 down,
    slot 3's first part goes up on UP1 and the host keeps it. UP0 returns,
    the failback takes slot 3 back to UP0, and the second part goes up there
    and comes straight back down. The first part follows on UP1 600 cycles
    later, and slot 0 must receive both in address order."""
    env = await bring_up_redirected(dut, "reflected_split_across_failback_active", active_active=True,
                                    affinity=1 << REQUESTER_SLOT)
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0})
    split.install()
    await fail_over_to_up1(env, COMPLETER_SLOT)
    stale_before = await stale_count(env)

    await split.issue()
    await first_part_last(split, failback(env))
    await every_part_in_order(env, split, stale_before, path_problems(split, ["UP1", "UP0"]))


@cocotb.test(skip=REFERENCE)
async def reflected_split_three_parts(dut):
    """Active/standby on UP0 with both links up. Slot 0 reads 192 bytes of
    slot 3's window. Slot 3 sends the first part on UP0, which the host
    keeps, moves to UP1 and sends the second and third parts there, which
    come straight back down. The second waits for the first and holds the
    third behind it. Slot 0 must receive all three in address order."""
    env = await bring_up_redirected(dut, "reflected_split_three_parts")
    split = SplitPeerRead(env, [PART_BYTES] * 3, keep={0})
    split.install()
    stale_before = await stale_count(env)

    await split.issue()
    await first_part_last(split, move(env, COMPLETER_SLOT, 1))
    await every_part_in_order(env, split, stale_before)


class WriteBehind:
    """A host write to slot 1 sent on one upstream link behind a part, to
    see when that port's ingress moves again."""

    def __init__(self, env, split, port, name="write out"):
        self.env = env
        self.port = port
        address = bar_address(env, WRITE_SLOT) + 0x800
        self.body = make_mem_write(address, env.rng.randbytes(64), 0).raw
        split.arrivals.watch(name, self.body, (f"DS{WRITE_SLOT}",), direction="tx")

    def send(self):
        self.env.partners[self.port].send(self.body)


async def kept_until_tag_reused(env, split, index, stale_before, problems):
    """Part `index` is set aside and the host never returns the earlier
    part. The write behind it passes at once, and the part stays for
    KEEP_CYCLES without reaching the requester or STALE_CNT. The requester
    then gives the read up and sends it again with the same tag, and the
    completer answers the new read in two parts with other data, straight
    back on the link of the part. The requester must receive the new
    parts alone, and STALE_CNT counts the old part once. Returns the new
    read."""
    arrived = split.arrived(index)
    seen = split.arrivals.seen
    await env.wait_for(lambda: "write out" in seen, 2000, "the write behind the part at slot 1")
    waited = seen["write out"] - arrived
    if waited > PROMPT_DROP:
        problems.append(f"the write behind the set-aside part {index + 1} left slot 1's port {waited} cycles "
                        f"after the part arrived, expected at most {PROMPT_DROP}")
    await env.cycles(arrived + KEEP_CYCLES - env.cycle)
    if await stale_count(env) != stale_before:
        problems.append(f"STALE_CNT counted part {index + 1} within {KEEP_CYCLES} cycles, while its read was "
                        f"tracked")
    if split.at_requester:
        problems.append(f"slot {split.requester_slot} received {len(split.at_requester)} parts, expected none")
    split.report()
    split.end_outstanding()
    split.remove()

    again = SplitPeerRead(env, split.sizes, requester_slot=split.requester_slot,
                          completer_slot=split.completer_slot, tag=split.tag)
    again.install()
    await again.issue()
    await again.send(*range(len(again.parts)))
    await again.wait_complete(PROMPT_COMPLETE)
    await env.cycles(PROMPT_DROP)
    again.report()
    problems += again.problems()
    stale = await stale_count(env) - stale_before
    if stale != 1:
        problems.append(f"STALE_CNT rose by {stale} after the tag was reused, expected 1 for the old part")
    return again


async def moved_part_before_write(dut, name):
    """Active/standby on UP0 with both links up. Slot 3 sends the first part
    of slot 0's read on UP0, which the host keeps, and after a MOVE to UP1
    the second part comes back down on UP1, followed by a host write to
    slot 1."""
    env = await bring_up_redirected(dut, name)
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0})
    write = WriteBehind(env, split, "UP1")
    split.install()
    stale_before = await stale_count(env)

    await split.issue()
    await split.send(0)
    await move(env, COMPLETER_SLOT, 1)
    await split.send(1)
    await env.cycles(1)
    write.send()
    await split.wait_arrived(1)
    return env, split, stale_before


@cocotb.test(skip=REFERENCE)
async def reflected_split_earlier_part_lost(dut):
    """Active/standby on UP0 with both links up. Slot 3 sends the first part
    of slot 0's read on UP0 and the host never returns it. After a MOVE to
    UP1 the second part comes back down on UP1, followed by a host write to
    slot 1. The part is set aside for as long as its read is tracked and
    the write passes it. Slot 0's Completion Timeout ends the read, and
    once slot 0 reuses the tag the part is dropped as stale and never
    counts toward the new read."""
    env, split, stale_before = await moved_part_before_write(dut, "reflected_split_earlier_part_lost")
    problems = []
    again = await kept_until_tag_reused(env, split, 1, stale_before, problems)
    await finish(env, again, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_across_failover(dut):
    """Active/active with slot 0 on UP1 and slot 3 on UP0. Slot 3's first
    part goes up on UP0 and the host keeps it. UP0 goes down, slot 3 moves
    to UP1, and the second part goes up there and comes straight back down.
    The host then turns the first part down on UP1, the only live link, so
    it arrives behind the waiting second part, followed by a host write to
    slot 1. The second part is set aside, the first passes it, and slot 0
    receives both in address order within 2,048 cycles."""
    env = await bring_up_redirected(dut, "reflected_split_across_failover", active_active=True,
                                    affinity=1 << REQUESTER_SLOT)
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0})
    write = WriteBehind(env, split, "UP1")
    split.install()
    stale_before = await stale_count(env)

    await split.issue()
    await split.send(0)
    await fail_over_to_up1(env, COMPLETER_SLOT)
    await split.send(1)
    await env.cycles(1)
    split.give_back(0, "UP1")
    write.send()
    await split.wait_arrived(0, 1)
    await split.wait_complete(PROMPT_COMPLETE)
    problems = []
    complete = split.at_requester[-1][0] - split.arrived(1) if split.at_requester else None
    if complete is None or complete >= PROMPT_COMPLETE:
        problems.append(f"the last part reached slot 0 {complete} cycles after the second part arrived")
    seen = split.arrivals.seen
    if "write out" not in seen:
        problems.append("the write behind the parts did not leave")
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_wait_ended_by_failover(dut):
    """Active/standby on UP0 with both links up. Slot 3 sends the first part
    of slot 0's read on UP0 and the host keeps it. After a MOVE to UP1 the
    second part comes back down on UP1 and is set aside, and a host write
    to slot 1 behind it passes it. UP0 then goes down, and the failover walk
    re-issues the read on UP1, which leaves the part set aside. The host
    turns the re-issue down UP1 behind the part, it passes the part at
    once, and slot 3's answer to it alone completes slot 0's read, after
    which the part is stale."""
    env, split, stale_before = await moved_part_before_write(dut, "reflected_split_wait_ended_by_failover")
    await env.cycles(HOST_DELAY)
    problems = []
    seen = split.arrivals.seen
    arrived = split.arrived(1)
    if split.at_requester:
        problems.append("the second part left before its read was answered")
    if "write out" not in seen:
        problems.append(f"the write behind the set-aside part had not left {env.cycle - arrived} cycles later")
    await kill(env, "UP0")
    await env.wait_for(lambda: len(split.at_completer) == 2, 2000 + PROMPT_COMPLETE, "the re-issued read at slot 3")
    reached = env.cycle - arrived
    if reached >= PROMPT_COMPLETE:
        problems.append(f"the re-issue reached slot 3 {reached} cycles after the second part arrived, behind "
                        f"the set-aside part")
    split.answer_again()
    await split.wait_complete(2000)
    split.report()
    problems += split.reissue_problems()
    await env.cycles(200)
    stale = await stale_count(env) - stale_before
    if stale != 1:
        problems.append(f"STALE_CNT rose by {stale}, expected 1")
    await finish(env, split, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_part_after_reissue(dut):
    """Active/standby on UP0 with both links up. The host keeps both parts of
    slot 0's read, the first from UP0 and the second from UP1 after a MOVE.
    UP0 goes down and the walk re-issues the read on UP1. Once the re-issue
    has reached slot 3, the host turns the old second part down on UP1,
    where it is stale, and slot 3's answer to the re-issue, in one part
    behind it, alone completes the read."""
    env = await bring_up_redirected(dut, "reflected_split_part_after_reissue")
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0, 1})
    split.install()
    stale_before = await stale_count(env)

    await split.issue()
    await split.send(0)
    await move(env, COMPLETER_SLOT, 1)
    await split.send(1)
    await kill(env, "UP0")
    await env.wait_for(lambda: len(split.at_completer) == 2, 3000, "the re-issued read at slot 3")
    split.give_back(1)
    await split.wait_arrived(1)
    split.answer_again()
    await split.wait_complete(ANSWER_WAIT + 2000)
    split.report()
    problems = split.reissue_problems()
    stale = await stale_count(env) - stale_before
    if stale != 1:
        problems.append(f"STALE_CNT rose by {stale}, expected 1")
    await finish(env, split, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_reissue_across_failback(dut):
    """Active/standby on UP0 with both links up. Slot 3 answers slot 0's read
    in one part on UP0, which the host never returns. UP0 goes down, the walk
    re-issues the read on UP1, and slot 3 answers the re-issue in two parts:
    the first up on UP1, which the host keeps, and the second up on UP0
    after UP0's return and the failback, which comes straight back down.
    The host turns the first part down on UP1 600 cycles later. The second
    part waits for it, and slot 0 must receive both in address order."""
    env = await bring_up_redirected(dut, "reflected_split_reissue_across_failback")
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], keep={0}, keep_others=True)
    split.install()
    stale_before = await stale_count(env)

    await split.issue()
    split.answer_again()
    await env.wait_for(lambda: split.others, 2000, "the first answer at the host")
    await kill(env, "UP0")
    await env.wait_for(lambda: len(split.at_completer) == 2, 3000, "the re-issued read at slot 3")
    await first_part_last(split, failback(env))
    problems = path_problems(split, ["UP1", "UP0"], "the parts of the re-issue's answer")
    await every_part_in_order(env, split, stale_before, problems)


@cocotb.test(skip=REFERENCE)
async def reflected_split_host_completion_stale(dut):
    """Active/standby on UP0. With UP0 down, slot 0 reads 128 bytes of host
    memory on UP1. UP0 returns, and the host sends the second part of its
    answer on UP0 first, followed by a host write to slot 1, and the first
    part on UP1 600 cycles later. A host completion never waits: the second
    part is dropped as stale at once, the write behind it goes on, the
    first part reaches slot 0 and the read stays outstanding until slot 0's
    Completion Timeout."""
    env = await bring_up_redirected(dut, "reflected_split_host_completion_stale")
    split = SplitPeerRead(env, [PART_BYTES, PART_BYTES], host=True)
    write = WriteBehind(env, split, "UP0")
    split.install()
    await fail_over_to_up1(env, REQUESTER_SLOT)
    stale_before = await stale_count(env)

    await split.issue()
    await failback(env)
    split.give_back(1, "UP0")
    write.send()
    await split.wait_arrived(1)
    arrived = split.arrived(1)
    problems = []
    seen = split.arrivals.seen
    await env.wait_for(lambda: "write out" in seen, PROMPT_DROP + 2000, "the write behind the part at slot 1")
    if seen["write out"] - arrived > PROMPT_DROP:
        problems.append(f"the write behind the second part left {seen['write out'] - arrived} cycles after "
                        f"the part arrived, expected at most {PROMPT_DROP}")
    if await stale_count(env) - stale_before != 1:
        problems.append("STALE_CNT did not count the second part at once")
    await env.cycles(HOST_DELAY)
    split.give_back(0, "UP1")
    await split.wait_complete(2000)
    split.report()
    problems += split.problems(expected=[0])
    split.end_outstanding()
    await finish(env, split, problems)
