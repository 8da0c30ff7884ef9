"""Stand-ins for the units around cs_fover and the expected failover results.

The stand-ins follow the port descriptions of the data link layer (replay read
port and held buffer), the egress (failover stream), the request tracker (walk
and rewrite ports) and the containment engine (write-off port). The expected
replay, re-issue and write-off lists are computed here from the failover rules,
never from the engine's outputs.
"""

import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

SLOTS = 8
NS = SLOTS + 3
MGMT = SLOTS + 2
SOURCES = list(range(2, NS))
W = 32
CNT_W = 11
CLS_P, CLS_NP, CLS_CPL = 0, 1, 2
KIND_RD, KIND_WR, KIND_AT = 0, 1, 2
MASK32 = (1 << 32) - 1

_CLOCKED = set()


# tlp headers, dword 0 with byte 0 in bits 31:24
def dw0(fmt, typ, length, tc=0, attr=0, ep=0):
    return (fmt << 29) | (typ << 24) | (tc << 20) | (ep << 14) | (attr << 12) | (length & 0x3FF)


def mem_write(addr, payload, rid=0x0200, addr64=False):
    fmt = 3 if addr64 else 2
    hdr = [dw0(fmt, 0, len(payload)), (rid << 16) | 0x0F | (0xF0 if len(payload) > 1 else 0)]
    hdr += [addr >> 32, addr & ~3 & MASK32] if addr64 else [addr & ~3 & MASK32]
    return hdr + list(payload)


def mem_read_hdr(addr, nbytes, rid=0x0200, tag=0, addr64=False, tc=0, attr=0):
    first = addr & 3
    last = (addr + nbytes - 1) & 3
    dwords = ((addr + nbytes - 1) >> 2) - (addr >> 2) + 1
    fbe = (0xF << first) & 0xF
    lbe = 0xF >> (3 - last)
    if dwords == 1:
        fbe &= lbe
        lbe = 0
    fmt = 1 if addr64 else 0
    tag_hi = (tag >> 8) & 3
    word0 = dw0(fmt, 0, dwords, tc=tc, attr=attr) | ((tag_hi >> 1) << 23) | ((tag_hi & 1) << 19)
    hdr = [word0, (rid << 16) | ((tag & 0xFF) << 8) | (lbe << 4) | fbe]
    hdr += [addr >> 32, addr & ~3 & MASK32] if addr64 else [addr & ~3 & MASK32]
    return hdr


def completion(rid, tag, payload, cid=0x0100):
    fmt = 2 if payload else 0
    hdr = [dw0(fmt, 0b01010, len(payload)), (cid << 16) | (len(payload) * 4), (rid << 16) | (tag << 8)]
    return hdr + list(payload)


def message(code, payload=()):
    fmt = 3 if payload else 1
    return [dw0(fmt, 0b10000, len(payload)), (0x0300 << 16) | code, 0, 0] + list(payload)


def fetch_add(addr, rid=0x0200, tag=0):
    return [dw0(2, 0b01100, 2), (rid << 16) | (tag << 8) | 0xFF, addr & MASK32, 1, 0]


def io_write(addr, rid=0x0200, tag=0):
    return [dw0(2, 0b00010, 1), (rid << 16) | (tag << 8) | 0x0F, addr & MASK32, 0x1234]


def is_replayed(tlp):
    """Posted requests and completions are replayed, non-posted requests not."""
    fmt = tlp[0] >> 29
    typ = (tlp[0] >> 24) & 0x1F
    if typ >> 3 == 0b10:
        return True
    if typ in (0b01010, 0b01011):
        return True
    return typ == 0 and fmt & 2 != 0


def tlp_class(tlp):
    typ = (tlp[0] >> 24) & 0x1F
    if typ in (0b01010, 0b01011):
        return CLS_CPL
    if is_replayed(tlp):
        return CLS_P
    return CLS_NP


def data_credits(tlp):
    if not (tlp[0] >> 30) & 1:
        return 0
    length = tlp[0] & 0x3FF
    return (length + 3) // 4


def hdr_words(hdr128):
    return [(hdr128 >> (32 * i)) & MASK32 for i in range(4)]


def hdr_int(words):
    value = 0
    for i, word in enumerate(words[:4]):
        value |= (word & MASK32) << (32 * i)
    return value


def request_bytes(words):
    """Byte count of a request, from its length and byte enables."""
    length = words[0] & 0x3FF or 1024
    fbe = words[1] & 0xF
    lbe = (words[1] >> 4) & 0xF
    if length == 1:
        if fbe == 0:
            return 1
        first = min(i for i in range(4) if fbe >> i & 1)
        last = max(i for i in range(4) if fbe >> i & 1)
        return last - first + 1
    first = min(i for i in range(4) if fbe >> i & 1)
    last = max(i for i in range(4) if lbe >> i & 1)
    return length * 4 - first - (3 - last)


def reissue_header(words, remaining):
    """The read for the bytes of a request not yet returned."""
    total = request_bytes(words)
    if remaining == total:
        return list(words[:4])
    addr64 = (words[0] >> 29) & 1
    if addr64:
        address = (words[2] << 32) | (words[3] & ~3 & MASK32)
    else:
        address = words[2] & ~3 & MASK32
    fbe = words[1] & 0xF
    first = min(i for i in range(4) if fbe >> i & 1)
    start = address + first + (total - remaining)
    dwords = ((start + remaining - 1) >> 2) - (start >> 2) + 1
    fbe_new = (0xF << (start & 3)) & 0xF
    lbe_new = 0xF >> (3 - ((start + remaining - 1) & 3))
    if dwords == 1:
        fbe_new &= lbe_new
        lbe_new = 0
    out = list(words[:4])
    out[0] = (words[0] & ~0x3FF) | (dwords & 0x3FF)
    out[1] = (words[1] & ~0xFF) | (lbe_new << 4) | fbe_new
    if addr64:
        out[2] = (start >> 32) & MASK32
        out[3] = (start & ~3 & MASK32) | (words[3] & 3)
    else:
        out[2] = (start & ~3 & MASK32) | (words[2] & 3)
        out[3] = words[3]
    return out


class PathModel:
    """One upstream path: link state, replay buffer, the TLPs held from an
    earlier link and the read port. A DL-down with the hold moves the
    unacknowledged TLPs into the held list, which a resumed link keeps. A
    resumed link that dies while it still holds TLPs keeps its new link's
    TLPs apart in front of them (split), and a split path can be resumed
    too. A read of a split path returns only its last link's TLPs, which are
    freed first, whether the path is dead or reads them itself. A path that
    dies during that own read keeps its last link's TLPs from the first one
    whose copy was not acknowledged, and drops the copies. One that dies
    while it takes the other path's TLPs ahead of its own last link's range
    keeps the copies not acknowledged on its link, read and freed before
    everything else, and must not be resumed until they are gone."""

    def __init__(self, index, rng):
        self.index = index
        self.rng = rng
        self.phys = True
        self.active = False
        self.held = False
        self.train = 0
        self.buffer = []
        self.ack_age = []
        self.frozen = []
        self.front = []
        self.extra = []
        self.extra_read = False
        self.split_read = False
        self.own_split = None
        self.own_split_acked = 0
        self.own_wait = False
        self.numbering = []
        self.resumes = 0
        self.reading = None
        self.read_pos = 0
        self.beat_pos = 0
        self.done_pulse = False
        self.read_gap = 0.0
        self.bad_once = set()
        self.bad_plan = set()
        self.ack_delay = 60
        self.acked = 0
        self.background = 0.0
        self.reads_started = 0
        self.purges = 0
        self.frees = 0
        self.read_start_cycle = None
        self.mute = False

    def unacked(self):
        return bool(self.frozen or self.front or self.extra) or ((not self.active) and len(self.buffer) > 0)

    def free(self):
        if self.extra and self.extra_read:
            self.extra.pop(0)
            self.acked += 1
            if not self.extra:
                self.extra_read = False
        elif self.front and self.split_read:
            self.front.pop(0)
            if not self.front:
                self.split_read = False
                self.own_split = None
        else:
            self.frozen.pop(0)
            if not self.frozen and self.front:
                self.frozen = self.front
                self.front = []
                self.split_read = False

    def beats(self, tlp):
        return [tlp[i:i + W] for i in range(0, len(tlp), W)]


class EgressModel:
    """Failover stream of one upstream egress: a TLP is granted when it is
    offered with its credits, then its beats are taken while the link layer
    is ready. Its credits are taken with its first beat, and an offer
    withdrawn before that gives the grant back. Beats inside a TLP must come
    without gaps."""

    def __init__(self, index, rng):
        self.index = index
        self.rng = rng
        self.in_tlp = False
        self.beats = []
        self.withdrawn = 0
        self.received = []
        self.ready_rate = 1.0
        self.grant_delay = 0
        self.wait = 0
        self.credits = {CLS_P: None, CLS_NP: None, CLS_CPL: None}
        self.np_return_delay = 40
        self.np_returns = []
        self.first_sop_cycle = None
        self.ready_now = False
        self.np_offered_without_credit = 0
        self.commit_delay = 3
        self.regular_np_rate = 0.0
        self.regular_lag = 3
        self.regular_takes = []
        self.sinking = False
        self.dropped = 0
        self.commits = []

    def has_credit(self, cls):
        return self.credits[cls] is None or self.credits[cls] > 0


class TrackerModel:
    """Upstream request tracker: entries with a carrying path, the walk of
    one path and the path rewrite. An entry whose request was sent on a link
    that is still up is not walked until the next DL-down of its path, and
    one that was written off is never walked again."""

    def __init__(self, rng):
        self.rng = rng
        self.entries = {}
        self.walk_path = None
        self.walk_age = 0
        self.returned = set()
        self.presented = None
        self.rewrites = []
        self.marks = []
        self.pending_free = []
        self.walk_gap = 0.0
        self.chk_answer = [(0, 0), (0, 0)]

    def count(self, path):
        return sum(1 for entry in self.entries.values() if entry["path"] == path)

    def add(self, idx, path, words, kind, remaining, bad=0, sent=False):
        words = (list(words) + [0, 0, 0, 0])[:4]
        self.entries[idx] = {"path": path, "hdr": words, "kind": kind, "rem": remaining, "bad": bad,
                             "sent": sent, "written_off": False}

    def path_down(self, path):
        for entry in self.entries.values():
            if entry["path"] == path and not entry["written_off"]:
                entry["sent"] = False


class FoverEnv:
    """Drives cs_fover with the stand-ins and checks its rules every cycle."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.mode_aa = 0
        self.auto = 1
        self.active_path = 0
        self.affinity = 0
        self.mgmt_path = 0
        self.proceed = False
        self.move = None
        self.paths = [PathModel(0, self.rng), PathModel(1, self.rng)]
        self.egr = [EgressModel(0, self.rng), EgressModel(1, self.rng)]
        self.ort = TrackerModel(self.rng)
        self.wo_ready_rate = 1.0
        self.write_offs = []
        self.wo_free_delay = 20
        # a copy whose commit falls in the DL-down cycle is still numbered and
        # held, as in the data link layer, and shows as unacknowledged a cycle
        # later
        self.number_at_down = False
        self.egr_idle_delay = [0, 0]
        self.egr_pend = [3, 3]
        self.rx_drain_delay = [5, 5]
        self.ing_idle_delay = [12, 12]
        self.ing_idle_cycle = [None, None]
        self.down_cycle = [None, None]
        self.sp_events = [0, 0]
        self.purge_log = []
        self.bind_log = []
        self.prev_bind = None
        self.prev_hold = None
        self.hold_history = []
        self.last_stream_port = None
        self.errors = []
        self.reject_pulses = 0
        self.done_pulses = 0

    # setup
    async def start(self, clock_period=4):
        if id(self.dut) not in _CLOCKED:
            _CLOCKED.add(id(self.dut))
            self.dut.rst_n.value = 0
            self.drive_idle()
            Clock(self.dut.clk, clock_period, unit="ns").start()
        await self.reset()

    async def reset(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for path in self.paths:
            path.held = False
            path.reading = None
            path.active = False
            path.train = 0
            path.frozen = []
        for e in self.egr:
            e.commits = []
        self.prev_bind = None
        self.prev_hold = None

    def drive_idle(self):
        dut = self.dut
        dut.cfg_fo_mode_aa.value = 0
        dut.cfg_fo_auto.value = 1
        dut.cfg_fo_active.value = 0
        dut.cfg_fo_affinity.value = 0
        dut.cfg_fo_mgmt_path.value = 0
        dut.cfg_fo_move_valid.value = 0
        dut.cfg_fo_move_src.value = 0
        dut.cfg_fo_move_path.value = 0
        dut.cfg_fo_proceed.value = 0
        dut.dll_fo_active.value = 0
        dut.dll_fo_rply_empty.value = 3
        dut.egr_fo_idle.value = 3
        dut.egr_fo_pend.value = 0
        dut.dll_fo_seq_next.value = 0
        dut.dll_fo_seq_acked.value = (4095 << 12) | 4095
        dut.dll_fo_rx_drained.value = 3
        dut.ing_fo_idle.value = 3
        dut.ort_fo_path_count.value = 0
        dut.mac_fo_link_up.value = 0
        dut.dll_fo_rd_valid.value = 0
        dut.dll_fo_rd_sop.value = 0
        dut.dll_fo_rd_eop.value = 0
        dut.dll_fo_rd_data.value = 0
        dut.dll_fo_rd_cnt.value = 0
        dut.dll_fo_rd_bad.value = 0
        dut.dll_fo_rd_lost.value = 0
        dut.dll_fo_rd_done.value = 0
        dut.dll_fo_unacked.value = 0
        dut.dll_fo_split.value = 0
        dut.egr_fo_ready.value = 0
        dut.egr_fo_commit.value = 0
        dut.cred_fo_np_ok.value = 3
        dut.ort_fo_walk_valid.value = 0
        dut.ort_fo_walk_idx.value = 0
        dut.ort_fo_walk_hdr.value = 0
        dut.ort_fo_walk_kind.value = 0
        dut.ort_fo_walk_rem.value = 0
        dut.ort_fo_walk_bad.value = 0
        dut.ort_fo_walk_idle.value = 0
        dut.ort_fo_chk_live.value = 0
        dut.ort_fo_chk_rem.value = 0
        dut.cont_fo_wo_ready.value = 0

    # helpers
    def mode_target(self, s):
        if not self.mode_aa:
            return self.active_path
        if s == MGMT:
            return self.mgmt_path
        return self.affinity >> (s - 2) & 1

    def outputs(self):
        bind = int(self.dut.fo_xb_bind.value)
        hold = int(self.dut.fo_xb_hold.value)
        return [bind >> s & 1 for s in range(NS)], [hold >> (3 * s) & 7 for s in range(NS)]

    def status(self):
        return int(self.dut.fo_cfg_status.value)

    def kill(self, p):
        self.paths[p].phys = False

    def revive(self, p):
        self.paths[p].phys = True

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        raise AssertionError(self.errors[-1])

    # one cycle
    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        paths, egr, ort = self.paths, self.egr, self.ort

        # link state: a link falling in DL_Active keeps its buffer while held
        hold = int(dut.fo_dll_hold.value)
        for path in paths:
            if path.numbering:
                if path.extra:
                    path.extra += path.numbering
                elif path.front:
                    path.front += path.numbering
                else:
                    path.frozen += path.numbering
                path.numbering = []
        for p, path in enumerate(paths):
            if path.active and not path.phys:
                path.active = False
                ort.path_down(p)
                self.down_cycle[p] = self.cycle
                path.held = bool(hold >> p & 1)
                if path.own_split is not None and path.own_wait:
                    path.own_split = None
                if path.held and path.own_split is not None:
                    path.front = [list(t) for t in path.own_split[path.own_split_acked:]]
                    path.split_read = False
                    path.own_split = None
                    path.mute = True
                elif path.held and path.front and path.buffer:
                    path.extra = path.buffer
                elif path.held and path.frozen and path.buffer:
                    path.front = path.buffer
                elif path.held:
                    path.frozen += path.buffer
                path.buffer = []
                path.ack_age = []
                path.reading = None
                # the data link layer takes an open tlp to its end and drops
                # it, and a granted one not yet started is withdrawn
                egr[p].sinking = egr[p].in_tlp and bool(egr[p].beats)
                if not egr[p].sinking:
                    egr[p].in_tlp = False
                    egr[p].beats = []
            elif not path.active and path.phys and not path.held:
                path.train += 1
                if path.train >= 8:
                    path.active = True
                    path.train = 0
                    self.down_cycle[p] = None
            else:
                path.train = 0

        # acknowledgements drain a live replay buffer
        for path in paths:
            if path.active:
                path.ack_age = [age + 1 for age in path.ack_age]
                while path.ack_age and path.ack_age[0] >= path.ack_delay:
                    path.ack_age.pop(0)
                    path.buffer.pop(0)
                    path.acked += 1
                    if path.own_split is not None and not path.own_wait:
                        path.own_split_acked += 1

        # tlps of sources that stay on a live path keep its buffer busy
        for path in paths:
            if path.active and path.background and self.rng.random() < path.background:
                path.buffer.append(mem_write(0xF000, [path.acked]))
                path.ack_age.append(0)

        # host returns non-posted credits
        for e in egr:
            e.np_returns = [c - 1 for c in e.np_returns]
            while e.np_returns and e.np_returns[0] <= 0:
                e.np_returns.pop(0)
                e.credits[CLS_NP] += 1

        # tracker frees written-off entries once their completion passed
        ort.pending_free = [(c - 1, idx) for c, idx in ort.pending_free]
        for c, idx in [x for x in ort.pending_free if x[0] <= 0]:
            ort.entries.pop(idx, None)
        ort.pending_free = [x for x in ort.pending_free if x[0] > 0]

        # configuration
        dut.cfg_fo_mode_aa.value = self.mode_aa
        dut.cfg_fo_auto.value = self.auto
        dut.cfg_fo_active.value = self.active_path
        dut.cfg_fo_affinity.value = self.affinity
        dut.cfg_fo_mgmt_path.value = self.mgmt_path
        dut.cfg_fo_proceed.value = int(self.proceed)
        self.proceed = False
        dut.cfg_fo_move_valid.value = int(self.move is not None)
        dut.cfg_fo_move_src.value = self.move[0] if self.move else 0
        dut.cfg_fo_move_path.value = self.move[1] if self.move else 0
        self.move = None

        # path state
        dut.dll_fo_active.value = sum(int(path.active) << p for p, path in enumerate(paths))
        dut.mac_fo_link_up.value = sum(int(path.phys) << p for p, path in enumerate(paths))
        dut.dll_fo_rply_empty.value = sum(int(not path.buffer and not path.frozen and not path.front and
                                              not path.extra) << p
                                          for p, path in enumerate(paths))
        dut.dll_fo_unacked.value = sum(int(path.unacked()) << p for p, path in enumerate(paths))
        dut.dll_fo_split.value = sum(int(bool(path.front or path.extra)) << p for p, path in enumerate(paths))
        idle = 0
        for p, path in enumerate(paths):
            if path.active or self.down_cycle[p] is None or \
                    self.cycle - self.down_cycle[p] >= self.egr_idle_delay[p]:
                idle |= 1 << p
        dut.egr_fo_idle.value = idle & ~sum(int(path.active and path.background > 0) << p
                                            for p, path in enumerate(paths))
        dut.egr_fo_pend.value = sum((self.egr_pend[p] if path.active and path.background else 0) << (5 * p)
                                    for p, path in enumerate(paths))

        # sequence numbers: the buffer holds the unacknowledged tlps
        dut.dll_fo_seq_next.value = sum(((path.acked + len(path.buffer) + len(path.extra)) % 4096) << (12 * p)
                                        for p, path in enumerate(paths))
        dut.dll_fo_seq_acked.value = sum(((path.acked - 1) % 4096) << (12 * p) for p, path in enumerate(paths))

        # the dead port's receive side drains, then its ingress empties
        drained = 0
        ing_idle = 0
        for p, path in enumerate(paths):
            since = None if path.active or self.down_cycle[p] is None else self.cycle - self.down_cycle[p]
            if path.active or since is None or since >= self.rx_drain_delay[p]:
                drained |= 1 << p
            if path.active or since is None or since >= self.rx_drain_delay[p] + self.ing_idle_delay[p]:
                ing_idle |= 1 << p
                if self.ing_idle_cycle[p] is None and since is not None:
                    self.ing_idle_cycle[p] = self.cycle
            else:
                self.ing_idle_cycle[p] = None
        dut.dll_fo_rx_drained.value = drained
        dut.ing_fo_idle.value = ing_idle
        dut.ort_fo_path_count.value = ort.count(0) | ort.count(1) << CNT_W

        # replay read ports
        valid = sop = eop = bad = done = 0
        data = 0
        cnt = 0
        for p, path in enumerate(paths):
            if path.done_pulse:
                done |= 1 << p
                path.done_pulse = False
            # a live split port starts its own read once its link holds no
            # unacknowledged tlp, so that the copies are the only ones behind
            if path.own_split is not None and path.own_wait and not path.buffer:
                path.own_wait = False
            if path.reading is not None and path.read_pos < len(path.reading) and \
                    not (path.own_split is not None and path.own_wait):
                if self.rng.random() >= path.read_gap:
                    tlp = path.reading[path.read_pos]
                    beats = path.beats(tlp)
                    beat = beats[path.beat_pos]
                    valid |= 1 << p
                    sop |= int(path.beat_pos == 0) << p
                    last = path.beat_pos == len(beats) - 1
                    eop |= int(last) << p
                    key = (p, path.reads_started, path.read_pos)
                    if last and key in path.bad_once:
                        bad |= 1 << p
                    for i, word in enumerate(beat):
                        data |= word << (32 * (W * p + i))
                    cnt |= len(beat) << (6 * p)
        dut.dll_fo_rd_valid.value = valid
        dut.dll_fo_rd_sop.value = sop
        dut.dll_fo_rd_eop.value = eop
        dut.dll_fo_rd_data.value = data
        dut.dll_fo_rd_cnt.value = cnt
        dut.dll_fo_rd_bad.value = bad
        dut.dll_fo_rd_lost.value = 0
        dut.dll_fo_rd_done.value = done

        # egress commits: a failover tlp enters the replay buffer a few cycles
        # after its last beat, unless the link went down first
        commit = 0
        for p, e in enumerate(egr):
            e.commits = [[c - 1, tlp] for c, tlp in e.commits]
            while e.commits and e.commits[0][0] <= 0:
                _, tlp = e.commits.pop(0)
                if paths[p].active:
                    paths[p].buffer.append(tlp)
                    paths[p].ack_age.append(0)
                    commit |= 1 << p
                elif self.number_at_down and self.down_cycle[p] == self.cycle and paths[p].held:
                    paths[p].numbering.append(tlp)
                    commit |= 1 << p
            if not paths[p].active:
                e.commits = []
        dut.egr_fo_commit.value = commit

        # regular non-posted requests of the sources on each path, granted
        # ahead of the failover stream while the crossbar still offers them
        lagged = self.hold_history[0] if self.hold_history else None
        for p, e in enumerate(egr):
            if not e.regular_np_rate or lagged is None or not paths[p].active or e.in_tlp:
                continue
            bind, hold = lagged
            offered = any(bind[s] == p and not hold[s] >> CLS_NP & 1 for s in SOURCES)
            if offered and e.credits[CLS_NP] and self.rng.random() < e.regular_np_rate:
                e.credits[CLS_NP] -= 1
                e.np_returns.append(e.np_return_delay)
                e.regular_takes.append(self.cycle)

        # egress: ready only inside a granted tlp
        ready = 0
        np_ok = 0
        for p, e in enumerate(egr):
            e.ready_now = e.in_tlp and (paths[p].active or e.sinking) and self.rng.random() < e.ready_rate
            ready |= int(e.ready_now) << p
            np_ok |= int(e.has_credit(CLS_NP)) << p
        dut.egr_fo_ready.value = ready
        dut.cred_fo_np_ok.value = np_ok

        # tracker walk
        if ort.presented is None and ort.walk_path is not None and ort.walk_age >= 2 and \
                self.rng.random() >= ort.walk_gap:
            for idx in sorted(ort.entries):
                entry = ort.entries[idx]
                if entry["path"] == ort.walk_path and not entry["sent"] and idx not in ort.returned:
                    ort.presented = idx
                    ort.returned.add(idx)
                    break
        if ort.presented is not None and ort.presented in ort.entries:
            entry = ort.entries[ort.presented]
            dut.ort_fo_walk_valid.value = 1
            dut.ort_fo_walk_idx.value = ort.presented
            dut.ort_fo_walk_hdr.value = hdr_int(entry["hdr"])
            dut.ort_fo_walk_kind.value = entry["kind"]
            dut.ort_fo_walk_rem.value = entry["rem"]
            dut.ort_fo_walk_bad.value = entry["bad"]
        else:
            ort.presented = None
            dut.ort_fo_walk_valid.value = 0
            dut.ort_fo_walk_bad.value = 0
        walk_idle = ort.walk_path is not None and ort.walk_age >= 2 and ort.presented is None and all(
            idx in ort.returned for idx, entry in ort.entries.items()
            if entry["path"] == ort.walk_path and not entry["sent"])
        dut.ort_fo_walk_idle.value = int(walk_idle)
        dut.ort_fo_chk_live.value = sum(live << i for i, (live, _) in enumerate(ort.chk_answer))
        dut.ort_fo_chk_rem.value = sum(rem << (13 * i) for i, (_, rem) in enumerate(ort.chk_answer))

        wo_ready = self.rng.random() < self.wo_ready_rate
        dut.cont_fo_wo_ready.value = int(wo_ready)

        await ReadOnly()
        self.sample(wo_ready)

    def sample(self, wo_ready):
        dut = self.dut
        paths, egr, ort = self.paths, self.egr, self.ort

        # read handshakes
        rd_ready = int(dut.fo_dll_rd_ready.value)
        rd_start = int(dut.fo_dll_rd_start.value)
        purge = int(dut.fo_dll_purge.value)
        valid = int(dut.dll_fo_rd_valid.value)
        free = int(dut.fo_dll_free.value)
        resume = int(dut.fo_dll_resume.value)
        for p, path in enumerate(paths):
            if free >> p & 1 and path.mute:
                # frees of copies dropped at the death of an own read of the
                # last link's range are ignored until the next read
                path.frees += 1
            elif free >> p & 1:
                if not path.frozen and not path.front:
                    self.fail(f"free of path {p}, which holds nothing")
                else:
                    path.free()
                path.frees += 1
            if resume >> p & 1 and path.extra:
                self.fail(f"path {p} resumed while it holds the other path's copies")
            if resume >> p & 1 and path.held:
                path.held = False
                path.resumes += 1
            if valid >> p & 1 and rd_ready >> p & 1:
                beats = path.beats(path.reading[path.read_pos])
                if path.beat_pos == len(beats) - 1:
                    key = (p, path.reads_started, path.read_pos)
                    if key in path.bad_once:
                        # the data link layer reads the copy again, poisoned
                        path.bad_once.discard(key)
                        path.reading[path.read_pos] = list(path.reading[path.read_pos])
                        path.reading[path.read_pos][0] |= 1 << 14
                        path.beat_pos = 0
                    else:
                        path.read_pos += 1
                        path.beat_pos = 0
                        if path.read_pos == len(path.reading):
                            path.done_pulse = True
                            path.reading = None
                else:
                    path.beat_pos += 1
            if rd_start >> p & 1:
                if path.active and not path.frozen:
                    self.fail(f"read of live path {p} started without held tlps")
                path.reads_started += 1
                path.read_start_cycle = self.cycle
                path.reading = [list(t) for t in (path.extra or path.front or path.frozen)]
                path.extra_read = bool(path.extra)
                path.split_read = bool(path.front) and not path.extra
                path.mute = False
                if path.active and path.front and not path.extra:
                    path.own_split = [list(t) for t in path.front]
                    path.own_split_acked = 0
                    path.own_wait = bool(path.buffer)
                path.bad_once = {(p, path.reads_started, i) for i in path.bad_plan}
                path.bad_plan = set()
                path.read_pos = 0
                path.beat_pos = 0
                if not path.reading:
                    path.done_pulse = True
                    path.reading = None
            if purge >> p & 1:
                self.purge_log.append((self.cycle, p))
                if path.held:
                    path.purges += 1
                    path.held = False
                    path.buffer = []
                    path.ack_age = []
                    path.frozen = []
                    path.front = []
                    path.extra = []
                    path.extra_read = False
                    path.numbering = []
                    path.split_read = False
                    path.own_split = None
                    path.mute = False

        # failover streams
        fo_valid = int(dut.fo_egr_valid.value)
        fo_sop = int(dut.fo_egr_sop.value)
        fo_eop = int(dut.fo_egr_eop.value)
        if fo_valid == 3:
            self.fail("failover stream offered to both egresses")
        for p, e in enumerate(egr):
            offered = fo_valid >> p & 1
            if e.sinking:
                if not offered:
                    self.fail(f"gap inside a failover tlp on path {p} after its link went down")
                if e.ready_now and fo_eop >> p & 1:
                    e.sinking = False
                    e.in_tlp = False
                    e.beats = []
                    e.dropped += 1
                continue
            if not paths[p].active:
                # the engine withdraws a tlp not yet started in the cycle after the link falls
                continue
            if e.in_tlp and not offered and not e.beats:
                e.in_tlp = False
                e.withdrawn += 1
                continue
            if e.in_tlp and not offered:
                self.fail(f"gap inside a failover tlp on path {p}")
            if offered and not e.in_tlp and not (fo_sop >> p & 1):
                self.fail(f"failover beat without start on path {p}")
            if e.ready_now and offered:
                width = W * 32
                beat_data = (int(dut.fo_egr_data.value) >> (width * p)) & ((1 << width) - 1)
                cnt = (int(dut.fo_egr_cnt.value) >> (6 * p)) & 0x3F
                words = [(beat_data >> (32 * i)) & MASK32 for i in range(cnt)]
                if not e.beats and e.credits[e.granted_cls] is not None:
                    e.credits[e.granted_cls] -= 1
                    if e.granted_cls == CLS_NP:
                        e.np_returns.append(e.np_return_delay)
                e.beats.extend(words)
                if fo_eop >> p & 1:
                    tlp = e.beats
                    e.beats = []
                    e.in_tlp = False
                    e.received.append({"tlp": tlp, "cls": e.granted_cls, "dcred": e.granted_dcred,
                                       "cycle": self.cycle})
                    e.commits.append([e.commit_delay, tlp])
            elif offered and not e.in_tlp and paths[p].active:
                cls = (int(dut.fo_egr_cls.value) >> (2 * p)) & 3
                dcred = (int(dut.fo_egr_dcred.value) >> (6 * p)) & 0x3F
                if cls == CLS_NP and not e.has_credit(CLS_NP):
                    e.np_offered_without_credit += 1
                if e.has_credit(cls):
                    if e.wait >= e.grant_delay:
                        e.in_tlp = True
                        e.wait = 0
                        e.granted_cls = cls
                        e.granted_dcred = dcred
                        if e.first_sop_cycle is None:
                            e.first_sop_cycle = self.cycle
                    else:
                        e.wait += 1

        # tracker walk and rewrite
        walk_en = int(dut.fo_ort_walk_en.value)
        walk_path = int(dut.fo_ort_walk_path.value)
        if ort.presented is not None and int(dut.fo_ort_walk_ready.value):
            ort.presented = None
        if walk_en:
            if ort.walk_path != walk_path:
                ort.walk_path = walk_path
                ort.walk_age = 0
                ort.returned = set()
            ort.walk_age += 1
        else:
            ort.walk_path = None
            ort.walk_age = 0
            ort.returned = set()
            ort.presented = None
        # the tracker answers for the asked entries in the next cycle
        chk_idx = int(dut.fo_ort_chk_idx.value)
        chk_path = int(dut.fo_ort_walk_path.value)
        answers = []
        for i in range(2):
            idx = (chk_idx >> (10 * i)) & 0x3FF
            entry = ort.entries.get(idx)
            live = entry is not None and entry["path"] == chk_path and not entry["sent"]
            answers.append((int(live), entry["rem"] if entry is not None else 0))
        ort.chk_answer = answers
        if int(dut.fo_ort_cp_valid.value):
            ort.marks.append(int(dut.fo_ort_cp_idx.value))
            idx = int(dut.fo_ort_cp_idx.value)
            if not int(dut.fo_ort_rw_valid.value) and idx in ort.entries:
                ort.entries[idx]["sent"] = True
                ort.entries[idx]["written_off"] = True
        if int(dut.fo_ort_rw_valid.value):
            idx = int(dut.fo_ort_rw_idx.value)
            path = int(dut.fo_ort_rw_path.value)
            ort.rewrites.append((idx, path))
            if idx in ort.entries:
                ort.entries[idx]["path"] = path
                ort.entries[idx]["sent"] = paths[path].active

        # write-offs
        if int(dut.fo_cont_wo_valid.value) and wo_ready:
            self.write_offs.append({
                "port": int(dut.fo_cont_wo_port.value),
                "hdr": hdr_words(int(dut.fo_cont_wo_hdr.value)),
                "rem": int(dut.fo_cont_wo_rem.value),
                "bad": int(dut.fo_cont_wo_bad.value),
                "cycle": self.cycle,
            })
            key = self.write_offs[-1]["hdr"][1] >> 8
            for idx, entry in ort.entries.items():
                if (entry["hdr"][1] >> 8) == key and (entry["kind"] != KIND_RD or entry["bad"]):
                    ort.pending_free.append((self.wo_free_delay, idx))

        # service processor events
        evt = int(dut.fo_err_sp_evt.value)
        self.sp_events[0] += evt & 1
        self.sp_events[1] += evt >> 1 & 1
        self.done_pulses += int(dut.fo_cfg_move_done.value)
        self.reject_pulses += int(dut.fo_cfg_move_reject.value)

        # bindings and holds
        bind, hold = self.outputs()
        for s in (0, 1):
            if hold[s] or bind[s]:
                self.fail(f"source {s} has no upstream traffic")
        # the holds are registered, so they follow the paths one cycle late
        for s in SOURCES:
            if self.prev_bind is not None and not self.prev_active[self.prev_bind[s]] and hold[s] != 7:
                self.fail(f"source {s} on a dead path not held")
            if self.prev_bind is not None and bind[s] != self.prev_bind[s]:
                old = self.prev_bind[s]
                if self.prev_hold[s] != 7:
                    self.fail(f"source {s} rebound without a hold")
                if not self.prev_active[bind[s]]:
                    self.fail(f"source {s} moved onto a dead path")
                self.bind_log.append((self.cycle, s, old, bind[s]))
        self.prev_bind = bind
        self.prev_hold = hold
        self.prev_active = [path.active for path in paths]
        self.hold_history.append((bind, hold))
        lag = max(e.regular_lag for e in egr)
        if len(self.hold_history) > lag:
            self.hold_history.pop(0)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            await self.tick()
            if condition():
                return
        raise AssertionError(f"cycle {self.cycle}: {what} not reached within {limit} cycles")

    def busy(self):
        return self.status() & 1


def expected_replay(buffer):
    return [list(t) for t in buffer if is_replayed(t)]
