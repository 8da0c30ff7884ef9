from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

from common.pcie_link import SEQ_MOD, parse_dllp_packet
from model.config import DEVCTL
from model.tlp import make_mem_write
from top.env import figure
from top.scenario import REFERENCE, bar_address, bring_up
from top.traffic import HostRegions

ACK, NAK = 0x00, 0x10
SYMBOLS_PER_CYCLE = 5
# Ack latency limits in symbol times by Max_Payload_Size encoding
ACK_LIMIT = {"x8": (163, 203, 182), "x16": (144, 168, 182)}
BURST_GAPS = range(2, 7)
BURST_LENGTHS = range(1, 17)
BURST_REST = 300
CUT_DELAYS = range(48)
CUT_SETTLE = 300
SLOT = 1


def port_width(port):
    return "x16" if port.startswith("UP") else "x8"


def port_function(port):
    return 0 if port.startswith("UP") else 1 + int(port[2:])


class AckWatch:
    """The TLPs a port receives and the ACKs and NAKs the switch sends on
    it, each with its cycle, and the latency of every acknowledgement."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.received = []
        self.acknaks = []
        env.sink.targets.append(self)
        mac = env.macs[port]
        account = mac._account_tx

        def account_tx(packet):
            account(packet)
            if not packet.is_tlp:
                dllp = parse_dllp_packet(packet)
                if dllp is not None and int(dllp.type) in (ACK, NAK):
                    self.acknaks.append((mac.now, int(dllp.type), dllp.seq))

        mac._account_tx = account_tx

    def tlp(self, cycle, port, direction, data, seq=None, status="good"):
        if port == self.port and direction == "rx" and status in ("good", "bad"):
            self.received.append((cycle, seq, status))

    def mark(self):
        return len(self.received)

    def answer(self, cycle, seq, status):
        """Cycle and kind of the first DLLP after a TLP that answers it: an
        ACK or NAK naming it or a later TLP for a good one, a NAK for a bad
        one."""
        for sent, kind, number in self.acknaks:
            if sent <= cycle:
                continue
            if status == "bad":
                if kind == NAK:
                    return sent, kind
            elif (number - seq) % SEQ_MOD < SEQ_MOD // 2:
                return sent, kind
        return None, None

    def late(self, limit, since=0, label=""):
        """Every TLP since `since` whose ACK or NAK left later than `limit`
        symbol times after its last dword, or never left."""
        problems = []
        self.spread = Counter()
        worst = 0
        for cycle, seq, status in self.received[since:]:
            sent, kind = self.answer(cycle, seq, status)
            wanted = "NAK" if status == "bad" else "ACK"
            if sent is None:
                problems.append(f"{label}{status} TLP seq {seq} at cycle {cycle}: no {wanted}")
                continue
            latency = sent - cycle - 1
            self.spread[latency] += 1
            worst = max(worst, latency)
            if latency * SYMBOLS_PER_CYCLE > limit:
                problems.append(f"{label}{status} TLP seq {seq} at cycle {cycle}: {wanted} at cycle {sent}, "
                                f"{latency} cycles, limit {limit} symbol times")
        return problems, worst


async def check_payload_size(env, port, encoding):
    control = await env.apb_read(port_function(port), DEVCTL)
    assert control >> 5 & 7 == encoding, \
        f"{port}: Device Control {control:#x}, Max_Payload_Size encoding {encoding} expected"


def short_writes(env, port, regions):
    """One-dword posted writes that the switch receives on `port`: the host
    writes into slot 0 on an upstream port, a slot writes into host memory."""
    state = {"count": 0}
    if port.startswith("UP"):
        base, requester = bar_address(env, 0) + 0x4000, 0
    else:
        slot = int(port[2:])
        base, requester = regions.take(f"short_{port}", 16 * 1024), int(env.endpoints[slot][0].pcie_id)

    def make():
        state["count"] += 1
        offset = 4 * (state["count"] % 4096)
        return make_mem_write(base + offset, state["count"].to_bytes(4, "little"), requester).raw

    return make


async def ack_after_write_bursts(dut, port):
    """Bursts of n one-dword writes g cycles apart, each followed by a rest,
    for every g and n in turn, with tx_ready always high at MPS 128."""
    name = f"ack_latency_after_write_bursts_{port.lower()}"
    env = await bring_up(dut, name, modules=[0, 1, 2, 3], max_payload=0, tx_rate=None)
    await check_payload_size(env, port, 0)
    regions = HostRegions(env)
    make = short_writes(env, port, regions)
    await env.drain(limit=20000)
    watch = AckWatch(env, port)
    partner = env.partners[port]
    for gap in BURST_GAPS:
        for length in BURST_LENGTHS:
            for index in range(length):
                partner.send(make())
                if index + 1 < length:
                    await env.cycles(gap)
            await env.cycles(BURST_REST)
    await env.drain(limit=20000)
    limit = ACK_LIMIT[port_width(port)][0]
    problems, worst = watch.late(limit)
    figure(f"{name}_cycles", " ".join(f"{latency}:{count}" for latency, count in sorted(watch.spread.items())))
    regions.report()
    env.check()
    assert not problems, f"{name}: {len(problems)} late acknowledgements\n  " + "\n  ".join(problems[:12])


class CutShort:
    """Cuts one TLP short on the receive stream toward the switch: EDB on
    its last dword, an LCRC that is neither right nor inverted, and rx_err
    in the cycle of its last beat."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.mac = mac = env.macs[port]
        self.target = None
        self.cut = set()
        self.placed = False
        mac.rx_faults.hook = self.rx
        account = mac._account_rx
        beat = mac.rx_beat

        def account_rx(packet):
            if id(packet) in self.cut:
                self.cut.discard(id(packet))
                self.placed = True
            account(packet)

        def rx_beat():
            self.placed = False
            value, error = beat()
            if self.placed and not error:
                error = 1
                mac.expected["rx_err"] += 1
                env.sink.rx_err(mac.now, port)
            return value, error

        mac._account_rx = account_rx
        mac.rx_beat = rx_beat

    def arm(self, seq):
        self.target = seq

    def rx(self, packet):
        if packet.is_tlp and self.target is not None and packet.dwords[0] >> 16 & 0xFFF == self.target:
            self.target = None
            packet = packet.copy()
            packet.edb = True
            packet.dwords[-1] ^= 1
            self.cut.add(id(packet))
        return [packet]


async def nak_after_cut_short_tlp(dut, port):
    """A good one-dword write, then d cycles later one cut short, then
    nothing, for every d in turn."""
    name = f"nak_after_cut_short_tlp_{port.lower()}"
    env = await bring_up(dut, name, modules=[0, 1, 2, 3], max_payload=0, tx_rate=None)
    await check_payload_size(env, port, 0)
    regions = HostRegions(env)
    make = short_writes(env, port, regions)
    await env.drain(limit=20000)
    watch = AckWatch(env, port)
    cutter = CutShort(env, port)
    partner = env.partners[port]
    limit = ACK_LIMIT[port_width(port)][0]
    problems = []
    worst = 0
    for delay in CUT_DELAYS:
        since = watch.mark()
        partner.send(make())
        await env.cycles(delay)
        cutter.arm((partner.next_transmit_seq + len(partner.upper)) % SEQ_MOD)
        partner.send(make())
        await env.cycles(CUT_SETTLE)
        step, step_worst = watch.late(limit, since, f"d={delay} ")
        bad = [entry for entry in watch.received[since:] if entry[2] == "bad"]
        if not bad:
            step.append(f"d={delay}: the cut TLP did not reach the switch")
        problems += step
        worst = max(worst, step_worst)
        # a lost NAK leaves the partner to replay on its timer
        await env.drain(limit=20000, settle=50)
    figure(f"{name}_worst_cycles", worst)
    regions.report()
    env.check()
    assert not problems, f"{name}: {len(problems)} late or missing acknowledgements\n  " + "\n  ".join(problems[:12])


@cocotb.test(skip=REFERENCE)
async def ack_latency_after_write_bursts_up0(dut):
    await ack_after_write_bursts(dut, "UP0")


@cocotb.test(skip=REFERENCE)
async def ack_latency_after_write_bursts_ds1(dut):
    await ack_after_write_bursts(dut, f"DS{SLOT}")


@cocotb.test(skip=REFERENCE)
async def nak_after_cut_short_tlp_up0(dut):
    await nak_after_cut_short_tlp(dut, "UP0")


@cocotb.test(skip=REFERENCE)
async def nak_after_cut_short_tlp_ds1(dut):
    await nak_after_cut_short_tlp(dut, f"DS{SLOT}")


class Flood:
    """Keeps a partner's queue filled with posted writes of one size, so
    the switch forwards them back to back."""

    def __init__(self, env, port, base, size, requester, span=32 * 1024):
        self.env = env
        self.partner = env.partners[port]
        self.base = base
        self.size = size
        self.requester = requester
        self.span = span
        self.index = 0
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        clock = RisingEdge(self.env.dut.clk)
        while self.running:
            while len(self.partner.upper) < 4:
                offset = self.size * self.index % self.span
                payload = bytes((self.index + byte) & 0xFF for byte in range(self.size))
                self.partner.send(make_mem_write(self.base + offset, payload, self.requester).raw)
                self.index += 1
            await clock

    def stop(self):
        self.running = False


async def probe_under_flood(env, port, floods, make, limit, cycles=3000, settle=400):
    """Short writes from the partner of `port` at irregular intervals while
    `floods` keep the switch's transmit side of `port` busy."""
    watch = AckWatch(env, port)
    await env.cycles(settle)
    ready, busy = await env.measure_busy(port, 200)
    since = watch.mark()
    end = env.cycle + cycles
    while env.cycle < end:
        env.partners[port].send(make())
        await env.cycles(env.rng.randrange(37, 113))
    for flood in floods:
        flood.stop()
    await env.cycles(200)
    problems, worst = watch.late(limit, since, f"{port} ")
    probes = len(watch.received) - since
    return problems, worst, busy / max(ready, 1), probes


async def ack_under_full_size_transmit(dut, encoding):
    size = 128 << encoding
    name = f"ack_latency_under_full_size_transmit_mps{size}"
    env = await bring_up(dut, name, modules=[0, 1, 2, 3], max_payload=encoding, tx_rate=None)
    for port in ("UP0", f"DS{SLOT}"):
        await check_payload_size(env, port, encoding)
    regions = HostRegions(env)
    await env.drain(limit=20000)
    problems = []

    # x8: the host fills slot 1, which sends short writes upstream
    port = f"DS{SLOT}"
    floods = [Flood(env, "UP0", bar_address(env, SLOT), size, 0)]
    found, worst, load, probes = await probe_under_flood(env, port, floods, short_writes(env, port, regions),
                                                         ACK_LIMIT["x8"][encoding])
    figure(f"{name}_x8", f"worst_cycles={worst} load={load:.2f} probes={probes}")
    problems += found
    if load < 0.9:
        problems.append(f"{port} carried TLPs in {load:.0%} of its cycles, the test needs it busy")
    await env.drain(limit=20000)

    # x16: four slots fill the host, which sends short writes to slot 0
    floods = [Flood(env, f"DS{slot}", regions.take(f"flood_{slot}", 32 * 1024), size,
                    int(env.endpoints[slot][0].pcie_id)) for slot in range(4)]
    found, worst, load, probes = await probe_under_flood(env, "UP0", floods, short_writes(env, "UP0", regions),
                                                         ACK_LIMIT["x16"][encoding])
    figure(f"{name}_x16", f"worst_cycles={worst} load={load:.2f} probes={probes}")
    problems += found
    if load < 0.9:
        problems.append(f"UP0 carried TLPs in {load:.0%} of its cycles, the test needs it busy")
    await env.drain(limit=40000)
    regions.report()
    env.check()
    counts = ", ".join(f"{port} {sum(text.startswith(port) for text in problems)}" for port in ("DS1", "UP0"))
    assert not problems, f"{name}: {len(problems)} problems ({counts})\n  " + "\n  ".join(problems[:12])


@cocotb.test(skip=REFERENCE)
async def ack_latency_under_full_size_transmit_mps256(dut):
    await ack_under_full_size_transmit(dut, 1)


@cocotb.test(skip=REFERENCE)
async def ack_latency_under_full_size_transmit_mps512(dut):
    await ack_under_full_size_transmit(dut, 2)
