import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import ing_model as m
import spec_outcome

PORT = int(os.environ.get("ING_PORT", "2"))
W = 32 if PORT < 2 else 16
NW = W // 16
IS_MGMT = PORT == m.NUM_SLOTS + 2

# descriptor fields
D_HDR, D_HPAR, D_DIGEST, D_HASDIG, D_HDR4, D_INLINE = 0, 128, 132, 164, 165, 166
D_NCELLS, D_CELLS, D_CLS, D_TGT, D_DCRED, D_STAMP = 167, 171, 267, 269, 273, 279
D_POISON, D_CT, D_DRAINED, D_NOCRED = 291, 292, 293, 294


STATE = {"clock": False, "env": None}
PREFIX_ALL = ("up", "ds", "mgmt")
PREFIX = {0: "up", 2: "ds", m.NUM_SLOTS + 2: "mgmt"}[PORT]


class Port:
    """The signals of one cs_ing instance of the testbench, by their port names."""

    def __init__(self, top, prefix):
        self._top = top
        self._prefix = prefix
        self._log = top._log

    def __getattr__(self, name):
        if name == "clk":
            return self._top.clk
        if name.startswith("u_"):
            return getattr(getattr(self._top, "u_" + self._prefix), name)
        return getattr(self._top, f"{self._prefix}_{name}")


def ing_test(func):
    """cocotb test on the instance under test, the other two held in reset."""
    async def wrapper(top):
        STATE["clock"] = False
        STATE["env"] = None
        for prefix in PREFIX_ALL:
            getattr(top, f"{prefix}_rst_n").value = 0
        await func(Port(top, PREFIX))
    wrapper.__name__ = func.__name__
    wrapper.__qualname__ = func.__qualname__
    wrapper.__doc__ = func.__doc__
    return cocotb.test()(wrapper)


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def dword2_laddr(hdr):
    return (hdr >> 64) & 0x7F


def miss(wait=0, park=0):
    return dict(hit=0, wait=wait, park=park, tbl=0, idx=0)


class Tracker:
    """Request tracker stand-in: entries keyed by requester ID and tag. A
    lookup hits while the entry has parts left beyond the hits in flight, as
    the tracker judges a part against the holds of its own port. With `void`
    set, a bad close voids the later holds of its entry."""

    def __init__(self, rng, busy=0.0, void=False):
        self.rng = rng
        self.busy = busy
        self.void = void
        self.entries = {}
        self.by_index = {}
        self.holds = deque()
        self.pipe = deque()
        self.real_wait = None
        self.lookups = 0
        self.errors = []
        self.trace = []
        self.seen = {}
        # later parts of redirected peer reads: key -> remaining byte count
        self.peer = {}
        self.last_park = None
        self.parks = 0
        self.retries = []
        self.given_up = []

    def add(self, rid, tag, parts, table=0):
        index = len(self.by_index)
        entry = dict(parts=parts, held=0, index=index, table=table)
        self.entries[(rid, tag)] = entry
        self.by_index[index] = entry

    def add_peer(self, rid, tag, remaining, path=None):
        """An upstream entry of a redirected peer read: a part whose byte
        count is below the remaining count is a later part and is parked.
        The entry is tracked on the given upstream path, by default this
        port's own."""
        index = len(self.by_index)
        path = (PORT if PORT < 2 else 0) if path is None else path
        entry = dict(peer=True, rem=remaining, held=0, index=index, table=0, path=path)
        self.peer[(rid, tag)] = entry
        self.by_index[index] = entry

    def answer(self, hdr, table, upalso, cycle, retry=False, final=False, room=False):
        """Answer a lookup; the two lookups presented in the two cycles after
        a wait also wait, unless that wait was itself of this kind."""
        if self.real_wait is not None and 0 < cycle - self.real_wait <= 2:
            self.lookups += 1
            return miss(wait=1)
        dword2 = (hdr >> 64) & 0xFFFFFFFF
        key = (dword2 >> 16, (dword2 >> 8) & 0xFF)
        if key in self.peer:
            answer = self._answer_peer(key, hdr, cycle, retry, final, room)
            answer["path"] = self.peer[key]["path"]
            answer["moved"] = int(self.peer[key].get("moved", False))
        else:
            answer = self._answer(hdr, table, upalso)
            answer["park"] = 0
        if answer["wait"] and not retry:
            self.real_wait = cycle
        return answer

    def _answer_peer(self, key, hdr, cycle, retry, final, room):
        self.lookups += 1
        self.seen.setdefault(key, set()).add((0, 0))
        if retry:
            self.retries.append((cycle, key, final))
        entry = self.peer[key]
        if final:
            self.given_up.append((cycle, key))
            return miss()
        bcnt = ((hdr >> 32) & 0xFFF) or 4096
        length = (hdr & 0x3FF) or 1024
        carried = 4 * length - (dword2_laddr(hdr) & 3)
        rem = entry["rem"]
        if rem is None:
            return miss()
        if entry["held"]:
            return miss(wait=1)
        if bcnt == rem:
            entry["held"] += 1
            self.holds.append([entry["index"], False, None if carried >= bcnt else bcnt - carried])
            return dict(hit=1, wait=0, park=0, tbl=0, idx=entry["index"])
        if bcnt < rem:
            if retry:
                return miss(park=1)
            # the room the ingress shows lags the answers of the last two cycles
            if room and (self.last_park is None or cycle - self.last_park > 2):
                self.last_park = cycle
                self.parks += 1
                return miss(park=1)
            # wait with park: the part waits for a park slot
            return miss(wait=1, park=1)
        return miss()

    def _answer(self, hdr, table, upalso):
        self.lookups += 1
        dword2 = (hdr >> 64) & 0xFFFFFFFF
        key = (dword2 >> 16, (dword2 >> 8) & 0xFF)
        self.seen.setdefault(key, set()).add((table, upalso))
        entry = self.entries.get(key)
        if self.rng.random() < self.busy:
            return dict(hit=0, wait=1, tbl=0, idx=0)
        if entry is None or entry["parts"] == 0:
            return dict(hit=0, wait=0, tbl=0, idx=0)
        if entry["held"] >= entry["parts"]:
            return dict(hit=0, wait=1, tbl=0, idx=0)
        entry["held"] += 1
        self.holds.append([entry["index"], False, None])
        return dict(hit=1, wait=0, tbl=entry["table"], idx=entry["index"])

    def head_void(self):
        return bool(self.holds) and self.holds[0][1]

    def close(self, index, good):
        entry = self.by_index.get(index)
        if entry is None or not entry["held"] or not self.holds or self.holds[0][0] != index:
            self.errors.append(f"close of entry {index} out of order")
            return
        _, void, rem = self.holds.popleft()
        entry["held"] -= 1
        if void:
            # the tracker closes a voided hold without good, whatever the flag
            return
        if good and entry.get("peer"):
            entry["rem"] = rem
        elif good:
            entry["parts"] -= 1
        elif self.void:
            for hold in self.holds:
                if hold[0] == index:
                    hold[1] = True


class Env:
    def __init__(self, dut, seed, ct=False, gnt_rate=0.8, ready_rate=0.9,
                 valid_rate=0.9, busy=0.0, bridges=None, slot_up=None,
                 contained=0, slot_ca=0, drop_ready_rate=None):
        self.dut = dut
        self.rng = random.Random(seed)
        # a generator of its own, so the other draws stay as they were
        self.drop_rng = random.Random(seed + 7919)
        self.ct = ct
        self.gnt_rate = gnt_rate
        self.ready_rate = ready_rate
        self.drop_ready_rate = ready_rate if drop_ready_rate is None else drop_ready_rate
        self.valid_rate = valid_rate
        self.bridges = bridges or m.default_config()
        self.slot_up = slot_up if slot_up is not None else (1 << m.NUM_SLOTS) - 1
        self.contained = contained
        self.slot_ca = slot_ca
        self.tracker = Tracker(self.rng, busy)
        self.limits = None
        self.clear()

    def clear(self):
        self.send = deque()
        self.inject = deque()
        self.reuse = deque()
        self.accepted = []
        self.beats = deque()
        self.links = []
        self.closes = []
        self.drops = []
        self.drop_waiting = None
        self.drop_waits = 0
        self.events = []
        self.errmsgs = []
        self.cred_returns = []
        self.cred_keeps = []
        self.cred_releases = []
        self.cells = {}
        self.next_cell = 0
        self.req_prev = [0] * NW
        self.gnt_now = [None] * NW
        self.link_idx = 0
        self.cycle = 0
        self.in_reset = False
        self.accept_cycle = {}
        self.link_cycle = {}
        self.ct_cells = []
        self.ct_checked = 0
        self.par_writes = 0
        self.par_bad = []
        self.hold = 0
        self.pause_cycles = 30
        self.pause_marks = []
        self.pause_at = None
        self.grants = 0
        self.tlp_grants = 0
        self.tlp_dwords = 0

    async def start(self):
        if not STATE["clock"]:
            cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        STATE["clock"] = True
        self.in_reset = True
        self.drive_idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        if not STATE["env"]:
            cocotb.start_soon(self.run())
        STATE["env"] = self

    async def restart(self, **kw):
        for key, value in kw.items():
            setattr(self, key, value)
        self.clear()
        self.tracker = Tracker(self.rng, self.tracker.busy)
        self.limits = None
        await self.start()

    def drive_idle(self):
        d = self.dut
        d.dll_ing_valid.value = 0
        d.dll_ing_sop.value = 0
        d.dll_ing_eop.value = 0
        d.dll_ing_data.value = 0
        d.dll_ing_cnt.value = 0
        d.dll_ing_bad.value = 0
        d.dll_ing_dl_up.value = self.slot_up
        d.cont_contained.value = self.contained
        d.cfg_slot_ca.value = self.slot_ca
        d.sb_ing_wr_gnt.value = 0
        d.sb_ing_wr_cell.value = 0
        d.voq_ing_link_ready.value = 0
        d.voq_ing_link_idx.value = 0
        d.voq_ing_drop_ready.value = 0
        d.ort_ing_lk_done.value = 0
        d.ort_ing_lk_hit.value = 0
        d.ort_ing_lk_wait.value = 0
        d.ort_ing_lk_park.value = 0
        d.ort_ing_lk_path.value = 0
        d.ort_ing_lk_moved.value = 0
        d.ort_ing_reuse_valid.value = 0
        d.ort_ing_reuse_key.value = 0
        d.fo_ing_discard.value = 0
        d.fo_ing_park_discard.value = 0
        d.ort_ing_lk_tbl.value = 0
        d.ort_ing_lk_idx.value = 0
        d.ort_ing_lk_last.value = 0
        d.ort_ing_cl_void.value = 0
        d.cont_ing_inj_valid.value = 0
        d.cont_ing_inj_hdr.value = 0
        d.cont_ing_inj_track.value = 0
        d.cfg_ing_valid.value = 0
        d.cfg_ing_hdr.value = 0
        d.cfg_ing_data.value = 0
        d.cfg_ing_hasdata.value = 0
        d.cfg_br.value = m.pack_config(self.bridges)
        d.cfg_ct_en.value = 1 if self.ct else 0
        d.cred_ing_lim_valid.value = 0
        d.cred_ing_lim_hdr.value = 0
        d.cred_ing_lim_data.value = 0
        d.cred_ing_inf_hdr.value = 0
        d.cred_ing_inf_data.value = 0
        d.cred_ing_rx_clr.value = 0
        if self.limits:
            self.set_limits(*self.limits)

    def set_limits(self, hdr, data):
        """Advertised limits per class (cumulative, as sent in UpdateFC)."""
        d = self.dut
        d.cred_ing_lim_valid.value = 1
        d.cred_ing_lim_hdr.value = sum((hdr[c] & 0xFF) << (8 * c) for c in range(3))
        d.cred_ing_lim_data.value = sum((data[c] & 0xFFF) << (12 * c) for c in range(3))
        self.limits = (list(hdr), list(data))

    def queue(self, tlp):
        self.send.append(tlp)

    def load_beats(self):
        while not self.beats and self.send:
            tlp = self.send.popleft()
            words = tlp.stream()
            # the first beat carries W-1 dwords, every later one W
            chunks = [words[:W - 1]] + [words[i:i + W] for i in range(W - 1, len(words), W)]
            if getattr(tlp, "empty_end", False) and len(chunks) > 1:
                chunks.append([])
            for index, chunk in enumerate(chunks):
                data = 0
                for position, word in enumerate(chunk):
                    data |= (word & 0xFFFFFFFF) << (32 * position)
                last = index == len(chunks) - 1
                self.beats.append(dict(tlp=tlp, sop=index == 0, eop=last, data=data,
                                       cnt=len(chunk), bad=tlp.bad_lcrc and last,
                                       pause=index in getattr(tlp, "pause_after", ())))

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            self = STATE["env"]
            self.cycle += 1
            if self.in_reset:
                continue
            # shared buffer grants for last cycle's requests
            grants = 0
            cells = 0
            for w in range(NW):
                self.gnt_now[w] = None
                if self.req_prev[w] and self.rng.random() < self.gnt_rate:
                    self.gnt_now[w] = self.next_cell
                    grants |= 1 << w
                    cells |= self.next_cell << (12 * w)
                    self.next_cell = (self.next_cell + 1) % 4096
            d.sb_ing_wr_gnt.value = grants
            d.sb_ing_wr_cell.value = cells
            # tracker answers
            if self.tracker.pipe and self.tracker.pipe[0][0] <= self.cycle:
                _, answer = self.tracker.pipe.popleft()
                d.ort_ing_lk_done.value = 1
                d.ort_ing_lk_hit.value = answer["hit"]
                d.ort_ing_lk_wait.value = answer["wait"]
                d.ort_ing_lk_park.value = answer["park"]
                d.ort_ing_lk_path.value = answer.get("path", 0)
                d.ort_ing_lk_moved.value = answer.get("moved", 0)
                d.ort_ing_lk_tbl.value = answer["tbl"]
                d.ort_ing_lk_idx.value = answer["idx"]
            else:
                d.ort_ing_lk_done.value = 0
                d.ort_ing_lk_hit.value = 0
                d.ort_ing_lk_wait.value = 0
                d.ort_ing_lk_park.value = 0
            if not IS_MGMT:
                d.ort_ing_cl_void.value = int(self.tracker.head_void())
            # keys checked at an upstream egress, one a cycle
            if self.reuse:
                d.ort_ing_reuse_valid.value = 1
                d.ort_ing_reuse_key.value = self.reuse.popleft()
            else:
                d.ort_ing_reuse_valid.value = 0
            # ordering queues
            d.voq_ing_link_ready.value = 1 if self.rng.random() < self.ready_rate else 0
            d.voq_ing_link_idx.value = self.link_idx
            d.voq_ing_drop_ready.value = int(self.drop_rng.random() < self.drop_ready_rate)
            # receive stream
            self.load_beats()
            beat = self.beats[0] if self.beats else None
            if self.hold:
                self.hold -= 1
                if not self.hold:
                    tlp, dwords, ended = self.pause_at
                    self.pause_marks.append(dict(tlp=tlp, dwords=dwords, ended=ended,
                                                 written=self.grants - self.tlp_grants,
                                                 shown=len(self.ct_cells)))
            present = beat is not None and not self.hold and self.rng.random() < self.valid_rate
            if IS_MGMT:
                if present:
                    tlp = beat["tlp"]
                    words = list(tlp.hdr[:4]) + (tlp.payload[:1] if len(tlp.hdr) == 3 else [])
                    hdr = sum((w & 0xFFFFFFFF) << (32 * i) for i, w in enumerate(words))
                    d.cfg_ing_valid.value = 1
                    d.cfg_ing_hdr.value = hdr
                    d.cfg_ing_data.value = tlp.payload[0] if tlp.payload else 0
                    d.cfg_ing_hasdata.value = 1 if tlp.payload else 0
                else:
                    d.cfg_ing_valid.value = 0
            else:
                d.dll_ing_valid.value = 1 if present else 0
                if beat is not None:
                    d.dll_ing_sop.value = beat["sop"]
                    d.dll_ing_eop.value = beat["eop"]
                    d.dll_ing_data.value = beat["data"]
                    d.dll_ing_cnt.value = beat["cnt"]
                    d.dll_ing_bad.value = beat["bad"]
            # completion injection
            inj = self.inject[0] if self.inject and self.rng.random() < 0.3 else None
            if not IS_MGMT:
                d.cont_ing_inj_valid.value = 1 if inj else 0
                if inj:
                    d.cont_ing_inj_hdr.value = sum(w << (32 * i) for i, w in enumerate(inj.hdr[:3]))
                    d.cont_ing_inj_track.value = 1 if inj.track else 0

            await Timer(1, unit="ns")
            self.sample(present, beat, inj)

    def sample(self, present, beat, inj):
        d = self.dut
        # receive handshakes
        ready = int(d.ing_cfg_ready.value) if IS_MGMT else int(d.ing_dll_ready.value)
        if present and ready:
            self.beats.popleft()
            if beat["sop"]:
                self.accept_cycle[len(self.accepted)] = self.cycle
                self.accepted.append(beat["tlp"])
                self.tlp_grants = self.grants
                self.tlp_dwords = 0
            self.tlp_dwords += beat["cnt"]
            if beat["pause"]:
                self.hold = self.pause_cycles
                self.pause_at = (beat["tlp"], self.tlp_dwords, beat["eop"])
        if inj is not None and int(d.ing_cont_inj_ready.value):
            self.inject.popleft()
            self.accepted.append(inj)
        # cell writes
        data = int(d.ing_sb_wr_data.value)
        par = int(d.ing_sb_wr_par.value)
        reqs = int(d.ing_sb_wr_req.value)
        for w in range(NW):
            if self.gnt_now[w] is not None:
                self.grants += 1
                cell = (data >> (512 * w)) & ((1 << 512) - 1)
                self.cells[self.gnt_now[w]] = cell
                # the shared buffer checks the dword parity of every write
                want = sum((bin((cell >> (32 * k)) & 0xFFFFFFFF).count("1") & 1) << k for k in range(16))
                self.par_writes += 1
                if (par >> (16 * w)) & 0xFFFF != want:
                    self.par_bad.append((self.cycle, w))
            self.req_prev[w] = (reqs >> w) & 1
        # descriptors
        if int(d.ing_voq_link_valid.value):
            assert int(d.voq_ing_link_ready.value), "link without a free entry"
            desc = int(d.ing_voq_link_desc.value)
            self.links.append(dict(desc=desc, tmask=int(d.ing_voq_link_tmask.value),
                                   idx=self.link_idx, cycle=self.cycle))
            self.link_idx = (self.link_idx + 1) % 256
        if int(d.ing_voq_close_valid.value):
            self.closes.append(dict(idx=int(d.ing_voq_close_idx.value),
                                    bad=int(d.ing_voq_close_bad.value),
                                    ncell=int(d.ing_voq_close_ncell.value),
                                    cells=int(d.ing_voq_close_cells.value),
                                    digest=int(d.ing_voq_close_digest.value)))
        drop = dict(ncell=int(d.ing_voq_drop_ncell.value), cells=int(d.ing_voq_drop_cells.value),
                    cls=int(d.ing_voq_drop_cls.value))
        if self.drop_waiting is not None:
            assert int(d.ing_voq_drop_valid.value), "a drop was withdrawn before the queues took it"
            assert drop == self.drop_waiting, "a waiting drop changed"
        self.drop_waiting = None
        if int(d.ing_voq_drop_valid.value):
            if int(d.voq_ing_drop_ready.value):
                self.drops.append(drop)
            else:
                self.drop_waiting = drop
                self.drop_waits += 1
        self.follow_ct(int(d.ing_ct.value))
        # tracker
        if int(d.ing_ort_lk_valid.value):
            answer = self.tracker.answer(int(d.ing_ort_lk_hdr.value), int(d.ing_ort_lk_tbl.value),
                                         int(d.ing_ort_lk_upalso.value), self.cycle,
                                         retry=bool(int(d.ing_ort_lk_retry.value)),
                                         final=bool(int(d.ing_ort_lk_final.value)),
                                         room=bool(int(d.ing_ort_park_room.value)))
            self.tracker.trace.append((self.cycle, "lk", answer["hit"], answer["wait"], answer["park"]))
            self.tracker.pipe.append((self.cycle + 2, answer))
        if int(d.ing_ort_cl_valid.value):
            self.tracker.trace.append((self.cycle, "cl", int(d.ing_ort_cl_good.value)))
            self.tracker.close(int(d.ing_ort_cl_idx.value), int(d.ing_ort_cl_good.value))
        # errors
        evt = int(d.ing_err_evt.value)
        if evt:
            self.events.append((evt, int(d.ing_err_hlog.value), int(d.ing_err_hlog_valid.value)))
        if int(d.ing_err_msg_valid.value):
            self.errmsgs.append((int(d.ing_err_msg_code.value), int(d.ing_err_msg_fn.value),
                                 bool(int(d.ing_err_msg_fwd.value))))
        if int(d.ing_cred_rx_valid.value):
            self.cred_keeps.append((int(d.ing_cred_rx_cls.value), int(d.ing_cred_rx_data.value)))
        if int(d.ing_cred_ret_valid.value):
            self.cred_returns.append((int(d.ing_cred_ret_cls.value), int(d.ing_cred_ret_data.value)))
            if int(d.ing_cred_ret_held.value):
                self.cred_releases.append((int(d.ing_cred_ret_cls.value), int(d.ing_cred_ret_data.value)))

    def follow_ct(self, bus):
        """Follow the open-tlp bus like a cut-through egress."""
        count = bits(bus, 8, 4)
        cell = bits(bus, 12, 12)
        if bits(bus, 24, 1):
            assert count in (len(self.ct_cells), len(self.ct_cells) + 1), "open-tlp count jumped"
            if count == len(self.ct_cells) + 1:
                self.ct_cells.append(cell)
        elif bits(bus, 25, 1):
            closed = [bits(int(self.dut.ing_voq_close_cells.value), 12 * i, 12) for i in range(count)]
            assert count == int(self.dut.ing_voq_close_ncell.value)
            assert self.ct_cells == closed[:len(self.ct_cells)], "followed cells differ from the close"
            if self.ct_cells:
                assert cell == closed[count - 1]
            self.ct_checked += 1
            self.ct_cells = []
        else:
            self.ct_cells = []

    async def drain(self, limit=20000):
        idle = 0
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            busy = self.send or self.beats or self.inject or self.tracker.pipe
            idle = 0 if busy else idle + 1
            if idle > 60:
                return
        d = self.dut
        state = {name: int(getattr(d.u_link, name).value) for name in
                 ("info_wr_q", "info_rd_q", "lk_ptr_q", "end_wr_q", "end_rd_q", "cells_wr_q",
                  "cells_rd_q", "open_q", "release_q")}
        state["chunks"] = int(d.u_cell.count_q.value)
        state["tlps"] = int(d.u_rx.tlp_count_q.value)
        raise AssertionError(f"traffic did not drain: {state} tracker {self.tracker.entries} {self.tracker.trace[:40]}")

    # checking

    def expected(self, model, tracker_parts):
        """Model decisions in arrival order, with the tracker played along."""
        parts = dict(tracker_parts)
        out = []
        rx = [[0, 0] for _ in range(3)]
        for tlp in self.accepted:
            f = m.fields(tlp.hdr)
            kind = m.kind_of(f)
            hit = None
            key = None
            if kind == "cpl":
                key = (tlp.hdr[2] >> 16, (tlp.hdr[2] >> 8) & 0xFF)
                hit = parts.get(key, 0) > 0
            overflow = False
            cls = m.CLS_CPL if kind == "cpl" else (m.CLS_P if kind in ("mwr", "msg") else m.CLS_NP)
            if self.limits and not tlp.inj and not tlp.bad_lcrc and not IS_MGMT:
                need = m.credits_of(tlp)
                hdr_new = (rx[cls][0] + 1) & 0xFF
                data_new = (rx[cls][1] + need) & 0xFFF
                overflow = ((self.limits[0][cls] - hdr_new) & 0xFF) >= 0x80 or (
                    need and ((self.limits[1][cls] - data_new) & 0xFFF) >= 0x800)
                if not overflow:
                    rx[cls] = [hdr_new, data_new]
            decision = model.decide(tlp, overflow=overflow, tracker_hit=hit)
            if decision.lookup and hit and decision.action == "fwd":
                parts[key] -= 1
            out.append(decision)
        return out, parts

    def check(self, model, tracker_parts=None):
        tracker_parts = tracker_parts or {}
        assert not self.par_bad, f"{len(self.par_bad)} of {self.par_writes} cell writes with a wrong parity, first {self.par_bad[0]}"
        self.check_against_reference(model, tracker_parts)
        decisions, parts = self.expected(model, tracker_parts)
        by_stamp = {}
        for link in self.links:
            stamp = bits(link["desc"], D_STAMP, 12)
            by_stamp.setdefault(stamp, []).append(link)
        closes = deque(self.closes)
        drops = deque(self.drops)
        events = deque(self.events)
        for index, (tlp, dec) in enumerate(zip(self.accepted, decisions)):
            stamp = index % 4096
            links = by_stamp.get(stamp, [])
            assert len(links) <= 1, f"tlp {index}: {len(links)} links"
            link = links[0] if links else None
            ncells = 0 if IS_MGMT else m.cells_of(tlp)
            where = f"tlp {index} hdr {[hex(x) for x in tlp.hdr]}"
            ct_linked = link is not None and bits(link["desc"], D_CT, 1)
            if dec.action == "fwd":
                assert link is not None, f"{where}: not forwarded"
                self.check_forward(tlp, dec, link, where)
                if ct_linked:
                    close = closes.popleft()
                    assert close["idx"] == link["idx"], f"{where}: close index"
                    assert not close["bad"], f"{where}: closed bad"
                    assert close["ncell"] == ncells, f"{where}: close cell count"
                    self.check_cells(tlp, close["cells"], close["ncell"], where)
                    if tlp.td:
                        assert close["digest"] == tlp.digest(), f"{where}: close digest"
            elif dec.action in ("ur", "ca"):
                assert link is not None, f"{where}: no error completion"
                desc = link["desc"]
                hdr = [bits(desc, 32 * i, 32) for i in range(3)]
                assert hdr == dec.hdr[:3], f"{where}: completion {[hex(x) for x in hdr]} expected {[hex(x) for x in dec.hdr[:3]]}"
                assert bits(desc, D_TGT, 4) == dec.target, f"{where}: completion target"
                assert bits(desc, D_CLS, 2) == m.CLS_CPL
                assert bits(desc, D_NOCRED, 1) == 1
                assert bits(desc, D_HPAR, 3) == sum((bin(h).count("1") & 1) << i for i, h in enumerate(hdr))
                if ncells:
                    drop = drops.popleft()
                    assert drop["ncell"] == ncells, f"{where}: drop count"
            else:
                if ct_linked:
                    close = closes.popleft()
                    assert close["idx"] == link["idx"], f"{where}: close index"
                    assert close["bad"], f"{where}: bad tlp closed good"
                else:
                    assert link is None, f"{where}: dropped tlp was linked"
                    if ncells:
                        drop = drops.popleft()
                        assert drop["ncell"] == ncells, f"{where}: drop count {drop['ncell']}"
                        assert drop["cls"] == dec.cls, f"{where}: drop class"
            if dec.events:
                assert events, f"{where}: missing events {dec.events}"
                evt, hlog, hlog_valid = events.popleft()
                got = {b for b in range(64) if evt >> b & 1}
                assert got == dec.events, f"{where}: events {got} expected {dec.events}"
                if any(b < 32 for b in got):
                    assert hlog_valid
                    mask = (1 << (32 * len(tlp.hdr[:4]))) - 1
                    assert hlog & mask == sum(w << (32 * i) for i, w in enumerate(tlp.hdr[:4])), f"{where}: header log"
        table = 0 if PORT < 2 else PORT - 1
        for tlp, dec in zip(self.accepted, decisions):
            if dec.lookup:
                key = (tlp.hdr[2] >> 16, (tlp.hdr[2] >> 8) & 0xFF)
                assert self.tracker.seen.get(key) == {(table, int(dec.upalso))}, \
                    f"lookup of {key}: {self.tracker.seen.get(key)}, expected table {table} upalso {dec.upalso}"
            elif m.kind_of(m.fields(tlp.hdr)) == "cpl" and dec.action == "fwd":
                key = (tlp.hdr[2] >> 16, (tlp.hdr[2] >> 8) & 0xFF)
                assert tlp.inj and not tlp.track or IS_MGMT, f"completion {key} forwarded without lookup"
        want_msgs = [(tlp.hdr[1] & 0xFF, dec.msg_fn, dec.msg_fwd)
                     for tlp, dec in zip(self.accepted, decisions) if dec.errmsg]
        assert self.errmsgs == want_msgs, f"error messages {self.errmsgs} expected {want_msgs}"
        if not IS_MGMT:
            want_credits = [(dec.cls, m.credits_of(tlp)) for tlp, dec in zip(self.accepted, decisions)
                            if not tlp.inj and dec.action in ("drop", "ur", "ca")
                            and not (dec.events & {m.EVT_RX_OVERFLOW})]
            # A parked TLP is reported kept when it is parked, and one that
            # is dropped later returns those credits as held ones, out of
            # arrival order. Only the net outcome is compared.
            same = (lambda a, b: sorted(a) == sorted(b)) if self.tracker.parks else (lambda a, b: a == b)
            assert same(self.cred_returns, want_credits), "credit returns of dropped tlps"
            want_keeps = [(dec.cls, m.credits_of(tlp)) for tlp, dec in zip(self.accepted, decisions)
                          if not tlp.inj and dec.action == "fwd"]
            keeps = list(self.cred_keeps)
            for item in self.cred_releases:
                assert item in keeps, f"held credits {item} returned without a keep"
                keeps.remove(item)
            assert same(keeps, want_keeps), "credits of kept tlps"
        assert not closes, f"unexpected closes {len(closes)}"
        assert not drops, f"unexpected drops {len(drops)}"
        assert not events, f"unexpected events {[hex(e[0]) for e in events]}"
        assert len(self.links) == sum(len(v) for v in by_stamp.values())
        assert not self.tracker.errors, self.tracker.errors
        for key, entry in self.tracker.entries.items():
            assert not entry["held"], f"tracker entry {key} left held"
            if key in parts:
                assert entry["parts"] == parts[key], f"tracker entry {key}: {entry['parts']} parts, expected {parts[key]}"
        return decisions

    def observed(self, tlp, link, closes_bad):
        """What the unit did with one TLP, in the reference model's terms."""
        if link is None or link["idx"] in closes_bad:
            return ("drop", None, False)
        if link["tmask"]:
            return None
        desc = link["desc"]
        hdr0 = bits(desc, 0, 32)
        if m.kind_of(m.fields(tlp.hdr)) != "cpl" and (hdr0 >> 24) & 0x1F in (m.T_CPL, m.T_CPLLK):
            status = bits(desc, 32, 32) >> 13 & 7
            return ({1: "ur", 4: "ca"}.get(status, f"status {status}"), None, False)
        converted = (tlp.hdr[0] >> 24) & 0x1F == m.T_CFG1 and (hdr0 >> 24) & 0x1F == m.T_CFG0
        return ("fwd", bits(desc, D_TGT, 4), converted)

    def check_against_reference(self, model, tracker_parts):
        """Every TLP's outcome against the switch's reference model, which
        was written from the specification and not from this unit."""
        if IS_MGMT or self.limits:
            return
        by_stamp = {bits(link["desc"], D_STAMP, 12): link for link in self.links}
        closes_bad = {close["idx"] for close in self.closes if close["bad"]}
        parts = dict(tracker_parts)
        wrong = []
        compared = 0
        for index, tlp in enumerate(self.accepted):
            if tlp.inj or tlp.bad_lcrc or tlp.bad_ecrc:
                continue
            link = by_stamp.get(index % 4096)
            seen = self.observed(tlp, link, closes_bad)
            key = (tlp.hdr[2] >> 16, (tlp.hdr[2] >> 8) & 0xFF)
            hit = parts.get(key, 0) > 0 if m.kind_of(m.fields(tlp.hdr)) == "cpl" else None
            want = spec_outcome.outcome(tlp.stream(), PORT, model.bridges, m.NUM_SLOTS, model.slot_up,
                                        model.contained, tracker_hit=hit, slot_ca=model.slot_ca)
            if hit and seen is not None and seen[0] == "fwd":
                parts[key] -= 1
            if want is None or seen is None:
                continue
            compared += 1
            if want[0] == "drop" and seen[0] == "drop":
                continue
            if want != seen:
                wrong.append(f"tlp {index} hdr {[hex(x) for x in tlp.hdr]}: unit {seen}, reference {want}, "
                             f"tracker hit {hit}")
        self.reference_compared = compared
        self.dut._log.info(f"reference model judged {compared} of {len(self.accepted)} outcomes")
        assert not wrong, f"{len(wrong)} outcomes differ from the reference model:\n" + "\n".join(wrong[:10])

    def check_forward(self, tlp, dec, link, where):
        desc = link["desc"]
        hdr = [bits(desc, 32 * i, 32) for i in range(4)]
        f = m.fields(tlp.hdr)
        count = 4 if f["fmt"] & 1 else 3
        assert hdr[:count] == dec.hdr[:count], f"{where}: header {[hex(x) for x in hdr]}"
        parity = sum((bin(h).count("1") & 1) << i for i, h in enumerate(hdr))
        assert bits(desc, D_HPAR, 4) == parity, f"{where}: header parity"
        assert bits(desc, D_TGT, 4) == dec.target, f"{where}: target {bits(desc, D_TGT, 4)} expected {dec.target}"
        assert link["tmask"] == dec.tmask, f"{where}: tmask"
        assert bits(desc, D_CLS, 2) == dec.cls, f"{where}: class"
        assert bits(desc, D_POISON, 1) == f["ep"]
        assert bits(desc, D_HASDIG, 1) == f["td"]
        assert bits(desc, D_HDR4, 1) == (f["fmt"] & 1)
        assert bits(desc, D_DCRED, 6) == m.credits_of(tlp) & 63
        assert bits(desc, D_NOCRED, 1) == (1 if tlp.inj else 0)
        assert bits(desc, D_DRAINED, 1) == (1 if tlp.inj and not tlp.track else 0)
        if not bits(desc, D_CT, 1) and f["td"]:
            assert bits(desc, D_DIGEST, 32) == tlp.digest(), f"{where}: digest"
        n = m.len_dw(f)
        if f["fmt"] & 2 and n == 1:
            assert bits(desc, D_INLINE, 1) == 1
            assert bits(desc, D_CELLS, 32) == tlp.payload[0], f"{where}: inline dword"
        elif not bits(desc, D_CT, 1):
            ncells = 0 if IS_MGMT else m.cells_of(tlp)
            assert bits(desc, D_NCELLS, 4) == ncells, f"{where}: cell count"
            self.check_cells(tlp, bits(desc, D_CELLS, 96), ncells, where)

    def check_cells(self, tlp, cell_list, ncells, where):
        payload = []
        for c in range(ncells):
            cell = bits(cell_list, 12 * c, 12)
            data = self.cells.get(cell)
            assert data is not None, f"{where}: cell {cell} never written"
            payload += [bits(data, 32 * i, 32) for i in range(16)]
        want = tlp.payload
        assert payload[:len(want)] == want, f"{where}: payload mismatch"


# traffic

def slot_traffic(rng, env, count, errors=True):
    """Random TLPs as received from slot DS0 (requester bus 2)."""
    tlps = []
    for _ in range(count):
        choice = rng.randrange(20)
        tag = rng.randrange(256)
        rid = 0x0200 | rng.randrange(8)
        if choice < 4:
            length = rng.choice([1, 2, 8, 16, 17, 32, 64, 100, 128])
            addr = rng.choice([0x40000000, 0x1300_0000, 0x1000_0000, 0x1F00_0000,
                               0x8_3000_0000, 0x2_0000_0000]) + rng.randrange(0, 0x400, 4)
            t = m.mem(addr, length, True, rid=rid, tag=tag, td=rng.random() < 0.2,
                      ep=rng.random() < 0.05)
        elif choice < 7:
            addr = rng.choice([0x40000000, 0x1300_0000, 0x1000_0000, 0x1F00_0000])
            t = m.mem(addr + rng.randrange(0, 0x400, 4), rng.choice([1, 4, 32]), False, rid=rid, tag=tag)
        elif choice < 11:
            key = (0x0000 | rng.randrange(4), rng.randrange(256))
            length = rng.choice([1, 8, 16, 32])
            t = m.cpl(key[0], key[1], cid=rid, bcnt=length * 4, length=length, td=rng.random() < 0.2)
            if rng.random() < 0.7 and key not in env.tracker.entries:
                env.tracker.add(key[0], key[1], 1, table=1)
        elif choice < 12:
            t = m.cpl(0x0600 | rng.randrange(4), tag, cid=rid, length=rng.choice([1, 16]))
        elif choice < 14:
            code = rng.choice([m.MSG_ERR_COR, m.MSG_ERR_NF, m.MSG_ERR_F, m.MSG_PME,
                               m.MSG_INTA, m.MSG_TO_ACK, m.MSG_LTR])
            route = {m.MSG_INTA: m.MRT_LOCAL, m.MSG_TO_ACK: m.MRT_GATHER,
                     m.MSG_LTR: m.MRT_LOCAL}.get(code, m.MRT_RC)
            t = m.msg(route, code, rid=rid)
        elif choice < 15:
            t = m.msg(rng.choice([m.MRT_RC, m.MRT_ID, m.MRT_LOCAL]), m.MSG_VDM0, rid=rid,
                      target_id=rng.choice([0x0000, 0x0800, 0x0100]), length=rng.choice([0, 1, 4]))
        elif choice < 16:
            t = m.io(rng.choice([0x3000, 0x1000, 0x9000]), rng.random() < 0.5, rid=rid, tag=tag)
        elif choice < 17:
            t = m.atomic(rng.choice([m.T_FADD, m.T_CAS]), 0x40000000, rng.choice([1, 2, 4, 3]), rid=rid, tag=tag)
        elif choice < 18:
            t = m.cfg(rng.random() < 0.5, 4, 0, rid=rid, tag=tag)
        else:
            t = m.mem(0x40000000, rng.choice([8, 16]), True, rid=rid, tag=tag)
        if errors:
            pick = rng.random()
            if pick < 0.04:
                t.bad_lcrc = True
            elif pick < 0.07 and t.td:
                t.bad_ecrc = True
            elif pick < 0.09:
                t.trim = 1 if len(t.stream()) > 4 else 0
            elif pick < 0.11:
                t.extra = rng.choice([1, 20])
            elif pick < 0.12:
                t.hdr[0] = (t.hdr[0] & ~(7 << 29)) | (4 << 29)
            elif pick < 0.2 and len(t.stream()) > W:
                t.bad_lcrc = True
        tlps.append(t)
    return tlps


def host_traffic(rng, env, count, errors=True):
    """Random TLPs as received from the host on an upstream port."""
    tlps = []
    for _ in range(count):
        choice = rng.randrange(16)
        tag = rng.randrange(256)
        rid = 0x0000 | rng.randrange(8)
        k = rng.randrange(m.NUM_SLOTS)
        if choice < 4:
            length = rng.choice([1, 2, 16, 32, 64, 128])
            addr = rng.choice([0x1000_0000 + k * 0x100_0000, 0x8_0000_0000 + k * 0x1_0000_0000,
                               0x1F00_0000, 0x5000_0000]) + rng.randrange(0, 0x400, 4)
            t = m.mem(addr, length, True, rid=rid, tag=tag, td=rng.random() < 0.2, ep=rng.random() < 0.05)
        elif choice < 6:
            t = m.mem(0x1000_0000 + k * 0x100_0000, rng.choice([1, 16]), False, rid=rid, tag=tag)
        elif choice < 9:
            bus = 2 + 2 * k
            key = ((bus << 8) | rng.randrange(4), rng.randrange(256))
            length = rng.choice([1, 16, 32, 128])
            t = m.cpl(key[0], key[1], cid=rid, bcnt=length * 4, length=length, td=rng.random() < 0.2)
            if rng.random() < 0.7 and key not in env.tracker.entries:
                env.tracker.add(key[0], key[1], 1)
        elif choice < 12:
            bus = rng.choice([0, 1, 2 + 2 * k, 3 + 2 * k, 0x30])
            dev = rng.choice([0, 1, 3, 9])
            t = m.cfg(rng.random() < 0.8, bus, dev, write=rng.random() < 0.5, tag=tag)
        elif choice < 14:
            code, route = rng.choice([(m.MSG_TURN_OFF, m.MRT_BCAST), (m.MSG_UNLOCK, m.MRT_BCAST),
                                      (m.MSG_SSPL, m.MRT_LOCAL), (m.MSG_ERR_COR, m.MRT_RC),
                                      (m.MSG_TO_ACK, m.MRT_GATHER)])
            t = m.msg(route, code, rid=rid, length=1 if code == m.MSG_SSPL else 0)
        elif choice < 15:
            t = m.msg(m.MRT_ID, m.MSG_VDM1, rid=rid, target_id=(2 + 2 * k) << 8, length=rng.choice([0, 16]))
        else:
            t = m.io(0x1000 + k * 0x1000 + 0x10, rng.random() < 0.5, rid=rid, tag=tag)
        if errors:
            pick = rng.random()
            if pick < 0.04:
                t.bad_lcrc = True
            elif pick < 0.07 and t.td:
                t.bad_ecrc = True
            elif pick < 0.09:
                t.trim = 1 if len(t.stream()) > 4 else 0
            elif pick < 0.11:
                t.extra = rng.choice([1, 40])
            elif pick < 0.2 and len(t.stream()) > W:
                t.bad_lcrc = True
        tlps.append(t)
    return tlps


def traffic(rng, env, count, errors=True):
    if PORT < 2:
        return host_traffic(rng, env, count, errors)
    return slot_traffic(rng, env, count, errors)


def parts_of(env):
    return {key: entry["parts"] for key, entry in env.tracker.entries.items()}


def mgmt_traffic(rng, count):
    tlps = []
    for _ in range(count):
        choice = rng.randrange(4)
        if choice == 0:
            t = m.cpl(rng.randrange(8), rng.randrange(256), cid=0x0100, length=rng.choice([0, 1]))
        elif choice == 1:
            t = m.cpl(0x0200 | rng.randrange(8), rng.randrange(256), cid=0x0108, length=1)
        elif choice == 2:
            t = m.msg(m.MRT_RC, rng.choice([m.MSG_ERR_NF, m.MSG_PME]), rid=0x0100)
        else:
            t = m.msg(m.MRT_LOCAL, m.MSG_INTA, rid=0x0100)
        tlps.append(t)
    return tlps


# tests

def env_checked(dut):
    return STATE["env"].ct_checked


async def run_random(dut, seed, count, ct, busy=0.0, **kw):
    env = Env(dut, seed, ct=ct, busy=busy, **kw)
    await env.start()
    rng = random.Random(seed + 100)
    if IS_MGMT:
        tlps = mgmt_traffic(rng, count)
    else:
        tlps = traffic(rng, env, count)
    start = parts_of(env)
    for t in tlps:
        env.queue(t)
    await env.drain()
    model = m.Model(PORT, env.bridges, env.slot_up, env.contained)
    decisions = env.check(model, start)
    summary = {}
    for d in decisions:
        summary[d.action] = summary.get(d.action, 0) + 1
    summary["ct links"] = sum(bits(link["desc"], D_CT, 1) for link in env.links)
    summary["bad closes"] = sum(c["bad"] for c in env.closes)
    summary["lookups"] = env.tracker.lookups
    summary["drops"] = len(env.drops)
    summary["events"] = len(env.events)
    dut._log.info(f"outcomes {summary}")
    return env, summary


@ing_test
async def test_random_store_forward(dut):
    """Random headers, errors and backpressure, cut-through off."""
    _, summary = await run_random(dut, 11, 300, ct=False)
    if not IS_MGMT:
        assert summary["fwd"] > 100 and summary["silent"] > 3 and summary["drops"] > 10


@ing_test
async def test_random_cut_through(dut):
    """Random headers with cut-through, tracker busy answers and backpressure."""
    if IS_MGMT:
        return
    _, summary = await run_random(dut, 12, 300, ct=True, busy=0.15, gnt_rate=0.6, ready_rate=0.7,
                                     valid_rate=0.6)
    assert summary["ct links"] > 20 and summary["bad closes"] > 0
    assert env_checked(dut) > 20


@ing_test
async def test_full_rate(dut):
    """No backpressure: one tlp start per cycle and a cell per writer per cycle."""
    env = Env(dut, 13, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    if IS_MGMT:
        tlps = mgmt_traffic(random.Random(3), 100)
    elif PORT < 2:
        tlps = [m.mem(0x1000_0000 + (i % 8) * 0x100_0000, 16 if i % 2 else 1, i % 3 == 0, tag=i) for i in range(100)]
    else:
        tlps = [m.mem(0x40000000, 16 if i % 2 else 1, i % 3 == 0, rid=0x0200, tag=i) for i in range(100)]
    for t in tlps:
        env.queue(t)
    await env.drain()
    env.check(m.Model(PORT, env.bridges))
    first = env.accept_cycle[0]
    last = env.accept_cycle[len(tlps) - 1]
    assert last - first <= len(tlps) + len(tlps) // 3 + 2, f"{last - first} cycles for {len(tlps)} tlps"
    if not IS_MGMT:
        # long writes: the cell writers must keep up with the link
        await env.restart()
        base = 0x1000_0000 if PORT < 2 else 0x40000000
        for i in range(40):
            env.queue(m.mem(base, 128, True, rid=0x0200, tag=i))
        await env.drain()
        env.check(m.Model(PORT, env.bridges))
        beats = (1 + 4 + 128 + W - 1) // W
        span = env.accept_cycle[39] - env.accept_cycle[0]
        assert span <= 39 * beats + 8, f"{span} cycles for 39 writes of {beats} beats"


@ing_test
async def test_latency(dut):
    """A 64-byte posted write is linked within 7 cycles of its first beat."""
    if IS_MGMT:
        return
    env = Env(dut, 14, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    for ct in (False, True):
        await env.restart(ct=ct)
        addr = 0x1000_0000 if PORT < 2 else 0x40000000
        env.queue(m.mem(addr, 16, True, rid=0x0200))
        await env.drain()
        env.check(m.Model(PORT, env.bridges))
        latency = env.links[0]["cycle"] - env.accept_cycle[0]
        dut._log.info(f"cut-through {ct}: link {latency} cycles after the first beat")
        assert latency <= 7, f"link after {latency} cycles"


@ing_test
async def test_config_device1(dut):
    """Type 1 read to device 1 on a slot's secondary bus: UR unless ARI Forwarding."""
    if PORT >= 2:
        return
    env = Env(dut, 15)
    for ari in (0, 1):
        bridges = m.default_config()
        bridges[1 + 3].bits["ari"] = ari
        await env.restart(bridges=bridges)
        env.queue(m.cfg(True, bridges[1 + 3].sec, 1, tag=7))
        env.queue(m.cfg(True, bridges[1 + 3].sec, 0, tag=8))
        env.queue(m.cfg(True, bridges[1 + 3].sec + 1, 5, tag=9))
        env.queue(m.cfg(True, bridges[0].sec, 3, tag=10))
        env.queue(m.cfg(False, 0, 0, tag=11))
        await env.drain()
        decisions = env.check(m.Model(PORT, bridges))
        assert decisions[0].action == ("fwd" if ari else "ur")
        assert decisions[1].action == "fwd" and decisions[1].hdr[0] >> 24 & 31 == m.T_CFG0
        assert decisions[2].action == "fwd" and decisions[2].hdr[0] >> 24 & 31 == m.T_CFG1
        assert decisions[3].target == m.TGT_MGMT


@ing_test
async def test_ct_completion_lcrc(dut):
    """Cut-through completion with an LCRC error on its last part, then its replay."""
    if IS_MGMT:
        return
    env = Env(dut, 16, ct=True, gnt_rate=0.5, ready_rate=1.0, valid_rate=0.3)
    await env.start()
    if PORT < 2:
        rid, table = 0x0400, 0
    else:
        rid, table = 0x0001, 1
    env.tracker.add(rid, 5, 2, table=table)
    start = parts_of(env)
    first = m.cpl(rid, 5, cid=0x0200, bcnt=516, length=1)
    last = m.cpl(rid, 5, cid=0x0200, bcnt=512, length=128)
    last.bad_lcrc = True
    replay = m.cpl(rid, 5, cid=0x0200, bcnt=512, length=128)
    for t in (first, last, replay):
        env.queue(t)
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges), start)
    assert [d.action for d in decisions] == ["fwd", "silent", "fwd"]
    assert env.tracker.entries[(rid, 5)]["parts"] == 0
    assert any(bits(link["desc"], D_CT, 1) for link in env.links), "nothing was cut through"
    assert any(c["bad"] for c in env.closes), "the bad part was not closed bad"


@ing_test
async def test_injection(dut):
    """Synthesized completions merge between tlps; untracked ones skip the tracker."""
    if IS_MGMT:
        return
    env = Env(dut, 17)
    await env.start()
    rid = 0x0400 if PORT < 2 else 0x0001
    env.tracker.add(rid, 9, 1, table=0 if PORT < 2 else 1)
    start = parts_of(env)
    for i in range(6):
        t = m.cpl(rid, 9 if i == 0 else 20 + i, cid=0x0200, status=1, length=0)
        t.inj = True
        t.track = i < 2
        env.inject.append(t)
    for t in traffic(random.Random(5), env, 40, errors=False):
        env.queue(t)
    start = parts_of(env) | start
    await env.drain()
    env.check(m.Model(PORT, env.bridges), start)


@ing_test
async def test_overflow(dut):
    """A partner that sends beyond its posted header credits."""
    if IS_MGMT:
        return
    env = Env(dut, 18)
    env.set_limits([4, 50, 50], [100, 100, 100])
    await env.start()
    base = 0x1000_0000 if PORT < 2 else 0x40000000
    for i in range(7):
        env.queue(m.mem(base, 16, True, rid=0x0200, tag=i))
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges))
    assert [d.action for d in decisions] == ["fwd"] * 4 + ["drop"] * 3


@ing_test
async def test_acs(dut):
    """ACS source validation, redirect, egress control and upstream forwarding on DS0."""
    if not 2 <= PORT < 2 + m.NUM_SLOTS:
        return
    env = Env(dut, 19)
    for name in ("sv", "rr", "cr", "ec", "uf", "tb", "dt"):
        bridges = m.default_config()
        bridges[1].bits["acs_" + name] = 1
        if name == "dt":
            bridges[1].bits["acs_rr"] = 1
        await env.restart(bridges=bridges)
        env.tracker.add(0x0300, 1, 1, table=1)
        start = parts_of(env)
        tlps = [m.mem(0x1300_0000, 4, True, rid=0x0200),
                m.mem(0x1300_0000, 4, False, rid=0x0900, tag=3),
                m.mem(0x1000_0000, 4, False, rid=0x0200, tag=4),
                m.mem(0x1300_0000, 4, False, rid=0x0200, tag=5, at=2),
                m.mem(0x4000_0000, 4, True, rid=0x0200, at=1),
                m.cpl(0x0300, 1, cid=0x0200, length=4),
                m.cpl(0x0000, 2, cid=0x0900, length=0)]
        for t in tlps:
            env.queue(t)
        await env.drain()
        env.check(m.Model(PORT, bridges), start)


@ing_test
async def test_link_down(dut):
    """Requests toward a slot that is down or contained get Unsupported Request."""
    if PORT >= 2:
        return
    env = Env(dut, 20, slot_up=0xFF & ~(1 << 2), contained=1 << 5)
    await env.start()
    for k in (2, 5, 6):
        env.queue(m.mem(0x1000_0000 + k * 0x100_0000, 1, False, tag=k))
        env.queue(m.mem(0x1000_0000 + k * 0x100_0000, 4, True, tag=k))
        env.queue(m.cfg(True, 2 + 2 * k, 0, tag=k))
    await env.drain()
    env.check(m.Model(PORT, env.bridges, env.slot_up, env.contained))


@ing_test
async def test_contained_completer_abort(dut):
    """Requests toward a contained slot whose policy is Completer Abort get
    Completer Abort, except configuration requests, and a slot that is only
    down still answers Unsupported Request."""
    if PORT >= 2:
        return
    env = Env(dut, 21, slot_up=0xFF & ~(1 << 2) & ~(1 << 5), contained=1 << 5, slot_ca=(1 << 2) | (1 << 5))
    await env.start()
    for k in (2, 5, 6):
        env.queue(m.mem(0x1000_0000 + k * 0x100_0000, 1, False, tag=k))
        env.queue(m.mem(0x1000_0000 + k * 0x100_0000, 4, True, tag=k))
        env.queue(m.cfg(True, 2 + 2 * k, 0, tag=k))
    await env.drain()
    env.check(m.Model(PORT, env.bridges, env.slot_up, env.contained, env.slot_ca))


@ing_test
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then traffic from the first cycle after it."""
    env = Env(dut, 21, ct=not IS_MGMT, gnt_rate=0.7)
    await env.start()
    rng = random.Random(22)
    tlps = mgmt_traffic(rng, 60) if IS_MGMT else traffic(rng, env, 60, errors=False)
    for t in tlps:
        env.queue(t)
    for _ in range(40):
        await FallingEdge(dut.clk)
    env.in_reset = True
    dut.rst_n.value = 0
    env.drive_idle()
    dut.dll_ing_valid.value = 1
    dut.dll_ing_sop.value = 1
    dut.cfg_ing_valid.value = 1
    for _ in range(4):
        await Timer(1, unit="ns")
        assert int(dut.ing_dll_ready.value) == 0 and int(dut.ing_cfg_ready.value) == 0
        assert int(dut.ing_voq_link_valid.value) == 0
        assert int(dut.ing_sb_wr_req.value) == 0
        await FallingEdge(dut.clk)
    env.clear()
    env.tracker = Tracker(env.rng)
    dut.rst_n.value = 1
    rng = random.Random(23)
    tlps = mgmt_traffic(rng, 60) if IS_MGMT else traffic(rng, env, 60)
    start = parts_of(env)
    for t in tlps:
        env.queue(t)
    env.load_beats()
    await env.drain()
    env.check(m.Model(PORT, env.bridges), start)


@ing_test
async def test_poisoned_config_own(dut):
    """A poisoned configuration write for the switch's own functions raises no
    Poisoned TLP Received at the ingress, because the configuration space logs
    it; one forwarded to a slot's bus still does."""
    if PORT >= 2:
        return
    env = Env(dut, 16)
    bridges = m.default_config()
    await env.restart(bridges=bridges)
    tlps = [m.cfg(False, 0, 0, reg=15, write=True, tag=20),
            m.cfg(True, bridges[0].sec, 3, write=True, tag=21),
            m.cfg(True, bridges[1 + 3].sec, 0, write=True, tag=22)]
    for tlp in tlps:
        tlp.hdr[0] |= 1 << 14
        env.queue(tlp)
    await env.drain()
    decisions = env.check(m.Model(PORT, bridges))
    assert decisions[0].target == m.TGT_MGMT and m.EVT_POISONED not in decisions[0].events
    assert decisions[1].target == m.TGT_MGMT and m.EVT_POISONED not in decisions[1].events
    assert decisions[2].action == "fwd" and decisions[2].target != m.TGT_MGMT
    assert m.EVT_POISONED in decisions[2].events
    poisoned = [evt for evt, _, _ in env.events if evt >> m.EVT_POISONED & 1]
    assert len(poisoned) == 1, f"{len(poisoned)} Poisoned TLP Received events, expected one"


@ing_test
async def test_split_completions(dut):
    """Eight 64-byte parts of one read back to back: every part passes in
    order, one per beat that it takes on the stream."""
    if IS_MGMT:
        return
    env = Env(dut, 24, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    rid, table = (0x0400, 0) if PORT < 2 else (0x0001, 1)
    env.tracker.add(rid, 6, 8, table=table)
    start = parts_of(env)
    for part in range(8):
        env.queue(m.cpl(rid, 6, cid=0x0200, bcnt=512 - 64 * part, laddr=(64 * part) & 0x7F, length=16))
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges), start)
    assert [d.action for d in decisions] == ["fwd"] * 8
    span = env.links[-1]["cycle"] - env.links[0]["cycle"]
    dut._log.info(f"eight parts linked over {span} cycles")
    # a part with its sequence and LCRC dwords takes one x16 beat or two x8 beats
    beats = 1 if PORT < 2 else 2
    assert span <= 8 * beats - 1, f"{span} cycles for eight parts"


@ing_test
async def test_split_voided_part(dut):
    """A split completion whose second part fails its LCRC after the third
    part has hit: the tracker voids the third part's hold, so the third part
    is dropped as stale and closes bad, and the replayed parts then pass."""
    if IS_MGMT:
        return
    env = Env(dut, 25, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    env.tracker = Tracker(env.rng, void=True)
    rid, table = (0x0400, 0) if PORT < 2 else (0x0001, 1)
    env.tracker.add(rid, 7, 4, table=table)
    parts = [m.cpl(rid, 7, cid=0x0200, bcnt=256 - 64 * part, laddr=(64 * part) & 0x7F, length=16)
             for part in range(4)]
    parts[1].bad_lcrc = True
    for tlp in parts[:3]:
        env.queue(tlp)
    await env.drain()
    stale = [e for e in env.events if e[0] >> m.EVT_STALE & 1]
    assert len(stale) == 1 and stale[0][0] >> m.EVT_UNEXP_CPL & 1, "voided part not dropped as stale"
    assert len(env.links) == 1, f"{len(env.links)} parts linked"
    assert env.tracker.entries[(rid, 7)]["parts"] == 3
    assert not env.tracker.errors, env.tracker.errors
    replay = [m.cpl(rid, 7, cid=0x0200, bcnt=256 - 64 * part, laddr=(64 * part) & 0x7F, length=16)
              for part in range(1, 4)]
    for tlp in replay:
        env.queue(tlp)
    await env.drain()
    assert len(env.links) == 4
    assert env.tracker.entries[(rid, 7)]["parts"] == 0
    assert not env.tracker.errors, env.tracker.errors


def link_cycles(env):
    """Cycle of the link of every accepted TLP, by arrival index."""
    by_stamp = {bits(link["desc"], D_STAMP, 12): link["cycle"] for link in env.links}
    return [by_stamp.get(index % 4096) for index in range(len(env.accepted))]


def peer_parts(rid, tag, total, count):
    """The 64-byte parts of a redirected peer read of `total` bytes."""
    return [m.cpl(rid, tag, cid=0x0600, bcnt=total - 64 * i, laddr=(64 * i) & 0x7F, length=16)
            for i in range(count)]


async def cycles(env, count):
    for _ in range(count):
        await FallingEdge(env.dut.clk)


async def park_env(dut, seed):
    env = Env(dut, seed, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    return env


@ing_test
async def test_park_pass(dut):
    """Two later parts of a redirected peer read come back ahead of the first:
    both are parked, a write, a read and a completion of another request
    behind them pass, the first part passes them too, and the parked parts
    follow it in address order on their retries."""
    if PORT >= 2:
        return
    env = await park_env(dut, 30)
    rid = 0x0200
    env.tracker.add_peer(rid, 3, 192)
    env.tracker.add(0x0201, 4, 1)
    start = parts_of(env) | {(rid, 3): 3}
    parts = peer_parts(rid, 3, 192, 3)
    behind = [m.mem(0x1000_0000, 16, True, tag=1), m.mem(0x1100_0000, 4, False, tag=2),
              m.cpl(0x0201, 4, cid=0x0600, bcnt=64, length=16)]
    for tlp in [parts[1], parts[2]] + behind + [parts[0]]:
        env.queue(tlp)
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges), start)
    assert all(d.action == "fwd" for d in decisions)
    at = link_cycles(env)
    dut._log.info(f"links at {at}, parks {env.tracker.parks}, retries {len(env.tracker.retries)}")
    assert env.tracker.parks == 2, f"{env.tracker.parks} parts parked"
    assert max(at[2:5]) < at[5] < at[0] < at[1], f"link order {at}"
    assert env.tracker.peer[(rid, 3)]["rem"] is None, "the read did not complete"
    assert int(dut.ing_idle.value) == 1


@ing_test
async def test_park_stale_and_long(dut):
    """A parked part whose read is freed meanwhile is stale on its next
    retry, and is dropped, counted and logged like any stale completion. A
    parked part whose earlier part leaves 6,000 cycles later is retried all
    that time and then passes. The TLPs behind both pass at once, and no
    retry is given up."""
    if PORT >= 2:
        return
    env = await park_env(dut, 31)
    env.tracker.add_peer(0x0200, 5, 128)
    env.tracker.add_peer(0x0202, 6, 128)
    freed = peer_parts(0x0200, 5, 128, 2)[1]
    late = peer_parts(0x0202, 6, 128, 2)[1]
    writes = [m.mem(0x1000_0000 + 0x40 * i, 16, True, tag=i) for i in range(4)]
    for tlp in [freed, late] + writes:
        env.queue(tlp)
    await cycles(env, 300)
    at = link_cycles(env)
    assert all(cycle is not None for cycle in at[2:]), f"writes behind the parked parts not linked: {at}"
    assert not env.drops, "a parked part was dropped early"
    env.tracker.peer[(0x0200, 5)]["rem"] = None
    await cycles(env, 6000)
    assert link_cycles(env)[1] is None, "the later part left before its earlier part"
    env.tracker.peer[(0x0202, 6)]["rem"] = 64
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges), {(0x0202, 6): 1})
    assert [d.action for d in decisions[:2]] == ["drop", "fwd"]
    retries = [cycle for cycle, key, _ in env.tracker.retries if key == (0x0202, 6)]
    dut._log.info(f"{len(retries)} retries from {retries[0]} to {retries[-1]}")
    assert retries[-1] - retries[0] > 6000
    assert not env.tracker.given_up


@ing_test
async def test_park_full(dut):
    """Later parts of five reads: four are parked, the fifth finds the
    slots full and waits at the lookup, which stops the write behind it for
    5,000 cycles. Once the first read's earlier part has left on the other
    port, its parked part hits on a retry, the fifth part is parked in its
    slot and the write passes."""
    if PORT >= 2:
        return
    env = await park_env(dut, 32)
    keys = [(0x0200 + i, 10 + i) for i in range(5)]
    for rid, tag in keys:
        env.tracker.add_peer(rid, tag, 128)
    later = [peer_parts(rid, tag, 128, 2)[1] for rid, tag in keys]
    write = m.mem(0x1000_0000, 16, True, tag=1)
    for tlp in later + [write]:
        env.queue(tlp)
    await cycles(env, 5000)
    at = link_cycles(env)
    assert env.tracker.parks == 4, f"{env.tracker.parks} parts parked"
    assert at[5] is None, "the write passed a full park"
    assert int(dut.ing_ort_park_room.value) == 0
    released = env.cycle
    env.tracker.peer[keys[0]]["rem"] = 64
    await cycles(env, 100)
    at = link_cycles(env)
    assert at[0] is not None and at[5] is not None, f"links {at}"
    assert env.tracker.parks == 5
    dut._log.info(f"released at {released}: first part linked at {at[0]}, write at {at[5]}")
    for key in keys[1:]:
        env.tracker.peer[key]["rem"] = 64
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges), {key: 1 for key in keys})
    assert all(d.action == "fwd" for d in decisions)
    waits = [entry for entry in env.tracker.trace if entry[1] == "lk" and entry[3]]
    assert waits, "the fifth part never waited"


def discard_path(env, path, on):
    """The failover engine's discard of one upstream path, which is this
    port's own discard as well when it is this port's path."""
    # kept here, because a value written in this cycle does not read back yet
    mask = getattr(env, "discard_mask", 0)
    mask = mask | (1 << path) if on else mask & ~(1 << path)
    env.discard_mask = mask
    env.dut.fo_ing_park_discard.value = mask
    env.dut.fo_ing_discard.value = (mask >> PORT) & 1


def link_down(env, down):
    """DL-down of this port, as the credit manager shows it."""
    env.dut.cred_ing_rx_clr.value = int(down)


@ing_test
async def test_park_discard(dut):
    """Parked parts whose reads are tracked on this port's own path keep the
    ingress from reporting idle. When the failover engine discards the dead
    port's TLPs, they are dropped without an event, their cells are freed,
    and the credits reported kept at the park are returned as held ones.
    The ingress is then idle."""
    if PORT >= 2:
        return
    env = await park_env(dut, 33)
    env.tracker.add_peer(0x0200, 7, 192)
    for tlp in peer_parts(0x0200, 7, 192, 3)[1:]:
        env.queue(tlp)
    await cycles(env, 200)
    assert env.tracker.parks == 2
    assert int(dut.ing_idle.value) == 0, "idle with parked parts"
    assert int(dut.ing_fo_park_path.value) == 1 << PORT
    assert not env.links and not env.drops
    assert len(env.cred_keeps) == 2, f"keeps at the park {env.cred_keeps}"
    discard_path(env, PORT, True)
    await cycles(env, 40)
    assert int(dut.ing_idle.value) == 1, "parked parts left after the discard"
    assert int(dut.ing_fo_park_path.value) == 0
    discard_path(env, PORT, False)
    assert not env.links, "a discarded part was linked"
    assert [drop["ncell"] for drop in env.drops] == [1, 1], f"drops {env.drops}"
    assert not env.events
    assert sorted(env.cred_releases) == sorted(env.cred_keeps) == sorted(env.cred_returns)
    assert not env.tracker.errors and not env.tracker.holds


@ing_test
async def test_park_kept(dut):
    """Later parts parked at this port whose read is tracked on the other
    upstream path survive the discard of this port beside a dropped part of
    a read on this port's own path. They do not hold this port's idle but
    the other path's drain, stay parked through the return of this port's
    link, and reach the requester in address order once the earlier part
    has left, with no credits returned for them."""
    if PORT >= 2:
        return
    other = 1 - PORT
    env = await park_env(dut, 34)
    env.tracker.add_peer(0x0200, 8, 192, path=other)
    env.tracker.add_peer(0x0203, 9, 128)
    kept = peer_parts(0x0200, 8, 192, 3)[1:]
    dead = peer_parts(0x0203, 9, 128, 2)[1]
    for tlp in kept + [dead]:
        env.queue(tlp)
    await cycles(env, 200)
    assert env.tracker.parks == 3
    assert int(dut.ing_fo_park_path.value) == 1 << PORT, "parts of a live port hold the other path"
    assert int(dut.ing_idle.value) == 0
    link_down(env, True)
    await cycles(env, 4)
    assert int(dut.ing_fo_park_path.value) == 3
    discard_path(env, PORT, True)
    await cycles(env, 60)
    assert int(dut.ing_idle.value) == 1, "kept parts hold the dead port's idle"
    assert int(dut.ing_fo_park_path.value) == 1 << other, "kept parts not held for the other path"
    assert [drop["ncell"] for drop in env.drops] == [1], f"drops {env.drops}"
    assert env.cred_releases == [env.cred_keeps[2]], f"releases {env.cred_releases}"
    discard_path(env, PORT, False)
    link_down(env, False)
    await cycles(env, 300)
    assert not env.links, "a kept part left before its earlier part"
    retried = len(env.tracker.retries)
    link_down(env, True)
    discard_path(env, PORT, True)
    env.tracker.peer[(0x0200, 8)]["rem"] = 128
    await cycles(env, 100)
    discard_path(env, PORT, False)
    link_down(env, False)
    await env.drain()
    at = link_cycles(env)
    dut._log.info(f"links at {at}, retries {retried} before the earlier part left")
    assert at[0] is not None and at[1] is not None and at[0] < at[1], f"link order {at}"
    assert at[2] is None
    assert env.tracker.peer[(0x0200, 8)]["rem"] is None, "the read did not complete"
    assert int(dut.ing_fo_park_path.value) == 0
    assert len(env.cred_keeps) == 3 and len(env.cred_releases) == 1
    assert not env.events
    assert not env.tracker.errors and not env.tracker.holds


@ing_test
async def test_park_path_discarded(dut):
    """A part parked at this port while its link is up, whose read is
    tracked on the other path, is left alone by that path's discard. Once
    this port's link has gone down and the part has been kept across its
    discard, it is dropped quietly at the next discard of the other path,
    and is never linked afterwards, even when its retry would hit."""
    if PORT >= 2:
        return
    other = 1 - PORT
    env = await park_env(dut, 35)
    env.tracker.add_peer(0x0200, 11, 128, path=other)
    env.queue(peer_parts(0x0200, 11, 128, 2)[1])
    await cycles(env, 200)
    assert int(dut.ing_fo_park_path.value) == 0
    discard_path(env, other, True)
    await cycles(env, 60)
    discard_path(env, other, False)
    assert not env.drops and env.tracker.parks == 1, "a part of a live port dropped by the other path"
    link_down(env, True)
    discard_path(env, PORT, True)
    await cycles(env, 60)
    assert not env.drops and int(dut.ing_fo_park_path.value) == 1 << other
    discard_path(env, other, True)
    env.tracker.peer[(0x0200, 11)]["rem"] = 64
    await cycles(env, 60)
    assert int(dut.ing_fo_park_path.value) == 0, "part left in its slot"
    discard_path(env, other, False)
    discard_path(env, PORT, False)
    link_down(env, False)
    await cycles(env, 100)
    assert not env.links, "a part of a discarded path was linked"
    assert [drop["ncell"] for drop in env.drops] == [1]
    assert env.cred_releases == env.cred_keeps and len(env.cred_keeps) == 1
    assert not env.events
    assert not env.tracker.errors and not env.tracker.holds


def reuse_key(rid, tag):
    """The tracker key of a requester ID and tag."""
    return rid << 10 | tag


@ing_test
async def test_park_reused(dut):
    """A new request with the requester ID and tag of a read takes its key,
    so the read is no longer tracked. A parked part of it, a part waiting
    for a park slot and a part with a park answer not yet parked are then
    given up: their next lookups ask with ing_ort_lk_final set and are
    dropped as stale, although the tracker would now let them pass as parts
    of the new request. Parts of other keys stay, and the port goes on."""
    if PORT >= 2:
        return
    env = await park_env(dut, 36)
    keys = [(0x0200 + i, 20 + i) for i in range(5)]
    for rid, tag in keys:
        env.tracker.add_peer(rid, tag, 128)
    later = [peer_parts(rid, tag, 128, 2)[1] for rid, tag in keys]
    write = m.mem(0x1000_0000, 16, True, tag=1)
    for tlp in later + [write]:
        env.queue(tlp)
    await cycles(env, 300)
    assert env.tracker.parks == 4 and link_cycles(env)[5] is None
    # keys of the second parked part and of the waiting fifth part
    for rid, tag in (keys[1], keys[4]):
        env.reuse.append(reuse_key(rid, tag))
        env.tracker.peer[(rid, tag)]["rem"] = 64
    await cycles(env, 200)
    at = link_cycles(env)
    given = sorted({key for _, key in env.tracker.given_up})
    dut._log.info(f"links at {at}, given up {given}")
    assert given == [keys[1], keys[4]], given
    assert at[1] is None and at[4] is None, f"a part of a reused key passed: {at}"
    assert at[5] is not None, "the write stayed behind the given-up part"
    assert len(env.drops) == 2 and len(env.events) == 2
    assert all(evt & (1 << m.EVT_STALE) for evt, _, _ in env.events), env.events
    for key in (keys[0], keys[2], keys[3]):
        env.tracker.peer[key]["rem"] = 64
    await env.drain()
    at = link_cycles(env)
    assert None not in (at[0], at[2], at[3]), f"links {at}"
    assert not env.tracker.errors and not env.tracker.holds


async def fill_park(env, keys, path):
    """Later parts of reads of 128 bytes tracked on `path`: four are
    parked and the rest wait behind the full park."""
    for rid, tag in keys:
        env.tracker.add_peer(rid, tag, 128, path=path)
    for rid, tag in keys:
        env.queue(peer_parts(rid, tag, 128, 2)[1])


@ing_test
async def test_dead_keeps_waiting(dut):
    """Four parked later parts, a fifth waiting for a park slot and a sixth
    behind it, all of reads tracked on the other upstream path, then a
    posted write and a later part of a read tracked on this port's own
    path. The port's link goes down and the failover engine discards its
    TLPs: every later part of the other path is kept and held for that
    path's drain, and the write and the own path's part are dropped
    quietly, also after the link has returned. A write received on the
    returned link is not dropped. Once the earlier parts have left, the six
    kept parts reach the requester in order."""
    if PORT >= 2:
        return
    other = 1 - PORT
    env = await park_env(dut, 37)
    keys = [(0x0200 + i, 40 + i) for i in range(6)]
    await fill_park(env, keys, other)
    own = (0x0210, 50)
    env.tracker.add_peer(*own, 128)
    env.queue(m.mem(0x1000_0000, 16, True, tag=1))
    env.queue(peer_parts(*own, 128, 2)[1])
    await cycles(env, 300)
    assert env.tracker.parks == 4
    link_down(env, True)
    discard_path(env, PORT, True)
    await cycles(env, 5000)
    assert int(dut.ing_fo_park_path.value) == 1 << other, "kept parts not held for the other path"
    assert not env.links and not env.drops, "a TLP left the dead port"
    discard_path(env, PORT, False)
    link_down(env, False)
    env.queue(m.mem(0x1100_0000, 16, True, tag=2))
    await cycles(env, 300)
    for key in keys:
        env.tracker.peer[key]["rem"] = 64
    await env.drain()
    at = link_cycles(env)
    dut._log.info(f"links at {at}, drops {len(env.drops)}, given up {env.tracker.given_up}")
    assert None not in at[:6], f"a kept part was lost: {at}"
    assert at[6] is None and at[7] is None, f"a TLP of the dead link passed: {at}"
    assert at[8] is not None, "the write of the returned link was dropped"
    assert [drop["ncell"] for drop in env.drops] == [1, 1], f"drops {env.drops}"
    assert not env.events
    assert int(dut.ing_fo_park_path.value) == 0
    assert not env.tracker.errors and not env.tracker.holds


@ing_test
async def test_dead_gives_up_own(dut):
    """Four parked later parts of reads tracked on the other path, and a
    fifth waiting for a park slot whose read is tracked on this port's own
    path. At the discard of the port the fifth is given up, asks with
    ing_ort_lk_final set and is dropped quietly with the write behind it,
    while the parked parts are kept. A later discard of the other path then
    drops the kept parts as well, and the port is idle."""
    if PORT >= 2:
        return
    other = 1 - PORT
    env = await park_env(dut, 38)
    keys = [(0x0200 + i, 60 + i) for i in range(4)]
    await fill_park(env, keys, other)
    own = (0x0210, 70)
    env.tracker.add_peer(*own, 128)
    env.queue(peer_parts(*own, 128, 2)[1])
    env.queue(m.mem(0x1000_0000, 16, True, tag=1))
    await cycles(env, 300)
    assert env.tracker.parks == 4 and not env.links
    link_down(env, True)
    discard_path(env, PORT, True)
    await cycles(env, 100)
    assert [key for _, key in env.tracker.given_up] == [own], env.tracker.given_up
    assert [drop["ncell"] for drop in env.drops] == [1, 1], f"drops {env.drops}"
    assert int(dut.ing_fo_park_path.value) == 1 << other
    assert int(dut.ing_idle.value) == 1, "the kept parts hold the dead port"
    discard_path(env, other, True)
    await cycles(env, 100)
    assert int(dut.ing_fo_park_path.value) == 0
    assert len(env.drops) == 6 and not env.links and not env.events
    discard_path(env, other, False)
    discard_path(env, PORT, False)
    link_down(env, False)
    assert not env.tracker.errors and not env.tracker.holds


@ing_test
async def test_ecrc_stale_completion(dut):
    """A completion that fails its ECRC check and misses the tracker is
    dropped and reports only the ECRC error, while a tracked one that fails
    its ECRC is forwarded with the ECRC error."""
    if IS_MGMT:
        return
    env = Env(dut, 26, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    rid, table = (0x0400, 0) if PORT < 2 else (0x0001, 1)
    env.tracker.add(rid, 9, 1, table=table)
    start = parts_of(env)
    missing = m.cpl(rid, 10, cid=0x0200, bcnt=16, length=4, td=1)
    tracked = m.cpl(rid, 9, cid=0x0200, bcnt=16, length=4, td=1)
    for tlp in (missing, tracked):
        tlp.bad_ecrc = True
        env.queue(tlp)
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges), start)
    assert [d.action for d in decisions] == ["drop", "fwd"]
    assert decisions[0].events == {m.EVT_ECRC}
    assert m.EVT_ECRC in decisions[1].events


@ing_test
async def test_ct_cells_as_written(dut):
    """A slow cut-through write shows each cell on the open-tlp bus once it
    is written, not only when its last beat arrives."""
    if IS_MGMT:
        return
    env = Env(dut, 16, ct=True, gnt_rate=1.0, ready_rate=1.0, valid_rate=0.05)
    await env.start()
    shown = []
    beats = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.dll_ing_valid.value) and int(dut.ing_dll_ready.value):
                beats.append(env.cycle)
            bus = int(dut.ing_ct.value)
            if bits(bus, 24, 1) and bits(bus, 8, 4) > len(shown):
                shown.append(env.cycle)

    watcher = cocotb.start_soon(watch())
    addr = 0x1000_0000 if PORT < 2 else 0x40000000
    env.queue(m.mem(addr, 128, True, rid=0x0200))
    await env.drain()
    watcher.cancel()
    env.check(m.Model(PORT, env.bridges))
    dut._log.info(f"cells shown at {shown}, beats taken at {beats}")
    # chunk k is complete with beat k + 1, and its cells are written and
    # shown a few cycles later, whenever the next beat comes
    cells = 128 // 16
    late = [cell for cell in range(cells) if cell // NW + 1 < len(beats)
            and (cell >= len(shown) or shown[cell] > beats[cell // NW + 1] + 8)]
    assert not late, f"cells {late} shown late: at {shown}, beats taken at {beats}"


def cells_due(tlp, dwords, ended):
    """Cells of a TLP that its first `dwords` stream dwords complete: a
    chunk of W payload dwords is written once its last dword is in, and the
    last beat completes them all."""
    length = len(tlp.payload)
    ncells = -(-length // 16) if length >= 2 else 0
    if ended:
        return ncells
    ready = max(0, min(length, dwords - len(tlp.hdr)))
    return min(ncells, NW * (ready // W))


@ing_test
async def test_pause_every_beat(dut):
    """Writes of 1, 2, W-1, W, W+1 and 128 dwords, with and without a
    digest, whose stream pauses after each beat position in turn. During
    every pause the cells that the dwords taken so far complete are
    written, and in cut-through shown on the open-TLP bus. An LCRC failure
    and a nullified TLP (both a bad last beat) after a pause are dropped
    silently, and a stream that ends one beat short of its Length with an
    empty last beat is malformed."""
    if IS_MGMT:
        return
    env = Env(dut, 31, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    addr = 0x1000_0000 if PORT < 2 else 0x40000000
    for ct in (False, True):
        await env.restart(ct=ct)
        tag = 0
        for length in (1, 2, W - 1, W, W + 1, 128):
            for td in (0, 1):
                position = 0
                while True:
                    tag += 1
                    tlp = m.mem(addr, length, True, rid=0x0200, tag=tag & 0xFF, td=td)
                    beats = -(-(1 + len(tlp.stream())) // W)
                    tlp.pause_after = {position, beats - 1}
                    env.queue(tlp)
                    position += 1
                    if position == beats:
                        break
        bad = []
        for tag in (200, 201):
            tlp = m.mem(addr, 64, True, rid=0x0200, tag=tag)
            tlp.bad_lcrc = True
            tlp.pause_after = {0, 1, -(-(1 + len(tlp.stream())) // W) - 1}
            bad.append(tlp)
            env.queue(tlp)
        short = m.mem(addr, 2 * W, True, rid=0x0200, tag=202)
        short.trim = len(short.stream()) - (2 * W - 1)
        short.empty_end = True
        short.pause_after = {0, 1, 2}
        env.queue(short)
        await env.drain()
        decisions = env.check(m.Model(PORT, env.bridges))
        assert [d.action for d in decisions[-3:]] == ["silent", "silent", "drop"]
        assert decisions[-1].events == {m.EVT_MALFORMED}
        late = []
        for mark in env.pause_marks:
            tlp = mark["tlp"]
            if tlp.bad_lcrc or tlp is short:
                continue
            due = cells_due(tlp, mark["dwords"], mark["ended"])
            if mark["written"] != due:
                late.append((len(tlp.payload), tlp.td, mark["dwords"], "written", mark["written"], due))
            if ct and not mark["ended"] and due and mark["shown"] != due:
                late.append((len(tlp.payload), tlp.td, mark["dwords"], "shown", mark["shown"], due))
        dut._log.info(f"cut-through {ct}: {len(env.pause_marks)} pauses checked")
        assert len(env.pause_marks) >= 20, f"only {len(env.pause_marks)} pauses taken"
        assert not late, f"cells not written or shown during a pause (length, td, dwords, what, got, due): {late}"


@ing_test
async def test_drop_hold(dut):
    """Multi-cell TLPs that fail their LCRC, back to back with short writes,
    while the ordering queues take a drop in one cycle of ten: each drop is
    held unchanged until it is taken, and the TLPs behind it wait."""
    if IS_MGMT:
        return
    env = Env(dut, 41, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0, drop_ready_rate=0.1)
    await env.start()
    addr = 0x1000_0000 if PORT < 2 else 0x40000000
    for tag in range(24):
        tlp = m.mem(addr, 128, True, rid=0x0200, tag=tag)
        tlp.bad_lcrc = True
        env.queue(tlp)
        if tag % 3 == 0:
            env.queue(m.mem(addr, 1, True, rid=0x0200, tag=100 + tag))
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges))
    assert [d.action for d in decisions].count("silent") == 24 and len(env.drops) == 24
    dut._log.info(f"{env.drop_waits} cycles of held drops")
    assert env.drop_waits > 24, "the queues never held a drop back"


@ing_test
async def test_locked_read_cpllk(dut):
    """A locked read that the port answers with Unsupported Request (a slot's
    MRdLk, or the host's outside the upstream window) gets CplLk."""
    if IS_MGMT:
        return
    env = Env(dut, 42, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    await env.start()
    # outside the upstream window from the host, inside it but in no slot's from a slot
    addr = 0x0800_0000 if PORT < 2 else 0x1F00_0000
    for tag, fbe in enumerate((0xF, 0x1, 0x6)):
        env.queue(m.mem(addr + 8 * tag, 1, False, rid=0x0200, tag=tag, fbe=fbe, lock=True))
    env.queue(m.mem(addr, 4, False, rid=0x0200, tag=9))
    await env.drain()
    decisions = env.check(m.Model(PORT, env.bridges))
    assert [d.action for d in decisions] == ["ur"] * 4
    types = [bits(link["desc"], 24, 5) for link in env.links]
    assert types == [m.T_CPLLK] * 3 + [m.T_CPL], f"completion types {[hex(t) for t in types]}"


@ing_test
async def test_slot_error_messages(dut):
    """A slot's ERR_COR, ERR_NONFATAL and ERR_FATAL under every setting of
    SERR# Enable in the upstream bridge and in the bridge that claims the
    requester bus: passed only under both, and then linked toward UP in the
    posted class in arrival order with the slot's posted writes and PM_PME,
    so none of them passes another. A message that is not passed is dropped
    without an error, a message with a failed ECRC is dropped with ECRC
    Check Failed, and every other one is reported with its claiming bridge.
    The host's get Unsupported Request."""
    if IS_MGMT:
        return
    env = Env(dut, 43, gnt_rate=1.0, ready_rate=1.0, valid_rate=1.0)
    slot = PORT - 2 if PORT >= 2 else 0
    other = (slot + 1) % m.NUM_SLOTS
    requesters = (0x0200 + 0x0200 * slot, 0x0300 + 0x0200 * other, 0x7F00)
    for usp_serr in (1, 0):
        for dsp_serr in (1, 0):
            bridges = m.default_config()
            bridges[0].bits["bc_serr"] = usp_serr
            for k in range(m.NUM_SLOTS):
                bridges[1 + k].bits["bc_serr"] = dsp_serr if k == slot else 1 - dsp_serr
            await env.restart(bridges=bridges)
            tag = 0
            for code in (m.MSG_ERR_COR, m.MSG_ERR_NF, m.MSG_ERR_F):
                for rid in requesters:
                    env.queue(m.msg(m.MRT_RC, code, rid=rid))
                    env.queue(m.mem(0x4000_0000 + 0x40 * tag, 2, True, rid=rid, tag=tag))
                    tag += 1
                env.queue(m.msg(m.MRT_RC, m.MSG_PME, rid=requesters[0]))
            damaged = m.msg(m.MRT_RC, m.MSG_ERR_F, rid=requesters[0])
            damaged.hdr[0] |= 1 << 15
            damaged.td = damaged.bad_ecrc = True
            env.queue(damaged)
            env.queue(m.mem(0x4000_0000, 2, True, rid=requesters[0], tag=tag))
            await env.drain()
            model = m.Model(PORT, bridges)
            decisions = env.check(model)
            where = f"SERR# Enable {usp_serr} upstream, {dsp_serr} in the slot's bridge"
            if PORT < 2:
                assert [d.action for d in decisions] == ["drop"] * len(decisions), where
                assert not env.errmsgs, where
                continue
            sent = {index % 4096: tlp for index, tlp in enumerate(env.accepted)}
            flow = []
            for link in env.links:
                tlp = sent[bits(link["desc"], D_STAMP, 12)]
                assert bits(link["desc"], D_TGT, 4) == m.TGT_UP, f"{where}: target of {tlp.hdr[1]:#x}"
                assert bits(link["desc"], D_CLS, 2) == m.CLS_P, f"{where}: class of {tlp.hdr[1]:#x}"
                flow.append(tlp)
            want = [tlp for tlp, dec in zip(env.accepted, decisions) if dec.action == "fwd"]
            assert [id(tlp) for tlp in flow] == [id(tlp) for tlp in want], f"{where}: posted flow out of order"
            passed = []
            for tlp in env.accepted[:-2]:
                f = m.fields(tlp.hdr)
                if m.kind_of(f) != "msg" or f["code"] == m.MSG_PME:
                    continue
                claim = model.claiming_bridge(f)
                if usp_serr and claim is not None and bridges[1 + claim].bits["bc_serr"]:
                    passed.append(tlp)
            forwarded = [tlp for tlp in flow if m.kind_of(m.fields(tlp.hdr)) == "msg"
                         and m.fields(tlp.hdr)["code"] != m.MSG_PME]
            assert [id(tlp) for tlp in forwarded] == [id(tlp) for tlp in passed], f"{where}: messages passed"
            assert env.errmsgs[:3] == [(m.MSG_ERR_COR, 1 + slot, bool(dsp_serr)),
                                       (m.MSG_ERR_COR, 1 + other, not dsp_serr),
                                       (m.MSG_ERR_COR, 0, False)], f"{where}: reports {env.errmsgs[:3]}"
            assert len(env.errmsgs) == 9, f"{where}: {len(env.errmsgs)} reports, the damaged one counted"
