import os
import random
import zlib
from pathlib import Path

import cocotb
import yaml

from common.pcie_link import (
    GEN4_RATE_DW, Packet, bytes_to_dwords, dwords_to_bytes, make_completion, make_mem_read,
    make_mem_write)
from common.pcie_mac import LinkFaults, flip_bit
from dll_harness import DllHarness, TestFailure, first_difference

INFINITE = ((0, 0), (0, 0), (0, 0))


class Traffic:
    """TLP bodies that are unique within one test, so a lost, repeated or
    reordered TLP always shows."""

    def __init__(self, seed, base=0):
        self.rng = random.Random(seed)
        self.count = base

    def _next(self):
        self.count += 1
        return self.count

    def payload(self, size):
        return bytes(self.rng.randrange(256) for _ in range(size))

    def write(self, size, header4=None):
        index = self._next()
        return make_mem_write(index << 12 | 0x40, self.payload(size), tag=index & 0xFF,
                              header4=header4)

    def read(self, length_dw=1):
        index = self._next()
        return make_mem_read(index << 12, length_dw, tag=index & 0xFF)

    def completion(self, size):
        index = self._next()
        return make_completion(0x0100 | (index >> 8 & 0xFF), index & 0xFF, self.payload(size),
                               completer=index >> 16)

    def mixed(self, count, max_payload=512):
        bodies = []
        for _ in range(count):
            kind = self.rng.random()
            size = 4 * self.rng.randrange(1, max_payload // 4 + 1)
            if kind < 0.5:
                bodies.append(self.write(size, header4=self.rng.random() < 0.3))
            elif kind < 0.75:
                bodies.append(self.read(self.rng.randrange(1, 129)))
            else:
                bodies.append(self.completion(size if self.rng.random() < 0.8 else 0))
        return bodies


def is_subsequence(items, sequence):
    position = 0
    for item in items:
        while position < len(sequence) and sequence[position] != item:
            position += 1
        if position == len(sequence):
            return False
        position += 1
    return True


async def link_ready(dut, seed=1, **options):
    harness = DllHarness(dut, seed=seed, **options)
    await harness.start()
    await harness.bring_up()
    return harness


async def finish(harness, limit):
    if not await harness.run_until_quiet(limit):
        raise TestFailure(
            f"traffic did not drain in {limit} cycles: egress queue {len(harness.egr_queue)}, "
            f"ingress {len(harness.ing_received)}/{len(harness.mac.delivered_expected)}, "
            f"partner {len(harness.partner.received)}, partner unacked {len(harness.partner.replay_buffer)}, "
            f"commits {harness.commits}/{harness.accepted_count()}")
    harness.check_clean()
    harness.check_delivery()
    harness.check_fc_reports()


# normal operation

@cocotb.test()
async def every_size_both_ways(dut):
    harness = await link_ready(dut, seed=11, ing_ready=0.7, egr_start=0.8)
    traffic = Traffic(11)
    for size in range(4, 513, 4):
        harness.send_egress(traffic.write(size))
        harness.send_partner(traffic.write(size))
    for length in (1, 2, 31, 128):
        harness.send_egress(traffic.read(length))
        harness.send_partner(traffic.read(length))
    for size in (0, 4, 64, 508, 512):
        harness.send_egress(traffic.completion(size))
        harness.send_partner(traffic.completion(size))
    await finish(harness, 20000)
    if harness.events:
        raise TestFailure(f"events on a clean link: {dict(harness.events)}")


@cocotb.test()
async def ingress_backpressure(dut):
    harness = await link_ready(dut, seed=12, ing_ready=0.0)
    traffic = Traffic(12)
    for body in traffic.mixed(120):
        harness.send_partner(body)
        harness.send_egress(traffic.write(64))
    await harness.run(1500)
    if harness.ing_received:
        raise TestFailure("ingress took TLPs while ready was low")
    held = len(harness.mac.delivered_expected)
    harness.ing_ready_rate = 0.3
    await finish(harness, 30000)
    if harness.events:
        raise TestFailure(f"events under backpressure: {dict(harness.events)}")
    dut._log.info("receive FIFO held %d TLPs under backpressure", held)


@cocotb.test()
async def mac_throttled_random(dut):
    harness = await link_ready(dut, seed=13, ing_ready=0.8, egr_start=0.6,
                               mac=dict(rx_gap_rate=0.2))
    traffic = Traffic(13)
    for body in traffic.mixed(200):
        harness.send_partner(body)
    for body in traffic.mixed(200):
        harness.send_egress(body)
    await finish(harness, 40000)


# link errors

async def error_run(dut, seed, count, rate):
    faults = dict(tlp_flip=rate, dllp_flip=rate, dllp_drop=rate, dllp_dup=rate)
    harness = await link_ready(
        dut, seed=seed, ing_ready=0.8,
        mac=dict(rx_faults=LinkFaults(seed * 7, **faults), tx_faults=LinkFaults(seed * 7 + 1, **faults)))
    traffic = Traffic(seed)
    for body in traffic.mixed(count, max_payload=256):
        harness.send_partner(body)
    for body in traffic.mixed(count, max_payload=256):
        harness.send_egress(body)

    def receiver_errors(h):
        if h.cycle % 997 == 0:
            h.rx_err_pending = 1

    harness.watchers.append(receiver_errors)
    await finish(harness, 80000)
    mac = harness.mac
    harness.check_events(bad_tlp=mac.shadow.counters["bad_tlp"], bad_dllp=mac.expected["bad_dllp"],
                         rx_err=mac.expected["rx_err"])
    replays = mac.seen["replay"]
    if harness.events["replay"] < replays:
        raise TestFailure(f"{replays} replays on the wire, {harness.events['replay']} replay events")
    if harness.events["replay_timeout"] > harness.events["replay"]:
        raise TestFailure("more replay timeouts than replays")
    if harness.events["replay_rollover"] != harness.retrain_pulses:
        raise TestFailure(f"{harness.events['replay_rollover']} rollovers, {harness.retrain_pulses} retrain requests")
    if harness.events["dlp"] or harness.events["fc_protocol"] or harness.events["rx_overflow"]:
        raise TestFailure(f"uncorrectable events: {dict(harness.events)}")
    dut._log.info("switch events %s, partner %s, injected rx %s tx %s", dict(harness.events),
                  dict(harness.partner.counters), dict(mac.rx_faults.counters), dict(mac.tx_faults.counters))


@cocotb.test()
async def bit_flips_drops_duplicates(dut):
    await error_run(dut, seed=21, count=250, rate=0.02)


@cocotb.test()
async def heavy_error_rate(dut):
    await error_run(dut, seed=22, count=80, rate=0.08)


@cocotb.test()
async def nullified_tlps(dut):
    harness = await link_ready(dut, seed=23)
    traffic = Traffic(23)
    rng = random.Random(23)
    nullified = 0
    for body in traffic.mixed(150, max_payload=256):
        nullify = rng.random() < 0.3
        nullified += nullify
        harness.send_egress(body, nullify=nullify)
        harness.send_partner(traffic.write(64))

    # nullified copies ahead of some partner TLPs
    def nullified_copy(packet):
        if packet.is_tlp and rng.random() < 0.2:
            copy = packet.copy()
            copy.dwords[-1] ^= 0xFFFFFFFF
            copy.edb = True
            return [copy, packet]
        return [packet]

    harness.mac.rx_faults.hook = nullified_copy
    await finish(harness, 30000)
    harness.check_events(bad_tlp=0, replay=0)
    if harness.mac.seen["nullified"] > nullified:
        raise TestFailure("more nullified TLPs on the wire than the egress nullified")
    if harness.partner.counters["nullified"] != harness.mac.seen["nullified"]:
        raise TestFailure("partner count of nullified TLPs differs from the wire")


@cocotb.test()
async def sequence_wrap_nak_oldest(dut):
    harness = await link_ready(dut, seed=24, partner=dict(credits=INFINITE, ack_latency=16))
    traffic = Traffic(24)
    for _ in range(4110):
        harness.send_egress(traffic.read(1))
        harness.send_partner(traffic.read(1))
    corrupted = {"tx": False, "rx": False}

    def corrupt_tx(packet):
        if packet.is_tlp and not corrupted["tx"] and packet.dwords[0] >> 16 == 4095:
            corrupted["tx"] = True
            return [flip_bit(packet, random.Random(1))]
        return [packet]

    def corrupt_rx(packet):
        if packet.is_tlp and not corrupted["rx"] and packet.dwords[0] >> 16 == 4095:
            corrupted["rx"] = True
            return [flip_bit(packet, random.Random(2))]
        return [packet]

    harness.mac.tx_faults.hook = corrupt_tx
    harness.mac.rx_faults.hook = corrupt_rx
    harness.egr_gating = False
    await finish(harness, 40000)
    if not all(corrupted.values()):
        raise TestFailure("sequence 4095 was never sent")
    if (0x10, 4094) not in harness.mac.switch_acknak:
        raise TestFailure("switch sent no NAK with sequence 4094")
    if not any(seq == 4095 for _, seq, _ in harness.mac.replay_starts):
        raise TestFailure("switch did not replay from sequence 4095")
    harness.check_events(bad_tlp=harness.mac.shadow.counters["bad_tlp"])


@cocotb.test()
async def receiver_error_cut_tlp(dut):
    """A TLP cut short by a receiver error and ended with EDB is discarded and
    NAKed and counts as the Receiver Error alone. Out-of-sequence TLPs behind
    a scheduled NAK are not Bad TLPs, while a later LCRC error still is. A
    receiver error between TLPs cuts none, so a later TLP ended with EDB and
    a good LCRC is a Bad TLP."""
    harness = await link_ready(dut, seed=27, partner=dict(credits=INFINITE, ack_latency=16))
    traffic = Traffic(27)
    for _ in range(60):
        harness.send_partner(traffic.write(64))
    done = {"cut": False, "flip": False, "edb": False}
    account = harness.mac._account_rx

    # the receiver error comes with the last beat of the TLP it cuts
    def account_rx(packet):
        if packet.tag == "cut":
            harness.rx_err_pending = 1
        account(packet)

    def corrupt_rx(packet):
        seq = packet.dwords[0] >> 16 & 0xFFF if packet.is_tlp else None
        if seq == 10 and not done["cut"]:
            done["cut"] = True
            return [Packet("tlp", packet.dwords[:6] + [0x12345678], edb=True, tag="cut")]
        if seq == 40 and done["cut"] and not done["flip"]:
            done["flip"] = True
            return [flip_bit(packet, random.Random(3))]
        if seq == 65 and not done["edb"]:
            done["edb"] = True
            return [Packet("tlp", packet.dwords, edb=True)]
        return [packet]

    harness.mac._account_rx = account_rx
    harness.mac.rx_faults.hook = corrupt_rx
    await finish(harness, 40000)

    # a receiver error while no TLP is on the stream
    if not await harness.run(2000, until=lambda h: not h.mac.packer.busy() and not h.mac.rx_queue):
        raise TestFailure("the receive stream never went idle")
    harness.rx_err_pending = 1
    await harness.run(50)
    for _ in range(20):
        harness.send_partner(traffic.write(64))
    await finish(harness, 40000)
    if not all(done.values()):
        raise TestFailure("the faults were not all placed")
    shadow = harness.mac.shadow.counters
    if shadow["out_of_sequence"] == 0:
        raise TestFailure("no TLP arrived out of sequence behind the NAK")
    harness.check_events(bad_tlp=shadow["bad_tlp"] - 1, rx_err=harness.mac.expected["rx_err"])


@cocotb.test()
async def receiver_error_after_sequence(dut):
    """A TLP cut right behind its sequence dword, so that its last beat holds
    the sequence dword and a wrong LCRC with EDB and rx_err, reaches the
    ingress as an empty bad first beat. It is dropped and NAKed, counts as the
    Receiver Error alone, and its replay is delivered."""
    harness = await link_ready(dut, seed=79, partner=dict(credits=INFINITE, ack_latency=16))
    traffic = Traffic(79)
    for _ in range(12):
        harness.send_partner(traffic.write(16))
    done = {"cut": False}
    account = harness.mac._account_rx

    def account_rx(packet):
        if packet.tag == "cut":
            harness.rx_err_pending = 1
        account(packet)

    def cut(packet):
        if packet.is_tlp and packet.dwords[0] >> 16 & 0xFFF == 5 and not done["cut"]:
            done["cut"] = True
            return [Packet("tlp", packet.dwords[:1] + [0x12345678], edb=True, tag="cut")]
        return [packet]

    harness.mac._account_rx = account_rx
    harness.mac.rx_faults.hook = cut
    await finish(harness, 10000)
    if not done["cut"]:
        raise TestFailure("the TLP with sequence 5 was never sent")
    if not any(kind == 0x10 and seq == 4 for kind, seq in harness.mac.switch_acknak):
        raise TestFailure("switch sent no NAK with sequence 4")
    dropped = 1 + harness.mac.shadow.counters["out_of_sequence"]
    if harness.ing_bad != dropped:
        raise TestFailure(f"{harness.ing_bad} TLPs dropped at the ingress, expected {dropped}")
    harness.check_events(bad_tlp=0, rx_err=harness.mac.expected["rx_err"])


async def drop_acks(dut, seed, timeouts):
    """Drop every ACK and NAK toward the switch until it has timed out
    `timeouts` times, then let them through."""
    harness = await link_ready(dut, seed=seed, partner=dict(credits=INFINITE))
    traffic = Traffic(seed)
    for body in traffic.mixed(12, max_payload=128):
        harness.send_egress(body)
    state = {"dropping": True}

    def hook(packet):
        if state["dropping"] and not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
            return []
        return [packet]

    harness.mac.rx_faults.hook = hook
    ok = await harness.run(40000, until=lambda h: h.events["replay_timeout"] >= timeouts)
    if not ok:
        raise TestFailure(f"only {harness.events['replay_timeout']} replay timeouts in 40000 cycles")
    first = [cycle for cycle, name in harness.event_log if name == "replay_timeout"]
    state["dropping"] = False
    await finish(harness, 20000)
    replays = harness.mac.seen["replay"]
    harness.check_events(replay_timeout=replays, replay=replays, replay_rollover=replays // 4)
    if harness.retrain_pulses != replays // 4:
        raise TestFailure(f"{harness.retrain_pulses} retrain requests after {replays} replays")
    if len(first) > 1:
        dut._log.info("replay timer period %d cycles", first[1] - first[0])
    return harness


@cocotb.test()
async def replay_timeout(dut):
    await drop_acks(dut, seed=25, timeouts=2)


@cocotb.test()
async def replay_num_rollover(dut):
    await drop_acks(dut, seed=26, timeouts=5)


# limits from the specification

# Ack latency limits in symbol times at 8.0 GT/s and above, by max payload
# size encoding (PCI Express Base Specification, Revision 4.0, section 3.6.3.1)
ACK_LATENCY_SYMBOLS = {16: (163, 203, 182), 32: (144, 168, 182)}
SYMBOLS_PER_CYCLE = 5
ACK_PIPE = 10


def ack_wait(width, mps):
    """Cycles the ACK timer leaves for a DLLP to wait behind a TLP of the max
    payload size: its beats with a 4-dword header and a digest, three cycles
    before the DLLP moves a TLP start and one for a start held a beat."""
    return -(-(4 + 1 + (32 << mps)) // width) + 4


@cocotb.test()
async def ack_latency_by_mps(dut):
    harness = await link_ready(dut, seed=71, partner=dict(credits=INFINITE))
    traffic = Traffic(71)
    state = {"end": None, "acks": 0}
    latencies = {}

    def watch(h):
        if len(h.mac.delivered_expected) > state["count"]:
            state["count"] = len(h.mac.delivered_expected)
            state["end"] = h.cycle

    for mps, limit in enumerate(ACK_LATENCY_SYMBOLS[harness.width]):
        harness.mps = mps
        harness._write("cfg_dll_mps", mps)
        await harness.run(8)
        measured = []
        for _ in range(4):
            state["count"] = len(harness.mac.delivered_expected)
            state["end"] = None
            acks = len(harness.mac.switch_acknak)
            harness.watchers.append(watch)
            harness.send_partner(traffic.write(64))
            if not await harness.run(400, until=lambda h: len(h.mac.switch_acknak) > acks):
                raise TestFailure(f"no ACK within 400 cycles at max payload size encoding {mps}")
            harness.watchers.remove(watch)
            if state["end"] is None:
                raise TestFailure("ACK seen before the TLP was sent")
            measured.append(harness.cycle - 1 - state["end"])
            await harness.run(64)
        latency = max(measured)
        latencies[mps] = latency
        if latency * SYMBOLS_PER_CYCLE > limit:
            raise TestFailure(f"ACK after {latency} cycles at encoding {mps}, limit {limit} symbol times")
        # every ACK waits for the timer, the first one after the link came up included
        if limit // SYMBOLS_PER_CYCLE - min(measured) > ACK_PIPE + ack_wait(harness.width, mps):
            raise TestFailure(f"ACK after {min(measured)} cycles at encoding {mps}, far below the {limit} "
                              "symbol limit")
    dut._log.info("ACK latency in cycles by max payload size encoding %s", latencies)
    harness.check_clean()


class AckWatch:
    """Cycles from the last dword of each partner TLP to the first ACK or NAK
    of the switch that answers it: an ACK or NAK whose sequence number covers
    a TLP delivered in sequence, and a NAK for a TLP that was cut short."""

    def __init__(self, harness):
        self.harness = harness
        self.waiting = []
        self.latencies = []
        self.seen = 0
        mac = harness.mac
        account = mac._account_rx

        def account_rx(packet):
            delivered = len(mac.delivered_expected)
            account(packet)
            if packet.tag == "cut":
                harness.rx_err_pending = 1
                self.waiting.append((harness.cycle, None))
            elif packet.is_tlp and len(mac.delivered_expected) > delivered:
                self.waiting.append((harness.cycle, packet.dwords[0] >> 16 & 0xFFF))

        mac._account_rx = account_rx
        harness.watchers.append(self.watch)

    def watch(self, harness):
        sent = harness.mac.switch_acknak
        while self.seen < len(sent):
            kind, seq = sent[self.seen]
            self.seen += 1
            left = []
            for end, covered in self.waiting:
                if (kind == 0x10 if covered is None else (seq - covered) % 4096 < 2048):
                    self.latencies.append(harness.cycle - 1 - end)
                else:
                    left.append((end, covered))
            self.waiting = left

    def worst(self):
        return max(self.latencies, default=0)


def ack_limit_cycles(harness):
    return ACK_LATENCY_SYMBOLS[harness.width][harness.mps] / SYMBOLS_PER_CYCLE


@cocotb.test()
async def ack_after_bursts(dut):
    """Bursts of n one-dword writes g cycles apart, each followed by 300 idle
    cycles, for g = 2 to 6 and n = 1 to 16. The last TLP of every burst is
    acknowledged within the Ack latency limit, also when it is checked in
    the cycle in which an ACK leaves."""
    harness = await link_ready(dut, seed=77, partner=dict(credits=INFINITE), mac=dict(tx_rate=None))
    traffic = Traffic(77)
    watch = AckWatch(harness)
    late = []
    for gap in range(2, 7):
        for count in range(1, 17):
            for _ in range(count):
                harness.send_partner(traffic.write(4))
                await harness.run(gap)
            await harness.run(300)
            if watch.waiting or watch.worst() > ack_limit_cycles(harness):
                late.append(f"g {gap} n {count}: {len(watch.waiting)} unanswered, worst {watch.worst()} cycles")
                watch.waiting = []
            watch.latencies = []
    await finish(harness, 4000)
    if late:
        raise TestFailure(f"ACK later than {ack_limit_cycles(harness)} cycles after bursts: " + "; ".join(late[:6]))


@cocotb.test()
async def nak_after_good_write(dut):
    """A good one-dword write, then d cycles later a write cut short by a
    receiver error, for d = 0 to 47. The NAK leaves within the Ack latency
    limit for every d, also when the cut TLP is checked in the cycle in
    which the ACK of the good one leaves."""
    harness = await link_ready(dut, seed=78, partner=dict(credits=INFINITE), mac=dict(tx_rate=None))
    traffic = Traffic(78)
    watch = AckWatch(harness)
    state = {"cut": None}

    def cut(packet):
        if packet.is_tlp and packet.dwords[1:-1] == state["cut"]:
            state["cut"] = None
            return [Packet("tlp", packet.dwords[:6] + [0x12345678], edb=True, tag="cut")]
        return [packet]

    harness.mac.rx_faults.hook = cut
    late = []
    for delay in range(48):
        harness.send_partner(traffic.write(4))
        await harness.run(delay)
        body = traffic.write(64)
        state["cut"] = bytes_to_dwords(body)
        harness.send_partner(body)
        if not await harness.run_until_quiet(4000):
            raise TestFailure(f"d {delay}: traffic did not drain")
        if state["cut"] is not None:
            raise TestFailure(f"d {delay}: the cut TLP was never sent")
        if watch.waiting or watch.worst() > ack_limit_cycles(harness):
            late.append(f"d {delay}: {len(watch.waiting)} unanswered, worst {watch.worst()} cycles")
            watch.waiting = []
        watch.latencies = []
    await finish(harness, 4000)
    harness.check_events(bad_tlp=0, rx_err=harness.mac.expected["rx_err"])
    if late:
        raise TestFailure(f"ACK or NAK later than {ack_limit_cycles(harness)} cycles: " + "; ".join(late[:6]))


@cocotb.test()
async def ack_latency_behind_full_tlps(dut):
    """The ACK meets the Ack latency limit while the switch sends back-to-back
    TLPs of the Max Payload Size with tx_ready always high. The partner's TLPs
    are spread over every phase of the transmit stream."""
    harness = await link_ready(dut, seed=76, partner=dict(credits=INFINITE), mac=dict(tx_rate=None))
    traffic = Traffic(76)
    state = {"end": None, "size": 0}

    def feed(h):
        while len(h.egr_queue) < 4:
            h.send_egress(traffic.write(state["size"], header4=True))

    def watch(h):
        if len(h.mac.delivered_expected) > state["count"]:
            state["count"] = len(h.mac.delivered_expected)
            state["end"] = h.cycle

    harness.watchers.append(feed)
    latencies = {}
    for mps, limit in enumerate(ACK_LATENCY_SYMBOLS[harness.width]):
        state["size"] = 128 << mps
        harness.mps = mps
        harness._write("cfg_dll_mps", mps)
        await harness.run(64)
        beats = (state["size"] // 4 + 6) // harness.width + 1
        measured = []
        for delay in range(2 * beats + 2):
            state["count"] = len(harness.mac.delivered_expected)
            state["end"] = None
            acks = len(harness.mac.switch_acknak)
            harness.watchers.append(watch)
            harness.send_partner(traffic.write(4))
            if not await harness.run(400, until=lambda h: len(h.mac.switch_acknak) > acks):
                raise TestFailure(f"no ACK within 400 cycles at max payload size encoding {mps}")
            harness.watchers.remove(watch)
            if state["end"] is None:
                raise TestFailure("ACK seen before the TLP was sent")
            measured.append(harness.cycle - 1 - state["end"])
            await harness.run(delay)
        latencies[mps] = max(measured)
    harness.watchers.remove(feed)
    dut._log.info("ACK latency in cycles behind full TLPs by max payload size encoding %s", latencies)
    late = [f"{latencies[mps]} cycles at encoding {mps} (limit {limit} symbol times)"
            for mps, limit in enumerate(ACK_LATENCY_SYMBOLS[harness.width])
            if latencies[mps] * SYMBOLS_PER_CYCLE > limit]
    if late:
        raise TestFailure("ACK late behind full TLPs: " + ", ".join(late))
    await finish(harness, 20000)


@cocotb.test()
async def replay_timer_limit(dut):
    """The replay starts 24,000 to 31,000 symbol times after the last TLP
    sent, whatever the width and payload size (simplified REPLAY_TIMER
    limit, PCI Express Base Specification, Revision 4.0, section 3.6.2.1)."""
    for mps in (0, 2):
        harness = DllHarness(dut, seed=72 + mps, partner=dict(credits=INFINITE), mps=mps)
        await harness.start(clock=mps == 0)
        await harness.bring_up()
        traffic = Traffic(72 + mps)
        sent = {"last": None, "count": 0}

        def watch(h):
            if len(h.mac.switch_tlps) > sent["count"]:
                sent["count"] = len(h.mac.switch_tlps)
                if not h.mac.replay_starts:
                    sent["last"] = h.cycle

        def drop_acknak(packet):
            if not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
                return []
            return [packet]

        harness.mac.rx_faults.hook = drop_acknak
        harness.watchers.append(watch)
        for body in traffic.mixed(6, max_payload=128):
            harness.send_egress(body)
        if not await harness.run(12000, until=lambda h: h.mac.replay_starts):
            raise TestFailure("no replay within 12000 cycles")
        start = harness.mac.replay_starts[0][0]
        symbols = (start - sent["last"]) * SYMBOLS_PER_CYCLE
        dut._log.info("replay after %d symbol times at encoding %d", symbols, mps)
        if not 24000 <= symbols <= 31000:
            raise TestFailure(f"replay {symbols} symbol times after the last TLP, outside 24,000 to 31,000")
        harness.mac.rx_faults.hook = None
        await finish(harness, 20000)
        await harness.reset()


@cocotb.test()
async def replay_timer_restarts_in_replay(dut):
    """After an expiry the replay timer restarts when the first replayed TLP
    has been sent, not when the replay ends (PCI Express Base Specification,
    Revision 4.0, section 3.6.2.1). A slow transmit stream makes the replay
    longer than the margin of the timer limit, so the next expiry shows
    which rule holds."""
    harness = await link_ready(dut, seed=82, partner=dict(credits=INFINITE), mac=dict(tx_rate=0.5))
    traffic = Traffic(82)
    for _ in range(30):
        harness.send_egress(traffic.write(128))
    state = {"dropping": True}

    def drop_acknak(packet):
        if state["dropping"] and not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
            return []
        return [packet]

    harness.mac.rx_faults.hook = drop_acknak
    if not await harness.run(30000, until=lambda h: len(h.mac.replay_starts) >= 2):
        raise TestFailure(f"{len(harness.mac.replay_starts)} replays in 30000 cycles")
    first, second = harness.mac.replay_starts[:2]
    passes = harness.mac.switch_tlps[first[2]:second[2]]
    symbols = (second[0] - first[0]) * SYMBOLS_PER_CYCLE
    dut._log.info("replay of %d TLPs, next replay %d symbol times after its first TLP", len(passes), symbols)
    if len(passes) < 30:
        raise TestFailure(f"first replay sent {len(passes)} TLPs, 30 expected")
    if not 24000 <= symbols <= 31000:
        raise TestFailure(f"next replay {symbols} symbol times after the first replayed TLP, "
                          "outside 24,000 to 31,000")
    state["dropping"] = False
    await finish(harness, 40000)


# receive latency of a long TLP

class LongTlpProbe:
    """Cycle of every receive beat of the one long TLP and the dwords of it
    delivered so far, and the cycle of every ingress beat."""

    def __init__(self, harness, pause_beats=None, pause_cycles=0):
        self.harness = harness
        self.mac = harness.mac
        self.pause_beats = pause_beats
        self.pause_cycles = pause_cycles
        self.pause_left = 0
        self.delivered = []
        self.total = None
        self.ingress = []
        self.rx_beat = self.mac.rx_beat
        self.ingress_beat = harness._ingress_beat
        self.mac.rx_beat = self._rx_beat
        harness._ingress_beat = self._ingress_beat

    def _rx_beat(self):
        mac = self.mac
        if self.pause_left:
            self.pause_left -= 1
            mac.rx_paused = self.pause_left > 0
        beat, error = self.rx_beat()
        packer = mac.packer
        if beat is not None:
            packet = packer.open
            if packet is not None and len(packet.dwords) > 100:
                self.total = len(packet.dwords)
                self.delivered.append((self.harness.cycle, packer.open_pos))
                if len(self.delivered) == self.pause_beats:
                    mac.rx_paused = True
                    self.pause_left = self.pause_cycles
            elif self.delivered and self.delivered[-1][1] < self.total:
                self.delivered.append((self.harness.cycle, self.total))
        return beat, error

    def _ingress_beat(self):
        harness = self.harness
        self.ingress.append((harness.cycle, harness._read("dll_ing_sop"), harness._read("dll_ing_eop")))
        self.ingress_beat()

    def latencies(self, width):
        """Cycles from the receive beat that completes each ingress beat of
        the long TLP to that ingress beat."""
        start = next(index for index, (cycle, sop, eop) in enumerate(self.ingress)
                     if sop and cycle > self.delivered[0][0])
        result = []
        for beat, (cycle, sop, eop) in enumerate(self.ingress[start:]):
            # ingress beat k ends with TLP dword (k+1)W-2, which is wire dword
            # (k+1)W-1 behind the sequence dword
            needed = self.total if eop else (beat + 1) * width
            arrived = next(when for when, count in self.delivered if count >= needed)
            result.append(cycle - arrived)
            if eop:
                break
        return result


async def long_tlp_latency(dut, seed, rate, pause_beats=None, pause_cycles=0, clock=True):
    harness = DllHarness(dut, seed=seed, mac=dict(rx_rate=rate))
    await harness.start(clock=clock)
    await harness.bring_up()
    traffic = Traffic(seed)
    await harness.run(50)
    probe = LongTlpProbe(harness, pause_beats, pause_cycles)
    harness.send_partner(traffic.write(512))
    await finish(harness, 4000)
    latencies = probe.latencies(harness.width)
    dut._log.info("ingress beats %s cycles after the receive beat that completes them", latencies)
    if max(latencies) > RX_LATENCY:
        raise TestFailure(f"ingress beats {latencies} cycles after the receive beat that completes them, "
                          f"limit {RX_LATENCY}")


# rx_* to dll_ing_* with the receive FIFO empty
RX_LATENCY = 6


@cocotb.test()
async def paused_stream_latency(dut):
    """A 512-byte write whose receive stream pauses for 200 cycles after two
    beats: every ingress beat leaves as soon as its dwords have arrived,
    which is the receive beat that holds them."""
    await long_tlp_latency(dut, seed=83, rate="link", pause_beats=2, pause_cycles=200)


@cocotb.test()
async def slow_stream_latency(dut):
    """A 512-byte write at 60% and 20% of the link rate: every ingress beat
    leaves as soon as its dwords have arrived."""
    for index, fraction in enumerate((0.6, 0.2)):
        await long_tlp_latency(dut, seed=84 + index, rate=fraction * GEN4_RATE_DW[len(dut.rx_data) // 32],
                               clock=index == 0)


class PauseProbe:
    """Receive beats of one TLP, found by its body, with a pause after one
    of them, and the ingress beats that follow its first receive beat."""

    def __init__(self, harness, body, pause_beat=None, pause_cycles=0):
        self.harness = harness
        self.mac = harness.mac
        self.words = bytes_to_dwords(body)
        self.pause_beat = pause_beat
        self.pause_cycles = pause_cycles
        self.pause_left = 0
        self.delivered = []
        self.total = len(self.words) + 2
        self.ingress = []
        self.packer = self.mac.packer
        self.next_beat = self.packer.next_beat
        self.rx_beat = self.mac.rx_beat
        self.ingress_beat = harness._ingress_beat
        self.packer.next_beat = self._next_beat
        self.mac.rx_beat = self._rx_beat
        harness._ingress_beat = self._ingress_beat

    def close(self):
        self.packer.next_beat = self.next_beat
        self.mac.rx_beat = self.rx_beat
        self.harness._ingress_beat = self.ingress_beat
        self.mac.rx_paused = False

    def _ours(self, packet):
        return (packet is not None and packet.is_tlp and len(packet.dwords) == self.total
                and list(packet.dwords[1:-1]) == self.words)

    def _rx_beat(self):
        if self.pause_left:
            self.pause_left -= 1
            self.mac.rx_paused = self.pause_left > 0
        return self.rx_beat()

    def _next_beat(self, source, pending):
        open_before = self.packer.open
        beat, placed = self.next_beat(source, pending)
        if beat is None or (self.delivered and self.delivered[-1][1] == self.total):
            return beat, placed
        if any(self._ours(packet) for packet in placed):
            count = self.total
        elif self._ours(self.packer.open):
            count = self.packer.open_pos
        else:
            return beat, placed
        if not self.delivered and self._ours(open_before):
            return beat, placed
        self.delivered.append((self.harness.cycle, count))
        if len(self.delivered) - 1 == self.pause_beat and count < self.total:
            self.mac.rx_paused = True
            self.pause_left = self.pause_cycles
        return beat, placed

    def _ingress_beat(self):
        harness = self.harness
        if self.delivered:
            self.ingress.append((harness.cycle, harness._read("dll_ing_sop"), harness._read("dll_ing_eop"),
                                 harness._read("dll_ing_bad")))
        self.ingress_beat()

    def latencies(self, width):
        """Cycles from the receive beat that completes each ingress beat to
        that ingress beat, by the receive stream rule of the unit interfaces:
        ingress beat k holds TLP dwords up to (k+1)W-2, which are wire
        dwords up to (k+1)W-1 behind the sequence dword, and the last one
        also needs the LCRC."""
        start = next(index for index, beat in enumerate(self.ingress)
                     if beat[1] and beat[0] >= self.delivered[0][0])
        result = []
        for beat, (cycle, sop, eop, bad) in enumerate(self.ingress[start:]):
            needed = self.total if eop else (beat + 1) * width
            arrived = [when for when, count in self.delivered if count >= needed]
            if not arrived:
                raise TestFailure(f"ingress beat {beat} before its dwords arrived: receive {self.delivered}, "
                                  f"ingress {self.ingress}")
            result.append(cycle - arrived[0])
            if eop:
                return result, bad
        raise TestFailure("the TLP did not end on the ingress")


def with_digest(body):
    """The body with TD set and a digest dword behind it (the data link
    layer does not check it)."""
    words = bytes_to_dwords(body)
    words[0] |= 1 << 15
    words.append(zlib.crc32(body) & 0xFFFFFFFF)
    return dwords_to_bytes(words)


async def pause_run(harness, body, pause_beat, pause_cycles, fault=None):
    """Send one TLP, pausing after one of its receive beats, and return the
    ingress latencies and the bad mark of its first delivery."""
    await harness.run(40)
    probe = PauseProbe(harness, body, pause_beat, pause_cycles)
    harness.mac.rx_faults.hook = fault
    harness.send_partner(body)
    await harness.run(pause_cycles + 200, until=lambda h: probe.ingress and any(b[2] for b in probe.ingress))
    harness.mac.rx_faults.hook = None
    probe.close()
    return probe.latencies(harness.width)


@cocotb.test()
async def pause_after_every_beat(dut):
    """Writes of 1, 2, W-1, W, W+1 and 128 dwords, with and without a
    digest, whose receive stream pauses for 60 cycles after each of their
    receive beats in turn: every ingress beat leaves within the receive
    latency of the receive beat that completes it."""
    harness = await link_ready(dut, seed=91)
    width = harness.width
    traffic = Traffic(91)
    late = []
    sent = 0
    for length in (1, 2, width - 1, width, width + 1, 128):
        for digest in (False, True):
            body = traffic.write(4 * length)
            if digest:
                body = with_digest(body)
            beats = -(-(len(body) // 4 + 2) // width)
            for pause_beat in range(beats):
                latencies, bad = await pause_run(harness, body, pause_beat, 60)
                sent += 1
                if bad or max(latencies) > RX_LATENCY:
                    late.append((length, digest, pause_beat, latencies, bad))
    dut._log.info(f"{sent} paused TLPs")
    await finish(harness, 4000)
    if late:
        raise TestFailure(f"(length, digest, pause after beat, ingress latencies, bad) above {RX_LATENCY} "
                          f"cycles or bad: {late}")


@cocotb.test()
async def one_beat_in_48_cycles(dut):
    """A 512-byte write whose receive stream delivers one full beat every 48
    cycles: every ingress beat leaves within the receive latency of the
    receive beat that completes it."""
    await long_tlp_latency(dut, seed=92, rate=len(dut.rx_data) // 32 / 48)


@cocotb.test()
async def bad_tlps_after_pause(dut):
    """A TLP whose LCRC fails and a nullified TLP, each with a pause after
    its second receive beat: both reach the ingress with bad set on a last
    beat that leaves within the receive latency, the first is NAKed and
    replayed and the second is dropped silently."""
    harness = await link_ready(dut, seed=93)
    traffic = Traffic(93)
    results = {}

    def flipped(packet):
        if packet.is_tlp:
            copy = packet.copy()
            copy.dwords[-1] ^= 1 << 7
            return [copy]
        return [packet]

    def nullified(packet):
        if packet.is_tlp:
            copy = packet.copy()
            copy.dwords[-1] ^= 0xFFFFFFFF
            copy.edb = True
            return [copy, packet]
        return [packet]

    for name, fault in (("lcrc", flipped), ("nullified", nullified)):
        results[name] = await pause_run(harness, traffic.write(256), 1, 60, fault)
    await finish(harness, 8000)
    harness.check_events(bad_tlp=1)
    for name, (latencies, bad) in results.items():
        if not bad or max(latencies) > RX_LATENCY:
            raise TestFailure(f"{name}: ingress latencies {latencies}, bad {bad}")


# retraining after a REPLAY_NUM rollover

async def rollover_run(dut, seed, retrain_shown):
    harness = await link_ready(dut, seed=seed, partner=dict(credits=INFINITE), retrain_shown=retrain_shown)
    traffic = Traffic(seed)
    for body in traffic.mixed(12, max_payload=128):
        harness.send_egress(body)
    state = {"dropping": True, "pulse": None, "end": None}

    def hook(packet):
        if state["dropping"] and not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
            return []
        return [packet]

    def watch(h):
        if state["pulse"] is None and h.retrain_pulses:
            state["pulse"] = h.cycle
        if state["pulse"] is not None and state["end"] is None and not h.mac.retrain_left:
            state["end"] = h.cycle

    harness.mac.rx_faults.hook = hook
    harness.watchers.append(watch)
    if not await harness.run(40000, until=lambda h: h.retrain_pulses and h.cycle > (state["end"] or 1 << 30) + 200):
        raise TestFailure(f"no REPLAY_NUM rollover in 40000 cycles ({harness.events['replay_timeout']} timeouts)")
    state["dropping"] = False
    after = [cycle for cycle in harness.tx_starts if cycle > state["pulse"]]
    if not after:
        raise TestFailure("no TLP after the retraining")
    await finish(harness, 20000)
    return harness, state, after[0]


@cocotb.test()
async def replay_waits_for_retrain(dut):
    harness, state, first = await rollover_run(dut, seed=73, retrain_shown=True)
    if first <= state["end"]:
        raise TestFailure(f"replayed TLP presented in cycle {first}, retraining ran from "
                          f"{state['pulse']} to {state['end']}")
    harness.check_events(replay_rollover=1)


@cocotb.test()
async def replay_retrain_not_shown(dut):
    harness, state, first = await rollover_run(dut, seed=74, retrain_shown=False)
    if first - state["pulse"] < 32:
        raise TestFailure(f"replay {first - state['pulse']} cycles after the retrain request without "
                          "a retraining indication, expected at least 32")
    harness.check_events(replay_rollover=1)


# acknowledgements during a replay

@cocotb.test()
async def ack_during_replay(dut):
    """ACKs that reach the switch while it replays purge entries; the replay
    goes on through them, so each replay pass sends a run of consecutive
    sequence numbers up to the newest TLP, each once."""
    harness = await link_ready(dut, seed=75, partner=dict(credits=INFINITE, ack_latency=8))
    traffic = Traffic(75)
    for body in traffic.mixed(50, max_payload=512):
        harness.send_egress(body)
    state = {"dropping": True}

    def hook(packet):
        if state["dropping"] and not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
            return []
        return [packet]

    harness.mac.rx_faults.hook = hook
    if not await harness.run(20000, until=lambda h: h.events["replay_timeout"]):
        raise TestFailure("no replay timeout")
    state["dropping"] = False
    await finish(harness, 20000)
    # the partner is quiet before the replay has sent its last entries
    await harness.run(3000)
    harness.check_clean()
    mac = harness.mac
    if not mac.replay_starts:
        raise TestFailure("no replay on the wire")
    cycle, first_seq, index = mac.replay_starts[0]
    later = [start[2] for start in mac.replay_starts[1:]]
    end = later[0] if later else len(mac.switch_tlps)
    run = [seq for seq, _ in mac.switch_tlps[index:end]]
    newest = mac.switch_tlps[index - 1][0]
    if run != [(first_seq + offset) % 4096 for offset in range(len(run))]:
        raise TestFailure(f"replay pass is not consecutive: {run[:12]}")
    if run[-1] != newest:
        raise TestFailure(f"replay pass ended at {run[-1]}, newest TLP is {newest}")
    during = [seq for when, kind, seq in mac.acknak_delivered if when > cycle and kind == 0x00]
    if not during:
        raise TestFailure("no ACK reached the switch during the replay")
    dut._log.info("replay pass of %d TLPs, %d ACKs delivered after its start", len(run), len(during))


# replay start table

def start_table(dut):
    tables = [ram for path, ram in replay_rams(dut) if "u_table" in path]
    if not tables:
        raise TestFailure("no replay start table RAM")
    return tables[0]


async def table_fault_run(dut, seed, bits):
    harness = await link_ready(dut, seed=seed, partner=dict(credits=INFINITE))
    table = start_table(dut)
    traffic = Traffic(seed)
    bodies = traffic.mixed(8, max_payload=128)
    for body in bodies:
        harness.send_egress(body)
    state = {"dropping": True}

    def hook(packet):
        if state["dropping"] and not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
            return []
        return [packet]

    harness.mac.rx_faults.hook = hook
    if not await harness.run(4000, until=lambda h: h.commits == len(bodies)):
        raise TestFailure("TLPs not committed")
    await harness.run(8)
    table.sim_inj_addr.value = 3
    table.sim_inj_mask.value = sum(1 << bit for bit in bits)
    table.sim_inj_arm.value = 1
    if not await harness.run(12000, until=lambda h: h.mac.replay_starts and h.cycle > h.mac.replay_starts[0][0] + 400):
        raise TestFailure("no replay")
    return harness, state


@cocotb.test()
async def replay_table_single_error(dut):
    harness, state = await table_fault_run(dut, seed=76, bits=(9,))
    state["dropping"] = False
    await finish(harness, 20000)
    if harness.events["sbe"] < 1 or harness.events["cor_internal"] < 1:
        raise TestFailure(f"corrected table entry not reported: {dict(harness.events)}")
    if harness.events["dbe"] or harness.events["unc_internal"]:
        raise TestFailure(f"uncorrectable event for a single-bit table error: {dict(harness.events)}")


@cocotb.test()
async def replay_table_double_error(dut):
    """An uncorrectable start table entry stops the transmitter and asks for
    the link to be taken down, whatever the error masks, and the link going
    down clears the port."""
    harness, state = await table_fault_run(dut, seed=77, bits=(2, 9))
    if harness.events["dbe"] < 1 or harness.events["unc_internal"] < 1:
        raise TestFailure(f"uncorrectable table entry not reported: {dict(harness.events)}")
    replayed = [seq for seq, _ in harness.mac.switch_tlps[harness.mac.replay_starts[0][2]:]]
    if any(seq >= 3 for seq in replayed):
        raise TestFailure(f"replay went past the bad entry: {replayed}")
    if not int(dut.dll_link_down_req.value):
        raise TestFailure("no link-down request after an uncorrectable table entry")
    state["dropping"] = False
    starts = len(harness.tx_starts)
    await harness.run(2000)
    if len(harness.tx_starts) != starts:
        raise TestFailure("TLPs sent after an uncorrectable table entry")
    harness.check_clean()

    # the link going down clears the port and ends the request
    harness.kill_link()
    await harness.run(30)
    if int(dut.dll_link_down_req.value):
        raise TestFailure("link-down request still high with the link down")
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.partner.received.clear()
    harness.mac.delivered_expected.clear()
    harness.ing_received.clear()
    harness.mac.rx_faults.hook = None
    await harness.bring_up()
    for body in Traffic(177).mixed(10, max_payload=256):
        harness.send_egress(body)
    await finish(harness, 20000)


# replay buffer ram faults

def find_rams(handle, path="dut", depth=0):
    found = []
    for child in handle:
        name = child._name
        kind = type(child).__name__
        if kind not in ("HierarchyObject", "HierarchyArrayObject"):
            continue
        child_path = f"{path}.{name}"
        if hasattr(child, "sim_inj_arm"):
            found.append((child_path, child))
        if depth < 6:
            found.extend(find_rams(child, child_path, depth + 1))
    return found


def replay_rams(dut):
    rams = find_rams(dut)
    named = [(path, ram) for path, ram in rams
             if any(word in path.lower() for word in ("rply", "replay", "retry"))]
    if not named:
        raise TestFailure(f"no replay buffer RAM among {[path for path, _ in rams]}")
    return named


def write_port(ram):
    enables = [getattr(ram, name) for name in ("ram_wr_en", "ram_we") if hasattr(ram, name)]
    address = ram.ram_wr_addr if hasattr(ram, "ram_wr_addr") else ram.ram_addr
    enable = ram.ram_en if hasattr(ram, "ram_en") else None
    return enables, address, enable


async def replay_ram_fault(dut, seed, bits):
    harness = await link_ready(dut, seed=seed, partner=dict(credits=INFINITE, ack_latency=24))
    rams = [(path, ram, write_port(ram)) for path, ram in replay_rams(dut)]
    dut._log.info("replay buffer RAMs %s", [path for path, _, _ in rams])
    traffic = Traffic(seed)
    before = traffic.mixed(6, max_payload=64)
    target = traffic.write(512)
    after = traffic.mixed(6, max_payload=64)
    for body in before:
        harness.send_egress(body)
    await harness.run(400)
    writes = []
    state = {"armed": False, "tx_corrupted": False, "entering": False}

    # record the rows written while the target enters, then flip the middle one
    def watch_writes(h):
        if state["armed"]:
            return
        current = h.egr_current
        if current is not None and current["body"] == target:
            state["entering"] = True
        if not state["entering"]:
            return
        for path, ram, (enables, address, enable) in rams:
            if any(int(handle.value) for handle in enables) and (enable is None or int(enable.value)):
                writes.append((ram, int(address.value)))
        if current is None and len(writes) >= 2:
            ram, row = writes[len(writes) // 2]
            ram.sim_inj_addr.value = row
            ram.sim_inj_mask.value = sum(1 << bit for bit in bits)
            ram.sim_inj_arm.value = 1
            state["armed"] = True

    def corrupt_target(packet):
        if packet.is_tlp and not state["tx_corrupted"] and len(packet.dwords) > 100:
            state["tx_corrupted"] = True
            return [flip_bit(packet, random.Random(seed))]
        return [packet]

    harness.watchers.append(watch_writes)
    harness.mac.tx_faults.hook = corrupt_target
    harness.send_egress(target)
    for body in after:
        harness.send_egress(body)
    if not await harness.run_until_quiet(20000):
        raise TestFailure("traffic did not drain after the RAM fault")
    harness.check_clean()
    if not state["armed"]:
        raise TestFailure(f"saw {len(writes)} replay buffer writes while the target TLP entered")
    sent = before + [target] + after
    received = harness.partner.received
    return harness, sent, received


@cocotb.test()
async def replay_ram_single_error(dut):
    harness, sent, received = await replay_ram_fault(dut, seed=27, bits=(5,))
    if received != sent:
        raise TestFailure(f"single-bit error changed delivery at {first_difference(received, sent)}")
    if harness.events["sbe"] < 1:
        raise TestFailure("no corrected-error event for a single-bit replay buffer error")
    if harness.events["dbe"] or harness.events["unc_internal"]:
        raise TestFailure(f"uncorrectable event for a single-bit error: {dict(harness.events)}")


@cocotb.test()
async def replay_ram_double_error(dut):
    harness, sent, received = await replay_ram_fault(dut, seed=28, bits=(5, 6))
    if len(received) != len(sent):
        raise TestFailure(f"partner got {len(received)} TLPs for {len(sent)} sent")
    for index, (got, want) in enumerate(zip(received, sent)):
        if got == want:
            continue
        poisoned = got[2] & 0x40 and got[:2] == want[:2] and got[3:12] == want[3:12] \
            and (got[2] & ~0x40) == (want[2] & ~0x40)
        if not poisoned:
            raise TestFailure(f"TLP {index} changed without EP set")
    if not any(got != want for got, want in zip(received, sent)):
        raise TestFailure("double-bit error was not forwarded as a poisoned TLP")
    if harness.events["dbe"] < 1 or harness.events["unc_internal"] < 1:
        raise TestFailure(f"double-bit error not reported: {dict(harness.events)}")


@cocotb.test()
async def replay_ram_header_double_error(dut):
    """A double-bit error in a replay buffer word that holds header dwords is
    not replayed poisoned: the TLP goes out nullified, the transmitter stops
    and the port asks for its link to be taken down until the DL-down."""
    harness = await link_ready(dut, seed=29, partner=dict(credits=INFINITE, ack_latency=24))
    rams = {path: ram for path, ram in replay_rams(dut)}
    traffic = Traffic(29)
    before = traffic.mixed(6, max_payload=64)
    target = traffic.write(512)
    after = traffic.mixed(6, max_payload=64)
    for body in before:
        harness.send_egress(body)
    await harness.run(400)
    state = {"start": None, "armed": False, "tx_corrupted": False}
    width = 32 if os.environ.get("DLL_IS_UP") == "1" else 16

    def watch(h):
        rply = dut.u_rply
        current = h.egr_current
        if state["start"] is None and current is not None and current["body"] == target:
            if int(rply.rp_wr_ptr_q.value) != int(rply.rp_tlp_start_q.value):
                state["start"] = int(rply.rp_tlp_start_q.value)
        if state["start"] is not None and not state["armed"] and current is None:
            word = state["start"] >> 1
            bank, row = word % width, word // width
            name = [path for path in rams if f"[{bank}]" in path or f"__BRA__{bank}__KET__" in path]
            if len(name) != 1:
                raise TestFailure(f"no single replay RAM for bank {bank} among {sorted(rams)}")
            ram = rams[name[0]]
            ram.sim_inj_addr.value = row
            ram.sim_inj_mask.value = (1 << 5) | (1 << 6)
            ram.sim_inj_arm.value = 1
            state["armed"] = True

    def corrupt_target(packet):
        if packet.is_tlp and not state["tx_corrupted"] and len(packet.dwords) > 100:
            state["tx_corrupted"] = True
            return [flip_bit(packet, random.Random(29))]
        return [packet]

    harness.watchers.append(watch)
    harness.mac.tx_faults.hook = corrupt_target
    harness.send_egress(target)
    for body in after:
        harness.send_egress(body)
    if not await harness.run(20000, until=lambda h: int(dut.dll_link_down_req.value)):
        raise TestFailure("no link-down request after a header double-bit error")
    await harness.run(200)
    if target in harness.partner.received:
        raise TestFailure("the TLP with the damaged header reached the partner")
    if any(body in harness.partner.received for body in after):
        raise TestFailure("TLPs went out after the transmitter should have stopped")
    if harness.events["dbe"] < 1 or harness.events["unc_internal"] < 1:
        raise TestFailure(f"double-bit error not reported: {dict(harness.events)}")
    harness.kill_link()
    await harness.run(60)
    if int(dut.dll_link_down_req.value):
        raise TestFailure("link-down request still high after the DL-down")


# link down and reset

@cocotb.test()
async def link_down_after_whole_tlp(dut):
    """The link falls just after the last beat of a TLP has arrived, while the
    TLP is still in the receive FIFO: it must reach the ingress good."""
    harness = await link_ready(dut, seed=37)
    traffic = Traffic(37)
    for _ in range(6):
        harness.send_partner(traffic.write(512))
    state = {"seen": 0}

    def kill(h):
        count = len(h.mac.delivered_expected)
        if "cycle" not in state and count >= 2 and count > state["seen"]:
            state["cycle"] = h.cycle
            state["expected"] = list(h.mac.delivered_expected)
            h.kill_link()
        state["seen"] = count

    harness.watchers.append(kill)
    await harness.run(6000, until=lambda h: "cycle" in state)
    if "cycle" not in state:
        raise TestFailure("the partner never completed two TLPs")
    harness.watchers.remove(kill)
    await harness.run(60)
    if not harness.dl_down:
        raise TestFailure("switch still up 60 cycles after link down")
    received = set(harness.ing_received)
    lost = [index for index, body in enumerate(state["expected"]) if body not in received]
    if lost:
        raise TestFailure(f"TLPs {lost} of {len(state['expected'])} had fully arrived before link down "
                          f"and never reached the ingress good")


@cocotb.test()
async def link_down_mid_tlp(dut):
    harness = await link_ready(dut, seed=31, partner=dict(ack_latency=64))
    traffic = Traffic(31)
    for _ in range(40):
        harness.send_partner(traffic.write(512))
        harness.send_egress(traffic.write(512))
    state = {}

    def kill(h):
        egress_open = h.egr_current is not None and h.egr_current["taken"] >= 1
        if "cycle" not in state and h.cycle > 100 and h.mac.rx_in_tlp() and (egress_open or h.cycle > 1500):
            state["cycle"] = h.cycle
            state["expected"] = len(h.mac.delivered_expected)
            state["received"] = len(h.partner.received)
            h.kill_link()

    # a TLP taken before the switch has left DL_Active may be lost
    def down(h):
        if "cycle" in state and "down" not in state and h.dl_down:
            state["down"] = h.cycle

    harness.watchers.append(kill)
    harness.watchers.append(down)
    await harness.run(6000, until=lambda h: "cycle" in state)
    if "cycle" not in state:
        raise TestFailure("never found both streams inside a TLP")
    harness.watchers.remove(kill)
    await harness.run(40)
    if not harness.dl_down or harness.dl_active:
        raise TestFailure("switch still up 40 cycles after link down")
    empty_when_up = []

    def replay_empty_at_exit(h):
        if not h.dl_down and not empty_when_up:
            empty_when_up.append(h._read("dll_rply_empty") if hasattr(h.dut, "dll_rply_empty") else 1)

    harness.watchers.append(replay_empty_at_exit)
    await harness.bring_up()
    for _ in range(20):
        harness.send_partner(traffic.write(128))
        harness.send_egress(traffic.write(128))
    if not await harness.run_until_quiet_relaxed(30000):
        raise TestFailure("traffic did not resume after link down")
    harness.check_clean()
    expected = harness.mac.delivered_expected
    if not is_subsequence(harness.ing_received, expected) or len(set(harness.ing_received)) != len(harness.ing_received):
        raise TestFailure("ingress order broken or duplicated across link down")
    missing = [body for body in expected if body not in set(harness.ing_received)]
    if any(expected.index(body) >= state["expected"] for body in missing):
        raise TestFailure("a TLP received after link up was lost")
    sent = [body for body, nullify in harness.egr_accepted if not nullify]
    received = harness.partner.received
    if not is_subsequence(received, sent) or len(set(received)) != len(received):
        raise TestFailure("partner order broken or duplicated across link down")
    lost = [sent.index(body) for body in sent if body not in set(received)]
    late = [index for index in lost if harness.egr_started_cycle[index] > state["down"]]
    if late:
        raise TestFailure(f"TLPs {late} accepted after link up were lost, link killed in cycle {state['cycle']}, "
                          f"switch down in cycle {state['down']}, first beats taken in cycles "
                          f"{[harness.egr_started_cycle[index] for index in late]}")
    if empty_when_up and not empty_when_up[0]:
        raise TestFailure("link left DL_Inactive with the replay buffer not empty")
    dut._log.info("lost at link down: %d toward the switch, %d toward the partner", len(missing), len(lost))


@cocotb.test()
async def reset_mid_traffic(dut):
    harness = await link_ready(dut, seed=32, ing_ready=0.9)
    traffic = Traffic(32)
    for body in traffic.mixed(60, max_payload=256):
        harness.send_partner(body)
        harness.send_egress(traffic.write(256))
    await harness.run(700)
    await harness.reset()

    # the models restart with the core, the partner with the link
    harness.egr_current = None
    harness.egr_queue.clear()
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.ing_open = None
    harness.ing_received.clear()
    harness.mac.delivered_expected.clear()
    harness.partner.received.clear()
    harness.partner.upper.clear()
    harness.fc_reported.clear()
    harness.mac.fc_delivered.clear()

    # a beat and link up in the first cycle after reset
    probe = traffic.read(1)
    harness.egr_current = {"body": probe, "nullify": False, "beats": [bytes_to_dwords(probe)], "taken": 0}
    harness.set_link(True)
    ok = await harness.run(3000, until=lambda h: h.dl_active and h.partner.active)
    if not ok:
        raise TestFailure("link did not come up after reset")
    if harness.egr_current is not None and not harness.egr_current["taken"]:
        harness.egr_current = None
        harness.egr_beat = None
    for body in traffic.mixed(40, max_payload=256):
        harness.send_partner(body)
        harness.send_egress(traffic.write(128))
    await finish(harness, 30000)


# line rate

@cocotb.test()
async def minimum_tlp_burst(dut):
    harness = await link_ready(dut, seed=41, credits=((32, 64), (32, 0), (32, 64)))
    traffic = Traffic(41)
    for index in range(600):
        kind = index % 3
        if kind == 0:
            harness.send_partner(traffic.read(1))
        elif kind == 1:
            harness.send_partner(traffic.write(4))
        else:
            harness.send_partner(traffic.completion(0))
    start = harness.cycle
    await finish(harness, 20000)
    cycles = max(1, harness.cycle - start)
    dut._log.info("600 minimum TLPs in %d cycles", cycles)


@cocotb.test()
async def dllp_burst(dut):
    harness = await link_ready(dut, seed=42)
    traffic = Traffic(42)
    from cocotbext.pcie.core.dllp import Dllp, DllpType
    from common.pcie_link import make_dllp_packet
    nop = Dllp()
    nop.type = DllpType.NOP
    bursts = {"left": 20}

    def burst(packet):
        if not packet.is_tlp and bursts["left"]:
            bursts["left"] -= 1
            return [packet] + [packet.copy() for _ in range(6)] + [make_dllp_packet(nop) for _ in range(24)]
        return [packet]

    harness.mac.rx_faults.hook = burst
    harness.mac.packer.rate = None
    for _ in range(150):
        harness.send_egress(traffic.write(32))
        harness.send_partner(traffic.write(32))
    await finish(harness, 20000)
    harness.check_events(bad_dllp=0, bad_tlp=0)


@cocotb.test()
async def replay_buffer_at_line_rate(dut):
    rate = GEN4_RATE_DW[len(dut.rx_data) // 32]
    harness = await link_ready(dut, seed=43, partner=dict(credits=INFINITE, ack_latency=396))
    traffic = Traffic(43)
    warm, cycles = 800, 2400
    for _ in range(warm + cycles + 200):
        harness.send_egress(traffic.write(64, header4=True))
    await harness.run(warm)
    start_dw = harness.mac.seen["tlp_dw"]
    start_beats = harness.tx_beats
    start_ready = harness.tx_ready_cycles
    await harness.run(cycles)
    if not harness.egr_queue:
        raise TestFailure("egress ran out of TLPs inside the window")
    used = (harness.mac.seen["tlp_dw"] - start_dw) / (cycles * rate)
    busy = (harness.tx_beats - start_beats) / max(1, harness.tx_ready_cycles - start_ready)
    dut._log.info("with 1 us ACK latency: link use %.3f, beats in %.3f of ready cycles", used, busy)
    harness.egr_queue.clear()
    await finish(harness, 20000)
    if harness.events["replay_timeout"]:
        raise TestFailure("replay timer expired with ACKs arriving within 1 us")
    if busy < 0.97 or used < 0.97:
        raise TestFailure(f"64-byte writes with 1 us ACK latency: link use {used:.3f}, busy {busy:.3f}")


@cocotb.test()
async def transmit_one_tlp_per_beat(dut):
    harness = await link_ready(dut, seed=44, partner=dict(credits=INFINITE, ack_latency=16),
                               mac=dict(tx_rate=None))
    traffic = Traffic(44)
    for _ in range(1200):
        harness.send_egress(traffic.read(1))
    await harness.run(100)
    start = len(harness.egr_accepted)
    await harness.run(800)
    rate = (len(harness.egr_accepted) - start) / 800
    dut._log.info("transmit rate of minimum TLPs: %.3f per cycle", rate)
    await finish(harness, 10000)
    if rate < 0.95:
        raise TestFailure(f"transmit took {rate:.3f} minimum TLPs per cycle")


# failover read port

@cocotb.test(skip=os.environ.get("DLL_IS_UP", "0") != "1")
async def failover_read_back(dut):
    harness = DllHarness(dut, seed=51, partner=dict(ack_latency=300))
    harness.fo_hold = 1
    harness.fo_ready_rate = 0.6
    await harness.start()
    await harness.bring_up()
    traffic = Traffic(51)
    for body in traffic.mixed(60, max_payload=512):
        harness.send_egress(body)
    await harness.run(5000, until=lambda h: len(h.egr_accepted) >= 40)
    harness.egr_queue.clear()
    await harness.run(5000, until=lambda h: h.egr_current is None)
    await harness.run(20)
    floor = [seq for cycle, kind, seq in harness.mac.acknak_delivered if cycle < harness.mac.cycle - 64]
    harness.kill_link()
    await harness.run(30)
    received_before = list(harness.partner.received)
    sent = [body for body, nullify in harness.egr_accepted if not nullify]
    if not harness.dl_down:
        raise TestFailure("dl_down low after link down")
    if not harness.fo_unacked or harness.rply_empty:
        raise TestFailure("replay buffer not kept over link down with fo_dll_hold high")

    # link back while held: the port must stay in DL_Inactive
    harness.set_link(True)
    await harness.run(100)
    if not harness.dl_down:
        raise TestFailure("link left DL_Inactive while fo_dll_hold held unacknowledged TLPs")
    harness.set_link(False)
    await harness.run(4)

    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done):
        raise TestFailure("dll_fo_rd_done never pulsed")
    read = harness.fo_read
    if not read:
        raise TestFailure("failover read returned nothing")
    first = sent.index(read[0]) if read[0] in sent else -1
    if first < 0 or sent[first:first + len(read)] != read:
        raise TestFailure("failover read is not a run of the sent TLPs in order")
    if first + len(read) != harness.commits:
        raise TestFailure(f"failover read ends at {first + len(read)}, {harness.commits} TLPs committed")
    if first > len(received_before):
        raise TestFailure("TLPs between the partner's last delivery and the failover read are missing")
    if received_before != sent[:len(received_before)]:
        raise TestFailure("partner delivery before link down out of order")
    acked_floor = (floor[-1] + 1) if floor else 0
    if first < acked_floor:
        raise TestFailure(f"failover read starts at {first}, but TLPs up to {acked_floor - 1} were acknowledged")

    # purge, release and carry on
    harness.fo_purge = 1
    await harness.run(4)
    harness.fo_hold = 0
    await harness.run(8)
    if not harness.rply_empty or harness.fo_unacked:
        raise TestFailure("replay buffer not empty after purge")
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.partner.received.clear()
    harness.mac.delivered_expected.clear()
    harness.ing_received.clear()
    await harness.bring_up()
    for body in traffic.mixed(20, max_payload=256):
        harness.send_egress(body)
        harness.send_partner(traffic.write(64))
    await finish(harness, 20000)


@cocotb.test(skip=os.environ.get("DLL_IS_UP", "0") != "1")
async def failover_resume_keeps_held(dut):
    """A held port comes back with the TLPs it still holds. Entries freed one
    by one leave the held range, the new link starts at sequence 0 without
    sending the held TLPs, and a read on the live port returns the rest in
    order. Each stays held until the failover engine frees it."""
    harness = DllHarness(dut, seed=53, partner=dict(ack_latency=300))
    harness.fo_hold = 1
    harness.fo_ready_rate = 0.6
    await harness.start()
    await harness.bring_up()
    traffic = Traffic(53)
    for body in traffic.mixed(60, max_payload=512):
        harness.send_egress(body)
    await harness.run(5000, until=lambda h: len(h.egr_accepted) >= 40)
    harness.egr_queue.clear()
    await harness.run(5000, until=lambda h: h.egr_current is None)
    await harness.run(20)
    harness.kill_link()
    await harness.run(30)
    sent = [body for body, nullify in harness.egr_accepted if not nullify]
    committed = harness.commits

    # read once while down to learn the held range
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done):
        raise TestFailure("dll_fo_rd_done never pulsed")
    held = list(harness.fo_read)
    if len(held) < 4 or sent[committed - len(held):committed] != held:
        raise TestFailure(f"held range of {len(held)} TLPs is not the newest committed TLPs")

    # free three, one per cycle
    for _ in range(3):
        harness.fo_free = 1
        await harness.run(1)
    await harness.run(10)
    if not harness.fo_unacked:
        raise TestFailure("held TLPs gone after three frees")

    # the link comes back and the port resumes
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.partner.received.clear()
    harness.mac.delivered_expected.clear()
    harness.ing_received.clear()
    harness.set_link(True)
    await harness.run(50)
    if not harness.dl_down:
        raise TestFailure("held port left DL_Inactive before it was resumed")
    harness.fo_resume = 1
    await harness.bring_up()
    await harness.run(400)
    if harness.partner.received:
        raise TestFailure("the resumed link sent held TLPs on its own")
    if not harness.fo_unacked or harness.rply_empty:
        raise TestFailure("held TLPs not reported on the resumed link")

    # read the rest on the live port while new TLPs go out
    harness.fo_read = []
    done = harness.fo_done
    harness.fo_start = 1
    for body in traffic.mixed(10, max_payload=256):
        harness.send_egress(body)
    if not await harness.run(4000, until=lambda h: h.fo_done > done):
        raise TestFailure("read of the held TLPs on the live port never ended")
    if harness.fo_read != held[3:]:
        raise TestFailure(f"live read returned {len(harness.fo_read)} TLPs, {len(held) - 3} expected")
    await harness.run(20)
    if not harness.fo_unacked:
        raise TestFailure("held TLPs freed by their read on the live port")
    for _ in range(len(held) - 3):
        harness.fo_free = 1
        await harness.run(1)
    await harness.run(20)
    if harness.fo_unacked:
        raise TestFailure("held TLPs still reported after every one was freed")
    for body in harness.fo_read:
        harness.send_egress(body)
    await finish(harness, 20000)
    if harness.partner.received[-len(held[3:]):] != held[3:]:
        raise TestFailure("copies of the held TLPs not delivered last")


@cocotb.test(skip=os.environ.get("DLL_IS_UP", "0") != "1")
async def nak_during_held_read(dut):
    """A NAK that arrives while a port that came back reads its held range
    replays at the next TLP boundary of the read, which then resumes where
    it stopped, so the TLPs sent behind the NAKed one are not held back for
    the whole read."""
    harness = DllHarness(dut, seed=57, partner=dict(ack_latency=300))
    harness.fo_hold = 1
    await harness.start()
    await harness.bring_up()
    traffic = Traffic(57)
    for body in traffic.mixed(60, max_payload=512):
        harness.send_egress(body)
    await harness.run(5000, until=lambda h: len(h.egr_accepted) >= 40)
    harness.egr_queue.clear()
    await harness.run(5000, until=lambda h: h.egr_current is None)
    await harness.run(20)
    harness.kill_link()
    await harness.run(30)

    # read once while down to learn the held range
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done):
        raise TestFailure("dll_fo_rd_done never pulsed")
    held = list(harness.fo_read)
    if len(held) < 4:
        raise TestFailure(f"only {len(held)} TLPs held")

    # the link comes back with the held TLPs
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.partner.received.clear()
    harness.mac.delivered_expected.clear()
    harness.ing_received.clear()
    harness.set_link(True)
    await harness.run(50)
    harness.fo_resume = 1
    await harness.bring_up()
    await harness.run(100)

    # a slow read while new TLPs trickle out, and one of them is corrupted
    harness.fo_read = []
    harness.fo_done = 0
    harness.fo_ready_rate = 0.05
    harness.egr_start = 0.1
    harness.fo_start = 1
    for body in traffic.mixed(40, max_payload=128):
        harness.send_egress(body)
    state = {"flipped": None, "read_at_replay": None}

    def corrupt_tx(packet):
        if packet.is_tlp and state["flipped"] is None and harness.fo_read:
            state["flipped"] = harness.mac.cycle
            return [flip_bit(packet, random.Random(57))]
        return [packet]

    def watch(h):
        if state["read_at_replay"] is None and h.mac.replay_starts:
            state["read_at_replay"] = len(h.fo_read)

    harness.mac.tx_faults.hook = corrupt_tx
    harness.watchers.append(watch)
    if not await harness.run(30000, until=lambda h: h.fo_done):
        raise TestFailure("read of the held TLPs on the live port never ended")
    if state["flipped"] is None or not harness.mac.replay_starts:
        raise TestFailure("no TLP was corrupted during the read, or no replay followed")
    nak = next(cycle for cycle, kind, _ in harness.mac.acknak_delivered
               if kind == 0x10 and cycle >= state["flipped"])
    dut._log.info("NAK in cycle %d, replay in cycle %d with %d of %d held TLPs read", nak,
                  harness.mac.replay_starts[0][0], state["read_at_replay"], len(held))
    if state["read_at_replay"] is None or state["read_at_replay"] >= len(held):
        raise TestFailure("the replay waited for the read of the held range to end")
    await harness.run(20)
    for _ in range(len(held)):
        harness.fo_free = 1
        await harness.run(1)
    await harness.run(20)
    if harness.fo_done != 1 or harness.fo_unacked:
        raise TestFailure(f"{harness.fo_done} read ends, held TLPs reported after the frees: {harness.fo_unacked}")
    if harness.fo_read != held:
        raise TestFailure("the held TLPs were not read once each in order across the replay")
    harness.egr_start = 1.0
    await finish(harness, 20000)


@cocotb.test(skip=os.environ.get("DLL_IS_UP", "0") != "1")
async def failover_split_held(dut):
    """A port that came back with held TLPs sends copies of the older half,
    each held TLP freed as its copy commits, and dies again once the host
    has acknowledged some of the copies. The next read returns only the
    copies not acknowledged, and a read started again before they are all
    freed returns those left. Once they are freed the port is no longer
    split, and a read returns the held TLPs not yet copied."""
    harness = DllHarness(dut, seed=61, partner=dict(ack_latency=300))
    harness.fo_hold = 1
    await harness.start()
    await harness.bring_up()
    traffic = Traffic(61)
    for body in traffic.mixed(40, max_payload=256):
        harness.send_egress(body)
    await harness.run(5000, until=lambda h: len(h.egr_accepted) >= 30)
    harness.egr_queue.clear()
    await harness.run(5000, until=lambda h: h.egr_current is None)
    await harness.run(20)
    harness.kill_link()
    await harness.run(30)

    # read once while down to learn the held range
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done):
        raise TestFailure("dll_fo_rd_done never pulsed")
    held = list(harness.fo_read)
    if len(held) < 8:
        raise TestFailure(f"only {len(held)} TLPs held")

    # back with the held TLPs, a host that acknowledges quickly
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.partner.received.clear()
    harness.mac.delivered_expected.clear()
    harness.ing_received.clear()
    harness.set_link(True)
    await harness.run(50)
    harness.fo_resume = 1
    await harness.bring_up()
    await harness.run(100)
    harness.partner.ack_latency = 100

    # own read, then copies of the older half trickle out
    harness.fo_read = []
    done = harness.fo_done
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done > done):
        raise TestFailure("read of the held TLPs on the live port never ended")
    if harness.fo_read != held:
        raise TestFailure("the live read did not return the held TLPs in order")
    copies = held[:len(held) // 2]
    harness.egr_start = 0.05
    for body in copies:
        harness.send_egress(body)
    freed = {"count": 0}

    def free_on_commit(h):
        if h.commits > freed["count"]:
            h.fo_free = 1
            freed["count"] += 1

    harness.watchers.append(free_on_commit)

    def acked(h):
        return (h._read("dll_fo_seq_acked") + 1) % 4096

    # the count of the link, taken until the link is down
    last_acked = {"count": 0}

    def watch_acked(h):
        if not h.dl_down:
            last_acked["count"] = acked(h)

    harness.watchers.append(watch_acked)
    if not await harness.run(20000, until=lambda h: acked(h) >= 2 and freed["count"] - acked(h) >= 3):
        raise TestFailure("no copy was acknowledged with three copies behind it")
    if acked(harness) >= len(copies):
        raise TestFailure("every copy was acknowledged before the link died, so the case was not reached")
    harness.kill_link()
    harness.egr_queue.clear()
    await harness.run(40)
    harness.watchers.remove(free_on_commit)
    harness.watchers.remove(watch_acked)
    count = last_acked["count"]
    committed = freed["count"]
    if not harness._read("dll_fo_split"):
        raise TestFailure("the port does not report its last link's TLPs kept apart")
    dut._log.info("%d held, %d copies committed, %d acknowledged", len(held), committed, count)

    # the next read stops after the unacknowledged copies
    harness.fo_read = []
    done = harness.fo_done
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done > done):
        raise TestFailure("read of the split port never ended")
    expected = copies[count:committed]
    if len(expected) < 2:
        raise TestFailure(f"only {len(expected)} copies kept apart, so the case was not reached")
    if harness.fo_read != expected:
        raise TestFailure(f"split read returned {len(harness.fo_read)} TLPs, {len(expected)} expected: "
                          f"{first_difference(harness.fo_read, expected)}")

    # one copy freed, then a read again: the copies left, still apart
    harness.fo_free = 1
    await harness.run(10)
    if not harness._read("dll_fo_split"):
        raise TestFailure("the port stopped reporting a split range with copies left")
    harness.fo_read = []
    done = harness.fo_done
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done > done):
        raise TestFailure("second read of the split port never ended")
    if harness.fo_read != expected[1:]:
        raise TestFailure(f"second split read returned {len(harness.fo_read)} TLPs, {len(expected) - 1} "
                          f"expected: {first_difference(harness.fo_read, expected[1:])}")

    # frees take the copies first, after which the port holds one range
    for _ in range(len(expected) - 1):
        harness.fo_free = 1
        await harness.run(1)
    await harness.run(10)
    if harness._read("dll_fo_split"):
        raise TestFailure("the port still reports a split range after its copies were freed")
    harness.fo_read = []
    done = harness.fo_done
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done > done):
        raise TestFailure("read after the frees never ended")
    if harness.fo_read != held[committed:]:
        raise TestFailure("the held TLPs not copied are not what is left")
    harness.fo_purge = 1
    await harness.run(10)
    if harness.fo_unacked:
        raise TestFailure("held TLPs left after the purge")


@cocotb.test(skip=os.environ.get("DLL_IS_UP", "0") != "1")
async def failover_read_table_double_error(dut):
    """A read of the held range that meets an uncorrectable start table entry
    ends before that TLP with dll_fo_rd_done and drops the rest of the held
    range, and the port still comes back and sends."""
    harness = DllHarness(dut, seed=79, partner=dict(credits=INFINITE))
    harness.fo_hold = 1
    await harness.start()
    await harness.bring_up()
    table = start_table(dut)
    bodies = Traffic(79).mixed(8, max_payload=128)
    for body in bodies:
        harness.send_egress(body)

    def hook(packet):
        if not packet.is_tlp and packet.dwords[0] >> 24 in (0x00, 0x10):
            return []
        return [packet]

    harness.mac.rx_faults.hook = hook
    if not await harness.run(4000, until=lambda h: h.commits == len(bodies)):
        raise TestFailure("TLPs not committed")
    await harness.run(8)
    harness.kill_link()
    await harness.run(30)
    table.sim_inj_addr.value = 3
    table.sim_inj_mask.value = (1 << 2) | (1 << 9)
    table.sim_inj_arm.value = 1
    await harness.run(2)
    harness.fo_start = 1
    if not await harness.run(4000, until=lambda h: h.fo_done):
        raise TestFailure("read of the held range did not end at the bad entry")
    if harness.fo_read != bodies[:3]:
        raise TestFailure(f"read returned {len(harness.fo_read)} TLPs, the 3 before the bad entry expected")
    await harness.run(10)
    if harness.fo_unacked or not harness.rply_empty:
        raise TestFailure("held range not dropped after the bad entry")
    if harness.events["dbe"] < 1 or harness.events["unc_internal"] < 1:
        raise TestFailure(f"uncorrectable table entry not reported: {dict(harness.events)}")

    # the port resumes and its transmitter works
    harness.egr_accepted.clear()
    harness.commits = 0
    harness.partner.received.clear()
    harness.mac.delivered_expected.clear()
    harness.ing_received.clear()
    harness.mac.rx_faults.hook = None
    harness.fo_resume = 1
    await harness.bring_up()
    for body in Traffic(179).mixed(10, max_payload=256):
        harness.send_egress(body)
    await finish(harness, 20000)


# model-checker counterexamples

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"


@cocotb.test()
async def acknak_cases(dut):
    from acknak_case import run_case
    paths = sorted(CASES.glob("acknak_*.yaml"))
    for index, path in enumerate(paths):
        case = yaml.safe_load(path.read_text())
        dut._log.info("case %s", path.name)
        harness = DllHarness(dut, seed=61 + index, partner=dict(credits=INFINITE))
        await harness.start(clock=index == 0)
        await harness.bring_up()
        await run_case(harness, case, Traffic(61 + index))


@cocotb.test()
async def link_loss_asks_no_link_down(dut):
    """A link that falls on its own clears the port without asking for the
    link to be taken down: dll_link_down_req stays low in every cycle."""
    harness = await link_ready(dut, seed=41)
    raised = []

    def watch(h):
        if int(dut.dll_link_down_req.value):
            raised.append(h.cycle)

    harness.watchers.append(watch)
    harness.kill_link()
    await harness.run(60)
    harness.watchers.remove(watch)
    if raised:
        raise TestFailure(f"link-down request in cycles {raised[:5]} after the link fell")

