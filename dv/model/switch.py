from collections import Counter, OrderedDict, defaultdict

from model.config import (ACS_CR, ACS_RR, ACS_SV, ACS_TB, SwitchConfig, TRIG_LINK, TRIG_MAL,
                          SLOT_TRIG_REQ, TRIG_POIS, TRIG_UNC, UNC_ACS, UNC_MALFORMED, UNC_POISONED, UNC_SURPRISE_DOWN,
                          UNC_UNEXPECTED_CPL, UNC_UNSUPPORTED, cfg_payload)
from model.tlp import (CLASS_NAMES, CLS_CPL, CLS_NP, CLS_P, CPL_CA, CPL_SC, CPL_UR,
                       MRT_BCAST, MRT_GATHER, MRT_ID, MRT_TO_RC, MSG_PME_TO_ACK, INTX_CODES,
                       STATUS_NAMES, TYPE_CAS, TYPE_CPL, TYPE_CPL_LK, TYPE_MEM_LK,
                       Tlp, bdf_text, convert_type1)

UP_PORTS = ("UP0", "UP1")
SEQ_MOD = 4096
FIELD = {"hdr": 256, "data": 4096}

# cycles after its last copy for which a written-off or re-issued key must
# stay quarantined; the switch releases it 20,000 to 30,000 cycles after
# the last copy, and 50 us is the short end of the default completion
# timeout range
QUARANTINE_CYCLES = 20000
FAILOVER_BOUND = 512
# the failover bound holds only with room in the survivor's replay buffer
# (32 KiB of TLPs, each with its sequence number and LCRC) and no NAK
# replay of the survivor within the last 1,000 cycles; TLPs committed to
# the buffer but not yet on the link are not in the trace, so 2 KiB of them
# are assumed
SURVIVOR_REPLAY_BYTES = 32 * 1024
TLP_FRAMING = 8
IN_FLIGHT_BYTES = 2048
NAK_REPLAY_CYCLES = 1000
# cycles after a containment in which TLPs received from the slot may still
# pass its ingress, covering error detection and the trigger's latency
CONTAIN_SLACK = 32
# an ACK that reaches an upstream port this many cycles or fewer before its
# DL-down may not have purged the replay buffer yet, so the TLPs it
# acknowledged may be replayed on the survivor once more
LATE_ACK_CYCLES = 64
# a re-issue that the egress had taken before its entry retired may still
# leave; one that leaves later than this after the last completion of its
# read arrived was not withdrawn
REISSUE_WITHDRAW_CYCLES = 32
# later parts that an upstream ingress sets aside while the TLPs behind them
# go on; a later part beyond them waits at the lookup and stops the ingress
PEER_PARK_SLOTS = 4
IN_FLIGHT_AT_HOT_RESET = "in flight at a hot reset"


def logical(port):
    return "UP" if port in UP_PORTS else port


def slot_of(port):
    return int(port[2:]) if port.startswith("DS") else None


class Record:
    """One TLP the switch received or owes: where it must go and what
    became of it."""

    __slots__ = ("number", "ingress", "target", "tlp", "out", "stamp", "cycle", "state",
                 "kind", "statuses", "sent_on", "sent_cycle", "replayed", "note", "ledger", "entry",
                 "acked")

    def __init__(self, number, ingress, target, tlp, out, cycle, kind="forward", state="pending"):
        self.number = number
        self.ingress = ingress
        self.target = target
        self.tlp = tlp
        self.out = out
        self.stamp = number
        self.cycle = cycle
        self.state = state
        self.kind = kind
        self.statuses = None
        self.sent_on = None
        self.sent_cycle = None
        self.replayed = 0
        self.note = ""
        self.ledger = None
        self.entry = None
        self.acked = None

    @property
    def flow(self):
        return (self.ingress, self.target)

    @property
    def cls(self):
        return self.out.cls

    def __repr__(self):
        return f"#{self.number} {self.ingress}->{self.target} {self.out.describe()} [{self.state}]"


class Ledger:
    """What a requester is owed for one non-posted request."""

    __slots__ = ("port", "key", "remaining", "done", "record", "completions", "target", "forgiven")

    def __init__(self, port, key, remaining, record, target):
        self.port = port
        self.key = key
        self.remaining = remaining
        self.done = False
        self.record = record
        self.completions = 0
        self.target = target
        # a hot reset lets the request complete or not
        self.forgiven = False


class Entry:
    """A request tracker entry of the switch."""

    __slots__ = ("key", "remaining", "kind", "path", "record", "quarantined", "copies",
                 "answers", "last_copy", "request", "written_off", "table", "answered_at",
                 "parts_ahead")

    def __init__(self, key, remaining, kind, path, record, cycle):
        self.key = key
        self.remaining = remaining
        self.kind = kind
        self.path = path
        self.record = record
        self.request = record.out
        self.quarantined = False
        self.copies = 1
        self.answers = 0
        self.last_copy = cycle
        self.written_off = False
        self.table = None
        self.answered_at = None
        self.parts_ahead = []


class PeerWait:
    """A completion held at an upstream lookup: the waiting later part of a
    redirected peer read, or a completion behind it in the same ingress."""

    __slots__ = ("record", "since", "entry", "kept")

    def __init__(self, record, since=None, entry=None):
        self.record = record
        self.since = since
        self.entry = entry
        self.kept = False


class CreditCheck:
    """The partner's advertised limits for one transmit direction, and what
    the transmitter has consumed, in the specification's modular counts."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.limit = {}
        self.consumed = {}
        self.seen = False

    def advertise(self, kind, cls, hdr, data):
        self.seen = True
        if kind == "init1" or kind == "init2":
            if (cls, "hdr") in self.limit or (cls, "init") in self.limit:
                return
            self.limit[(cls, "init")] = True
            self.limit[(cls, "hdr")] = None if hdr == 0 else hdr
            self.limit[(cls, "data")] = None if data == 0 else data
            self.consumed[(cls, "hdr")] = 0
            self.consumed[(cls, "data")] = 0
            return
        if self.limit.get((cls, "hdr")) is not None:
            self.limit[(cls, "hdr")] = hdr
        if self.limit.get((cls, "data")) is not None:
            self.limit[(cls, "data")] = data

    def available(self, cls, field):
        limit = self.limit.get((cls, field))
        if limit is None:
            return None
        return (limit - self.consumed[(cls, field)]) % FIELD[field]

    def consume(self, cls, data):
        """Count one TLP; returns the fields whose limit it exceeded."""
        if (cls, "init") not in self.limit:
            return ["no InitFC seen"] if self.seen else []
        exceeded = []
        for field, amount in (("hdr", 1), ("data", data)):
            self.consumed[(cls, field)] = (self.consumed[(cls, field)] + amount) % FIELD[field]
            limit = self.limit[(cls, field)]
            if limit is None or not amount:
                continue
            if (limit - self.consumed[(cls, field)]) % FIELD[field] > FIELD[field] // 2:
                exceeded.append(field)
        return exceeded


class HostMemory:
    """Bytes the host must hold after the run. Writes of one source land in
    its order, so its last write wins; writes of different sources to one
    byte are unordered, and any source's last value is allowed."""

    def __init__(self):
        self.last = {}

    def write(self, source, address, data, byte_enables):
        for offset, value in enumerate(data):
            if byte_enables[offset]:
                self.last.setdefault(address + offset, {})[source] = value

    def allowed(self, address):
        values = self.last.get(address)
        return None if values is None else set(values.values())


def write_byte_enables(tlp):
    count = 4 * tlp.length_dw
    enables = [True] * count
    first, last = tlp.first_be, tlp.last_be
    for lane in range(4):
        enables[lane] = bool(first >> lane & 1)
    if tlp.length_dw > 1:
        for lane in range(4):
            enables[count - 4 + lane] = bool(last >> lane & 1)
    return enables


class SwitchModel:
    """Transaction model of the switch, fed with what crosses its port
    boundaries. It keeps what every egress owes, checks each TLP that
    leaves, and collects violations as short texts."""

    def __init__(self, slots=8, quarantine_cycles=QUARANTINE_CYCLES, strict_binding=True):
        self.slots = slots
        self.quarantine_cycles = quarantine_cycles
        self.strict_binding = strict_binding
        # set by a test that injects uncorrectable memory errors, so a TLP
        # may leave poisoned with any payload in place of its clean copy
        self.poison_allowed = False
        # slot tables whose rows fail their check, answered with Completer Abort
        self.damaged_tables = set()
        self.ports = list(UP_PORTS) + [f"DS{k}" for k in range(slots)]
        self.config = SwitchConfig(slots)
        self.violations = []
        self.counts = Counter()
        self.figures = {}
        self.memory = HostMemory()
        self.cycle = 0
        self.number = 0
        self.reset(0, initial=True)

    # bookkeeping

    def violation(self, cycle, port, text):
        self.violations.append(f"cycle {cycle} {port}: {text}")

    def _new_record(self, ingress, target, tlp, out, cycle, kind="forward", state="pending"):
        self.number += 1
        record = Record(self.number, ingress, target, tlp, out, cycle, kind, state)
        self.records[record.number] = record
        if kind in ("forward", "replay"):
            self.index[target][out.raw].append(record)
            if out.cls == CLS_P and state == "pending":
                self.flow_posted[record.flow][record.number] = record
            if out.is_completion:
                self.cpl_order[(record.flow, out.key)].append(record)
        elif kind == "synth":
            self.synth_index[target][out.key].append(record)
        return record

    def _retire(self, record, state):
        record.state = state
        self.flow_posted[record.flow].pop(record.number, None)

    def reset(self, cycle, initial=False):
        """Core reset: everything in flight is lost, every slot is contained."""
        if not initial:
            for record in self.records.values():
                if record.state == "pending":
                    record.state = "lost"
            self.counts["reset"] += 1
        self.records = OrderedDict()
        self.index = defaultdict(lambda: defaultdict(list))
        self.synth_index = defaultdict(lambda: defaultdict(list))
        self.flow_posted = defaultdict(OrderedDict)
        self.cpl_order = defaultdict(list)
        self.sent_record = {}
        self.next_seq = {}
        self.sent_raw = defaultdict(dict)
        self.ledger = {}
        self.tables = {"UP": {}}
        for k in range(self.slots):
            self.tables[f"DS{k}"] = {}
        self.unacked = {port: [] for port in self.ports}
        self.recent_acks = {port: [] for port in UP_PORTS}
        self.last_nak = {}
        self.late_acked = set()
        self.link_up = {port: False for port in self.ports}
        self.tx_credit = {port: CreditCheck() for port in self.ports}
        self.rx_credit = {port: CreditCheck() for port in self.ports}
        self.contained = [True] * self.slots
        self.contained_at = [-CONTAIN_SLACK - 1] * self.slots
        self.in_hot_reset = set()
        self.config.reset()
        self.bind = {}
        self.directed = {}
        self.moving = {}
        self.replay_queue = []
        self.replay_target = None
        self.replay_sent = False
        self.replay_started = None
        self.reissues = OrderedDict()
        self.late_reissues = {}
        self.held = set()
        self.held_np = set()
        self.dead_paths = set()
        self.down_at = {}
        self.peer_waits = {port: [] for port in UP_PORTS}
        self.peer_parked = {port: [] for port in UP_PORTS}

    # binding of upstream sources

    def bound_path(self, source):
        if source in self.bind:
            return self.bind[source]
        if source == "MGMT":
            return self.config.mgmt_path
        slot = slot_of(source)
        return self.config.slot_path(slot)

    def _configured_path(self, source):
        if source == "MGMT":
            return self.config.mgmt_path
        return self.config.slot_path(slot_of(source))

    def target_path(self, source):
        """The path a source belongs on: a directed move's, else the
        redundancy mode's."""
        return self.directed.get(source, self._configured_path(source))

    def directed_move(self, cycle, source, path):
        """A MOVE command. It takes effect when the old path's TLPs of the
        source are acknowledged, so until the source's first TLP on the
        new path either path is allowed."""
        if not self.link_up[UP_PORTS[path]]:
            self.counts["move_rejected"] += 1
            return
        self.directed[source] = path
        self._start_move(source, path)

    def _start_move(self, source, path):
        old = self.bound_path(source)
        if old == path:
            self.moving.pop(source, None)
            return
        self.moving[source] = (old, path)
        self.counts["move"] += 1

    def _targets_changed(self, before, mode_changed):
        """A mode or affinity write ends the directed moves it touches, and
        a source bound elsewhere by a failover or a move moves back."""
        for source in self._upstream_sources():
            if mode_changed or before[source] != self._configured_path(source):
                self.directed.pop(source, None)
            target = self.target_path(source)
            if (source in self.bind and self.bind[source] != target
                    and self.link_up[UP_PORTS[target]] and target not in self.dead_paths):
                self._start_move(source, target)

    def _moved_on(self, port, cycle, source):
        """A TLP of a moving source left on `port`. Its first TLP on the
        new path ends the move."""
        old, new = self.moving[source]
        if UP_PORTS.index(port) != new:
            return
        old_port = UP_PORTS[old]
        waiting = [seq for seq, _ in self.unacked[old_port]
                   if getattr(self.sent_record.get((old_port, seq)), "ingress", None) == source]
        if waiting:
            self.violation(cycle, port, f"{source} moved to {port} while {len(waiting)} of its TLPs on "
                                        f"{old_port} were unacknowledged")
        self.bind[source] = new
        del self.moving[source]
        self.counts["move_done"] += 1

    def _survivor(self, path):
        other = 1 - path
        return other if self.link_up[UP_PORTS[other]] else None

    # events

    def event(self, item):
        kind = item["ev"]
        cycle = item.get("cycle", self.cycle)
        self.cycle = max(self.cycle, cycle)
        waits = self._peer_holding()
        if kind == "tlp":
            self.tlp(item["port"], item["dir"], cycle, bytes.fromhex(item["tlp"]),
                     seq=item.get("seq"), status=item.get("status", "good"))
        elif kind == "ack":
            self.ack(item["port"], cycle, item["seq"], item.get("kind", "ack"))
        elif kind == "fc":
            self.fc(item["port"], item["dir"], cycle, item["kind"], item["cls"], item["hdr"], item["data"])
        elif kind == "link":
            self.link(item["port"], cycle, item["up"], item.get("seq", 0))
        elif kind == "cfg":
            self.configure(cycle, item)
        elif kind == "cfg_write":
            self.config_write(cycle, item["function"], item["offset"], item["value"], item.get("be", 0xF))
        elif kind == "contain":
            self.contain(cycle, item["slot"], item.get("cause", "event"))
        elif kind == "release":
            self.release(cycle, item["slot"])
        elif kind == "reset":
            self.reset(cycle)
        elif kind == "hot_reset":
            self.hot_reset(cycle)
        elif kind == "allow_poison":
            self.poison_allowed = True
        elif kind == "damaged_rows":
            self.damaged_tables.add(item["port"])
        elif kind == "fault_drop":
            self.fault_drop(cycle, bytes.fromhex(item["tlp"]), item.get("note", "memory fault"))
        elif kind == "held_lost":
            self.held_lost(cycle, bytes.fromhex(item["tlp"]))
        elif kind == "drain_timeout":
            self.drain_timeout(cycle, item["port"])
        elif kind == "fault_abort":
            self.fault_abort(cycle, bytes.fromhex(item["tlp"]), item.get("note", "damaged header"))
        elif kind == "bind":
            self.directed_move(cycle, item["source"], item["path"])
        elif kind == "host_mem":
            self.check_memory(cycle, item["addr"], bytes.fromhex(item["data"]))
        elif kind == "completion_timeout":
            self.completion_timeout(cycle, item["port"], item["requester"], item["tag"])
        elif kind == "end":
            self.finish(cycle, item.get("quiescent", True))
        elif kind == "note":
            if "hot_reset" in item:
                self.slot_hot_reset(cycle, slot_of(item["port"]), item["hot_reset"])
        elif kind == "meta":
            pass
        else:
            self.violation(cycle, "-", f"unknown trace event {kind}")
        if waits or self._peer_holding():
            self._settle_peer_waits(cycle)

    def configure(self, cycle, fields):
        self.config.set_fields(fields)
        for slot in fields.get("release", []):
            self.release(cycle, slot)

    def config_write(self, cycle, function, offset, value, byte_enable=0xF):
        before = {source: self._configured_path(source) for source in self._upstream_sources()}
        mode = self.config.mode
        pulses = self.config.write(function, offset, value, byte_enable)
        self._targets_changed(before, mode != self.config.mode)
        for kind, slot in pulses:
            if kind == "release":
                self.release(cycle, slot)
            else:
                self.counts["quiesce"] += 1

    def fc(self, port, direction, cycle, kind, cls, hdr, data):
        if isinstance(cls, str):
            cls = CLASS_NAMES.index(cls)
        if direction == "rx":
            self.tx_credit[port].advertise(kind, cls, hdr, data)
        else:
            self.rx_credit[port].advertise(kind, cls, hdr, data)

    def ack(self, port, cycle, seq, kind="ack"):
        if kind == "nak":
            self.last_nak[port] = cycle
        log = self.unacked[port]
        while log and (seq - log[0][0]) % SEQ_MOD < SEQ_MOD // 2:
            logged_seq, tlp = log.pop(0)
            record = self.sent_record.get((port, logged_seq))
            if record is not None and port in UP_PORTS:
                record.acked = cycle
            if port in self.recent_acks:
                self.recent_acks[port].append((cycle, tlp.raw))
        if port in self.recent_acks:
            recent = self.recent_acks[port]
            while recent and cycle - recent[0][0] > LATE_ACK_CYCLES:
                recent.pop(0)

    def link(self, port, cycle, up, seq=0):
        if self.link_up[port] == up:
            return
        self.link_up[port] = up
        self.next_seq[port] = seq
        self.sent_raw[port] = {}
        self.tx_credit[port].reset()
        self.rx_credit[port].reset()
        if port in UP_PORTS:
            if up:
                self._path_up(port, cycle)
            else:
                self._path_down(port, cycle)
            return
        slot = slot_of(port)
        if up:
            self.unacked[port] = []
            self._forget_old_epoch(port)
            return
        self.unacked[port] = []
        self.counts["slot_link_down"] += 1
        if self.contained[slot]:
            return
        bridge = self.config.dsp[slot]
        if bridge.link_disable or bridge.secondary_bus_reset or slot in self.in_hot_reset:
            # a link that software takes down is no Surprise Down
            self.counts["slot_link_disabled"] += 1
            self._fail_slot(cycle, slot, CPL_UR)
            return
        if self.config.slot_triggers(slot) & TRIG_LINK:
            self.contain(cycle, slot, "link")
        elif not self._uncorrectable(cycle, slot, UNC_SURPRISE_DOWN):
            self._fail_slot(cycle, slot, CPL_UR)

    # tlps

    def tlp(self, port, direction, cycle, data, seq=None, status="good"):
        self.cycle = max(self.cycle, cycle)
        if direction == "rx":
            if status != "good":
                self.counts[f"rx_{status}"] += 1
                return
            self._receive(port, cycle, Tlp(data))
        else:
            if status == "nullified":
                self.counts["tx_nullified"] += 1
                return
            if status != "good":
                self.violation(cycle, port, f"switch sent a TLP with status {status}")
                return
            self._transmit(port, cycle, Tlp(data), seq)

    # ingress

    def _malformed(self, port, tlp):
        raw_len = len(tlp.raw)
        expected = 4 * tlp.header_dw + 4 * (tlp.length_dw if tlp.has_data else 0) + (4 if tlp.td else 0)
        if raw_len != expected:
            return f"length {raw_len} bytes, header says {expected}"
        if tlp.has_data and tlp.cls != CLS_NP or tlp.is_completion:
            mps = self._ingress_bridge(port).mps_bytes
            if tlp.has_data and 4 * tlp.length_dw > mps:
                return f"payload {4 * tlp.length_dw} bytes above Max Payload Size {mps}"
        if tlp.fmt == 0b100:
            return "TLP prefix"
        if tlp.is_atomic:
            # operand sizes and natural alignment of AtomicOp requests
            sizes = (2, 4, 8) if tlp.type == TYPE_CAS else (1, 2)
            if tlp.length_dw not in sizes:
                return f"AtomicOp with {tlp.length_dw} dwords"
            operand = 4 * tlp.length_dw // (2 if tlp.type == TYPE_CAS else 1)
            if tlp.address % operand:
                return f"AtomicOp address {tlp.address:#x} not aligned to {operand} bytes"
        return None

    def _ingress_bridge(self, port):
        slot = slot_of(port)
        return self.config.usp if slot is None else self.config.dsp[slot]

    def _receive(self, port, cycle, tlp):
        slot = slot_of(port)
        exceeded = self.rx_credit[port].consume(tlp.cls, tlp.data_credits)
        if exceeded:
            self.violation(cycle, port, f"partner overran the switch's {CLASS_NAMES[tlp.cls]} "
                                        f"{'/'.join(exceeded)} credits")
        if slot is not None and self.contained[slot]:
            if cycle - self.contained_at[slot] <= CONTAIN_SLACK:
                # the ingress stops only once the trigger has taken effect
                self.counts["rx_after_trigger"] += 1
                for record in self._route(port, cycle, tlp):
                    if record.state == "pending":
                        self._retire(record, "optional")
                    if record.ledger is not None:
                        record.ledger.done = True
                        record.ledger.forgiven = True
                return
            self.counts["rx_contained"] += 1
            return
        reason = self._malformed(port, tlp)
        if reason:
            self.counts["malformed"] += 1
            if slot is not None and self.config.slot_triggers(slot) & TRIG_MAL:
                self.contain(cycle, slot, "malformed")
            elif slot is not None:
                self._uncorrectable(cycle, slot, UNC_MALFORMED)
            return
        poisoned_trigger = slot is not None and tlp.ep and (
            self.config.slot_triggers(slot) & TRIG_POIS
            or self.config.slot_triggers(slot) & TRIG_UNC and self.config.dsp[slot].unmasked(UNC_POISONED))
        records = self._route(port, cycle, tlp)
        if poisoned_trigger:
            for record in records:
                if record.state == "pending":
                    self._retire(record, "optional")
            self.contain(cycle, slot, "poisoned")

    def _requester_port(self, tlp):
        target = self._completion_target(None, tlp)
        return "UP" if target == "MGMT" else target

    def _add_request(self, port, cycle, tlp, record, target):
        requester = logical(port)
        key = (requester,) + tlp.key
        old = self.ledger.get(key)
        home = self._requester_port(tlp)
        if home != requester:
            # a copy that the host turned back down, of a re-issue too, is
            # the requester's own request and owes the host nothing, also
            # once the requester has its answer
            reflected = self.ledger.get((home,) + tlp.key)
            if reflected is not None:
                self.counts["reflected_request"] += 1
                return reflected
        if old is not None and not old.done:
            self.violation(cycle, port, f"requester reused tag {tlp.tag} of {bdf_text(tlp.requester_id)} "
                                        "while its request was outstanding")
        ledger = Ledger(requester, tlp.key, tlp.request_byte_count(), record, target)
        self.ledger[key] = ledger
        if record is not None:
            record.ledger = ledger
        return ledger

    def _synth(self, port, cycle, request, statuses, state="pending", note=""):
        target = logical(port)
        record = self._new_record("SW", target, request, request, cycle, kind="synth", state=state)
        record.statuses = set(statuses)
        record.note = note
        return record

    def _complete_here(self, port, cycle, tlp, status, note):
        """The switch completes a non-posted request itself."""
        self._add_request(port, cycle, tlp, None, "SW")
        self._synth(port, cycle, tlp, {status}, note=note)
        self.counts[f"switch_{STATUS_NAMES[status]}"] += 1

    def _route(self, port, cycle, tlp):
        if tlp.is_completion:
            return self._route_completion(port, cycle, tlp)
        if tlp.is_message:
            return self._route_message(port, cycle, tlp)
        if tlp.is_cfg:
            return self._route_cfg(port, cycle, tlp)
        return self._route_address(port, cycle, tlp)

    def _forward(self, port, cycle, tlp, target, out=None, state="pending"):
        record = self._new_record(port, target, tlp, out or tlp, cycle, state=state)
        if tlp.cls == CLS_NP:
            self._add_request(port, cycle, tlp, record, target)
        if tlp.is_mem_write and target == "UP":
            self.memory.write(port, tlp.address, tlp.payload, write_byte_enables(tlp))
        if target.startswith("DS"):
            slot = slot_of(target)
            if self.contained[slot] or not self.link_up[target]:
                self._to_failed_slot(record, cycle, slot)
        return [record]

    def _to_failed_slot(self, record, cycle, slot):
        """A request that reaches a contained or down slot."""
        if record.cls == CLS_NP:
            self._retire(record, "drop")
            status = self._failed_status(slot, record.out)
            ledger = record.ledger
            if ledger is not None:
                self._synth(record.ingress, cycle, record.out, {status}, note="failed slot")
        else:
            self._retire(record, "drop")

    def _failed_status(self, slot, tlp):
        if not self.contained[slot] or tlp.is_cfg:
            return CPL_UR
        return CPL_CA if self.config.slot_status(slot) == "CA" else CPL_UR

    def _route_address(self, port, cycle, tlp):
        slot = slot_of(port)
        config = self.config
        address = tlp.address
        io = tlp.is_io
        if io:
            claims = [k for k in range(self.slots) if config.dsp[k].io_enable and config.dsp[k].claims_io(address)]
        else:
            claims = [k for k in range(self.slots)
                      if config.dsp[k].memory_enable and config.dsp[k].claims_memory(address)]
        if slot is None:
            if claims:
                return self._forward(port, cycle, tlp, f"DS{claims[0]}")
            return self._unroutable(port, cycle, tlp, "no downstream window claims the address")
        bridge = config.dsp[slot]
        acs = bridge.acs
        if not bridge.bus_master:
            return self._unroutable(port, cycle, tlp, "Bus Master Enable is clear")
        if tlp.type == TYPE_MEM_LK:
            return self._unroutable(port, cycle, tlp, "locked request from a slot")
        if acs & ACS_SV and tlp.cls != CLS_CPL and not bridge.bus_in_range(tlp.requester_id >> 8):
            return self._acs_violation(port, cycle, tlp, "source validation")
        if acs & ACS_TB and (tlp.dw[0] >> 10 & 3):
            return self._acs_violation(port, cycle, tlp, "translation blocking")
        if slot in claims:
            return self._unroutable(port, cycle, tlp, "address in its own slot's window")
        if claims:
            if acs & ACS_RR:
                self.counts["acs_redirect"] += 1
                return self._forward(port, cycle, tlp, "UP")
            return self._forward(port, cycle, tlp, f"DS{claims[0]}")
        usp = config.usp
        if not io and usp.claims_memory(address) or io and usp.claims_io(address):
            return self._unroutable(port, cycle, tlp, "address in the switch's window but no slot")
        return self._forward(port, cycle, tlp, "UP")

    def _unroutable(self, port, cycle, tlp, why):
        self.counts["unsupported"] += 1
        if tlp.cls == CLS_NP:
            self._complete_here(port, cycle, tlp, CPL_UR, why)
        self._slot_error(port, cycle, UNC_UNSUPPORTED)
        return []

    def _acs_violation(self, port, cycle, tlp, why):
        self.counts["acs_violation"] += 1
        if tlp.cls == CLS_NP:
            self._complete_here(port, cycle, tlp, CPL_CA, f"ACS {why}")
        self._slot_error(port, cycle, UNC_ACS)
        return []

    def _slot_error(self, port, cycle, bit):
        slot = slot_of(port)
        if slot is not None:
            self._uncorrectable(cycle, slot, bit)

    def _uncorrectable(self, cycle, slot, bit):
        """An uncorrectable error that slot k's ingress or link reports in
        its own bridge contains the slot when the policy enables that
        trigger and the bridge's AER mask leaves the error unmasked."""
        if not self.config.slot_triggers(slot) & TRIG_UNC or not self.config.dsp[slot].unmasked(bit):
            return False
        if bit in (UNC_UNSUPPORTED, UNC_ACS) and not self.config.slot_ctl[slot] & SLOT_TRIG_REQ:
            return False
        self.contain(cycle, slot, "uncorrectable")
        return True

    def _route_cfg(self, port, cycle, tlp):
        config = self.config
        if port not in UP_PORTS:
            return self._unroutable(port, cycle, tlp, "configuration request from a slot")
        target = tlp.target_id
        bus, device, function = target >> 8, target >> 3 & 0x1F, target & 7
        if tlp.type & 1 == 0:
            if function != 0:
                return self._unroutable(port, cycle, tlp, "no such function")
            return self._switch_function(port, cycle, tlp, 0)
        if config.internal_bus and bus == config.internal_bus:
            if device < self.slots and function == 0:
                return self._switch_function(port, cycle, tlp, 1 + device)
            return self._unroutable(port, cycle, tlp, "no such downstream bridge")
        for k in range(self.slots):
            bridge = config.dsp[k]
            if not bridge.bus_in_range(bus):
                continue
            if bus == bridge.secondary:
                if device != 0 and not bridge.ari_forwarding:
                    return self._unroutable(port, cycle, tlp, "Device Number not zero on a slot bus")
                return self._forward(port, cycle, tlp, f"DS{k}", out=convert_type1(tlp))
            return self._forward(port, cycle, tlp, f"DS{k}")
        return self._unroutable(port, cycle, tlp, "bus not below the switch")

    def _switch_function(self, port, cycle, tlp, function):
        if tlp.length_dw != 1 or tlp.last_be or (tlp.has_data and tlp.ep):
            return self._unroutable(port, cycle, tlp, "configuration request the switch does not take")
        if tlp.has_data and function == 0 and tlp.type & 1 == 0:
            self.config.usp.bus_captured = tlp.target_id >> 8
            self.config.usp.device_captured = tlp.target_id >> 3 & 0x1F
        self._add_request(port, cycle, tlp, None, "MGMT")
        self._synth(port, cycle, tlp, {CPL_SC}, note="switch configuration")
        if tlp.has_data:
            self.config_write(cycle, function, tlp.cfg_register, cfg_payload(tlp), tlp.first_be)
        self.counts["switch_config"] += 1
        return []

    def _route_message(self, port, cycle, tlp):
        routing = tlp.routing
        slot = slot_of(port)
        if routing == 1:
            return self._route_address(port, cycle, tlp)
        if slot is None:
            if routing == MRT_BCAST:
                records = []
                for k in range(self.slots):
                    target = f"DS{k}"
                    if self.contained[k] or not self.link_up[target]:
                        continue
                    records.extend(self._forward(port, cycle, tlp, target))
                return records
            if routing == MRT_ID:
                return self._route_by_id(port, cycle, tlp, tlp.target_id)
            self.counts["message_terminated"] += 1
            return []
        if routing == MRT_TO_RC:
            if tlp.message_code in INTX_CODES:
                self.counts["intx_collected"] += 1
                return []
            if 0x30 <= tlp.message_code <= 0x33:
                return self._forward_error_message(port, cycle, tlp)
            return self._forward(port, cycle, tlp, "UP")
        if routing == MRT_GATHER and tlp.message_code == MSG_PME_TO_ACK:
            self.counts["pme_to_ack"] += 1
            return []
        if routing == MRT_ID:
            return self._route_by_id(port, cycle, tlp, tlp.target_id)
        self.counts["message_terminated"] += 1
        return []

    def _forward_error_message(self, port, cycle, tlp):
        # the bridge is the one whose bus range holds the requester bus,
        # whichever slot the message came in on
        bus = tlp.requester_id >> 8
        bridges = [bridge for bridge in self.config.dsp if bridge.bus_in_range(bus)]
        if bridges and bridges[0].serr_enable and self.config.usp.serr_enable:
            self.counts["error_message_forwarded"] += 1
            return self._forward(port, cycle, tlp, "UP")
        self.counts["error_message_dropped"] += 1
        record = self._new_record(port, "UP", tlp, tlp, cycle, state="drop")
        record.note = "SERR# Enable clear or no bridge for its bus"
        return [record]

    def _route_by_id(self, port, cycle, tlp, target_id):
        bus = target_id >> 8
        for k in range(self.slots):
            if self.config.dsp[k].bus_in_range(bus):
                if f"DS{k}" == port:
                    return []
                return self._forward(port, cycle, tlp, f"DS{k}")
        if target_id in self.config.switch_ids():
            return []
        if port in UP_PORTS:
            return []
        return self._forward(port, cycle, tlp, "UP")

    def _completion_target(self, port, tlp):
        bus = tlp.requester_id >> 8
        for k in range(self.slots):
            if self.config.dsp[k].bus_in_range(bus):
                return f"DS{k}"
        if tlp.requester_id in self.config.switch_ids():
            return "MGMT"
        return "UP"

    def _route_completion(self, port, cycle, tlp):
        target = self._completion_target(port, tlp)
        slot = slot_of(port)
        if target == logical(port) or target == "MGMT":
            self.counts["stale"] += 1
            self._slot_error(port, cycle, UNC_UNEXPECTED_CPL)
            return []
        tables = ["UP"] if slot is None else [port]
        if slot is not None and target.startswith("DS"):
            if self.config.dsp[slot].acs & ACS_CR and not tlp.ro:
                target = "UP"
            else:
                tables.append("UP")
        if slot is None:
            queue = self.peer_waits[port]
            entry = None if queue else self._peer_must_wait(tlp, cycle)
            if entry is not None and len(self.peer_parked[port]) < PEER_PARK_SLOTS:
                record = self._new_record(port, target, tlp, tlp, cycle, state="waiting")
                self.peer_parked[port].append(PeerWait(record, cycle, entry))
                self.counts["peer_wait"] += 1
                self.counts["peer_parked"] += 1
                return [record]
            if queue or entry is not None:
                # the lookup stops the ingress, so completions behind the
                # waiting part are looked up only once it has passed or gone
                record = self._new_record(port, target, tlp, tlp, cycle, state="waiting")
                queue.append(PeerWait(record, None if entry is None else cycle, entry))
                if entry is not None:
                    self.counts["peer_wait"] += 1
                return [record]
        results = [self._lookup(table, cycle, tlp, port) for table in tables]
        if "hit" in results:
            return self._forward(port, cycle, tlp, target)
        if "optional" in results:
            return self._forward(port, cycle, tlp, target, state="optional")
        self.counts["stale"] += 1
        record = self._new_record(port, target, tlp, tlp, cycle, state="drop")
        record.note = "stale completion"
        self._slot_error(port, cycle, UNC_UNEXPECTED_CPL)
        return []

    # later parts of redirected peer reads at the upstream lookups

    def _peer_holding(self):
        return any(self.peer_waits[port] or self.peer_parked[port] for port in UP_PORTS)

    def _peer_entry(self, tlp, cycle):
        """The live upstream entry a part of a redirected peer read may wait
        on: tracked, re-issued or not, and neither written off nor
        quarantined."""
        entry = self._entry("UP", tlp.key, cycle)
        if entry is None or entry.quarantined or entry.written_off:
            return None
        return entry

    def _older_than_entry(self, record, cycle):
        """A completion received before the request that now holds its key
        belongs to an earlier request with that key."""
        entry = self._entry("UP", record.out.key, cycle)
        return entry is not None and entry.record.number > record.number

    def _peer_must_wait(self, tlp, cycle):
        """The entry a completion that the host turned back from a peer below
        the switch waits on, when its read still expects more bytes than its
        Byte Count."""
        if tlp.status != CPL_SC or not self.config.usp.bus_in_range(tlp.completer_id >> 8):
            return None
        entry = self._peer_entry(tlp, cycle)
        if entry is None or entry.remaining <= tlp.byte_count:
            return None
        return entry

    def _settle_peer_waits(self, cycle):
        """Let a waiting part go once the earlier parts have been counted, drop
        it once its read can no longer take it, and look up the completions
        behind it in their ingress order."""
        for port in UP_PORTS:
            parked = self.peer_parked[port]
            for held in list(parked):
                if not self._peer_still_waits(held, cycle):
                    parked.remove(held)
            queue = self.peer_waits[port]
            while queue:
                held = queue[0]
                record = held.record
                if held.since is None:
                    if self._older_than_entry(record, cycle):
                        queue.pop(0)
                        self._peer_stale(cycle, record, "stale: received before the request that now "
                                                        "holds its key")
                        continue
                    entry = self._peer_must_wait(record.out, cycle)
                    if entry is not None:
                        held.since = cycle
                        held.entry = entry
                        self.counts["peer_wait"] += 1
                    else:
                        queue.pop(0)
                        self._peer_lookup(port, cycle, record)
                        continue
                elif not self._peer_still_waits(held, cycle):
                    queue.pop(0)
                    continue
                if len(parked) >= PEER_PARK_SLOTS:
                    break
                queue.pop(0)
                parked.append(held)
                self.counts["peer_parked"] += 1

    def _peer_still_waits(self, held, cycle):
        """Whether a waiting part still waits; a part that no longer does
        passes its lookup or is dropped. A new request with the read's key
        replaces the entry, and the part never counts toward it."""
        record = held.record
        tlp = record.out
        entry = self._peer_entry(tlp, cycle)
        if entry is held.entry and entry.remaining > tlp.byte_count:
            return True
        if entry is not held.entry or entry.remaining != tlp.byte_count:
            self._peer_stale(cycle, record, "stale: its read was answered, written off or replaced by a new "
                                            "request while it waited")
            return False
        self.counts["peer_wait_passed"] += 1
        self._peer_lookup(held.record.ingress, cycle, record)
        return False

    def _peer_lookup(self, port, cycle, record):
        result = self._lookup("UP", cycle, record.out, port)
        if result == "hit":
            record.state = "pending"
        elif result == "optional":
            record.state = "optional"
        else:
            self._peer_stale(cycle, record, "stale completion")

    def _peer_stale(self, cycle, record, note):
        self._retire(record, "drop")
        record.note = note
        self.counts["stale"] += 1

    def _peer_keep(self, port, cycle):
        """A DL-down of an upstream port keeps the parts set aside or waiting
        there whose reads are tracked on a live path. The TLPs that its link
        delivered behind a kept part that waits at the lookup are discarded,
        also once the link has returned."""
        for held in self.peer_parked[port]:
            self._peer_mark_kept(held, port, cycle)
        queue = self.peer_waits[port]
        if not queue:
            return
        for held in queue:
            if held.since is None and not self._older_than_entry(held.record, cycle):
                entry = self._peer_must_wait(held.record.out, cycle)
                if entry is not None:
                    held.since = cycle
                    held.entry = entry
                    self.counts["peer_wait"] += 1
            if held.since is not None:
                self._peer_mark_kept(held, port, cycle)
        head = queue[0]
        if not head.kept:
            return
        for held in queue[1:]:
            if not held.kept:
                self._peer_discard_behind(held.record)
        queue[:] = [held for held in queue if held.kept]
        for record in self.records.values():
            if record.ingress == port and record.state == "pending" and record.number > head.record.number:
                self._peer_discard_behind(record)

    def _peer_mark_kept(self, held, port, cycle):
        entry = held.entry
        if entry is None or entry.path is None or UP_PORTS[entry.path] == port:
            return
        if held.kept or entry.path in self.dead_paths or not self.link_up[UP_PORTS[entry.path]]:
            return
        held.kept = True
        self.counts["peer_kept"] += 1

    def _peer_discard_behind(self, record):
        self._retire(record, "drop")
        record.note = "received on a dead link behind a kept part"
        self.counts["discarded_behind_kept"] += 1
        if record.ledger is not None and not record.out.is_completion and not record.ledger.done:
            record.ledger.done = True
            record.ledger.forgiven = True

    def _peer_path_down(self, path):
        """Kept parts whose reads are tracked on a path that goes down are
        discarded by that path's run, ahead of the re-issue."""
        for port in UP_PORTS:
            for queue in (self.peer_parked[port], self.peer_waits[port]):
                for held in queue:
                    if held.kept and held.entry.path == path:
                        self._retire(held.record, "drop")
                        held.record.note = "kept part whose read's path went down"
                        self.counts["kept_discarded"] += 1
                queue[:] = [held for held in queue if held.record.state == "waiting"]


    def completion_timeout(self, cycle, port, requester, tag):
        """The requester's Completion Timeout ends a read that the switch
        will not complete."""
        ledger = self.ledger.get((port, requester, tag))
        if ledger is None or ledger.done:
            self.violation(cycle, port, f"Completion Timeout of tag {tag} of {bdf_text(requester)}, "
                                        "which is not outstanding")
            return
        ledger.done = True
        ledger.forgiven = True
        self.counts["completion_timeout"] += 1

    def _entry(self, table, key, cycle):
        """The entry that holds a key in a table. A quarantined key is
        released once its last copy is older than the quarantine time, and
        its entry is then gone."""
        entry = self.tables[table].get(key)
        if entry is not None and entry.quarantined and cycle - entry.last_copy > self.quarantine_cycles:
            del self.tables[table][key]
            return None
        return entry

    def _lookup(self, table, cycle, tlp, port=None):
        entry = self._entry(table, tlp.key, cycle)
        if entry is None:
            return None
        final = tlp.status != CPL_SC or not tlp.has_data or tlp.byte_count <= _carried(tlp)
        if entry.quarantined:
            if final:
                entry.answers += 1
                self._maybe_end_quarantine(table, entry, cycle)
            return None
        if entry.written_off:
            # the real completion may still win the tracker against the write-off
            if final:
                del self.tables[table][tlp.key]
            return "optional"
        if tlp.status == CPL_SC and tlp.byte_count != entry.remaining:
            if final:
                entry.answers += 1
            return None
        if final:
            entry.remaining = 0
            entry.answers += 1
            if self.reissues.get(tlp.key) is entry:
                self._answered_before_reissue(entry, cycle, port)
            if entry.copies > 1:
                entry.quarantined = True
                self._maybe_end_quarantine(table, entry, cycle)
            else:
                del self.tables[table][tlp.key]
        else:
            entry.remaining -= _carried(tlp)
        return "hit"

    def _maybe_end_quarantine(self, table, entry, cycle):
        if entry.answers >= entry.copies:
            self.tables[table].pop(entry.key, None)

    # egress

    def _same_replay(self, original, replay):
        """A replay equals its original, or after an uncorrectable memory
        error it is the original with EP set and any payload."""
        if original == replay:
            return True
        if not self.poison_allowed or len(original) != len(replay) or not replay[2] & 0x40:
            return False
        size = 4 * Tlp(original).header_dw
        return original[:2] == replay[:2] and original[2] | 0x40 == replay[2] and original[3:size] == replay[3:size]

    def fault_drop(self, cycle, raw, note):
        """A TLP whose descriptor a memory fault made untrustworthy, which the
        switch must drop."""
        for table in self.index.values():
            for record in table.get(raw, []):
                if record.state == "pending":
                    record.note = note
                    self._retire(record, "drop")
                    # a request whose header cannot be trusted is owed no
                    # completion; the requester's completion timeout ends it
                    if record.ledger is not None:
                        record.ledger.done = True

    def fault_abort(self, cycle, raw, note):
        """A non-posted request whose requester ID and tag survived a header
        fault: the switch does not send it and completes it with Completer
        Abort."""
        for table in self.index.values():
            for record in table.get(raw, []):
                if record.state == "pending":
                    record.note = note
                    self._retire(record, "drop")
                    self._synth(record.ingress, cycle, record.out, {CPL_CA}, note=note)

    def _transmit(self, port, cycle, tlp, seq):
        if seq is not None:
            for logged_seq, logged in self.unacked[port]:
                if logged_seq == seq:
                    if not self._same_replay(logged.raw, tlp.raw):
                        self.violation(cycle, port, f"replay of sequence {seq} differs from the original")
                    self.counts["dll_replay"] += 1
                    return
        if seq is not None:
            expected = self.next_seq.get(port, 0)
            if seq != expected:
                earlier = self.sent_raw[port].get(seq)
                if 0 < (expected - seq) % SEQ_MOD <= SEQ_MOD // 2 and earlier is not None:
                    # a replay of a TLP whose ACK overtook it on the wire
                    if not self._same_replay(earlier, tlp.raw):
                        self.violation(cycle, port, f"replay of sequence {seq} differs from the original")
                    self.counts["dll_replay"] += 1
                    return
                self.violation(cycle, port, f"new TLP has sequence {seq}, expected {expected}")
            self.next_seq[port] = (seq + 1) % SEQ_MOD
            self.sent_raw[port][seq] = tlp.raw
        exceeded = self.tx_credit[port].consume(tlp.cls, tlp.data_credits)
        if exceeded:
            self.violation(cycle, port, f"{tlp.describe()} exceeded the partner's {CLASS_NAMES[tlp.cls]} "
                                        f"{'/'.join(exceeded)} credits")
        if seq is not None:
            self.unacked[port].append((seq, tlp))
            self.sent_record.pop((port, seq), None)
        target = logical(port)
        record = None
        if port in UP_PORTS and self.replay_queue and (self.replay_target == port or self._replay_moves(port, tlp)):
            record = self._match_replay(port, cycle, tlp)
            if record is not None:
                self._note_unacked(port, record)
                return
        record = self._match(port, target, cycle, tlp)
        if record is None:
            return
        self._note_unacked(port, record)

    def _note_unacked(self, port, record):
        log = self.unacked[port]
        if log:
            log[-1] = (log[-1][0], record.out)
            self.sent_record[(port, log[-1][0])] = record

    def _replay_moves(self, port, tlp):
        """Both paths came up while both held TLPs, and the switch sends them
        on the other link. That is allowed while the first link has sent
        none, so the oldest owed TLP decides the link."""
        if self.replay_sent or self.replay_target is None or tlp.raw != self.replay_queue[0].out.raw:
            return False
        self.replay_target = port
        return True

    def _match_replay(self, port, cycle, tlp):
        self.replay_sent = True
        head = self.replay_queue[0]
        if head.out.raw != tlp.raw:
            for position, record in enumerate(self.replay_queue):
                if record.out.raw == tlp.raw:
                    self.violation(cycle, port, f"replayed {tlp.describe()} left ahead of "
                                                f"{position} older replayed TLPs")
                    self.replay_queue.pop(position)
                    record.replayed += 1
                    self._first_replay(port, cycle)
                    self._replay_progress(cycle)
                    return record
            return None
        self.replay_queue.pop(0)
        head.replayed += 1
        self.counts["replayed"] += 1
        self._first_replay(port, cycle)
        self._replay_progress(cycle)
        return head

    def _first_replay(self, port, cycle):
        if self.replay_started is None:
            return
        start, bound_applies = self.replay_started
        self.replay_started = None
        latency = cycle - start
        self.figures.setdefault("failover_first_replay_cycles", []).append(latency)
        if latency > FAILOVER_BOUND and bound_applies:
            self.violation(cycle, port, f"first replayed TLP left {latency} cycles after DL-down, "
                                        f"bound {FAILOVER_BOUND}")

    def _replay_progress(self, cycle):
        if not self.replay_queue:
            self.held.clear()

    def _match(self, port, target, cycle, tlp):
        candidates = self.index[target].get(tlp.raw, [])
        live = [record for record in candidates if record.state in ("pending", "optional")]
        if live:
            chosen = None
            for record in live:
                if self._order_problem(record) is None:
                    chosen = record
                    break
            if chosen is None:
                chosen = live[0]
            self._sent(port, cycle, chosen)
            return chosen
        if tlp.is_completion:
            record = self._match_synth(port, target, cycle, tlp)
            if record is not None:
                return record
        if tlp.is_mem_read and port in UP_PORTS and tlp.key in self.reissues:
            return self._match_reissue(port, cycle, tlp)
        if tlp.is_mem_read and port in UP_PORTS and tlp.key in self.late_reissues:
            return self._match_late_reissue(port, cycle, tlp)
        if self.poison_allowed and tlp.ep:
            record = self._match_poisoned(target, tlp)
            if record is not None:
                self.counts["poisoned_forward"] += 1
                self._sent(port, cycle, record)
                return record
        waiting = [record for record in candidates if record.state == "waiting"]
        if waiting:
            record = waiting[0]
            self.violation(cycle, port, f"{tlp.describe()} left while it waited at the upstream lookup")
            for queue in list(self.peer_waits.values()) + list(self.peer_parked.values()):
                queue[:] = [held for held in queue if held.record is not record]
            self._sent(port, cycle, record)
            return record
        dropped = [record for record in candidates if record.state == "drop"]
        if dropped:
            record = dropped[0]
            self.violation(cycle, port, f"{tlp.describe()} left but must be dropped ({record.note or 'dropped'})")
            record.state = "sent"
            return record
        replayed = [record for record in candidates if record.state == "sent" and record.replayed]
        if port in UP_PORTS and candidates and all(record.state == "sent" for record in candidates):
            owed = self._was_unacked_on_dead_path(tlp) or tlp.raw in self.late_acked
            if owed:
                self.counts["duplicate_after_failover"] += 1
                return candidates[0]
            if replayed:
                # a copy that committed on the destination is held there
                # alone, so the source never sends it once more
                if all(record.acked is not None for record in candidates):
                    self.violation(cycle, port, f"{tlp.describe()} left again after the host acknowledged it")
                else:
                    self.violation(cycle, port, f"{tlp.describe()} left again although no dead path held it")
                self.counts["duplicate_after_failover"] += 1
                return candidates[0]
        if tlp.is_message and tlp.requester_id in self.config.switch_ids():
            self.counts["switch_message"] += 1
            return None
        if candidates:
            self.violation(cycle, port, f"{tlp.describe()} left twice")
            return None
        self.violation(cycle, port, f"unexpected {tlp.describe()}")
        return None

    def _match_poisoned(self, target, tlp):
        size = 4 * tlp.header_dw
        header = bytearray(tlp.raw[:size])
        header[2] &= ~0x40
        for raw, records in self.index[target].items():
            if len(raw) != len(tlp.raw) or raw[:size] != bytes(header):
                continue
            for record in records:
                if record.state in ("pending", "optional"):
                    return record
        return None

    def _was_unacked_on_dead_path(self, tlp):
        return any(record.out.raw == tlp.raw for record in self.replay_queue)

    def _order_problem(self, record):
        """The older pending TLP of the same flow that `record` may not pass."""
        tlp = record.out
        posted = self.flow_posted.get(record.flow)
        if posted:
            older = []
            for other in posted.values():
                if other.stamp >= record.stamp:
                    break
                if other.state == "pending":
                    older.append(other)
            if older:
                if tlp.cls == CLS_P:
                    if not tlp.ro:
                        return older[0]
                elif tlp.cls == CLS_CPL and tlp.ro:
                    pass
                elif tlp.ido:
                    own = tlp.completer_id if tlp.is_completion else tlp.requester_id
                    ids = {other.out.requester_id for other in older}
                    if len(ids) != 1 or own in ids:
                        return older[0]
                else:
                    return older[0]
        if tlp.is_completion:
            for other in self._pending_completions(record):
                return other
        return None

    def _pending_completions(self, record):
        key = record.out.key
        for other in self.cpl_order.get((record.flow, key), ()):
            if other.stamp < record.stamp and other.state == "pending" and not self._later_part(other, record):
                yield other

    @staticmethod
    def _later_part(other, record):
        """A later part of a redirected peer read that an upstream ingress set
        aside is passed by the earlier part received behind it."""
        if other.ingress not in UP_PORTS or other.out.status != CPL_SC or record.out.status != CPL_SC:
            return False
        return other.out.byte_count < record.out.byte_count

    def _sent(self, port, cycle, record):
        problem = self._order_problem(record)
        if problem is not None:
            self.violation(cycle, port, f"{record.out.describe()} from {record.ingress} passed "
                                        f"{problem.out.describe()} of the same flow")
        self._retire(record, "sent")
        record.sent_on = port
        record.sent_cycle = cycle
        self.counts[f"sent_{CLASS_NAMES[record.cls]}"] += 1
        if port in UP_PORTS:
            self._check_binding(port, cycle, record)
        if record.cls == CLS_NP:
            self._track(port, cycle, record)
        if record.out.is_completion:
            self._deliver_completion(port, cycle, record.out)

    def _check_binding(self, port, cycle, record):
        source = record.ingress
        if source in UP_PORTS or record.note == IN_FLIGHT_AT_HOT_RESET:
            # a hot reset touches neither upstream link, and what was in
            # flight at it may leave on either path
            return
        path = UP_PORTS.index(port)
        moving = source in self.moving
        if moving:
            self._moved_on(port, cycle, source)
        if self.replay_queue or self.reissues:
            if source in self.held and record.kind == "forward":
                self.violation(cycle, port, f"{record.out.describe()} from {source} left before the "
                                            "replay of its dead path finished")
            if source in self.held_np and record.cls == CLS_NP and self._walk_pending():
                self.violation(cycle, port, f"new request {record.out.describe()} from {source} left "
                                            "before the re-issue and write-off finished")
            return
        if not self.strict_binding or self.dead_paths or moving:
            return
        if all(self.link_up[name] for name in UP_PORTS) and self.bound_path(source) != path:
            self.violation(cycle, port, f"{record.out.describe()} from {source} left on {port}, "
                                        f"bound to {UP_PORTS[self.bound_path(source)]}")

    def _track(self, port, cycle, record):
        table = "UP" if port in UP_PORTS else port
        tlp = record.out
        entry = self._entry(table, tlp.key, cycle)
        if entry is not None and entry.quarantined:
            self.violation(cycle, port, f"{tlp.describe()} left while its key was quarantined")
        elif entry is not None and self._given_up(entry):
            self.counts["tracked_key_reused"] += 1
        elif entry is not None:
            self.violation(cycle, port, f"{tlp.describe()} left while the same key was outstanding")
        kind = "AT" if tlp.is_atomic else ("WR" if tlp.has_data else "RD")
        path = UP_PORTS.index(port) if port in UP_PORTS else None
        self.tables[table][tlp.key] = Entry(tlp.key, tlp.request_byte_count(), kind, path, record, cycle)

    def _given_up(self, entry):
        """The requester of a tracked request has ended it itself and sent a
        new request with its key, which replaces the entry."""
        ledger = entry.record.ledger
        return not entry.written_off and ledger is not None and ledger.forgiven

    def _deliver_completion(self, port, cycle, tlp, synthesized=False):
        target = logical(port)
        if not synthesized and self._requester_port(tlp) != target:
            self.counts["completion_redirected"] += 1
            return
        ledger = self.ledger.get((target,) + tlp.key)
        if ledger is not None and ledger.forgiven:
            self.counts["completion_after_hot_reset"] += 1
            return
        if ledger is None or ledger.done:
            self.violation(cycle, port, f"{tlp.describe()} completes no outstanding request")
            return
        ledger.completions += 1
        if tlp.status != CPL_SC:
            ledger.done = True
            return
        if tlp.byte_count != ledger.remaining:
            self.violation(cycle, port, f"{tlp.describe()} byte count, requester expects {ledger.remaining}")
        carried = _carried(tlp)
        if tlp.byte_count <= carried or ledger.record is None or not ledger.record.out.is_mem_read:
            ledger.done = True
            ledger.remaining = 0
        else:
            ledger.remaining -= carried

    def _match_synth(self, port, target, cycle, tlp):
        waiting = [record for record in self.synth_index[target].get(tlp.key, [])
                   if record.state in ("pending", "optional")]
        if not waiting:
            return None
        record = waiting[0]
        if tlp.status not in record.statuses:
            wanted = "/".join(STATUS_NAMES[status] for status in sorted(record.statuses))
            self.violation(cycle, port, f"{tlp.describe()} for {record.tlp.describe()}, expected {wanted}")
        if tlp.status != CPL_SC and tlp.has_data:
            self.violation(cycle, port, f"{tlp.describe()} carries data")
        # a locked read is completed with CplLk or CplDLk, every other request with Cpl or CplD
        kind = TYPE_CPL_LK if record.tlp.type == TYPE_MEM_LK else TYPE_CPL
        if tlp.type != kind:
            self.violation(cycle, port, f"{tlp.describe()} of type {tlp.type:05b}b for {record.tlp.describe()}, "
                                        f"expected {kind:05b}b")
        for other in waiting:
            other.state = "sent"
        entry = record.entry
        if entry is not None and self.tables[entry.table].get(entry.key) is entry:
            entry.written_off = False
            entry.quarantined = True
            entry.last_copy = cycle
        record.out = tlp
        record.sent_on = port
        record.sent_cycle = cycle
        self.counts["synthesized"] += 1
        self._deliver_completion(port, cycle, tlp, synthesized=True)
        return record

    def _match_reissue(self, port, cycle, tlp):
        entry = self.reissues.pop(tlp.key)
        self._discarded_parts(entry, tlp, cycle)
        return self._match_reissue_entry(port, cycle, tlp, entry)

    def _match_reissue_entry(self, port, cycle, tlp, entry):
        if self.replay_queue:
            self.violation(cycle, port, f"re-issued {tlp.describe()} left before the replayed posted TLPs")
        if tlp.request_byte_count() != entry.remaining:
            self.violation(cycle, port, f"re-issued {tlp.describe()} covers {tlp.request_byte_count()} bytes, "
                                        f"{entry.remaining} are missing")
        original = entry.request
        end = original.address + original.request_byte_count() + (original.request_lower_address() & 3)
        reissue_end = tlp.address + tlp.request_byte_count() + (tlp.request_lower_address() & 3)
        if end != reissue_end:
            self.violation(cycle, port, f"re-issued {tlp.describe()} does not end where the original did")
        self._first_replay(port, cycle)
        if not entry.copies:
            self._first_copy(port, cycle, entry)
        entry.copies += 1
        entry.last_copy = cycle
        entry.path = UP_PORTS.index(port)
        self.counts["reissued"] += 1
        if not self._walk_pending():
            self.held_np.clear()
        return entry.record

    def _discarded_parts(self, entry, tlp, cycle):
        """Completions of the read that its dead path received and that were
        still in that ingress when the run stopped waiting for it are
        discarded, and the re-issue then covers their bytes again. Such a
        part never leaves afterwards."""
        if entry.path is None or tlp.request_byte_count() == entry.remaining:
            return []
        dead = UP_PORTS[entry.path]
        parts = [record for record in self.records.values()
                 if record.ingress == dead and record.kind == "forward" and record.out.is_completion
                 and record.out.key == entry.key and record.state in ("pending", "optional")]
        owed = entry.remaining + sum(_carried(record.out) for record in parts)
        if not parts or tlp.request_byte_count() != owed:
            return []
        for record in parts:
            self._retire(record, "drop")
            record.note = "discarded in the dead ingress before the walk"
        entry.remaining = owed
        self.counts["discarded_in_dead_ingress"] += len(parts)
        return parts

    def held_lost(self, cycle, raw):
        """A held TLP whose header the replay buffer damaged is not sent
        again; the test names it from its own injection."""
        for position, record in enumerate(self.replay_queue):
            if record.out.raw == raw:
                self.replay_queue.pop(position)
                record.note = "held copy with a damaged header"
                self.counts["held_lost"] += 1
                self._replay_progress(cycle)
                return
        self.violation(cycle, "UP", f"{Tlp(raw).describe()} was not held by a dead path")

    def drain_timeout(self, cycle, port):
        """The run stopped waiting for the dead port's ingress (FO_STS
        bits 15:8), which discards the TLPs still in it. Any TLP received
        on the port before its DL-down may therefore be lost."""
        down = self.down_at.get(port)
        for record in self.records.values():
            if (record.ingress == port and record.state == "pending" and down is not None
                    and record.cycle <= down):
                self._retire(record, "optional")
                record.note = "in the dead ingress when its drain timed out"
                if record.ledger is not None and not record.out.is_completion:
                    record.ledger.done = True
                    record.ledger.forgiven = True
        if port in UP_PORTS:
            for queue in (self.peer_parked[port], self.peer_waits[port]):
                for held in queue:
                    if down is not None and held.record.cycle <= down and not held.kept:
                        self._retire(held.record, "optional")
                        held.record.note = "waiting in the dead ingress when its drain timed out"
                queue[:] = [held for held in queue if held.record.state == "waiting"]
        self.counts["drain_timeout"] += 1

    def _walk_pending(self):
        """Re-issues that the walk still owes. A read that the dead path
        never sent may also have been rolled back to its queue, where it
        waits for the non-posted hold like any new request, so it holds
        nothing up."""
        return any(entry.copies for entry in self.reissues.values())

    def _answered_before_reissue(self, entry, cycle, port=None):
        """A read of the dead path whose last completion arrives before
        its re-issue owes none. The egress may already have taken the
        re-issue, so one may still follow within REISSUE_WITHDRAW_CYCLES,
        and then its answer is stale. A completion that arrives on one
        upstream port passes the tracker only once the parts of its read
        queued from the other upstream port have left, so the time counts
        from then."""
        del self.reissues[entry.key]
        entry.answered_at = cycle
        entry.parts_ahead = [record for record in self.records.values()
                             if record.ingress in UP_PORTS and record.ingress != port
                             and record.kind == "forward" and record.out.is_completion
                             and record.out.key == entry.key and record.state == "pending"]
        self.late_reissues[entry.key] = entry
        self.counts["answered_before_reissue"] += 1
        if not self._walk_pending():
            self.held_np.clear()

    def _match_late_reissue(self, port, cycle, tlp):
        entry = self.late_reissues.pop(tlp.key)
        if self._discarded_parts(entry, tlp, cycle):
            # its last completion never left the dead ingress, so the
            # re-issue is owed after all
            entry.answered_at = None
            self.tables["UP"][entry.key] = entry
            return self._match_reissue_entry(port, cycle, tlp, entry)
        passed = entry.answered_at
        for record in entry.parts_ahead if passed is not None else []:
            if record.sent_cycle is not None:
                passed = max(passed, record.sent_cycle)
            elif record.state == "pending":
                passed = cycle
        if passed is not None and cycle - passed > REISSUE_WITHDRAW_CYCLES:
            self.violation(cycle, port, f"re-issued {tlp.describe()} left {cycle - passed} cycles "
                                        "after the last completion of its read arrived")
        original = entry.request
        end = original.address + original.request_byte_count() + (original.request_lower_address() & 3)
        reissue_end = tlp.address + tlp.request_byte_count() + (tlp.request_lower_address() & 3)
        if end != reissue_end or tlp.request_byte_count() > original.request_byte_count():
            self.violation(cycle, port, f"re-issued {tlp.describe()} is not a tail of {original.describe()}")
        if self.replay_queue:
            self.violation(cycle, port, f"re-issued {tlp.describe()} left before the replayed posted TLPs")
        self._first_replay(port, cycle)
        entry.copies += 1
        entry.last_copy = cycle
        entry.quarantined = True
        entry.path = UP_PORTS.index(port)
        if self._entry("UP", tlp.key, cycle) is None:
            self.tables["UP"][tlp.key] = entry
        self.counts["reissued"] += 1
        return entry.record

    def _first_copy(self, port, cycle, entry):
        """The re-issue of a read that its dead path never sent is the
        first copy on any link, so it enters the tracker here."""
        record = entry.record
        record.state = "sent"
        record.sent_on = port
        record.sent_cycle = cycle
        self.counts["sent_NP"] += 1
        held = self._entry("UP", entry.key, cycle)
        if held is not None and held is not entry and held.quarantined:
            self.violation(cycle, port, f"re-issued {record.out.describe()} left while its key was quarantined")
        elif held is not None and held is not entry:
            self.violation(cycle, port, f"re-issued {record.out.describe()} left while the same key "
                                        "was outstanding")
        self.tables["UP"][entry.key] = entry

    # failover

    def _path_down(self, port, cycle):
        path = UP_PORTS.index(port)
        self.dead_paths.add(path)
        self.down_at[port] = cycle
        for source, move in list(self.moving.items()):
            if path in move:
                del self.moving[source]
        self.late_acked |= {raw for acked, raw in self.recent_acks[port] if cycle - acked <= LATE_ACK_CYCLES}
        self.recent_acks[port] = []
        lost = [self.sent_record.get((port, seq)) for seq, _ in self.unacked[port]]
        lost = [record for record in lost if record is not None]
        self.unacked[port] = []
        replay = [record for record in lost if record.cls != CLS_NP]
        if self.replay_target == port:
            self.replay_queue = replay + self.replay_queue
        else:
            self.replay_queue = self.replay_queue + replay
        moved = {source for source in self._upstream_sources() if self.bound_path(source) == path}
        for record in replay:
            if record.ingress != "SW":
                moved.add(record.ingress)
        if self.replay_queue:
            self.held |= moved
        self._peer_path_down(path)
        self._peer_keep(port, cycle)
        survivor = self._survivor(path)
        self.replay_target = UP_PORTS[survivor] if survivor is not None else None
        self.replay_sent = False
        if survivor is not None:
            for source in moved:
                self.bind[source] = survivor
        table = self.tables["UP"]
        for key, entry in list(table.items()):
            if entry.path != path or entry.quarantined:
                continue
            if entry.kind == "RD":
                self.reissues[key] = entry
            else:
                entry.written_off = True
                entry.copies = 1
                entry.table = "UP"
                ledger = self.ledger.get((logical(entry.record.ingress),) + key)
                if ledger is not None and not ledger.done:
                    record = self._synth(entry.record.ingress, cycle, entry.request, {CPL_CA},
                                         state="optional", note="failover write-off")
                    record.entry = entry
                self.counts["written_off"] += 1
        for record in list(self.records.values()):
            # an AtomicOp or non-posted write that the dead port had taken
            # but not yet put on the wire may be written off with its
            # tracked copies, or still leave on the survivor
            if (record.state != "pending" or record.cls != CLS_NP or record.target != "UP"
                    or record.ingress not in moved):
                continue
            if record.out.is_mem_read:
                # a read the dead port had taken but never sent is tracked
                # there too, so its first copy on the survivor is its re-issue
                key = record.out.key
                if key not in self.reissues:
                    entry = Entry(key, record.out.request_byte_count(), "RD", path, record, cycle)
                    entry.copies = 0
                    self.reissues[key] = entry
                    self._retire(record, "reissue")
                continue
            self._retire(record, "optional")
            if record.ledger is not None and not record.ledger.done:
                self._synth(record.ingress, cycle, record.out, {CPL_CA}, state="optional",
                            note="failover write-off of an unsent request")
        if self.reissues:
            self.held_np |= moved
        bound_applies = True
        if survivor is not None and (self.replay_queue or self.reissues):
            # the first replayed TLP, or the first re-issued read when the
            # dead path held nothing else, needs a header credit of its class
            cls = self.replay_queue[0].out.cls if self.replay_queue else CLS_NP
            available = self.tx_credit[UP_PORTS[survivor]].available(cls, "hdr")
            bound_applies = available is None or available > 0
        if survivor is not None and (self.replay_queue or self.reissues):
            # the bound also assumes room in the survivor's replay buffer and
            # no NAK replay running there
            name = UP_PORTS[survivor]
            first = self.replay_queue[0].out if self.replay_queue else None
            held = sum(len(tlp.raw) + TLP_FRAMING for _, tlp in self.unacked[name])
            needed = len(first.raw) + TLP_FRAMING if first is not None else 0
            if held + needed + IN_FLIGHT_BYTES > SURVIVOR_REPLAY_BYTES:
                bound_applies = False
            if cycle - self.last_nak.get(name, -NAK_REPLAY_CYCLES - 1) <= NAK_REPLAY_CYCLES:
                bound_applies = False
            self.replay_started = (cycle, bound_applies)
        self.counts["failover"] += 1

    def _path_up(self, port, cycle):
        path = UP_PORTS.index(port)
        self.dead_paths.discard(path)
        if self.replay_target is None and (self.replay_queue or self.reissues):
            self.replay_target = port
            self.replay_sent = False
            for source in self.held | self.held_np:
                self.bind[source] = path
            self.replay_started = (cycle, False)
        for source in self._upstream_sources():
            # failback: a source whose target is the returning path moves back
            if self.target_path(source) == path and self.bound_path(source) != path:
                self._start_move(source, path)

    def _upstream_sources(self):
        return [f"DS{k}" for k in range(self.slots)] + ["MGMT"]

    # containment

    def contain(self, cycle, slot, cause):
        if self.contained[slot]:
            return
        self.contained[slot] = True
        self.contained_at[slot] = cycle
        self.counts["contained"] += 1
        self._fail_slot(cycle, slot, None)

    def _fail_slot(self, cycle, slot, status):
        """Requests owed by a slot that is contained or lost its link."""
        port = f"DS{slot}"
        for ledger in self.ledger.values():
            if ledger.port == port and not ledger.done:
                # the slot's own requests end here, though a completion
                # already on its way may still reach the slot
                ledger.done = True
                ledger.forgiven = True
                self.counts["abandoned_requests"] += 1
        for record in list(self.records.values()):
            if record.target != port or record.state not in ("pending", "optional"):
                continue
            if record.kind == "synth":
                record.state = "optional"
                continue
        for record in list(self.records.values()):
            if record.ingress != port or record.state != "pending" or not record.out.is_completion:
                continue
            ledger = self.ledger.get((record.target,) + record.out.key)
            if ledger is None or ledger.done:
                continue
            self._retire(record, "optional")
            request = ledger.record.out if ledger.record is not None else record.out
            wanted = {status} if status is not None else {self._failed_status(slot, request)}
            self._synth(ledger.record.ingress if ledger.record is not None else record.target,
                        cycle, request, wanted, state="optional", note="raced by a received completion")
        for record in list(self.records.values()):
            if record.target != port or record.state not in ("pending", "optional"):
                continue
            if record.kind == "synth":
                continue
            if record.cls == CLS_NP:
                self._retire(record, "optional")
                wanted = {status} if status is not None else {self._failed_status(slot, record.out)}
                if record.ledger is not None and not record.ledger.done:
                    self._synth(record.ingress, cycle, record.out, wanted, state="optional",
                                note="drained request")
            else:
                self._retire(record, "optional")
        table = self.tables[port]
        for key, entry in list(table.items()):
            wanted = {status} if status is not None else {self._failed_status(slot, entry.request)}
            if port in self.damaged_tables:
                wanted = {CPL_CA}
            ledger = self.ledger.get((logical(entry.record.ingress),) + key)
            if ledger is not None and not ledger.done:
                self._synth(entry.record.ingress, cycle, entry.request, wanted, state="optional",
                            note="tracked request of a failed slot")
            del table[key]

    def slot_hot_reset(self, cycle, slot, held):
        """ds_hot_reset of a slot: the slot is contained while it is held
        and stays contained after it, whatever its triggers."""
        if held:
            self.in_hot_reset.add(slot)
            self.contain(cycle, slot, "hot reset")
        else:
            self.in_hot_reset.discard(slot)

    def hot_reset(self, cycle):
        """A hot reset received from the host: every bridge returns to its
        reset values except sticky bits, the vendor capability keeps its
        state, and what is in flight may be delivered or lost."""
        self.counts["hot_reset"] += 1
        self.config.hot_reset()
        for record in self.records.values():
            if record.state == "pending":
                self._retire(record, "optional")
                record.note = IN_FLIGHT_AT_HOT_RESET
        for ledger in self.ledger.values():
            if not ledger.done:
                ledger.done = True
                ledger.forgiven = True
        for table in self.tables.values():
            table.clear()
        self.reissues.clear()

    def release(self, cycle, slot):
        if slot in self.in_hot_reset:
            self.counts["release_during_hot_reset"] += 1
            return
        if not self.contained[slot]:
            return
        self.contained[slot] = False
        self.counts["released"] += 1
        self._forget_old_epoch(f"DS{slot}")

    def _forget_old_epoch(self, port):
        """Nothing held for a slot before it failed may reach the module
        that is there after its link comes back or it is released."""
        for record in self.records.values():
            if record.target == port and record.state == "optional" and record.kind == "synth":
                record.state = "lost"
            elif record.target == port and record.state == "optional":
                record.state = "drop"
                record.note = "held for the slot before it failed"

    # results

    def check_memory(self, cycle, address, data):
        for offset, value in enumerate(data):
            allowed = self.memory.allowed(address + offset)
            if allowed is None or value in allowed:
                continue
            wanted = "/".join(f"{item:02x}" for item in sorted(allowed))
            self.violation(cycle, "host", f"memory {address + offset:#x} holds {value:02x}, expected {wanted}")
            return

    def finish(self, cycle, quiescent=True):
        if not quiescent:
            return
        # a part still set aside or waiting here has a tracked read, which
        # the requester's own Completion Timeout may have ended
        self._settle_peer_waits(cycle)
        for record in self.records.values():
            if record.state == "pending":
                what = "completion" if record.kind == "synth" else "TLP"
                self.violation(cycle, record.target, f"{what} for {record.out.describe()} from "
                                                     f"{record.ingress} never left")
        for (port, requester, tag), ledger in self.ledger.items():
            if not ledger.done:
                self.violation(cycle, port, f"request tag {tag} of {bdf_text(requester)} never completed")
        if self.replay_queue:
            self.violation(cycle, "UP", f"{len(self.replay_queue)} TLPs of a dead path were never replayed")
        for key, entry in self.reissues.items():
            self.violation(cycle, "UP", f"read tag {key[1]} of {bdf_text(key[0])} was never re-issued")

    # queries

    def expected(self, egress):
        """TLPs the egress still owes, oldest first."""
        target = logical(egress)
        return [record.out for record in self.records.values()
                if record.target == target and record.state == "pending"]

    def allowed_next(self, egress):
        """TLPs the egress may send now without breaking an ordering rule."""
        target = logical(egress)
        return [record.out for record in self.records.values()
                if record.target == target and record.state in ("pending", "optional")
                and record.kind != "synth" and self._order_problem(record) is None]

    def to_drop(self, egress=None):
        return [record.out for record in self.records.values()
                if record.state == "drop" and (egress is None or record.target == logical(egress))]


def _carried(tlp):
    """Bytes of the request that one completion carries."""
    if not tlp.has_data:
        return 0
    return 4 * tlp.length_dw - (tlp.lower_address & 3)
