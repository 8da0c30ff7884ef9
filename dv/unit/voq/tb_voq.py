import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from voq_model import CLS_CPL, CLS_NP, CLS_P, Desc, VoqModel

NUM_SLOTS = 8
NT = NUM_SLOTS + 2
NE = NUM_SLOTS + 3
ENTRIES = 32
IW = 8
CELL_W = 12
DCRED_W = 6
ANS_LAT = 2

# links behind a waiting posted write or broadcast before the intake stops
STAMP_HALF = 2048
LAP_MARGIN = 16
LAP_LINKS_MIN = STAMP_HALF - LAP_MARGIN - 1

D_CELLS_LSB = 171
D_NCELLS_LSB = 167
D_CLS_LSB = 267
D_TGT_LSB = 269
D_DCRED_LSB = 273
D_STAMP_LSB = 279
D_CT_BIT = 292
D_NOCRED_BIT = 294
D_DIGEST_LSB = 132
RO_BIT = 13
IDO_BIT = 18
ID_LSB = 48

EVT_SECDED_SBE = 49
EVT_SECDED_DBE = 50
# VOQ_CYCLES shortens the random runs for quick checks
CYCLES = int(os.environ.get("VOQ_CYCLES", "3000"))


def egress_of(tgt):
    return 0 if tgt == 0 else tgt + 1


def target_of(egress):
    return 0 if egress < 2 else egress - 1


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def make_desc(desc):
    word = random.getrandbits(128) & ~((1 << RO_BIT) | (1 << IDO_BIT) | (0xFFFF << ID_LSB))
    word |= desc.ro << RO_BIT | desc.ido << IDO_BIT | desc.rid << ID_LSB
    cells = 0
    for i, cell in enumerate(desc.cells):
        cells |= cell << (CELL_W * i)
    word |= len(desc.cells) << D_NCELLS_LSB | cells << D_CELLS_LSB
    word |= desc.cls << D_CLS_LSB | desc.tgt << D_TGT_LSB | desc.dcred << D_DCRED_LSB
    word |= desc.ct << D_CT_BIT
    word |= getattr(desc, 'nocred', 0) << D_NOCRED_BIT
    return word


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.num_free = len(dut.voq_sb_free_valid)
        self.model = VoqModel()
        self.cycle = 0
        self.next_cell = 0
        self.entries = {}
        self.words = {}
        self.answers = []
        self.take_answers = []
        # cycles of the request port and of the take port spent on broadcasts
        self.bcast_requests = 0
        self.take_cycles = 0
        self.take_share = 0.6
        self.egress = [[] for _ in range(NE)]
        self.commit_gap = [0] * NE
        self.rb_queue = []
        self.expect_cells = {}
        self.expect_creds = []
        self.issued_total = 0
        self.freed_total = 0
        self.cells_freed = 0
        self.drop_taken = False
        self.refused = 0
        self.uncorr_idx = set()
        self.uncorr_hdr = {}
        self.events = 0
        self.pending_close = None
        self.commit_rates = {}
        # targets whose egress asks for nothing, and the offers seen per cycle
        self.stalled = set()
        self.offers = []

    def idle(self):
        dut = self.dut
        for name in ("ing_voq_link_valid", "ing_voq_link_desc", "ing_voq_link_tmask",
                     "ing_voq_close_valid", "ing_voq_close_idx", "ing_voq_close_cells",
                     "ing_voq_close_ncell", "ing_voq_close_bad", "ing_voq_close_digest",
                     "ing_voq_drop_valid",
                     "ing_voq_drop_cells", "ing_voq_drop_ncell", "ing_voq_drop_cls",
                     "xb_voq_req_valid", "xb_voq_req_tgt", "xb_voq_req_cls", "xb_voq_bc_req",
                     "xb_voq_commit_valid", "xb_voq_commit_idx", "xb_voq_commit_drop",
                     "xb_voq_rb_valid", "xb_voq_rb_cls", "xb_voq_rb_idx"):
            getattr(dut, name).value = 0

    async def reset(self):
        self.dut.rst_n.value = 0
        self.idle()
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.__init__(self.dut)

    def new_cells(self, count):
        cells = []
        for _ in range(count):
            cells.append(self.next_cell)
            self.next_cell = (self.next_cell + 1) % 4096
        return cells

    async def step(self, link=None, close=None, drop=None, request=True, commit_rate=0.5,
                   rb=None, queue=None):
        """One cycle: check what the edge produced, then drive this cycle's inputs."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.idle()

        # answers due now
        if int(dut.voq_xb_ans_valid.value):
            due, desc, tgt = self.answers.pop(0)
            assert due == self.cycle, "answer latency"
            acc = int(dut.voq_xb_ans_acc.value)
            assert acc == (desc is not None), f"answer acc {acc} for {desc}"
            if desc is not None:
                idx = int(dut.voq_xb_ans_idx.value)
                assert idx == desc.idx, f"answered entry {idx}, expected {desc.idx}"
                uncorr = int(dut.voq_xb_ans_uncorr.value)
                if idx in self.uncorr_idx:
                    assert uncorr
                    self.uncorr_idx.discard(idx)
                    # the header goes out as read, for the Header Log
                    want = self.uncorr_hdr.pop(idx, None)
                    got = int(dut.voq_xb_ans_desc.value) & ((1 << 128) - 1)
                    assert want is None or got == want, f"header of uncorrectable entry {idx}"

                else:
                    assert not uncorr
                    got = int(dut.voq_xb_ans_desc.value)
                    mask = ~(((1 << 12) - 1) << D_STAMP_LSB)
                    if desc.ct:
                        mask &= ~(((1 << 100) - 1) << D_NCELLS_LSB)
                        mask &= ~(((1 << 32) - 1) << D_DIGEST_LSB)
                    assert got & mask == self.words[idx] & mask, f"descriptor {idx} contents"
                self.egress[egress_of(tgt)].append(desc)
        else:
            assert not self.answers or self.answers[0][0] != self.cycle, "missing answer"

        # broadcast takes due now
        took = int(dut.voq_xb_bc_acc.value)
        if self.take_answers and self.take_answers[0][0] == self.cycle:
            _, desc, mask = self.take_answers.pop(0)
            assert took == mask, f"take port accepted {took:#x}, expected {mask:#x}"
            if mask:
                idx = int(dut.voq_xb_bc_idx.value)
                assert idx == desc.idx, f"take port answered entry {idx}, expected {desc.idx}"
                got = int(dut.voq_xb_bc_desc.value)
                keep = ~(((1 << 12) - 1) << D_STAMP_LSB)
                assert got & keep == self.words[idx] & keep, f"broadcast descriptor {idx} contents"
                for tgt in range(NT):
                    if mask >> tgt & 1:
                        self.egress[egress_of(tgt)].append(desc)
        else:
            assert not took, "take port answer without a take"

        # frees and credits
        fvalid = int(dut.voq_sb_free_valid.value)
        fcells = int(dut.voq_sb_free_cell.value)
        for port in range(self.num_free):
            if fvalid >> port & 1:
                cell = field(fcells, port, CELL_W)
                assert self.expect_cells.get(cell, 0) > 0, f"unexpected free of cell {cell}"
                self.expect_cells[cell] -= 1
                self.cells_freed += 1
        if int(dut.voq_cred_ret_valid.value):
            ret = (int(dut.voq_cred_ret_cls.value), int(dut.voq_cred_ret_data.value))
            assert ret in self.expect_creds, f"unexpected credit return {ret}"
            self.expect_creds.remove(ret)
        evt = int(dut.voq_err_evt.value)
        if evt >> EVT_SECDED_SBE & 1 or evt >> EVT_SECDED_DBE & 1:
            self.events += 1

        # link
        if link is not None and int(dut.voq_ing_link_ready.value):
            desc = link
            desc.idx = int(dut.voq_ing_link_idx.value)
            word = make_desc(desc)
            self.words[desc.idx] = word
            dut.ing_voq_link_valid.value = 1
            dut.ing_voq_link_desc.value = word
            dut.ing_voq_link_tmask.value = desc.tmask
            self.model.link(desc)
            self.entries[desc.idx] = desc
            link.linked = True

        # Takes of offered broadcasts on the take port, and a request to the
        # head of a random queue of another target. An egress makes one
        # request a cycle, so no target uses both.
        cand = int(dut.voq_xb_cand.value)
        dcred = int(dut.voq_xb_cand_dcred.value)
        offer = int(dut.voq_xb_bc_offer.value)
        self.offers.append(cand)
        q = None
        takers = []
        if request and not self.rb_queue and rb is None:
            if queue is not None:
                if queue[1] == CLS_P and offer >> queue[0] & 1:
                    takers = [queue[0]]
                else:
                    q = queue[0] * 3 + queue[1]
            else:
                takers = [t for t in range(NT) if offer >> t & 1 and t not in self.stalled
                          and random.random() < self.take_share]
                free = [q for q in range(NT * 3) if q // 3 not in self.stalled and q // 3 not in takers
                        and not (q % 3 == CLS_P and offer >> (q // 3) & 1)]
                choices = [q for q in free if cand >> q & 1]
                if choices and random.random() < 0.8:
                    q = random.choice(choices)
                elif free and random.random() < 0.8:
                    q = random.choice(free)
        if takers:
            self.take(takers, dcred)
        if q is not None:
            tgt, cls = divmod(q, 3)
            dut.xb_voq_req_valid.value = 1
            dut.xb_voq_req_tgt.value = tgt
            dut.xb_voq_req_cls.value = cls
            desc = None
            if cand >> q & 1:
                desc = self.model.expect_issue(tgt, cls)
                if desc is not None and desc.tmask:
                    self.bcast_requests += 1
                if desc is None:
                    state = {k: [(d.idx, d.order, d.idx in self.model.issued, d.bad, d.rid, d.ido, d.ro)
                                 for d in v] for k, v in self.model.queues.items() if v}
                    dut._log.error("cycle %d state %s mixed %s", self.cycle, state, self.model.mixed)
                assert desc is not None, f"candidate ({tgt}, {cls}) breaks the ordering rule"
                assert field(dcred, q, DCRED_W) == desc.dcred, "candidate data credits"
                self.model.issue(desc, tgt)
                self.issued_total += 1
            else:
                self.refused += 1
            self.answers.append((self.cycle + ANS_LAT, desc, tgt))

        # close after the request, so an entry accepted now is already issued
        if close is not None:
            idx, cells, bad = close
            packed = 0
            for i, cell in enumerate(cells):
                packed |= cell << (CELL_W * i)
            dut.ing_voq_close_valid.value = 1
            dut.ing_voq_close_idx.value = idx
            dut.ing_voq_close_cells.value = packed
            dut.ing_voq_close_ncell.value = len(cells)
            dut.ing_voq_close_bad.value = int(bad)
            dut.ing_voq_close_digest.value = random.getrandbits(32)
            desc = self.entries[idx]
            desc.cells = list(cells)
            desc.closed = True
            if bad:
                desc.bad = True
        # a drop is taken only in a cycle whose ready the edge before set
        self.drop_taken = False
        if drop is not None and int(dut.voq_ing_drop_ready.value):
            self.drop_taken = True
            cells, cls = drop
            packed = 0
            for i, cell in enumerate(cells):
                packed |= cell << (CELL_W * i)
                self.expect_cells[cell] = self.expect_cells.get(cell, 0) + 1
            dut.ing_voq_drop_valid.value = 1
            dut.ing_voq_drop_cells.value = packed
            dut.ing_voq_drop_ncell.value = len(cells)
            dut.ing_voq_drop_cls.value = cls

        # commits in issue order per egress
        cvalid = cidx = cdrop = 0
        for e in range(NE):
            if self.egress[e] and self.egress[e][0].closed \
                    and random.random() < self.commit_rates.get(e, commit_rate):
                desc = self.egress[e].pop(0)
                cvalid |= 1 << e
                cidx |= desc.idx << (IW * e)
                cdrop |= int(desc.bad) << e
                self._freed(self.model.commit(target_of(e), desc.idx))
        dut.xb_voq_commit_valid.value = cvalid
        dut.xb_voq_commit_idx.value = cidx
        dut.xb_voq_commit_drop.value = cdrop
        for desc in self.model.drop_bad_heads():
            self._freed(desc)

        # rollbacks, one transfer a cycle
        if rb is not None:
            self.rb_queue.extend(rb)
        if self.rb_queue:
            e, cls, idx = self.rb_queue.pop(0)
            dut.xb_voq_rb_valid.value = 1 << e
            dut.xb_voq_rb_cls.value = cls << (2 * e)
            dut.xb_voq_rb_idx.value = idx << (IW * e)
        self.model.update_mixed()

    def take(self, takers, dcred):
        """The take port serves the oldest broadcast that any taker is offered,
        to every taker offered that one."""
        mask = 0
        for tgt in takers:
            mask |= 1 << tgt
        self.dut.xb_voq_bc_req.value = mask
        offered = {}
        for tgt in takers:
            desc = self.model.expect_issue(tgt, CLS_P)
            assert desc is not None and desc.tmask, f"target {tgt} offers a broadcast out of order"
            assert field(dcred, tgt * 3 + CLS_P, DCRED_W) == desc.dcred, "broadcast data credits"
            offered[tgt] = desc
        oldest = min(offered.values(), key=lambda d: d.order)
        accepted = 0
        for tgt, desc in offered.items():
            if desc is oldest:
                accepted |= 1 << tgt
                self.model.issue(desc, tgt)
                self.issued_total += 1
        self.take_cycles += 1
        self.take_answers.append((self.cycle + ANS_LAT, oldest, accepted))

    def _freed(self, desc):
        if desc is None:
            return
        self.freed_total += 1
        self.entries.pop(desc.idx, None)
        for cell in desc.cells:
            self.expect_cells[cell] = self.expect_cells.get(cell, 0) + 1
        if not desc.bad and not getattr(desc, "nocred", 0):
            self.expect_creds.append((desc.cls, desc.dcred))

    def rollback(self, egress, keep):
        """Return everything egress issued after its first `keep` descriptors."""
        returned = self.egress[egress][keep:]
        del self.egress[egress][keep:]
        oldest = {}
        for desc in returned:
            cls = CLS_P if desc.tmask else desc.cls
            oldest.setdefault(cls, desc)
        transfers = []
        for cls, desc in oldest.items():
            transfers.append((egress, cls, desc.idx))
            self.model.rollback(target_of(egress), cls, desc)
        return transfers

    async def drain(self, limit=3000):
        for _ in range(limit):
            idle = not self.model.issued and not any(self.model.queues.values()) \
                and self.model.bcast is None and not any(self.egress)
            if idle and not self.answers and not self.take_answers:
                break
            await self.step(request=not idle)
        else:
            raise AssertionError("queues did not drain")
        # the free engine may still hold a backlog of committed entries
        for _ in range(400):
            if not self.expect_creds and all(n == 0 for n in self.expect_cells.values()):
                break
            await self.step(request=False)
        for _ in range(5):
            await self.step(request=False)
        assert not self.expect_creds, f"credits never returned: {self.expect_creds}"
        assert all(n == 0 for n in self.expect_cells.values()), "cells never freed"

    def random_desc(self, tgt=None, cls=None, ct=False):
        tgt = random.randrange(NT) if tgt is None else tgt
        cls = random.randrange(3) if cls is None else cls
        ncell = random.choice([0, 0, 1, 2, 8]) if cls != CLS_NP else random.choice([0, 1])
        desc = Desc(0, tgt, cls, 0, ro=int(random.random() < 0.3),
                    ido=int(random.random() < 0.3), rid=random.choice([0x100, 0x200, 0x300]),
                    dcred=ncell * 4 if ncell else random.randint(0, 1),
                    cells=[] if ct else self.new_cells(ncell), ct=int(ct))
        desc.nocred = int(random.random() < 0.1)
        desc.linked = False
        desc.closed = not ct
        desc.ncell = ncell
        return desc


async def link_one(env, desc):
    for _ in range(50):
        await env.step(link=desc, request=False)
        if desc.linked:
            return
    raise AssertionError("link never taken")


async def start(dut, seed):
    random.seed(seed)
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    env = Env(dut)
    await env.reset()
    return env


async def random_run(env, cycles, ct_rate=0.0, rb_rate=0.0, bad_rate=0.0, targets=NT, bc_rate=0.0):
    pending = None
    open_ct = None
    for _ in range(cycles):
        close = None
        if open_ct is not None and random.random() < 0.3:
            close = (open_ct.idx, env.new_cells(open_ct.ncell), random.random() < bad_rate)
            open_ct = None
        if pending is None or pending.linked:
            pending = None
            # the next tlp may link in the cycle in which the open one closes
            if random.random() < 0.7 and open_ct is None:
                ct = random.random() < ct_rate
                if random.random() < bc_rate:
                    mask = random.randrange(1, 1 << targets) & ~1 or 0b10
                    pending = Desc(0, 0, CLS_P, 0, dcred=1, tmask=mask)
                    pending.nocred = 0
                else:
                    pending = env.random_desc(tgt=random.randrange(targets), ct=ct)
        rb = None
        # an egress rolls back only with no request in flight
        if random.random() < rb_rate and not env.answers and not env.take_answers:
            egress = random.choice([e for e in range(NE)])
            if env.egress[egress]:
                rb = env.rollback(egress, random.randrange(len(env.egress[egress])))
        await env.step(link=pending, close=close, rb=rb)
        if pending is not None and pending.linked and pending.ct:
            open_ct = pending
    if open_ct is not None:
        await env.step(close=(open_ct.idx, env.new_cells(open_ct.ncell), False))


@cocotb.test()
async def ordering_random(dut):
    """Random posted, non-posted and completion traffic with RO and IDO."""
    env = await start(dut, 21)
    await random_run(env, CYCLES, targets=3)
    await env.drain()
    dut._log.info("issued %d, refused %d", env.issued_total, env.refused)
    assert env.issued_total > CYCLES // 6


@cocotb.test()
async def ordering_directed(dut):
    """An NP behind an older posted waits; RO and IDO completions pass it."""
    env = await start(dut, 22)
    posted = Desc(0, 1, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    np_plain = Desc(0, 1, CLS_NP, 0, rid=0x200)
    cpl_ro = Desc(0, 1, CLS_CPL, 0, ro=1, rid=0x300, dcred=1)
    cpl_ido_same = Desc(0, 1, CLS_CPL, 0, ido=1, rid=0x100, dcred=1)
    cpl_ido_other = Desc(0, 1, CLS_CPL, 0, ido=1, rid=0x200, dcred=1)
    for desc in (posted, np_plain, cpl_ro, cpl_ido_same, cpl_ido_other):
        await link_one(env, desc)
    for _ in range(3):
        await env.step(request=False)
    cand = int(dut.voq_xb_cand.value)
    assert cand >> (1 * 3 + CLS_P) & 1
    assert not cand >> (1 * 3 + CLS_NP) & 1
    assert cand >> (1 * 3 + CLS_CPL) & 1
    await env.drain()


@cocotb.test()
async def broadcast(dut):
    """A broadcast behind posted traffic of several targets, freed once."""
    env = await start(dut, 23)
    for tgt in (1, 2, 3, 9):
        desc = env.random_desc(tgt=tgt, cls=CLS_P)
        await link_one(env, desc)
    bcast = Desc(0, 0, CLS_P, 0, dcred=4, cells=env.new_cells(1), tmask=0b1000001110)
    await link_one(env, bcast)
    await env.step(request=False)
    assert int(dut.voq_ing_link_ready.value) == 1, "a broadcast stopped the intake"
    later = env.random_desc(tgt=2, cls=CLS_P)
    for _ in range(400):
        await env.step(link=None if later.linked else later, commit_rate=0.2)
        if later.linked and env.model.bcast is None:
            break
    assert later.linked
    assert env.model.bcast is None, "broadcast not freed"
    await env.drain()


@cocotb.test()
async def rollback(dut):
    """Rollbacks of random depth under random traffic."""
    env = await start(dut, 24)
    await random_run(env, CYCLES, rb_rate=0.05, targets=4)
    await env.drain()
    assert env.issued_total > CYCLES // 6


@cocotb.test()
async def cut_through(dut):
    """Cut-through descriptors closing good and bad, issued and unissued."""
    env = await start(dut, 25)
    await random_run(env, CYCLES, ct_rate=0.5, bad_rate=0.3, targets=4)
    await env.drain()


async def drop_one(env, drop, limit=50, **kwargs):
    for _ in range(limit):
        await env.step(drop=drop, **kwargs)
        if env.drop_taken:
            return
    raise AssertionError("drop never taken")


@cocotb.test()
async def drops(dut):
    """Cells of TLPs that were never linked are freed."""
    env = await start(dut, 26)
    for _ in range(40):
        await drop_one(env, (env.new_cells(random.randint(1, 8)), random.randrange(3)), request=False)
        for _ in range(4):
            await env.step(request=False)
    await env.drain()


@cocotb.test()
async def drops_back_to_back(dut):
    """Drops of multi-cell TLPs offered in every cycle, alone and beside
    linked traffic whose commits fill the free records too: each drop waits
    for room, every cell is freed once, and drops alone free cells at the
    full rate of the free ports."""
    env = await start(dut, 29)

    # drops alone, eight cells each
    start_freed = env.cells_freed
    offered = 0
    cycles = 0
    drop = (env.new_cells(8), CLS_CPL)
    while offered < 24:
        await env.step(drop=drop, request=False)
        cycles += 1
        if env.drop_taken:
            offered += 1
            drop = (env.new_cells(8), random.randrange(3))
    rate = (env.cells_freed - start_freed) / cycles
    dut._log.info("drops alone: %d cells freed in %d cycles", env.cells_freed - start_freed, cycles)
    assert rate >= 0.9 * env.num_free, f"drops freed {rate:.2f} cells a cycle, expected {env.num_free}"

    # drops of 1 to 8 cells beside links and commits
    pending = None
    drop = None
    taken = 0
    for _ in range(CYCLES // 3):
        if pending is None or pending.linked:
            pending = env.random_desc(tgt=random.randrange(4)) if random.random() < 0.7 else None
        if drop is None:
            drop = (env.new_cells(random.randint(1, 8)), random.randrange(3))
        await env.step(link=pending, drop=drop, commit_rate=0.7)
        if env.drop_taken:
            taken += 1
            drop = None
    if drop is not None:
        await drop_one(env, drop, request=False)
    await env.drain()
    dut._log.info("%d drops taken beside traffic, %d entries freed", taken, env.freed_total)
    assert taken > CYCLES // 30 and env.freed_total > CYCLES // 30


@cocotb.test()
async def secded_injection(dut):
    """Single and double bit flips in the descriptor store."""
    env = await start(dut, 27)
    descs = [env.random_desc(tgt=2, cls=CLS_P) for _ in range(3)]
    for desc in descs:
        await link_one(env, desc)
    ram = dut.u_store.u_desc_ram
    for desc, bits in zip(descs, ([7], [330], [40, 41])):
        mask = 0
        for b in bits:
            mask |= 1 << b
        ram.sim_inj_addr.value = desc.idx
        ram.sim_inj_mask.value = mask
        ram.sim_inj_arm.value = 1
        await env.step(request=False)
    env.uncorr_idx.add(descs[2].idx)
    env.uncorr_hdr[descs[2].idx] = (env.words[descs[2].idx] ^ (3 << 40)) & ((1 << 128) - 1)
    await env.drain()
    assert env.events == 3
    assert not env.uncorr_idx


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with traffic in flight, then a link in the first cycle after it."""
    env = await start(dut, 28)
    await random_run(env, CYCLES // 6, rb_rate=0.02, ct_rate=0.3, targets=4)
    await env.reset()
    await RisingEdge(dut.clk)
    assert int(dut.voq_xb_cand.value) == 0
    await random_run(env, CYCLES // 3, targets=4)
    await env.drain()


@cocotb.test()
async def ido_older_only(dut):
    """A younger posted entry with another requester ID does not block an IDO completion."""
    env = await start(dut, 29)
    posted = Desc(0, 1, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    cpl_ido = Desc(0, 1, CLS_CPL, 0, ido=1, rid=0x200, dcred=1)
    np_ido = Desc(0, 1, CLS_NP, 0, ido=1, rid=0x300)
    younger = Desc(0, 1, CLS_P, 0, rid=0x400, dcred=4, cells=env.new_cells(1))
    for desc in (posted, cpl_ido, np_ido, younger):
        await link_one(env, desc)
    for _ in range(3):
        await env.step(request=False)
    cand = int(dut.voq_xb_cand.value)
    assert cand >> (1 * 3 + CLS_CPL) & 1, "IDO completion held by a younger posted entry"
    assert cand >> (1 * 3 + CLS_NP) & 1, "IDO request held by a younger posted entry"
    # an older posted entry of its own requester still blocks it
    same = Desc(0, 2, CLS_P, 0, rid=0x500, dcred=4, cells=env.new_cells(1))
    cpl_same = Desc(0, 2, CLS_CPL, 0, ido=1, rid=0x500, dcred=1)
    for desc in (same, cpl_same):
        await link_one(env, desc)
    for _ in range(3):
        await env.step(request=False)
    assert not int(dut.voq_xb_cand.value) >> (2 * 3 + CLS_CPL) & 1
    await env.drain()


@cocotb.test()
async def ido_rollback_holds(dut):
    """After a posted rollback an IDO completion waits until the posted queue
    of its flow has no unissued entry, whatever the requester IDs."""
    env = await start(dut, 33)
    egress = egress_of(1)
    env.commit_rates = {egress: 0.0}
    older = Desc(0, 1, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    await link_one(env, older)
    for _ in range(20):
        await env.step()
        if env.egress[egress]:
            break
    for _ in range(ANS_LAT + 1):
        await env.step(request=False)
    assert [d.idx for d in env.egress[egress]] == [older.idx]

    # linked with no unissued posted entry, so the completion may pass
    cpl_ido = Desc(0, 1, CLS_CPL, 0, ido=1, rid=0x200, dcred=1)
    await link_one(env, cpl_ido)
    for _ in range(3):
        await env.step(request=False)
    assert int(dut.voq_xb_cand.value) >> (1 * 3 + CLS_CPL) & 1

    # the rollback makes the older write unissued again; its requester ID
    # differs, but the exemption is withheld until the write is issued again
    await env.step(rb=env.rollback(egress, 0), request=False)
    for _ in range(4):
        await env.step(request=False)
        assert not int(dut.voq_xb_cand.value) >> (1 * 3 + CLS_CPL) & 1, \
            "IDO completion offered while a rolled-back posted write is unissued"
    env.commit_rates = {}
    await env.drain()


@cocotb.test()
async def broadcast_burst(dut):
    """A burst of broadcasts to the slots, one of which commits slowly, while
    traffic to the upstream port and the management port goes on."""
    env = await start(dut, 30)
    dsp_mask = ((1 << (NUM_SLOTS + 1)) - 1) & ~1
    slow = egress_of(NUM_SLOTS)
    env.commit_rates = {slow: 0.0}
    bursts = [Desc(0, 0, CLS_P, 0, dcred=1, tmask=dsp_mask) for _ in range(4)]
    others = []
    held = 0
    for n in range(240):
        if n < len(bursts):
            link = bursts[n]
        elif n % 2:
            tgt = random.choice([0, NT - 1])
            link = env.random_desc(tgt=tgt, cls=random.choice([CLS_P, CLS_NP, CLS_CPL]))
            others.append(link)
        else:
            link = None
        tries = 0
        while link is not None and not link.linked:
            ready = int(dut.voq_ing_link_ready.value)
            avail = ENTRIES - int(dut.fresh_q.value) + int(dut.flist_cnt_q.value)
            # the first cycle after reset has no intake
            if not ready and avail > 1 and n > 0:
                held += 1
            tries += 1
            assert tries < 2000, "the intake never took the TLP"
            await env.step(link=link)
        await env.step(link=None)
    pending = sum(1 for b in bursts if b.tmask >> NUM_SLOTS & 1)
    issued = sum(1 for d in others if d.idx not in env.entries or d.idx in env.model.issued)
    dut._log.info("%d cycles without intake while entries were free, %d broadcasts held by "
                  "the slow slot, %d of %d other TLPs issued", held, pending, issued, len(others))
    assert pending == len(bursts)
    assert held == 0, "the intake stalled behind the broadcasts"
    assert issued > len(others) * 3 // 4
    env.commit_rates = {}
    await env.drain()


@cocotb.test()
async def broadcast_burst_eight(dut):
    """Eight broadcasts to the slots back to back, every slot committing at
    its usual rate, with traffic to UP and MGMT linked behind them. Every
    slot asks for its broadcast whenever one is offered, so each broadcast
    is taken by all eight in one cycle of the take port, and the request
    port serves the other traffic throughout."""
    env = await start(dut, 34)
    env.take_share = 1.0
    dsp_mask = ((1 << (NUM_SLOTS + 1)) - 1) & ~1
    bursts = [Desc(0, 0, CLS_P, 0, dcred=1, tmask=dsp_mask) for _ in range(8)]
    others = []
    held = 0
    longest = 0
    for n in range(200):
        if n < len(bursts):
            link = bursts[n]
        elif n % 2:
            tgt = random.choice([0, NT - 1])
            link = env.random_desc(tgt=tgt, cls=random.choice([CLS_P, CLS_NP, CLS_CPL]))
            others.append(link)
        else:
            link = None
        wait = 0
        while link is not None and not link.linked:
            ready = int(dut.voq_ing_link_ready.value)
            avail = ENTRIES - int(dut.fresh_q.value) + int(dut.flist_cnt_q.value)
            if not ready and avail > 1 and n > 0:
                held += 1
                wait += 1
            assert wait < 2000, "the intake never reopened"
            await env.step(link=link)
        longest = max(longest, wait)
        await env.step(link=None)
    dut._log.info("eight broadcasts: %d cycles without intake while entries were free, "
                  "longest %d", held, longest)
    env.commit_rates = {}
    await env.drain()
    print(f"FIGURE voq_broadcast_burst_request_cycles {env.bcast_requests}")
    print(f"FIGURE voq_broadcast_burst_take_cycles {env.take_cycles}")
    assert held == 0, f"the intake stalled {held} cycles behind the broadcasts (longest {longest})"
    assert env.bcast_requests <= len(bursts), "the broadcasts took more request cycles than posted writes"
    assert env.take_cycles <= len(bursts), "ready slots took one broadcast in separate cycles"


@cocotb.test()
async def broadcast_random(dut):
    """Broadcasts among random traffic with rollbacks, against the ordering model."""
    env = await start(dut, 31)
    await random_run(env, CYCLES, rb_rate=0.03, targets=4, bc_rate=0.08)
    await env.drain()
    assert env.issued_total > CYCLES // 8


@cocotb.test()
async def broadcast_rollback(dut):
    """An egress rolls back from a broadcast it issued before a younger posted write."""
    env = await start(dut, 32)
    bcast = Desc(0, 0, CLS_P, 0, dcred=1, tmask=0b110)
    younger = Desc(0, 1, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    for desc in (bcast, younger):
        await link_one(env, desc)
    egress = egress_of(1)
    env.commit_rates = {egress: 0.0}
    for _ in range(20):
        await env.step()
        if len(env.egress[egress]) == 2:
            break
    for _ in range(ANS_LAT + 1):
        await env.step(request=False)
    assert [d.idx for d in env.egress[egress]] == [bcast.idx, younger.idx]
    await env.step(rb=env.rollback(egress, 0), request=False)
    env.commit_rates = {}
    await env.drain()


@cocotb.test()
async def broadcast_bad_posted(dut):
    """A cut-through posted write behind an issued broadcast closes bad. It waits
    for the broadcast's commit, so a rollback from the broadcast still finds it."""
    env = await start(dut, 33)
    bcast = Desc(0, 0, CLS_P, 0, dcred=1, tmask=0b10)
    bad = env.random_desc(tgt=1, cls=CLS_P, ct=True)
    for desc in (bcast, bad):
        await link_one(env, desc)
    egress = egress_of(1)
    env.commit_rates = {egress: 0.0}
    for _ in range(40):
        await env.step()
        if 1 in bcast.sent:
            break
    assert 1 in bcast.sent
    await env.step(close=(bad.idx, env.new_cells(bad.ncell), True), request=False)
    for _ in range(6):
        await env.step(request=False)
    assert [d.idx for d in env.egress[egress]] == [bcast.idx]
    await env.step(rb=env.rollback(egress, 0), request=False)
    env.commit_rates = {}
    await env.drain()


@cocotb.test()
async def broadcast_interleaved(dut):
    """Broadcasts among posted writes, reads and completions to several slots,
    with egresses that stop asking for long stretches and commit slowly; the
    model checks the order of every take per target."""
    env = await start(dut, 35)
    targets = [1, 2, 3, 4, NT - 1]
    slots = (1 << 1) | (1 << 2) | (1 << 3) | (1 << 4)
    broadcasts = 0
    pending = None
    for n in range(CYCLES):
        if n % 50 == 0:
            env.stalled = set(random.sample(targets, 2))
            env.commit_rates = {egress_of(t): random.choice([0.05, 0.5, 1.0]) for t in targets}
        if pending is None or pending.linked:
            pending = None
            pick = random.random()
            if pick < 0.2:
                mask = random.randrange(1, 1 << 4) << 1 if random.random() < 0.5 else slots
                pending = Desc(0, 0, CLS_P, 0, dcred=1, tmask=mask)
                pending.nocred = 0
                broadcasts += 1
            elif pick < 0.8:
                cls = random.choice([CLS_P, CLS_P, CLS_NP, CLS_CPL])
                pending = env.random_desc(tgt=random.choice(targets), cls=cls)
        await env.step(link=pending)
    env.stalled = set()
    env.commit_rates = {}
    await env.drain()
    dut._log.info("%d broadcasts, %d takes", broadcasts, env.issued_total)
    assert broadcasts > CYCLES // 20
    assert env.issued_total > CYCLES // 3


def offered(env, tgt, cls=CLS_P):
    return [cand >> (tgt * 3 + cls) & 1 for cand in env.offers]


@cocotb.test()
async def offer_rate(dut):
    """A target asked in every cycle takes a broadcast or a posted write in
    every cycle while it has one, and offers again one cycle after a posted
    rollback."""
    env = await start(dut, 36)
    tgt = 1
    egress = egress_of(tgt)
    env.commit_rates = {egress: 0.0}

    # eight broadcasts linked back to back, then taken back to back
    burst = [Desc(0, 0, CLS_P, 0, dcred=1, tmask=1 << tgt) for _ in range(8)]
    for desc in burst:
        await link_one(env, desc)
    env.offers = []
    for _ in range(len(burst)):
        await env.step(queue=(tgt, CLS_P))
    burst_rate = sum(offered(env, tgt)) / len(burst)

    # commit the burst, so the broadcast FIFO has room again
    env.commit_rates = {egress: 1.0}
    for _ in range(len(burst) + ANS_LAT + 2):
        await env.step(request=False)
    assert not env.egress[egress] and env.model.bcast is None
    env.commit_rates = {egress: 0.0}

    # broadcasts and posted writes alternating, linked and taken at once
    mixed = []
    for n in range(16):
        if n % 2:
            desc = Desc(0, tgt, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
        else:
            desc = Desc(0, 0, CLS_P, 0, dcred=1, tmask=1 << tgt)
        mixed.append(desc)
    await env.step(link=mixed[0], request=False)
    env.offers = []
    for desc in mixed[1:]:
        await env.step(link=desc, queue=(tgt, CLS_P))
    await env.step(queue=(tgt, CLS_P))
    mixed_rate = sum(offered(env, tgt)) / len(mixed)
    for _ in range(ANS_LAT + 1):
        await env.step(request=False)
    assert len(env.egress[egress]) == len(mixed)

    # a posted rollback to the first write of the mixed stream
    env.offers = []
    await env.step(rb=env.rollback(egress, 1), request=False)
    for _ in range(4):
        await env.step(request=False)
    rb_gap = offered(env, tgt)[1:].index(1)

    # a rollback that names the first broadcast of the mixed stream
    for _ in range(40):
        if env.model.expect_issue(tgt, CLS_P) is None:
            break
        await env.step(queue=(tgt, CLS_P))
    for _ in range(ANS_LAT + 1):
        await env.step(request=False)
    env.offers = []
    await env.step(rb=env.rollback(egress, 0), request=False)
    for _ in range(4):
        await env.step(request=False)
    bc_rb_gap = offered(env, tgt)[1:].index(1)

    print(f"FIGURE voq_offer_rate_broadcast_burst {burst_rate:.3f}")
    print(f"FIGURE voq_offer_rate_broadcast_posted {mixed_rate:.3f}")
    print(f"FIGURE voq_offer_gap_posted_rollback {rb_gap}")
    print(f"FIGURE voq_offer_gap_broadcast_rollback {bc_rb_gap}")
    env.commit_rates = {}
    await env.drain()
    assert burst_rate == 1.0, "a target paused between two broadcasts"
    assert mixed_rate == 1.0, "a target paused between broadcasts and posted writes"
    assert rb_gap <= 1 and bc_rb_gap <= 1, "more than one cycle without an offer after a rollback"


async def link_behind_stuck(env, tgt, limit=2100):
    """Links posted writes to tgt until limit of them are in or the intake
    stays closed for a while, and returns how many went in."""
    linked = 0
    waited = 0
    pending = None
    while linked < limit and waited < 100:
        if pending is None or pending.linked:
            if pending is not None:
                linked += 1
            pending = env.random_desc(tgt=tgt, cls=CLS_P)
        await env.step(link=pending, commit_rate=1.0)
        waited = 0 if pending.linked else waited + 1
    return linked


async def link_when_open(env, desc):
    for _ in range(200):
        await env.step(link=desc)
        if desc.linked:
            return
    raise AssertionError("link never taken")


# the intake stops before a waiting posted write is half the stamp range
# older than the next link, and opens again once the write commits
@cocotb.test()
async def stamp_wrap_holds_read(dut):
    """A read waits for an older posted write of its flow however many TLPs to
    other targets are linked while the write waits for its egress."""
    env = await start(dut, 37)
    env.stalled = {1}
    write = Desc(0, 1, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    await link_one(env, write)
    linked = await link_behind_stuck(env, 2)
    dut._log.info("intake stopped after %d links behind the write", linked)
    assert LAP_LINKS_MIN <= linked < STAMP_HALF, f"intake stopped after {linked} links"

    read = Desc(0, 1, CLS_NP, 0, rid=0x200)
    offered_read = 0
    for _ in range(6):
        await env.step(link=read, request=False)
        offered_read |= int(dut.voq_xb_cand.value) >> (1 * 3 + CLS_NP) & 1
    assert not read.linked, "the intake took a link that laps a waiting write"
    env.stalled = set()
    await link_when_open(env, read)
    await env.drain()
    assert not offered_read, "a read was offered ahead of an older posted write of its flow"


@cocotb.test()
async def stamp_wrap_holds_broadcast(dut):
    """A posted write linked after a broadcast that waits for its target
    while many TLPs to other targets are linked does not pass it."""
    env = await start(dut, 39)
    env.stalled = {1}
    bcast = Desc(0, 0, CLS_P, 0, dcred=1, tmask=1 << 1)
    await link_one(env, bcast)
    linked = await link_behind_stuck(env, 2)
    dut._log.info("intake stopped after %d links behind the broadcast", linked)
    assert LAP_LINKS_MIN <= linked < STAMP_HALF, f"intake stopped after {linked} links"

    env.stalled = set()
    write = Desc(0, 1, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    await link_when_open(env, write)
    await env.drain()


@cocotb.test()
async def broadcast_take_meets_skip(dut):
    """A broadcast is taken in the cycle in which a bad posted write behind it
    reaches the head of its queue; a rollback from the broadcast must not
    return the write, which has left."""
    env = await start(dut, 38)
    tgt = 1
    egress = egress_of(tgt)
    env.commit_rates = {egress: 0.0}
    write = Desc(0, tgt, CLS_P, 0, rid=0x100, dcred=4, cells=env.new_cells(1))
    bcast = Desc(0, 0, CLS_P, 0, dcred=1, tmask=1 << tgt)
    bad = env.random_desc(tgt=tgt, cls=CLS_P, ct=True)
    for desc in (write, bcast, bad):
        await link_one(env, desc)
    for _ in range(3):
        await env.step(request=False)
    await env.step(queue=(tgt, CLS_P))
    await env.step(close=(bad.idx, env.new_cells(bad.ncell), True), request=False)
    for _ in range(ANS_LAT + 1):
        await env.step(request=False)
    assert [d.idx for d in env.egress[egress]] == [write.idx]

    # the write commits, its head moves to the bad entry two cycles later,
    # and the broadcast is taken in that cycle
    env.commit_rates = {egress: 1.0}
    await env.step(request=False)
    env.commit_rates = {egress: 0.0}
    await env.step(request=False)
    await env.step(queue=(tgt, CLS_P))
    for _ in range(ANS_LAT + 1):
        await env.step(request=False)
    assert [d.idx for d in env.egress[egress]] == [bcast.idx]
    await env.step(rb=env.rollback(egress, 0), request=False)
    env.commit_rates = {}
    await env.drain()
