import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_SLOTS = 8
NS = NUM_SLOTS + 3
NE = NUM_SLOTS + 3
NT = NUM_SLOTS + 2
NQ = NT * 3
NC = NS * 3
IW = 8
SW = 4
DCRED_W = 6
DESC_W = 320
CT_W = 59
LAT = 2


def target_of(egress):
    return 0 if egress < 2 else egress - 1


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Sources:
    """Ordering queues seen from the crossbar: random candidates, answers two cycles late."""

    def __init__(self, dut):
        self.dut = dut
        self.pending = [[] for _ in range(NS)]
        self.cand = 0
        self.dcred = 0

    def randomize(self):
        self.cand = random.getrandbits(NS * NQ)
        self.dcred = random.getrandbits(NS * NQ * DCRED_W)
        self.dut.voq_xb_cand.value = self.cand
        self.dut.voq_xb_cand_dcred.value = self.dcred

    def answer(self, cycle):
        valid = acc = uncorr = 0
        desc = idx = 0
        for s in range(NS):
            if self.pending[s] and self.pending[s][0][0] == cycle:
                _, ok, word, entry, bad = self.pending[s].pop(0)
                valid |= 1 << s
                acc |= ok << s
                uncorr |= bad << s
                desc |= word << (DESC_W * s)
                idx |= entry << (IW * s)
        dut = self.dut
        dut.voq_xb_ans_valid.value = valid
        dut.voq_xb_ans_acc.value = acc
        dut.voq_xb_ans_uncorr.value = uncorr
        dut.voq_xb_ans_desc.value = desc
        dut.voq_xb_ans_idx.value = idx


async def start(dut, seed):
    random.seed(seed)
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    for name in ("voq_xb_cand", "voq_xb_cand_dcred", "voq_xb_ans_valid", "voq_xb_ans_acc",
                 "voq_xb_ans_desc", "voq_xb_ans_idx", "voq_xb_ans_uncorr", "ing_xb_ct",
                 "fo_xb_bind", "fo_xb_hold", "egr_xb_req_valid", "egr_xb_req_src",
                 "egr_xb_req_cls", "egr_xb_commit_valid", "egr_xb_commit_src",
                 "egr_xb_commit_idx", "egr_xb_commit_drop", "egr_xb_rb_valid", "egr_xb_rb_src",
                 "egr_xb_rb_cls", "egr_xb_rb_idx", "voq_xb_bc_offer", "voq_xb_bc_acc",
                 "voq_xb_bc_idx", "voq_xb_bc_desc"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    return Sources(dut)


@cocotb.test()
async def candidates(dut):
    """Every egress sees its target's queues, UP egresses only bound and unheld sources."""
    src = await start(dut, 31)
    for _ in range(50):
        src.randomize()
        bind = random.getrandbits(NS)
        hold = random.getrandbits(NS * 3) & random.getrandbits(NS * 3)
        dut.fo_xb_bind.value = bind
        dut.fo_xb_hold.value = hold
        ct = random.getrandbits(NS * CT_W)
        dut.ing_xb_ct.value = ct
        await ReadOnly()
        cand = int(dut.xb_egr_cand.value)
        dcred = int(dut.xb_egr_cand_dcred.value)
        assert int(dut.xb_egr_ct.value) == ct
        for e in range(NE):
            tgt = target_of(e)
            for s in range(NS):
                for c in range(3):
                    q = s * NQ + tgt * 3 + c
                    want = src.cand >> q & 1
                    if e < 2:
                        want &= int((bind >> s & 1) == e) & (1 - (hold >> (s * 3 + c) & 1))
                    o = e * NC + s * 3 + c
                    assert (cand >> o & 1) == want, f"egress {e} source {s} class {c}"
                    assert field(dcred, o, DCRED_W) == field(src.dcred, q, DCRED_W)
        await RisingEdge(dut.clk)


@cocotb.test()
async def requests(dut):
    """One request per source per cycle, rotating, answered in order two cycles later."""
    src = await start(dut, 32)
    dut.fo_xb_bind.value = 0
    outstanding = [[] for _ in range(NE)]
    served = [[0] * NE for _ in range(NS)]
    cycle = 0
    for _ in range(3000):
        await FallingEdge(dut.clk)
        cycle += 1
        src.answer(cycle)

        # every egress asks a random source; UP1 asks nothing, all sources are bound to UP0
        valid = 0
        srcs = 0
        clss = 0
        asks = {}
        for e in range(NE):
            if e == 1 or random.random() < 0.3:
                continue
            s = random.randrange(3) if random.random() < 0.7 else random.randrange(NS)
            c = random.randrange(3)
            valid |= 1 << e
            srcs |= s << (SW * e)
            clss |= c << (2 * e)
            asks[e] = (s, c)
        dut.egr_xb_req_valid.value = valid
        dut.egr_xb_req_src.value = srcs
        dut.egr_xb_req_cls.value = clss
        await ReadOnly()
        # answers of requests made two cycles ago
        done = int(dut.xb_egr_req_done.value)
        accv = int(dut.xb_egr_req_acc.value)
        dvalid = int(dut.xb_egr_desc_valid.value)
        descs = int(dut.xb_egr_desc.value)
        dsrc = int(dut.xb_egr_desc_src.value)
        didx = int(dut.xb_egr_desc_idx.value)
        for e in range(NE):
            if outstanding[e] and outstanding[e][0][0] == cycle:
                _, s, expect = outstanding[e].pop(0)
                assert done >> e & 1, f"egress {e}: no answer at cycle {cycle}, time {cocotb.utils.get_sim_time('ns')}"
                if expect is None:
                    assert not accv >> e & 1
                else:
                    ok, word, entry = expect
                    assert (accv >> e & 1) == ok
                    assert (dvalid >> e & 1) == ok
                    if ok:
                        assert field(descs, e, DESC_W) == word
                        assert field(dsrc, e, SW) == s
                        assert field(didx, e, IW) == entry
            else:
                assert not done >> e & 1, f"egress {e}: unexpected answer"
        rvalid = int(dut.xb_voq_req_valid.value)
        rtgt = int(dut.xb_voq_req_tgt.value)
        rcls = int(dut.xb_voq_req_cls.value)
        winners = {}
        for s in range(NS):
            if rvalid >> s & 1:
                askers = [e for e, (ss, _) in asks.items() if ss == s]
                tgt = field(rtgt, s, 4)
                cls = field(rcls, s, 2)
                match = [e for e in askers if target_of(e) == tgt and asks[e][1] == cls]
                assert match, f"source {s} got a request nobody made"
                winners[s] = match[0]
            else:
                assert not any(ss == s for ss, _ in asks.values())
        for e, (s, c) in asks.items():
            if winners.get(s) == e:
                ok = random.random() < 0.8
                word = random.getrandbits(DESC_W)
                entry = random.getrandbits(IW)
                src.pending[s].append((cycle + LAT, int(ok), word, entry, 0))
                outstanding[e].append((cycle + LAT, s, (int(ok), word, entry)))
                served[s][e] += 1
            else:
                outstanding[e].append((cycle + LAT, s, None))
    # rotation: sources 0 to 2 were asked by every active egress about equally
    for s in range(3):
        counts = [served[s][e] for e in range(NE) if e != 1]
        dut._log.info("source %d served per egress: %s", s, counts)
        assert max(counts) - min(counts) < 0.25 * max(counts)


@cocotb.test()
async def commits_rollbacks(dut):
    """Commits and rollbacks reach their source on the port of their egress."""
    await start(dut, 33)
    for _ in range(200):
        cvalid = random.getrandbits(NE)
        rvalid = random.getrandbits(NE)
        csrc = [random.randrange(NS) for _ in range(NE)]
        rsrc = [random.randrange(NS) for _ in range(NE)]
        cidx = random.getrandbits(NE * IW)
        ridx = random.getrandbits(NE * IW)
        rcls = random.getrandbits(NE * 2)
        cdrop = random.getrandbits(NE)
        dut.egr_xb_commit_valid.value = cvalid
        dut.egr_xb_commit_src.value = sum(s << (SW * e) for e, s in enumerate(csrc))
        dut.egr_xb_commit_idx.value = cidx
        dut.egr_xb_commit_drop.value = cdrop
        dut.egr_xb_rb_valid.value = rvalid
        dut.egr_xb_rb_src.value = sum(s << (SW * e) for e, s in enumerate(rsrc))
        dut.egr_xb_rb_idx.value = ridx
        dut.egr_xb_rb_cls.value = rcls
        await ReadOnly()
        ov = int(dut.xb_voq_commit_valid.value)
        oi = int(dut.xb_voq_commit_idx.value)
        od = int(dut.xb_voq_commit_drop.value)
        rv = int(dut.xb_voq_rb_valid.value)
        ri = int(dut.xb_voq_rb_idx.value)
        rc = int(dut.xb_voq_rb_cls.value)
        for s in range(NS):
            for e in range(NE):
                k = s * NE + e
                assert (ov >> k & 1) == ((cvalid >> e & 1) and csrc[e] == s)
                assert (rv >> k & 1) == ((rvalid >> e & 1) and rsrc[e] == s)
                if ov >> k & 1:
                    assert field(oi, k, IW) == field(cidx, e, IW)
                    assert (od >> k & 1) == (cdrop >> e & 1)
                if rv >> k & 1:
                    assert field(ri, k, IW) == field(ridx, e, IW)
                    assert field(rc, k, 2) == field(rcls, e, 2)
        await RisingEdge(dut.clk)


@cocotb.test()
async def refused_unbound(dut):
    """A request of an upstream egress to a source bound elsewhere or held is
    refused, and any other egress is served whatever the binding and holds."""
    await start(dut, 34)
    dut.fo_xb_bind.value = 0b10
    dut.fo_xb_hold.value = 0b001 << 6
    cases = [(0, 1, 0, False), (1, 1, 0, True), (0, 0, 1, True), (0, 2, 0, False),
             (0, 2, 1, True), (3, 1, 0, True), (2, 1, 0, True), (2, 2, 0, True),
             (NE - 1, 2, 0, True)]
    for egress, source, cls, passes in cases:
        dut.egr_xb_req_valid.value = 1 << egress
        dut.egr_xb_req_src.value = source << (SW * egress)
        dut.egr_xb_req_cls.value = cls << (2 * egress)
        await ReadOnly()
        assert (int(dut.xb_voq_req_valid.value) >> source & 1) == passes, (egress, source, cls)
        await RisingEdge(dut.clk)
    dut.egr_xb_req_valid.value = 0


@cocotb.test()
async def broadcast_takes(dut):
    """Posted requests for a broadcast that the source offers go to its take
    port beside the request the source's arbiter forwards, and each taker
    gets the take port's answer two cycles later."""
    await start(dut, 35)
    source = 0
    takers = (3, 5, 6)
    other = 7
    offer = sum(1 << target_of(e) for e in takers) << (NT * source)
    dut.voq_xb_bc_offer.value = offer
    valid = sum(1 << e for e in takers + (other,))
    dut.egr_xb_req_valid.value = valid
    dut.egr_xb_req_src.value = sum(source << (SW * e) for e in takers + (other,))
    dut.egr_xb_req_cls.value = 1 << (2 * other)
    await ReadOnly()
    asked = int(dut.xb_voq_bc_req.value) >> (NT * source) & ((1 << NT) - 1)
    assert asked == sum(1 << target_of(e) for e in takers), f"take requests {asked:#x}"
    assert int(dut.xb_voq_req_valid.value) >> source & 1, "the non-posted request was not forwarded"
    assert int(dut.xb_voq_req_tgt.value) >> (4 * source) & 0xF == target_of(other)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.egr_xb_req_valid.value = 0
    dut.voq_xb_bc_offer.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    # the source serves two of the three takers and refuses the third
    word = random.getrandbits(DESC_W)
    served = (3, 6)
    dut.voq_xb_bc_acc.value = sum(1 << target_of(e) for e in served) << (NT * source)
    dut.voq_xb_bc_idx.value = 17 << (IW * source)
    dut.voq_xb_bc_desc.value = word << (DESC_W * source)
    dut.voq_xb_ans_valid.value = 1 << source
    dut.voq_xb_ans_acc.value = 0
    await ReadOnly()
    done = int(dut.xb_egr_req_done.value)
    acc = int(dut.xb_egr_req_acc.value)
    desc_valid = int(dut.xb_egr_desc_valid.value)
    desc = int(dut.xb_egr_desc.value)
    idx = int(dut.xb_egr_desc_idx.value)
    for e in takers + (other,):
        assert done >> e & 1, f"egress {e} got no answer"
    for e in takers:
        want = e in served
        assert (acc >> e & 1) == want and (desc_valid >> e & 1) == want, f"egress {e} take answer"
        if want:
            assert field(desc, e, DESC_W) == word and field(idx, e, IW) == 17, f"egress {e} descriptor"
    assert not acc >> other & 1, "the refused non-posted request was accepted"
    await RisingEdge(dut.clk)
    dut.voq_xb_bc_acc.value = 0
    dut.voq_xb_ans_valid.value = 0
