"""Cycle driver and scoreboard for cs_ort."""

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from unit.ort.ort_model import (
    CPL_SC, DS_ENTRIES, Table, UP_ENTRIES,
    UP_PER_PATH, cpl_fields, request_kind)

PEND_DEPTH = 8
UPW = 10
DSW = 7
DESC_W = 8
CLS_CPL = 2


def _pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * i)
    return word


def _unpack(word, width, count):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


class Pending:
    def __init__(self, cpl, hdr, entry=None, secondary=None):
        self.cpl = cpl
        self.hdr = hdr
        self.entry = entry
        self.secondary = secondary


class OrtBench:
    def __init__(self, dut, slots=8):
        self.dut = dut
        self.slots = slots
        self.ports = slots + 2
        self.cycle = 0
        self.errors = []
        self.walk_bad = set()
        # DL_Active of UP0 and UP1
        self.path_up = 0
        # secondary and subordinate bus of the upstream bridge
        self.bus_range = (0, 0)
        # park room of UP0 and UP1, and the room of the last applied cycle
        self.room = [0, 0]
        self.room_now = [0, 0]
        self.reset_model()
        self.clear_drives()

    # model state
    def reset_model(self):
        self.up = Table(UP_ENTRIES, regions=2, per_path=UP_PER_PATH)
        self.ds = [Table(DS_ENTRIES) for _ in range(self.slots)]
        self.pend = [[] for _ in range(self.ports)]
        self.real_wait = [[False, False] for _ in range(self.ports)]
        self.prev_lookups = {}
        self.drain_until = {}
        self.stale_counted = [0] * self.ports
        self.answers = []
        self.history = []
        self.last_answers = {}
        self.rsv_ok = [0] * self.ports
        self.rsv_idx = [0] * self.ports
        self.voided = 0
        self.next_due = {}
        # completion descriptors of each upstream ingress not yet committed,
        # by descriptor index
        self.queued = [{}, {}]
        self.freed_now = [0] * self.slots
        # decision cycle of the first wait of a later peer part, per upstream
        # ingress
        self.xwait_from = [None, None]
        # a new later part was parked in the previous decision cycle
        self.park_prev = [False, False]
        self.prev_retry = {}
        self.prev_final = set()

    def table(self, port):
        return self.up if port < 2 else self.ds[port - 2]

    def clear_drives(self):
        self.commits = []
        self.d_rsv = [0] * self.ports
        self.d_key = {}
        self.d_free = {}
        self.d_lk = {}
        self.d_retry = {}
        self.d_final = set()
        self.d_cl = {}
        self.d_walk = None
        self.d_qk = {}
        self.d_link = {}
        self.d_bad = {}
        self.d_commit = {}

    async def start(self, period=4, walk=None):
        dut = self.dut
        Clock(dut.clk, period, unit="ns").start()
        await self.reset(walk=walk)

    async def reset(self, cycles=4, walk=None):
        dut = self.dut
        self.clear_drives()
        self.d_walk = walk
        self.apply()
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_model()
        self.sample()

    def apply(self):
        dut = self.dut
        n = self.ports
        dut.egr_ort_rsv_valid.value = _pack(self.d_rsv, 1)
        dut.egr_ort_key_valid.value = _pack([int(p in self.d_key) for p in range(n)], 1)
        dut.egr_ort_key_idx.value = _pack([self.d_key.get(p, (0, 0))[0] for p in range(n)], UPW)
        dut.egr_ort_key_hdr.value = _pack([self.d_key.get(p, (0, 0))[1] for p in range(n)], 128)
        dut.egr_ort_free_valid.value = _pack([int(p in self.d_free) for p in range(n)], 1)
        dut.egr_ort_free_idx.value = _pack([self.d_free.get(p, 0) for p in range(n)], UPW)
        dut.ing_ort_lk_valid.value = _pack([int(p in self.d_lk) for p in range(n)], 1)
        dut.ing_ort_lk_hdr.value = _pack([self.d_lk.get(p, (0, 0))[0] for p in range(n)], 96)
        dut.ing_ort_lk_tbl.value = _pack([0, 0] + list(range(1, self.slots + 1)), 4)
        dut.ing_ort_lk_upalso.value = _pack([self.d_lk.get(p, (0, 0))[1] for p in range(n)], 1)
        dut.ing_ort_lk_retry.value = _pack([int(p in self.d_retry) for p in range(2)], 1)
        dut.ing_ort_lk_final.value = _pack([int(p in self.d_final) for p in range(2)], 1)
        dut.ing_ort_park_room.value = _pack(self.room, 1)
        self.room_now = list(self.room)
        dut.ing_ort_cl_valid.value = _pack([int(p in self.d_cl) for p in range(n)], 1)
        dut.ing_ort_cl_tbl.value = _pack([0, 0] + list(range(1, self.slots + 1)), 4)
        dut.ing_ort_cl_idx.value = _pack([self.d_cl.get(p, (0, 0))[1] for p in range(n)], UPW)
        dut.ing_ort_cl_good.value = _pack([self.d_cl.get(p, (0, 0))[0] for p in range(n)], 1)
        walk = self.d_walk or {}
        dut.fo_ort_walk_en.value = walk.get("fo_en", 0)
        dut.fo_ort_walk_path.value = walk.get("fo_path", 0)
        dut.fo_ort_walk_ready.value = walk.get("fo_ready", 0)
        dut.fo_ort_rw_valid.value = walk.get("rw_valid", 0)
        dut.fo_ort_rw_idx.value = walk.get("rw_idx", 0)
        dut.fo_ort_rw_path.value = walk.get("rw_path", 0)
        dut.fo_ort_cp_valid.value = walk.get("cp_valid", 0)
        dut.fo_ort_cp_idx.value = walk.get("cp_idx", 0)
        dut.dll_ort_active.value = self.path_up
        dut.cfg_ort_sec_bus.value = self.bus_range[0]
        dut.cfg_ort_sub_bus.value = self.bus_range[1]
        # a key alone is a poll, a (key, entry) pair the check of a new request
        checks = len(dut.egr_ort_qk_valid)
        asked = [self.d_qk.get(e) for e in range(checks)]
        pairs = [a if isinstance(a, tuple) else (a or 0, None) for a in asked]
        dut.egr_ort_qk_valid.value = _pack([int(a is not None) for a in asked], 1)
        dut.egr_ort_qk_key.value = _pack([key for key, _ in pairs], 26)
        dut.egr_ort_qk_new.value = _pack([int(idx is not None) for _, idx in pairs], 1)
        dut.egr_ort_qk_idx.value = _pack([idx or 0 for _, idx in pairs], UPW)
        links = [self.d_link.get(p, (0, 0, 0)) for p in range(2)]
        dut.ing_ort_ln_valid.value = _pack([int(p in self.d_link) for p in range(2)], 1)
        dut.ing_ort_ln_taken.value = _pack([link[2] for link in links], 1)
        dut.ing_ort_ln_cls.value = _pack([CLS_CPL] * 2, 2)
        dut.ing_ort_ln_idx.value = _pack([link[0] for link in links], DESC_W)
        dut.ing_ort_ln_hdr.value = _pack([link[1] for link in links], 96)
        dut.ing_ort_ln_bad.value = _pack([int(p in self.d_bad) for p in range(2)], 1)
        dut.ing_ort_ln_bad_idx.value = _pack([self.d_bad.get(p, 0) for p in range(2)], DESC_W)
        lanes = self.slots + 3
        dut.xb_ort_commit_valid.value = _pack(
            [int((p, e) in self.d_commit) for p in range(2) for e in range(lanes)], 1)
        dut.xb_ort_commit_idx.value = _pack(
            [self.d_commit.get((p, e), 0) for p in range(2) for e in range(lanes)], DESC_W)
        dut.cont_ort_walk_en.value = walk.get("cont_en", 0)
        dut.cont_ort_walk_ready.value = walk.get("cont_ready", 0)

    def sample(self):
        dut = self.dut
        self.rsv_ok = _unpack(int(dut.ort_egr_rsv_ok.value), 1, self.ports)
        self.rsv_idx = _unpack(int(dut.ort_egr_rsv_idx.value), UPW, self.ports)
        self.rsv_next = _unpack(int(dut.ort_egr_rsv_next.value), UPW, self.ports)
        self.rsv_avail = _unpack(int(dut.ort_egr_rsv_avail.value), 4, self.ports)

    def check(self, cond, msg):
        if not cond:
            self.errors.append(f"cycle {self.cycle}: {msg}")
            self.dut._log.error(f"cycle {self.cycle}: {msg}")
            assert len(self.errors) < 20, "too many errors"

    # egress helpers, used between ticks
    def reserve(self, egress):
        if not self.rsv_ok[egress]:
            return None
        idx = self.rsv_idx[egress]
        table = self.table(egress)
        region = egress if egress < 2 else 0
        self.check(idx not in table.slots, f"egress {egress} offered entry {idx} in use")
        self.check(table.carried(region) < table.per_path,
                   f"egress {egress} offered an entry beyond the path limit")
        table.reserve(idx, region, up=egress < 2 and bool(self.path_up >> region & 1))
        if self.rsv_avail[egress] >= 2:
            nxt = self.rsv_next[egress]
            self.check(nxt != idx and nxt not in table.slots,
                       f"egress {egress} offered entry {nxt} second while in use")
        self.check(self.rsv_avail[egress] >= 1, f"egress {egress} offered no entry with ok set")
        self.history.append((self.cycle, egress, idx, "reserve"))
        self.d_rsv[egress] = 1
        if self.rsv_avail[egress] >= 2:
            self.next_due[egress] = self.rsv_next[egress]
        return idx

    def commit(self, egress, idx, hdr):
        # the key is seen by lookups that compare after this cycle's edge
        self.commits.append((egress, idx, hdr))
        self.history.append((self.cycle, egress, idx, f"commit {hdr:#x}"))
        self.d_key[egress] = (idx, hdr)

    def _apply_commits(self, commits):
        for egress, idx, hdr in commits:
            self.table(egress).commit(idx, hdr)

    def rollback(self, egress, idx):
        self.table(egress).free(idx)
        if egress >= 2:
            self.freed_now[egress - 2] += 1
        self.history.append((self.cycle, egress, idx, "rollback"))
        self.d_free[egress] = idx

    def lookup(self, port, hdr, upalso=False, retry=False, final=False):
        """A lookup, or with `retry` the retry of a TLP parked at UP0 or UP1,
        with `final` when the ingress gives the TLP up."""
        self.d_lk[port] = (hdr, int(upalso))
        if retry:
            self.d_retry[port] = True
        if final:
            self.d_final.add(port)

    def link(self, port, idx, hdr, taken=True):
        """Upstream ingress `port` presents a completion to its queues."""
        self.d_link[port] = (idx, hdr, int(taken))

    def leave(self, port, idx, lane=2, bad=False):
        """A completion descriptor of upstream ingress `port` commits at egress
        `lane`, or closes bad."""
        if bad:
            self.d_bad[port] = idx
        else:
            self.d_commit[(port, lane)] = idx

    def _behind(self, port, key, links):
        other = 1 - port
        pending = links.get(other)
        return key in self.queued[other].values() or (
            pending is not None and cpl_fields(pending[1])["key"] == key)

    def _apply_links(self, links, bad, commits):
        for port in range(2):
            for (source, _), idx in commits.items():
                if source == port:
                    self.queued[port].pop(idx, None)
            if port in bad:
                self.queued[port].pop(bad[port], None)
            if port in links and links[port][2]:
                self.queued[port][links[port][0]] = cpl_fields(links[port][1])["key"]

    def peer(self, cpl):
        """The completer of a completion sits below the upstream bridge."""
        sec, sub = self.bus_range
        return sec != 0 and sec <= cpl["cid"] >> 8 <= sub

    def later_part(self, port, cpl, entry):
        """A later part of a redirected peer read, ahead of the earlier parts
        on the other upstream ingress, waits for them. A write-off of its
        entry presented at least two cycles before the compare ends the wait
        once it has begun."""
        if not self.peer_candidate(port, cpl, entry):
            return False
        first = self.xwait_from[port]
        if first is None:
            return True
        compare = self.cycle - 1
        return not any(first - 1 <= mark <= compare - 2 for mark in entry.marks)

    def peer_candidate(self, port, cpl, entry):
        """A later part of a redirected peer read, whatever its wait so far."""
        if port >= 2 or entry is None or not self.peer(cpl) or cpl["status"] != CPL_SC:
            return False
        return not entry.locked and entry.remaining > cpl["bcnt"]

    def head_void(self, port):
        """The oldest hold of the port was voided by a bad close before it."""
        if not self.pend[port]:
            return False
        item = self.pend[port][0]
        holds = [h for h in item.entry.holds if h.port == port]
        return bool(holds) and holds[0].void

    def close(self, port, good):
        """Close the oldest hit of the port as the ingress would: a voided
        hold closes bad whatever the TLP did."""
        closing = self.pend[port][0].entry if self.pend[port] else None
        void = self.head_void(port)
        rtl_void = int(self.dut.ort_ing_cl_void.value) >> port & 1
        self.check(rtl_void == int(void), f"port {port}: void flag {rtl_void}, model {void}")
        self.voided += int(void)
        self.d_cl[port] = (int(good and not void), closing.idx if closing is not None else 0)

    async def tick(self):
        self.apply()
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        closes = self.d_cl
        lookups = self.d_lk
        retries = self.d_retry
        finals = self.d_final
        commits = self.commits
        links, bad, departs = self.d_link, self.d_bad, self.d_commit
        self.clear_drives()
        self.sample()
        # the second entry offered with a reservation is the next head
        for egress, nxt in self.next_due.items():
            self.check(self.rsv_ok[egress] and self.rsv_idx[egress] == nxt,
                       f"egress {egress}: head {self.rsv_idx[egress]} after a reservation, "
                       f"second entry was {nxt}")
        self.next_due = {}
        pend_before = [len(p) for p in self.pend]
        for port, (good, _) in closes.items():
            self._model_close(port, good)
        self._model_answers(pend_before, links)
        self.prev_retry = retries
        self.prev_final = finals
        self._apply_links(links, bad, departs)
        self._check_counts()
        self._check_slot_counts()
        self._apply_commits(commits)
        self.prev_lookups = lookups

    # scoreboard
    def _check_counts(self):
        counts = _unpack(int(self.dut.ort_stale_count.value), 16, self.ports)
        for port in range(self.ports):
            self.check(counts[port] == min(self.stale_counted[port], 0xFFFF),
                       f"port {port}: stale count {counts[port]}, model {self.stale_counted[port]}")

    def _check_slot_counts(self):
        # a rollback leaves the count one cycle after it is presented
        counts = _unpack(int(self.dut.ort_cont_count.value), 11, self.slots)
        for slot in range(self.slots):
            expect = len(self.ds[slot].slots) + self.freed_now[slot]
            self.check(counts[slot] == expect,
                       f"slot {slot}: outstanding count {counts[slot]}, model {expect}")
        self.freed_now = [0] * self.slots

    def _model_close(self, port, good):
        if not self.pend[port]:
            return
        item = self.pend[port].pop(0)
        self.table(port).close(item.entry, item.cpl, good, self.cycle)
        self.history.append((self.cycle, port, item.entry.idx, f"close {good} {item.cpl}"))
        if item.secondary is not None:
            self.up.close(item.secondary, item.cpl, good)
            self.drain_until[item.secondary.idx] = self.cycle + self.slots + 3

    def _model_answers(self, pend_before, links):
        dut = self.dut
        done = _unpack(int(dut.ort_ing_lk_done.value), 1, self.ports)
        hit = _unpack(int(dut.ort_ing_lk_hit.value), 1, self.ports)
        wait = _unpack(int(dut.ort_ing_lk_wait.value), 1, self.ports)
        idx = _unpack(int(dut.ort_ing_lk_idx.value), UPW, self.ports)
        last = _unpack(int(dut.ort_ing_lk_last.value), 1, self.ports)
        park = _unpack(int(dut.ort_ing_lk_park.value), 1, 2) + [0] * (self.ports - 2)
        park_path = _unpack(int(dut.ort_ing_lk_path.value), 1, 2)
        matched_up = set()
        parked_new = [False, False]
        self.last_answers = {}
        for port in range(self.ports):
            look = self.prev_lookups.get(port)
            self.check(done[port] == int(look is not None), f"port {port}: done mismatch")
            if look is None:
                self.real_wait[port] = [False, self.real_wait[port][0]]
                continue
            hdr, upalso = look
            cpl = cpl_fields(hdr)
            answer = "hit" if hit[port] else "wait" if wait[port] else "park" if park[port] else "stale"
            retry = port in self.prev_retry
            final = port in self.prev_final
            forced = any(self.real_wait[port])
            full = pend_before[port] >= PEND_DEPTH
            table = self.table(port)
            found = table.find(cpl["key"])
            if final:
                # a lookup given up meets no entry, and waits only behind a
                # wait, on a full hold queue or on holds of its own key
                own = any(item.cpl["key"] == cpl["key"] for item in self.pend[port])
                expect = "wait" if forced or full or own else "stale"
                self.check(answer == expect and not park[port],
                           f"port {port}: a lookup given up answered {answer}, park {park[port]}, "
                           f"model {expect}")
                if expect == "stale":
                    self.stale_counted[port] += 1
                if not (forced or full or retry):
                    self.xwait_from[port] = None
                self.real_wait[port] = [answer == "wait" and not forced and not retry,
                                        self.real_wait[port][0]]
                self.answers.append((port, answer))
                self.last_answers[port] = answer
                continue
            conflict = False
            if port < 2 and found is not None:
                conflict = found.idx in matched_up
                # a later peer part that cannot pass on the remaining count
                # leaves the entry to the other port
                if not (self.peer(cpl) and cpl["status"] == CPL_SC and found.remaining > cpl["bcnt"]):
                    matched_up.add(found.idx)
            behind = port < 2 and found is not None and self._behind(port, cpl["key"], links)
            if forced or full or conflict or behind:
                self.check(answer == "wait", f"port {port}: expected wait (forced {forced}, "
                           f"full {full}, conflict {conflict}, behind {behind}), got {answer}")
                self.check(not park[port], f"port {port}: a wait of another kind answered with park")
                if port < 2 and not (forced or full or retry):
                    self.xwait_from[port] = None
                self.real_wait[port] = [answer == "wait" and not forced and not retry,
                                        self.real_wait[port][0]]
                self.answers.append((port, "wait"))
                self.last_answers[port] = "wait"
                continue
            result, entry = table.lookup(cpl, port, self.cycle)
            peer_wait = False
            if port < 2:
                candidate = result == "stale" and self.peer_candidate(port, cpl, found)
                if candidate and retry:
                    result = "park"
                elif candidate and self.room_now[port] and not self.park_prev[port]:
                    result = "park"
                    parked_new[port] = True
                    self.xwait_from[port] = None
                elif retry:
                    pass
                elif result == "stale" and self.later_part(port, cpl, found):
                    result = "wait"
                    peer_wait = True
                    if self.xwait_from[port] is None:
                        self.xwait_from[port] = self.cycle
                else:
                    self.xwait_from[port] = None
            void = result == "void"
            if void:
                result = "hit"
            lenient = bool(upalso) and result == "hit"
            if entry is not None and port < 2 and self.drain_until.get(entry.idx, 0) >= self.cycle:
                lenient = True
            secondary = None
            if upalso and result == "hit":
                sec = self.up.find(cpl["key"])
                if sec is not None:
                    if sec.locked:
                        result = "wait"
                    elif cpl["status"] != CPL_SC or cpl["bcnt"] == sec.remaining:
                        secondary = sec
            if answer == "wait" and lenient:
                pass
            else:
                self.check(answer == result,
                           f"port {port}: key {cpl['key']:#x} bcnt {cpl['bcnt']} answered "
                           f"{answer}, model {result}")
            # a later part that waits for a park slot is answered wait with
            # park, and a park answer gives the path the read is tracked on
            if answer == "wait" and port < 2:
                if not lenient:
                    self.check(park[port] == int(peer_wait),
                               f"port {port}: wait answered with park {park[port]}, later part {peer_wait}")
            if answer in ("park", "wait") and park[port] and found is not None:
                self.check(park_path[port] == found.path,
                           f"port {port}: park answer path {park_path[port]}, entry on {found.path}")
            self.real_wait[port] = [answer == "wait" and not retry, self.real_wait[port][0]]
            self.answers.append((port, answer))
            self.last_answers[port] = answer
            if answer == "hit" and result == "hit":
                self.history.append((self.cycle, port, entry.idx, f"hit {cpl} sec {secondary}"))
                table.hold(entry, port, cpl, void)
                if secondary is not None:
                    self.up.hold(secondary, "sec", cpl)
                model_last, _ = Table.update_of(cpl)
                self.check(idx[port] == entry.idx, f"port {port}: idx {idx[port]} != {entry.idx}")
                self.check(last[port] == int(model_last), f"port {port}: last flag mismatch")
                self.pend[port].append(Pending(cpl, hdr, entry, secondary))
            elif answer == "stale":
                self.stale_counted[port] += 1
        self.park_prev = parked_new

    # walks
    async def walk_path(self, path, ready_pattern=None):
        """Walk the upstream entries of one path; returns {idx: (hdr, kind, rem)}."""
        dut = self.dut
        seen = {}
        n = 0
        while True:
            ready = 1 if ready_pattern is None else ready_pattern(n)
            self.d_walk = {"fo_en": 1, "fo_path": path, "fo_ready": ready}
            valid = int(dut.ort_fo_walk_valid.value)
            idle = int(dut.ort_fo_walk_idle.value)
            if valid and ready:
                i = int(dut.ort_fo_walk_idx.value)
                self.check(i not in seen, f"walk returned entry {i} twice")
                seen[i] = (int(dut.ort_fo_walk_hdr.value), int(dut.ort_fo_walk_kind.value),
                           int(dut.ort_fo_walk_rem.value))
                if int(dut.ort_fo_walk_bad.value):
                    self.walk_bad.add(i)
            if idle and n > 2:
                break
            await self.tick()
            n += 1
            assert n < 5000, "walk does not end"
        self.d_walk = None
        await self.tick()
        return seen

    async def walk_slot(self, slot):
        dut = self.dut
        seen = {}
        n = 0
        while True:
            self.d_walk = {"cont_en": 1 << slot, "cont_ready": 1 << slot}
            valid = int(dut.ort_cont_walk_valid.value) >> slot & 1
            idle = int(dut.ort_cont_walk_idle.value) >> slot & 1
            if valid:
                i = (int(dut.ort_cont_walk_idx.value) >> (DSW * slot)) & 0x7F
                hdr = (int(dut.ort_cont_walk_hdr.value) >> (128 * slot)) & ((1 << 128) - 1)
                kind = (int(dut.ort_cont_walk_kind.value) >> (2 * slot)) & 3
                rem = (int(dut.ort_cont_walk_rem.value) >> (13 * slot)) & 0x1FFF
                self.check(i not in seen, f"slot walk returned entry {i} twice")
                seen[i] = (hdr, kind, rem)
                if int(dut.ort_cont_walk_bad.value) >> slot & 1:
                    self.walk_bad.add(i)
            if idle and n > 2:
                break
            await self.tick()
            n += 1
            assert n < 2000, "slot walk does not end"
        self.d_walk = None
        await self.tick()
        return seen

    def set_path_up(self, value):
        """DL_Active of both paths; a path that goes down has its entries
        walked again."""
        for path in (0, 1):
            if self.path_up >> path & 1 and not value >> path & 1:
                self.up.path_down(path)
        self.path_up = value

    def expected_walk(self, table, path=None):
        out = {}
        for e in table.slots.values():
            if e.keyed and not e.sent and (path is None or e.path == path):
                out[e.idx] = (e.hdr, request_kind(e.hdr), e.remaining)
        return out

    async def check_state(self):
        """Compare every table with the model through the walk ports."""
        for path in (0, 1):
            seen = await self.walk_path(path)
            if seen != self.expected_walk(self.up, path):
                for i in set(seen) ^ set(self.expected_walk(self.up, path)):
                    for h in self.history[-2000:]:
                        if (h[1] < 2 and h[2] == i) or f"idx={i} " in h[3]:
                            self.dut._log.info(f"entry {i}: {h}")
            self.check(seen == self.expected_walk(self.up, path),
                       f"upstream path {path} walk differs from model: "
                       f"{sorted(seen)[:8]} vs {sorted(self.expected_walk(self.up, path))[:8]}")
        counts = int(self.dut.ort_fo_path_count.value)
        self.check(counts & 0x7FF == self.up.carried(0), "path 0 count")
        self.check(counts >> 11 == self.up.carried(1), "path 1 count")
        for slot in range(self.slots):
            seen = await self.walk_slot(slot)
            self.check(seen == self.expected_walk(self.ds[slot]),
                       f"slot {slot} walk differs from model")
            empty = int(self.dut.ort_cont_empty.value) >> slot & 1
            self.check(empty == int(not self.ds[slot].slots), f"slot {slot} empty flag")


def split_completions(remaining, laddr, rcb=64):
    """Completions of a memory read as (bcnt, dwords, laddr) per part."""
    parts = []
    addr = laddr
    rest = remaining
    while rest > 0:
        take = rcb - (addr % rcb)
        take = min(take, rest)
        first = addr & 3
        dwords = (first + take + 3) // 4
        parts.append((rest, dwords, addr & 0x7F))
        rest -= take
        addr += take
    return parts

