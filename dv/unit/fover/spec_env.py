import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model.builder import HOST, HOST_MEMORY, Builder, slot_id, slot_window
from model.switch import SwitchModel
from model.tlp import (CLS_CPL, CLS_NP, CLS_P, CPL_CA, TYPE_FETCHADD, Tlp, make_atomic, make_completion,
                       make_mem_read, make_mem_write)

SLOTS = 8
SOURCES = SLOTS + 3
MGMT = SLOTS + 2
BEAT_DW = 32
WALK_DEPTH = 6
TRAINING_CYCLES = 24
FAILOVER_BOUND = 512
MAC_CYCLES = 4
MODEL_OFFSET = 100
ENTRIES = 1024


def dwords(raw):
    return [int.from_bytes(raw[4 * i:4 * i + 4], "big") for i in range(len(raw) // 4)]


def pack(words):
    value = 0
    for index, word in enumerate(words):
        value |= word << (32 * index)
    return value


def unpack(value, count):
    return b"".join(((value >> (32 * i)) & 0xFFFFFFFF).to_bytes(4, "big") for i in range(count))


def beats(raw):
    words = dwords(raw)
    return [words[i:i + BEAT_DW] for i in range(0, len(words), BEAT_DW)]


def data_credits(tlp):
    return (tlp.length_dw + 3) // 4 if tlp.has_data else 0


def stream_class(tlp):
    if tlp.is_completion:
        return CLS_CPL
    return tlp.cls


def poisoned(tlp):
    raw = bytearray(tlp.raw)
    raw[2] |= 0x40
    return Tlp(bytes(raw))


def reissue_header(request, remaining):
    """Read of the bytes from the first missing one to the end of the request."""
    if remaining == request.request_byte_count():
        return request.raw[:4 * request.header_dw]
    first_byte = request.address + request.request_lower_address() % 4 + request.request_byte_count() - remaining
    last_byte = request.address + request.request_lower_address() % 4 + request.request_byte_count() - 1
    length = (last_byte >> 2) - (first_byte >> 2) + 1
    first_be = (0xF << (first_byte & 3)) & 0xF
    if length == 1:
        first_be &= 0xF >> (3 - (last_byte & 3))
        last_be = 0
    else:
        last_be = request.last_be
    words = list(request.dw[:request.header_dw])
    words[0] = words[0] & ~0x3FF | length & 0x3FF
    words[1] = words[1] & ~0xFF | last_be << 4 | first_be
    address = first_byte & ~3
    if request.header4:
        words[2] = address >> 32
        words[3] = address & 0xFFFFFFFC
    else:
        words[2] = address & 0xFFFFFFFC
    return b"".join(word.to_bytes(4, "big") for word in words)


class Item:
    """A TLP of one source, numbered in the order the source made it."""

    __slots__ = ("number", "source", "tlp", "cls", "token")

    def __init__(self, number, source, tlp):
        self.number = number
        self.source = source
        self.tlp = tlp
        self.cls = tlp.cls
        self.token = None


class Link:
    """Data link layer of one upstream port with its host side."""

    def __init__(self, env, path):
        self.env = env
        self.path = path
        self.mac_up = True
        self.active = False
        self.state = "training"
        self.train_left = TRAINING_CYCLES
        self.epoch = 0
        self.next_seq = 0
        self.acked = 4095
        self.unacked = []
        self.held = deque()
        self.last_link = deque()
        self.last_rest = deque()
        self.free_range = "held"
        self.reading = None
        self.read_pending = False
        self.done_pulse = False
        self.rx_drained = False
        self.ing_idle = True
        self.down_cycle = None
        self.drain_at = None
        self.ing_idle_at = None
        self.ing_stuck = False
        self.discard_idle_after = None
        self.ack_enabled = True
        self.ack_latency = (20, 60)
        self.ack_due = []
        self.read_gaps = 0.0
        self.bad_reads = set()
        self.lost_reads = set()
        self.read_log = []

    @property
    def split(self):
        return bool(self.last_link or self.last_rest)

    def kept(self):
        """Every held TLP in the order it is owed: the last link's range, then the held range."""
        return list(self.last_link) + list(self.last_rest) + list(self.held)

    def unacked_flag(self):
        if self.kept():
            return 1
        return int(not self.active and bool(self.unacked))

    def empty_flag(self):
        return int(not self.kept() and not self.unacked)

    def transmit(self, item, copy=False):
        seq = self.next_seq
        self.next_seq = (self.next_seq + 1) % 4096
        self.unacked.append((seq, item, copy))
        low, high = self.ack_latency
        self.ack_due.append((self.env.cycle + self.env.rng.randint(low, high), seq))
        self.env.trace_tx(self.path, item.tlp, seq)
        return seq

    def go_down(self, hold):
        env = self.env
        self.active = False
        self.state = "held" if hold else "free"
        self.epoch += 1
        self.down_cycle = env.cycle
        env.trace_link(self.path, False)
        if hold:
            sent = deque(item for _, item, _ in self.unacked)
            env.owe(self.path, sent)
            if self.split:
                # frees of copies that committed before the DL-down still
                # take the old last link's range, behind the unacknowledged copies
                self.last_rest = deque(list(self.last_link) + list(self.last_rest))
                if self.free_range == "last":
                    self.free_range = "rest"
                self.last_link = sent
            elif self.held and sent:
                self.last_link = sent
            elif not self.held:
                self.held = sent
        else:
            self.held.clear()
            self.last_link.clear()
            self.last_rest.clear()
        self.unacked = []
        self.ack_due = []
        self.rx_drained = False
        self.drain_at = env.cycle + 5
        self.ing_idle = False
        self.ing_idle_at = None if self.ing_stuck else env.cycle + 17

    def release(self, keep):
        if not keep:
            self.held.clear()
            self.last_link.clear()
            self.last_rest.clear()
            self.free_range = "held"
        self.state = "training"
        self.train_left = TRAINING_CYCLES

    def free(self):
        ranges = {"held": self.held, "last": self.last_link, "rest": self.last_rest}
        order = ranges[self.free_range]
        if not order:
            self.env.error(f"UP{self.path}: fo_dll_free with nothing left in the range read ({self.free_range}), "
                           f"{len(self.kept())} TLPs held")
            return None
        item = order.popleft()
        if not self.held and self.split:
            self.held = deque(list(self.last_link) + list(self.last_rest))
            self.last_link = deque()
            self.last_rest = deque()
        if not self.split:
            self.free_range = "held"
        return item

    def start_read(self):
        # a split port's read stops after its last link's range
        if self.split:
            self.last_link = deque(list(self.last_link) + list(self.last_rest))
            self.last_rest = deque()
            self.free_range = "last"
        else:
            self.free_range = "held"
        self.read_pending = False
        order = list(self.last_link) if self.split else list(self.held)
        queue = []
        for item in order:
            if item.number in self.lost_reads:
                queue.append((item, "lost"))
            elif item.number in self.bad_reads:
                queue.append((item, "bad"))
                queue.append((item, "poisoned"))
            else:
                queue.append((item, "good"))
        self.reading = {"queue": deque(queue), "beat": 0}
        if not queue:
            self.reading = None
            self.done_pulse = True

    def read_beat(self):
        """The beat presented now, or None."""
        if self.reading is None or not self.reading["queue"]:
            return None
        item, kind = self.reading["queue"][0]
        tlp = poisoned(item.tlp) if kind == "poisoned" else item.tlp
        parts = beats(tlp.raw)
        index = self.reading["beat"]
        words = parts[index]
        last = index == len(parts) - 1
        return {"sop": index == 0, "eop": last, "data": pack(words), "cnt": len(words),
                "bad": int(last and kind in ("bad", "lost")), "lost": int(last and kind == "lost")}

    def read_taken(self):
        item, kind = self.reading["queue"][0]
        tlp = poisoned(item.tlp) if kind == "poisoned" else item.tlp
        self.reading["beat"] += 1
        if self.reading["beat"] == len(beats(tlp.raw)):
            self.reading["queue"].popleft()
            self.reading["beat"] = 0
            self.read_log.append((item, kind))
            if kind == "lost":
                self.env.trace({"ev": "held_lost", "tlp": item.tlp.raw.hex()})
                self.env.owed_lost(item)
            if not self.reading["queue"]:
                self.reading = None
                self.done_pulse = True

    def step(self):
        env = self.env
        if self.active:
            while self.ack_enabled and self.ack_due and self.ack_due[0][0] <= env.cycle:
                _, seq = self.ack_due.pop(0)
                if any(logged == seq for logged, _, _ in self.unacked):
                    while self.unacked and self.unacked[0][0] != seq:
                        self.unacked.pop(0)
                    self.unacked.pop(0)
                    self.acked = seq
                    env.trace({"ev": "ack", "port": f"UP{self.path}", "seq": seq, "kind": "ack"})
            if not self.mac_up:
                self.go_down(env.out["fo_dll_hold"] >> self.path & 1)
        elif self.state == "training":
            if not self.mac_up:
                self.state = "held" if self.kept() else "free"
            else:
                self.train_left -= 1
                if self.train_left <= 0:
                    self.active = True
                    self.state = "active"
                    self.epoch += 1
                    self.next_seq = 0
                    self.acked = 4095
                    self.unacked = []
                    self.rx_drained = False
                    self.ing_idle = True
                    self.discard_idle_after = None
                    env.trace_link(self.path, True)
        elif self.state == "free" and self.mac_up and not self.kept():
            self.release(keep=False)
        if not self.active and self.drain_at is not None and env.cycle >= self.drain_at and not self.ing_stuck:
            self.rx_drained = True
        if not self.active and self.ing_idle_at is not None and env.cycle >= self.ing_idle_at:
            self.ing_idle = True
        if not self.active and not self.ing_idle and env.out["fo_ing_discard"] >> self.path & 1:
            if self.discard_idle_after is None:
                self.discard_idle_after = env.cycle + env.discard_cycles
            if env.discard_cycles >= 0 and env.cycle >= self.discard_idle_after:
                self.ing_idle = True
                self.rx_drained = True


class Egress:
    """Upstream egress: regular issue from the bound sources and the failover stream."""

    def __init__(self, env, path):
        self.env = env
        self.path = path
        self.inflight = []
        self.rollback_at = None
        self.fo_taking = None
        self.fo_first_pending = False
        self.commit_pulse = False
        self.issue_rate = 0.5
        self.fo_stall = 0.0
        self.ready_gaps = 0.0
        self.posted_credit = True
        self.np_credits = None
        self.np_returns = []
        self.np_return_delay = 40
        self.drop_fo = False
        self.fo_started_cycle = None

    def pend(self):
        return len(self.inflight)

    def idle(self):
        return int(not self.inflight and self.fo_taking is None and self.rollback_at is None)

    def np_ok(self):
        return int(self.np_credits is None or self.np_credits > 0)

    def take_np_credit(self):
        if self.np_credits is not None:
            self.np_credits -= 1
            self.np_returns.append(self.env.cycle + self.np_return_delay)

    def on_down(self):
        self.rollback_at = self.env.cycle + self.env.rng.randint(1, 4)
        self.drop_fo = self.fo_taking is not None

    def step(self):
        env = self.env
        link = env.links[self.path]
        while self.np_returns and self.np_returns[0] <= env.cycle:
            self.np_returns.pop(0)
            self.np_credits += 1
        if self.rollback_at is not None and env.cycle >= self.rollback_at:
            for entry in reversed(self.inflight):
                if entry[0] == "reg":
                    env.roll_back(entry[1])
            self.inflight = []
            self.rollback_at = None
        if not link.active:
            return
        while self.inflight and self.inflight[0][2] <= env.cycle:
            kind, item, _ = self.inflight.pop(0)
            link.transmit(item, copy=kind != "reg")
            if kind != "reg":
                self.commit_pulse = True
                env.copy_committed(self.path, item, kind)
            if item.cls == CLS_NP:
                env.tracker.commit(item, self.path, kind)

    def issue(self):
        env = self.env
        link = env.links[self.path]
        if not link.active or self.rollback_at is not None or self.fo_taking is not None:
            return
        if env.out["fo_egr_valid"] >> self.path & 1:
            return
        if env.rng.random() >= self.issue_rate or len(self.inflight) >= 12:
            return
        item = env.pick_source(self.path, self)
        if item is None:
            return
        if item.cls == CLS_NP:
            self.take_np_credit()
        env.check_new_tlp(self.path, item)
        self.inflight.append(("reg", item, env.cycle + env.rng.randint(3, 6)))


class Tracker:
    """Upstream table of the request tracker as seen on the walk ports. A
    walk returns only the entries that are due: not sent on a link that is
    still up, and never written off."""

    def __init__(self, env):
        self.env = env
        self.entries = {}
        self.by_key = {}
        self.walk_on = False
        self.walk_path = 0
        self.walk_cycle = 0
        self.returned = set()
        self.pipe = deque()
        self.out = None
        self.chk_answer = [(0, 0), (0, 0)]
        self.rewrites = []
        self.count = [0, 0]
        self.walk_gaps = 0.0
        self.bad_rows = set()
        self.up = [False, False]

    def keyed_on(self, path):
        return [idx for idx, entry in self.entries.items()
                if entry["path"] == path and not entry["quarantined"]]

    def due_on(self, path):
        return [idx for idx in self.keyed_on(path) if not self.entries[idx]["sent"]]

    def commit(self, item, path, kind):
        env = self.env
        key = item.tlp.key
        if kind == "reissue":
            env.host_request(path, item, reissue=True)
            return
        idx = env.rng.choice([index for index in range(ENTRIES) if index not in self.entries])
        request = item.tlp
        entry = {"idx": idx, "item": item, "tlp": request, "kind": 2 if request.is_atomic else 0,
                 "rem": request.request_byte_count(), "path": path, "quarantined": False,
                 "copies": 0, "written_off": False, "sent": env.links[path].active, "marked_off": False}
        self.entries[idx] = entry
        self.by_key[key] = idx
        env.host_request(path, item, reissue=False)

    def free(self, idx):
        entry = self.entries.pop(idx, None)
        if entry is not None:
            self.by_key.pop(entry["tlp"].key, None)
            self.returned.discard(idx)

    def answer(self, path, request, completion, final):
        """A completion from the host: hit or stale, as the tracker judges it."""
        env = self.env
        idx = self.by_key.get(request.key)
        entry = self.entries.get(idx)
        if entry is None or entry["quarantined"] or entry["written_off"]:
            if entry is not None and entry["written_off"] and final:
                return "late"
            return "stale"
        if completion.byte_count != entry["rem"]:
            return "stale"
        carried = 4 * completion.length_dw - (completion.lower_address & 3) if completion.has_data else 0
        if final or entry["rem"] <= carried:
            entry["rem"] = 0
            if entry["copies"]:
                entry["quarantined"] = True
            else:
                self.free(idx)
        else:
            entry["rem"] -= carried
        env.key_change[request.key] = env.cycle
        return "hit"

    def write_off_done(self, idx):
        entry = self.entries.get(idx)
        if entry is not None:
            entry["quarantined"] = True
            self.env.key_change[entry["tlp"].key] = self.env.cycle

    def step(self, out):
        env = self.env
        for path, link in enumerate(env.links):
            if self.up[path] and not link.active:
                for entry in self.entries.values():
                    if entry["path"] == path and not entry["marked_off"]:
                        entry["sent"] = False
            self.up[path] = link.active
        for when, idx, path in list(self.rewrites):
            if when <= env.cycle:
                self.rewrites.remove((when, idx, path))
                if idx in self.entries:
                    self.entries[idx]["path"] = path
                    self.entries[idx]["sent"] = env.links[path].active
        if out["fo_ort_rw_valid"]:
            self.rewrites.append((env.cycle + 1, out["fo_ort_rw_idx"], out["fo_ort_rw_path"]))
        if out["fo_ort_cp_valid"]:
            entry = self.entries.get(out["fo_ort_cp_idx"])
            if entry is not None:
                entry["copies"] += 1
                if not out["fo_ort_rw_valid"]:
                    entry["sent"] = True
                    entry["marked_off"] = True
        answers = []
        for slot in range(2):
            idx = out["fo_ort_chk_idx"] >> (10 * slot) & 0x3FF
            entry = self.entries.get(idx)
            live = int(entry is not None and not entry["quarantined"] and entry["path"] == self.walk_path and
                       not entry["sent"])
            answers.append((live, entry["rem"] if entry is not None else 0))
        self.chk_answer = answers

        if out["fo_ort_walk_en"] and not self.walk_on:
            env.run_log.append((env.cycle, "walk", out["fo_ort_walk_path"], len(self.keyed_on(out["fo_ort_walk_path"]))))
        if not out["fo_ort_walk_en"]:
            self.walk_on = False
            self.pipe.clear()
            self.out = None
            self.returned = set()
            return
        if not self.walk_on:
            self.walk_on = True
            self.walk_path = out["fo_ort_walk_path"]
            self.walk_cycle = env.cycle
            self.returned = set()
            return
        if self.out is None and self.pipe and self.pipe[0][0] <= env.cycle and env.rng.random() >= self.walk_gaps:
            self.out = self.pipe.popleft()[1]
        if len(self.pipe) + (self.out is not None) < WALK_DEPTH:
            candidates = sorted(idx for idx in self.due_on(self.walk_path) if idx not in self.returned)
            if candidates:
                idx = candidates[0]
                self.returned.add(idx)
                entry = self.entries[idx]
                self.pipe.append((env.cycle + 4, {"idx": idx, "hdr": entry["tlp"], "kind": entry["kind"],
                                                  "rem": entry["rem"], "bad": int(idx in self.bad_rows)}))

    def walk_idle(self):
        if not self.walk_on or self.env.cycle < self.walk_cycle + 2:
            return 0
        left = [idx for idx in self.due_on(self.walk_path) if idx not in self.returned]
        return int(not left and not self.pipe and self.out is None)

    def path_count(self):
        counts = [0, 0]
        for entry in self.entries.values():
            if not entry["quarantined"]:
                counts[entry["path"]] += 1
        for egress in self.env.egresses:
            for kind, item, _ in egress.inflight:
                if kind == "reg" and item.cls == CLS_NP:
                    counts[egress.path] += 1
        return counts


class Env:
    def __init__(self, dut, seed, mode_aa=0, auto=1, active=0, affinity=0, mgmt_path=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.mode_aa = mode_aa
        self.auto = auto
        self.active_path = active
        self.affinity = affinity
        self.mgmt_path = mgmt_path
        self.discard_cycles = 3
        self.links = [Link(self, 0), Link(self, 1)]
        self.egresses = [Egress(self, 0), Egress(self, 1)]
        self.tracker = Tracker(self)
        self.queues = {source: {CLS_P: [], CLS_NP: [], CLS_CPL: []} for source in range(2, MGMT)}
        self.number = 0
        self.tags = {source: 0 for source in range(2, MGMT)}
        self.traffic_rate = 0.0
        self.traffic_mix = (0.6, 0.25, 0.1, 0.05)
        self.traffic_sources = list(range(2, MGMT))
        self.wo_ready_rate = 1.0
        self.ca_delay = (5, 30)
        self.host_answers = []
        self.host_requests = {}
        self.last_change = {}
        self.out = {}
        self.snap = {}
        self.proceed = 0
        self.move = None
        self.move_events = []
        self.reject_pulses = 0
        self.done_pulses = 0
        self.wait_pulses = 0
        self.move_done_pulses = 0
        self.run_log = []
        self.copies = {0: [], 1: []}
        self.tokens = deque()
        self.stream = [None, None]
        self.fo_taken = [None, None]
        self.read_drop = deque()
        self.reissues = []
        self.write_offs = []
        self.written_off = set()
        self.reissued_entries = []
        self.written_off_entries = []
        self.owed = []
        self.owed_sent = []
        self.owed_checked = 0
        self.issued = []
        self.resumes = []
        self.standby_holds = False
        self.first_replay = []
        self.down_waiting = {}
        self.bind_history = []
        self.prev = None
        self.in_reset = True
        self.model_events = []
        self.skip_checks_until = 0
        self.key_change = {}
        self.active_history = []
        self.dead_since = [None, None]
        self.redirect_rate = 0.0
        self.reset_request = 0
        self.resets = []
        self.host_tag = 0
        self._setup_trace()

    # reference model trace

    def _setup_trace(self):
        builder = Builder(slots=SLOTS)
        builder.standard(mode=self.mode_aa | (0 if self.auto else 2) | self.active_path << 2
                         | self.mgmt_path << 3, affinity=self.affinity)
        for bridge in builder.events[1]["bridges"]:
            bridge["mps"] = 512
        self.setup_events = [item for item in builder.events[1:] if item.get("port") not in ("UP0", "UP1")]
        self.model_events = [dict(item) for item in self.setup_events]
        self.model_base = builder.cycle

    def trace(self, item):
        item["cycle"] = self.model_base + MODEL_OFFSET + self.cycle
        self.model_events.append(item)

    def trace_tx(self, path, tlp, seq):
        self.trace({"ev": "tlp", "port": f"UP{path}", "dir": "tx", "tlp": tlp.raw.hex(), "seq": seq})

    def trace_link(self, path, up):
        self.trace({"ev": "link", "port": f"UP{path}", "up": up})
        if up:
            for cls in ("P", "NP", "Cpl"):
                self.trace({"ev": "fc", "port": f"UP{path}", "dir": "rx", "kind": "init1", "cls": cls,
                            "hdr": 0, "data": 0})

    def run_model(self, quiescent):
        model = SwitchModel(slots=SLOTS)
        for item in self.model_events:
            model.event(item)
        model.finish(self.model_base + MODEL_OFFSET + self.cycle + 1, quiescent=quiescent)
        return model

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        if len(self.errors) < 50:
            self.errors.append(message)
        self.dut._log.error(message)

    # sources

    def new_item(self, source, tlp):
        self.number += 1
        item = Item(self.number, source, tlp)
        self.queues[source][item.cls].append(item)
        self.trace({"ev": "tlp", "port": f"DS{source - 2}", "dir": "rx", "tlp": tlp.raw.hex()})
        return item

    def free_tag(self, source):
        for _ in range(256):
            tag = self.tags[source]
            self.tags[source] = (tag + 1) % 256
            key = (slot_id(source - 2), tag)
            if key not in self.tracker.by_key and key not in self.host_requests and not any(
                    item.tlp.key == key for queue in self.queues[source].values() for item in queue
                    if item.cls == CLS_NP):
                return tag
        return None

    def make_traffic(self, source, kind=None):
        slot = source - 2
        requester = slot_id(slot)
        rng = self.rng
        if kind is None:
            kind = rng.choices(("write", "read", "atomic", "cpl"), weights=self.traffic_mix)[0]
        base = HOST_MEMORY + 0x10000 * slot + 64 * rng.randrange(256)
        if rng.random() < 0.3:
            base += 0x2_0000_0000
        if kind == "write":
            length = rng.choice((1, 2, 8, 16, 32, 64, 128))
            return self.new_item(source, make_mem_write(base, bytes(rng.randrange(256) for _ in range(4 * length)),
                                                        requester))
        tag = self.free_tag(source)
        if tag is None:
            return None
        if kind == "read":
            length = rng.choice((1, 4, 16, 32))
            first_be = rng.choice((0xF, 0xF, 0xE, 0xC, 0x8))
            last_be = rng.choice((0xF, 0x7, 0x3, 0x1)) if length > 1 else 0
            if length == 1:
                first_be = rng.choice((0xF, 0x6, 0x1, 0xE))
            return self.new_item(source, make_mem_read(base, length, requester, tag, first_be=first_be,
                                                       last_be=last_be))
        if kind == "atomic":
            return self.new_item(source, make_atomic(TYPE_FETCHADD, base, bytes(4), requester, tag))
        self.host_tag = (self.host_tag + 1) % 256
        host_read = make_mem_read(slot_window(slot) + 64 * rng.randrange(64), 2, HOST, self.host_tag)
        self.trace({"ev": "tlp", "port": "UP0", "dir": "rx", "tlp": host_read.raw.hex()})
        self.trace({"ev": "tlp", "port": f"DS{slot}", "dir": "tx", "tlp": host_read.raw.hex()})
        self.host_requests[("cpl", source, tag)] = True
        completion = make_completion(host_read, requester, payload=bytes(rng.randrange(256) for _ in range(8)))
        self.host_requests.pop(("cpl", source, tag))
        return self.new_item(source, completion)

    def roll_back(self, item):
        queue = self.queues[item.source][item.cls]
        position = 0
        while position < len(queue) and queue[position].number < item.number:
            position += 1
        queue.insert(position, item)

    def pick_source(self, path, egress):
        bind = self.out["fo_xb_bind"]
        hold = self.out["fo_xb_hold"]
        order = list(range(2, MGMT))
        self.rng.shuffle(order)
        for source in order:
            if (bind >> source & 1) != path:
                continue
            queues = self.queues[source]
            oldest_posted = queues[CLS_P][0].number if queues[CLS_P] else None
            heads = sorted((queues[cls][0].number, cls) for cls in (CLS_P, CLS_CPL, CLS_NP) if queues[cls])
            for _, cls in heads:
                if hold >> (3 * source + cls) & 1:
                    continue
                item = queues[cls][0]
                if cls != CLS_P and oldest_posted is not None and oldest_posted < item.number:
                    continue
                if cls == CLS_NP and not egress.np_ok():
                    continue
                if cls == CLS_NP and item.tlp.key in self.tracker.by_key:
                    continue
                return queues[cls].pop(0)
        return None

    def queued(self):
        return sum(len(queue) for queues in self.queues.values() for queue in queues.values())

    # host

    def host_request(self, path, item, reissue):
        rng = self.rng
        link = self.links[path]
        request = item.tlp
        key = request.key
        delay = rng.randint(30, 160)
        if request.is_atomic:
            parts = [make_completion(request, HOST, payload=bytes(4))]
        else:
            total = request.request_byte_count()
            lower = request.request_lower_address()
            parts = []
            if request.length_dw > 2 and rng.random() < 0.5:
                first_dw = rng.randrange(1, request.length_dw)
                first_bytes = 4 * first_dw - (lower & 3)
                parts.append(make_completion(request, HOST, payload=bytes(4 * first_dw), byte_count=total))
                rest = request.length_dw - first_dw
                parts.append(make_completion(request, HOST, payload=bytes(4 * rest), byte_count=total - first_bytes,
                                             lower_address=(lower + first_bytes) & 0x7F & ~3))
            else:
                parts.append(make_completion(request, HOST, payload=bytes(4 * request.length_dw)))
        when = self.cycle + delay
        for index, part in enumerate(parts):
            self.host_answers.append([when + 8 * index, path, link.epoch, item, part, index == len(parts) - 1])
        self.host_answers.sort(key=lambda entry: entry[0])

    def deliver_answers(self):
        while self.host_answers and self.host_answers[0][0] <= self.cycle:
            _, path, epoch, item, part, final = self.host_answers.pop(0)
            link = self.links[path]
            if link.epoch != epoch or not link.active:
                other = self.links[1 - path]
                single = final and part.byte_count == item.tlp.request_byte_count()
                if not other.active or not single or self.rng.random() >= self.redirect_rate:
                    continue
                path = 1 - path
            self.trace({"ev": "tlp", "port": f"UP{path}", "dir": "rx", "tlp": part.raw.hex()})
            result = self.tracker.answer(path, item.tlp, part, final)
            if result == "hit":
                self.trace({"ev": "tlp", "port": f"DS{item.source - 2}", "dir": "tx", "tlp": part.raw.hex()})

    # failover stream and read port

    # TLPs owed to the host

    def owe(self, path, sent):
        """A DL-down: the unacknowledged TLPs of the link are older than every TLP still owed."""
        self.owed_sent = [entry for entry in self.owed_sent if entry[0] != path]
        self.owed[:0] = [item for item in sent if item.cls != CLS_NP]

    def owed_lost(self, item):
        for position, owed in enumerate(self.owed):
            if owed.number == item.number:
                del self.owed[position]
                return

    def owed_taken(self, path, item):
        position = len(self.owed_sent)
        numbers = [owed.number for owed in self.owed]
        if item.number not in numbers[position:]:
            self.error(f"UP{path}: copy of {item.tlp.describe()} (TLP {item.number}) is owed to no one")
            return
        found = numbers.index(item.number, position)
        if found != position:
            head = self.owed[position]
            self.error(f"UP{path}: copy of {item.tlp.describe()} (TLP {item.number} of source {item.source}) "
                       f"left ahead of {found - position} older owed TLPs, the oldest {head.tlp.describe()} "
                       f"(TLP {head.number} of source {head.source})")
            self.owed.insert(position, self.owed.pop(found))
        self.owed_sent.append((path, item.number))
        self.owed_checked += 1

    def owed_committed(self, path, item):
        if not self.owed_sent or self.owed_sent[0] != (path, item.number):
            self.error(f"UP{path}: copy of TLP {item.number} committed out of the order it was taken")
            self.owed_sent = [entry for entry in self.owed_sent if entry != (path, item.number)]
        else:
            self.owed_sent.pop(0)
        self.owed_lost(item)

    def check_new_tlp(self, path, item):
        sending = len(self.owed_sent)
        older = [owed for owed in self.owed[sending:] if owed.source == item.source]
        if older:
            self.error(f"UP{path}: new {item.tlp.describe()} of source {item.source} issued while its "
                       f"{older[0].tlp.describe()} (TLP {older[0].number}) is still owed")
        elif self.standby_holds and self.owed:
            self.error(f"UP{path}: new TLP of source {item.source} issued while {len(self.owed)} held TLPs "
                       f"are still owed")
        if self.standby_holds and item.cls == CLS_NP:
            due = [idx for path_index in range(2) for idx in self.tracker.due_on(path_index)]
            if due:
                self.error(f"UP{path}: non-posted {item.tlp.describe()} of source {item.source} issued while "
                           f"{len(due)} tracked requests still wait for their walk")
        self.issued.append((self.cycle, path, item))

    def copy_committed(self, path, item, kind):
        if kind == "copy":
            self.owed_committed(path, item)
        self.copies[path].append((self.cycle, item, kind))
        if item.token is not None:
            item.token["state"] = "committed"

    def step_read_ports(self, snap):
        for path, link in enumerate(self.links):
            if snap["fo_dll_rd_start"] >> path & 1:
                self.run_log.append((self.cycle, "rd_start", path))
                for token in list(self.tokens):
                    if token["state"] == "committed" and token["path"] == path:
                        self.error(f"UP{path}: read started while the committed copy of "
                                   f"{token['item'].tlp.describe()} is still held")
                    if token["state"] != "committed" or token["path"] == path:
                        self.tokens.remove(token)
                if link.reading is not None:
                    link.read_pending = True
                else:
                    link.start_read()
            if snap["dll_fo_rd_valid"] >> path & 1 and snap["fo_dll_rd_ready"] >> path & 1:
                if link.reading is not None:
                    beat = link.read_beat()
                    if beat["eop"]:
                        item, kind = link.reading["queue"][0]
                        if kind == "lost" or item.cls == CLS_NP:
                            self.tokens.append({"path": path, "item": item, "state": "drop", "raw": None})
                        elif kind != "bad":
                            raw = poisoned(item.tlp).raw if kind == "poisoned" else item.tlp.raw
                            self.tokens.append({"path": path, "item": item, "state": "copy", "raw": raw})
                    link.read_taken()
                else:
                    self.error(f"UP{path}: read beat taken with none presented")
            if not link.reading and link.read_pending:
                link.start_read()
            if snap["fo_dll_free"] >> path & 1:
                item = link.free()
                if item is not None:
                    self.check_free(path, item)
            if snap["fo_dll_purge"] >> path & 1 and link.state == "held":
                self.run_log.append((self.cycle, "purge", path))
                if link.kept():
                    self.purged.append((self.cycle, path, link.kept()))
                link.release(keep=False)
            if snap["fo_dll_resume"] >> path & 1 and link.state == "held":
                self.run_log.append((self.cycle, "resume", path))
                self.resumes.append((self.cycle, path, link.split))
                link.release(keep=True)

    def check_free(self, path, item):
        for token in self.tokens:
            if token["path"] == path and token["item"] is item:
                if token["state"] not in ("drop", "committed"):
                    self.error(f"UP{path}: held {item.tlp.describe()} freed before its copy committed")
                self.tokens.remove(token)
                return
        self.error(f"UP{path}: held {item.tlp.describe()} freed but never read")

    def step_stream(self, snap):
        for path, egress in enumerate(self.egresses):
            valid = snap["fo_egr_valid"] >> path & 1
            ready = snap["egr_fo_ready"] >> path & 1
            sop = snap["fo_egr_sop"] >> path & 1
            eop = snap["fo_egr_eop"] >> path & 1
            taking = self.stream[path]
            if taking is not None and taking["started"] and not valid:
                self.error(f"UP{path}: failover stream opened a gap inside a TLP")
            if not (valid and ready):
                continue
            cnt = snap["fo_egr_cnt"] >> (6 * path) & 0x3F
            data = snap["fo_egr_data"] >> (1024 * path) & ((1 << 1024) - 1)
            if sop:
                if taking is not None and taking["started"]:
                    self.error(f"UP{path}: failover stream started a TLP inside another")
                taking = {"started": True, "words": [], "cls": snap["fo_egr_cls"] >> (2 * path) & 3,
                          "dcred": snap["fo_egr_dcred"] >> (6 * path) & 0x3F, "cycle": self.cycle}
                self.stream[path] = taking
                egress.fo_taking = taking
                if taking["cls"] == CLS_NP:
                    egress.take_np_credit()
            elif taking is None:
                self.error(f"UP{path}: failover beat without a first beat")
                continue
            if not eop and cnt != BEAT_DW:
                self.error(f"UP{path}: failover beat of {cnt} dwords before the last")
            taking["words"].extend(dwords(unpack(data, cnt)))
            if eop:
                self.stream[path] = None
                egress.fo_taking = None
                self.finish_stream_tlp(path, taking)

    def finish_stream_tlp(self, path, taking):
        egress = self.egresses[path]
        raw = b"".join(word.to_bytes(4, "big") for word in taking["words"])
        tlp = Tlp(raw)
        expected_len = 4 * tlp.header_dw + (4 * tlp.length_dw if tlp.has_data else 0) + (4 if tlp.td else 0)
        if len(raw) != expected_len:
            self.error(f"UP{path}: failover TLP of {len(raw)} bytes, header says {expected_len}")
            return
        if taking["cls"] != stream_class(tlp):
            self.error(f"UP{path}: {tlp.describe()} offered with class {taking['cls']}")
        if taking["dcred"] != data_credits(tlp):
            self.error(f"UP{path}: {tlp.describe()} offered with {taking['dcred']} data credits")
        if egress.drop_fo or not self.links[path].active:
            egress.drop_fo = False
            self.stream_lost(path, tlp)
            return
        if tlp.cls == CLS_NP:
            kind = "reissue"
            item = self.match_reissue(path, tlp, taking["cycle"])
            if item is None:
                return
        else:
            kind = "copy"
            item = self.match_copy(path, tlp, taking["cycle"])
            if item is None:
                return
        if kind == "copy":
            self.owed_taken(path, item)
        egress.inflight.append((kind, item, self.cycle + self.rng.randint(2, 5)))

    def stream_lost(self, path, tlp):
        self.lost_on_stream.append((self.cycle, path, tlp))

    def match_copy(self, path, tlp, first_cycle):
        for token in self.tokens:
            if token["state"] == "drop":
                continue
            if token["state"] != "copy":
                continue
            if token["raw"] != tlp.raw:
                self.error(f"UP{path}: copy {tlp.describe()} is not the oldest held TLP read, "
                           f"{token['item'].tlp.describe()}")
                return None
            token["state"] = "sent"
            token["dest"] = path
            source_path = token["path"]
            down = self.links[source_path].down_cycle
            if source_path not in self.first_replay_done and down is not None and source_path != path:
                self.first_replay_done.add(source_path)
                self.first_replay.append(first_cycle - down + MAC_CYCLES)
            copy = Item(token["item"].number, token["item"].source, tlp)
            copy.token = token
            return copy
        self.error(f"UP{path}: {tlp.describe()} left on the failover stream but no held TLP was read for it")
        return None

    def match_reissue(self, path, tlp, offered):
        if tlp.is_atomic or tlp.has_data or not tlp.is_mem_read:
            self.error(f"UP{path}: non-posted {tlp.describe()} left on the failover stream")
            return None
        if len(tlp.raw) != 4 * tlp.header_dw:
            self.error(f"UP{path}: re-issued read is not a single header")
        idx = self.tracker.by_key.get(tlp.key)
        entry = self.tracker.entries.get(idx)
        recent = self.cycle - self.key_change.get(tlp.key, -100) <= 3
        if entry is None or entry["quarantined"]:
            # only an entry that changed in the last cycles may have been taken while withdrawn
            if not recent:
                self.error(f"UP{path}: re-issued {tlp.describe()} has no live tracked entry")
            return None
        if entry["kind"] != 0 and entry["idx"] not in self.tracker.bad_rows:
            self.error(f"UP{path}: {tlp.describe()} re-issued for a write-off entry")
        if entry["idx"] in self.tracker.bad_rows:
            self.error(f"UP{path}: {tlp.describe()} re-issued from a bad tracker row")
        expected = reissue_header(entry["tlp"], entry["rem"])
        if tlp.raw[:len(expected)] != expected and not recent:
            self.error(f"UP{path}: re-issue {tlp.describe()} of {entry['tlp'].describe()} with {entry['rem']} "
                       f"bytes missing, expected {Tlp(expected).describe()}")
        if any(entry["idx"] == idx for _, _, idx, _ in self.reissues):
            self.error(f"UP{path}: entry {entry['idx']} re-issued twice")
        self.reissues.append((self.cycle, path, entry["idx"], tlp))
        self.reissued_entries.append(entry)
        self.pending_rw.append((self.cycle, entry["idx"], path))
        return Item(entry["item"].number, entry["item"].source, tlp)

    def step_write_offs(self, snap):
        if not (snap["fo_cont_wo_valid"] and snap["cont_fo_wo_ready"]):
            return
        header = unpack(snap["fo_cont_wo_hdr"], 4)
        port = snap["fo_cont_wo_port"]
        rem = snap["fo_cont_wo_rem"]
        bad = snap["fo_cont_wo_bad"]
        match = None
        for idx, entry in self.tracker.entries.items():
            raw = entry["tlp"].raw[:4 * entry["tlp"].header_dw]
            if header[:len(raw)] == raw:
                match = idx
                break
        if match is None:
            self.error(f"write-off of header {header.hex()} names no tracked request")
            return
        entry = self.tracker.entries[match]
        if match in self.written_off:
            self.error(f"{entry['tlp'].describe()} written off twice")
        self.written_off.add(match)
        if entry["kind"] == 0 and match not in self.tracker.bad_rows:
            self.error(f"read {entry['tlp'].describe()} written off")
        if port != entry["path"]:
            self.error(f"write-off of {entry['tlp'].describe()} names UP{port}, entry is on UP{entry['path']}")
        if bad != int(match in self.tracker.bad_rows):
            self.error(f"write-off of {entry['tlp'].describe()} with bad {bad}")
        if rem != entry["rem"]:
            self.error(f"write-off of {entry['tlp'].describe()} with remaining {rem}, entry has {entry['rem']}")
        entry["written_off"] = True
        self.write_offs.append((self.cycle, match, port))
        self.written_off_entries.append(entry)
        self.pending_cp.append((self.cycle, match))
        low, high = self.ca_delay
        self.ca_due.append((self.cycle + self.rng.randint(low, high), match, entry))

    def step_ca(self):
        for due in list(self.ca_due):
            when, idx, entry = due
            if when > self.cycle:
                continue
            self.ca_due.remove(due)
            request = entry["tlp"]
            completion = make_completion(request, slot_id(0) & 0xFF00, status=CPL_CA)
            self.trace({"ev": "tlp", "port": f"DS{entry['item'].source - 2}", "dir": "tx",
                        "tlp": completion.raw.hex()})
            self.tracker.write_off_done(idx)

    # per-cycle checks of the engine outputs

    def check_outputs(self, snap, prev):
        bind = snap["fo_xb_bind"]
        hold = snap["fo_xb_hold"]
        if snap["fo_cfg_bind"] != bind:
            self.error(f"fo_cfg_bind {snap['fo_cfg_bind']:03x} differs from fo_xb_bind {bind:03x}")
        held = 0
        for source in range(SOURCES):
            if hold >> (3 * source) & 7:
                held |= 1 << source
        if snap["fo_cfg_held"] != held:
            self.error(f"fo_cfg_held {snap['fo_cfg_held']:03x}, holds give {held:03x}")
        if bind & 3 or hold & 0x3F:
            self.error("an upstream ingress is bound or held")
        self.active_history = (self.active_history + [snap["dll_fo_active"]])[-3:]
        if (snap["fo_cfg_status"] >> 2 & 3) not in self.active_history:
            self.error(f"FO_STS UP {snap['fo_cfg_status'] >> 2 & 3} while DL_Active is {snap['dll_fo_active']}")
        for path in range(2):
            if snap["dll_fo_active"] >> path & 1:
                self.dead_since[path] = None
            elif self.dead_since[path] is None:
                self.dead_since[path] = self.cycle
        if prev is None or self.cycle <= self.skip_checks_until:
            return
        changed = (bind ^ prev["fo_xb_bind"]) & ~3
        for source in range(2, SOURCES):
            if changed >> source & 1 and (prev["fo_xb_hold"] >> (3 * source) & 7) != 7:
                self.error(f"source {source} rebound while not held in every class")
        if changed:
            self.bind_history.append((self.cycle, prev["fo_xb_bind"], bind))
        settled = [since is not None and self.cycle - since >= 3 for since in self.dead_since]
        if all(settled):
            for source in range(2, SOURCES):
                if (hold >> (3 * source) & 7) != 7:
                    self.error(f"source {source} not held in every class while no path is up")
                    break
        for source in range(2, SOURCES):
            path = bind >> source & 1
            if settled[path] and (prev["fo_xb_bind"] >> source & 1) == path and (hold >> (3 * source) & 7) != 7:
                self.error(f"source {source} bound to dead UP{path} and not held")

    # cycle loop

    def read_outputs(self):
        dut = self.dut
        out = {}
        for name in OUTPUT_NAMES:
            out[name] = int(getattr(dut, name).value)
        return out

    def drive(self):
        dut = self.dut
        links = self.links
        egresses = self.egresses
        tracker = self.tracker

        beats_now = []
        for link in links:
            beat = link.read_beat()
            if beat is not None and self.rng.random() < link.read_gaps:
                beat = None
            beats_now.append(beat)
        dut.dll_fo_rd_valid.value = sum((beat is not None) << p for p, beat in enumerate(beats_now))
        dut.dll_fo_rd_sop.value = sum(bool(beat and beat["sop"]) << p for p, beat in enumerate(beats_now))
        dut.dll_fo_rd_eop.value = sum(bool(beat and beat["eop"]) << p for p, beat in enumerate(beats_now))
        dut.dll_fo_rd_bad.value = sum(bool(beat and beat["bad"]) << p for p, beat in enumerate(beats_now))
        dut.dll_fo_rd_lost.value = sum(bool(beat and beat["lost"]) << p for p, beat in enumerate(beats_now))
        dut.dll_fo_rd_cnt.value = sum((beat["cnt"] if beat else 0) << (6 * p) for p, beat in enumerate(beats_now))
        if any(beats_now):
            dut.dll_fo_rd_data.value = sum((beat["data"] if beat else 0) << (1024 * p)
                                           for p, beat in enumerate(beats_now))
        dut.dll_fo_rd_done.value = sum(link.done_pulse << p for p, link in enumerate(links))
        for link in links:
            link.done_pulse = False

        dut.mac_fo_link_up.value = sum(link.mac_up << p for p, link in enumerate(links))
        dut.dll_fo_active.value = sum(link.active << p for p, link in enumerate(links))
        dut.dll_fo_rply_empty.value = sum(link.empty_flag() << p for p, link in enumerate(links))
        dut.dll_fo_unacked.value = sum(link.unacked_flag() << p for p, link in enumerate(links))
        dut.dll_fo_split.value = sum(link.split << p for p, link in enumerate(links))
        dut.dll_fo_seq_next.value = links[0].next_seq | links[1].next_seq << 12
        dut.dll_fo_seq_acked.value = links[0].acked | links[1].acked << 12
        dut.dll_fo_rx_drained.value = sum((link.rx_drained and not link.active) << p for p, link in enumerate(links))
        dut.ing_fo_idle.value = sum(link.ing_idle << p for p, link in enumerate(links))

        dut.egr_fo_idle.value = sum(egress.idle() << p for p, egress in enumerate(egresses))
        dut.egr_fo_pend.value = sum(min(egress.pend(), 31) << (5 * p) for p, egress in enumerate(egresses))
        dut.egr_fo_commit.value = sum(egress.commit_pulse << p for p, egress in enumerate(egresses))
        for egress in egresses:
            egress.commit_pulse = False
        dut.cred_fo_np_ok.value = sum(egress.np_ok() << p for p, egress in enumerate(egresses))

        ready = 0
        out = self.out
        for path, egress in enumerate(egresses):
            if not out["fo_egr_valid"] >> path & 1:
                continue
            taking = self.stream[path]
            if taking is not None and taking["started"]:
                if self.rng.random() >= egress.ready_gaps or egress.drop_fo:
                    ready |= 1 << path
                continue
            if not links[path].active or egress.inflight or egress.rollback_at is not None:
                continue
            if not out["fo_egr_sop"] >> path & 1:
                continue
            cls = out["fo_egr_cls"] >> (2 * path) & 3
            if cls == CLS_NP and not egress.np_ok():
                continue
            if cls != CLS_NP and not egress.posted_credit:
                continue
            if self.rng.random() < egress.fo_stall:
                continue
            ready |= 1 << path
        dut.egr_fo_ready.value = ready

        counts = tracker.path_count()
        dut.ort_fo_path_count.value = self.count_q
        self.count_q = counts[0] | counts[1] << 11
        response = tracker.out
        dut.ort_fo_walk_valid.value = int(response is not None)
        if response is not None:
            hdr = response["hdr"]
            dut.ort_fo_walk_idx.value = response["idx"]
            dut.ort_fo_walk_hdr.value = pack(dwords(hdr.raw[:4 * hdr.header_dw]))
            dut.ort_fo_walk_kind.value = response["kind"]
            dut.ort_fo_walk_rem.value = response["rem"]
            dut.ort_fo_walk_bad.value = response["bad"]
        dut.ort_fo_walk_idle.value = tracker.walk_idle()
        dut.ort_fo_chk_live.value = tracker.chk_answer[0][0] | tracker.chk_answer[1][0] << 1
        dut.ort_fo_chk_rem.value = tracker.chk_answer[0][1] | tracker.chk_answer[1][1] << 13
        dut.cont_fo_wo_ready.value = int(self.rng.random() < self.wo_ready_rate)

        dut.cfg_fo_mode_aa.value = self.mode_aa
        dut.cfg_fo_auto.value = self.auto
        dut.cfg_fo_active.value = self.active_path
        dut.cfg_fo_affinity.value = self.affinity
        dut.cfg_fo_mgmt_path.value = self.mgmt_path
        dut.cfg_fo_proceed.value = self.proceed
        self.proceed = 0
        if self.move is not None:
            source, path = self.move
            dut.cfg_fo_move_valid.value = 1
            dut.cfg_fo_move_src.value = source
            dut.cfg_fo_move_path.value = path
            self.move_events.append((self.cycle, source, path))
            self.move = None
        else:
            dut.cfg_fo_move_valid.value = 0

    def sample(self):
        snap = self.read_outputs()
        dut = self.dut
        for name in ("egr_fo_ready", "dll_fo_rd_valid", "cont_fo_wo_ready", "dll_fo_active"):
            snap[name] = int(getattr(dut, name).value)
        if snap["fo_cont_wo_valid"]:
            snap["fo_cont_wo_hdr"] = int(dut.fo_cont_wo_hdr.value)
        if snap["fo_egr_valid"] & snap["egr_fo_ready"]:
            snap["fo_egr_data"] = int(dut.fo_egr_data.value)
        return snap

    def step(self, snap):
        """Apply what the engine did at the clock edge that just passed."""
        prev = self.prev
        self.step_read_ports(snap)
        self.step_stream(snap)
        if snap["ort_fo_walk_valid"] and snap["fo_ort_walk_ready"]:
            self.tracker.out = None
        self.check_reissue_marks(snap)
        self.step_write_offs(snap)
        events = snap["fo_err_sp_evt"]
        if events & 1:
            self.done_pulses += 1
            self.run_log.append((self.cycle, "done", None))
        if events & 2:
            self.wait_pulses += 1
            self.run_log.append((self.cycle, "wait", None))
        if snap["fo_cfg_move_done"]:
            self.move_done_pulses += 1
        if snap["fo_cfg_move_reject"]:
            self.reject_pulses += 1
        self.check_outputs(snap, prev)
        self.tracker.step(snap)
        self.prev = snap

    def check_reissue_marks(self, snap):
        due = [entry for entry in self.pending_rw if entry[0] < self.cycle - 1]
        for entry in due:
            self.error(f"re-issue of entry {entry[1]} taken at cycle {entry[0]} got no rewrite the cycle after")
            self.pending_rw.remove(entry)
        if snap["fo_ort_rw_valid"]:
            match = [entry for entry in self.pending_rw if entry[1] == snap["fo_ort_rw_idx"]]
            if not match:
                self.error(f"rewrite of entry {snap['fo_ort_rw_idx']} without a re-issue taken")
            else:
                if match[0][2] != snap["fo_ort_rw_path"]:
                    self.error(f"entry {match[0][1]} rewritten to UP{snap['fo_ort_rw_path']}, re-issued on "
                               f"UP{match[0][2]}")
                self.pending_rw.remove(match[0])
                self.pending_cp.append((match[0][0], match[0][1]))
        due = [entry for entry in self.pending_cp if entry[0] < self.cycle - 1]
        for entry in due:
            self.error(f"no copy mark for entry {entry[1]} the cycle after its re-issue or write-off")
            self.pending_cp.remove(entry)
        if snap["fo_ort_cp_valid"]:
            match = [entry for entry in self.pending_cp if entry[1] == snap["fo_ort_cp_idx"]]
            if not match:
                self.error(f"copy mark of entry {snap['fo_ort_cp_idx']} without a re-issue or write-off")
            else:
                self.pending_cp.remove(match[0])

    async def start(self):
        self.count_q = 0
        self.key_change = {}
        self.pending_rw = []
        self.pending_cp = []
        self.ca_due = []
        self.committed_tokens = []
        self.first_replay_done = set()
        self.lost_on_stream = []
        self.purged = []
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst_n.value = 0
        self.out = {name: 0 for name in OUTPUT_NAMES}
        self.drive()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.resets.append(0)
        cocotb.start_soon(self.loop())

    def reset_neighbours(self):
        """A core reset clears the engine's neighbours as well."""
        for source in self.queues:
            for cls in self.queues[source]:
                self.queues[source][cls] = []
        self.links = [Link(self, 0), Link(self, 1)]
        self.egresses = [Egress(self, 0), Egress(self, 1)]
        self.tracker = Tracker(self)
        self.host_answers = []
        self.tokens = deque()
        self.stream = [None, None]
        self.pending_rw = []
        self.pending_cp = []
        self.ca_due = []
        self.reissues = []
        self.written_off = set()
        self.owed = []
        self.owed_sent = []
        self.first_replay_done = set()
        self.dead_since = [None, None]
        self.count_q = 0
        self.prev = None
        self.snap = {}
        self.trace({"ev": "reset"})
        for item in self.setup_events:
            self.trace({key: value for key, value in item.items() if key != "cycle"})

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.reset_request:
                length = self.reset_request
                self.reset_request = 0
                dut.rst_n.value = 0
                self.reset_neighbours()
                self.out = {name: 0 for name in OUTPUT_NAMES}
                move, self.move = self.move, None
                self.drive()
                self.move = move
                for _ in range(length):
                    await FallingEdge(dut.clk)
                    self.cycle += 1
                dut.rst_n.value = 1
                self.resets.append(self.cycle)
                self.skip_checks_until = self.cycle + 1
            if self.snap:
                self.step(self.snap)
            self.out = self.read_outputs()
            self.deliver_answers()
            self.step_ca()
            for egress in self.egresses:
                egress.step()
            for link in self.links:
                link.step()
            for path, link in enumerate(self.links):
                if self.prev is not None and prev_active(self.prev, path) and not link.active:
                    self.egresses[path].on_down()
            self.generate()
            for egress in self.egresses:
                egress.issue()
            self.drive()
            await ReadOnly()
            self.snap = self.sample()

    def generate(self):
        if self.traffic_rate <= 0:
            return
        for source in self.traffic_sources:
            if self.rng.random() < self.traffic_rate and sum(map(len, self.queues[source].values())) < 12:
                self.make_traffic(source)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk)
        self.error(f"timed out after {limit} cycles waiting for {what}")
        return False


def prev_active(prev, path):
    return prev is not None and prev["dll_fo_active"] >> path & 1


OUTPUT_NAMES = (
    "fo_cfg_bind", "fo_cfg_held", "fo_cfg_move_busy", "fo_cfg_move_done", "fo_cfg_move_reject",
    "fo_xb_bind", "fo_xb_hold", "fo_cfg_status", "fo_err_sp_evt", "fo_dll_hold", "fo_dll_rd_start",
    "fo_dll_rd_ready", "fo_dll_purge", "fo_dll_resume", "fo_dll_free", "fo_ing_discard", "fo_egr_valid",
    "fo_egr_sop", "fo_egr_eop", "fo_egr_cnt", "fo_egr_cls", "fo_egr_dcred", "fo_ort_walk_en",
    "fo_ort_walk_path", "fo_ort_walk_ready", "fo_ort_rw_valid", "fo_ort_rw_idx", "fo_ort_rw_path",
    "fo_ort_cp_valid", "fo_ort_cp_idx", "fo_ort_chk_idx", "fo_cont_wo_valid", "fo_cont_wo_port",
    "fo_cont_wo_rem", "fo_cont_wo_bad", "ort_fo_walk_valid",
)
