import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

NL = 4
HDR_MOD = 256
DATA_MOD = 4096
UP_RSV = ([32, 32, 32], [256, 32, 256])
UP_MAX = ([64, 64, 64], [512, 64, 512])
DS_RSV = ([16, 16, 16], [128, 16, 128])
DS_MAX = ([32, 32, 32], [256, 32, 256])
UPD_HDR_TH, UPD_DATA_TH, UPD_TIMER = 8, 64, 64


def cells_bound(hdr, data):
    return min(data, (data + 3 * hdr + 3) // 4)


def field(value, width, index):
    return (value >> (width * index)) & ((1 << width) - 1)


class PartnerModel:
    """Link partner credits as the specification counts them."""

    def __init__(self):
        self.limit = [[0, 0, 0], [0, 0, 0]]
        self.consumed = [[0, 0, 0], [0, 0, 0]]
        self.infinite = [[False] * 3, [False] * 3]
        self.init = [False] * 3

    def fc(self, init, cls, hdr, data, active):
        if init and not active:
            self.limit[0][cls], self.limit[1][cls] = hdr, data
            self.infinite[0][cls], self.infinite[1][cls] = hdr == 0, data == 0
            self.init[cls] = True
        elif not init and active and self.init[cls]:
            if not self.infinite[0][cls]:
                self.limit[0][cls] = hdr
            if not self.infinite[1][cls]:
                self.limit[1][cls] = data

    def hdr_avail(self, cls):
        diff = (self.limit[0][cls] - self.consumed[0][cls]) % HDR_MOD
        return 0 if diff > HDR_MOD // 2 else diff

    def data_avail(self, cls):
        diff = (self.limit[1][cls] - self.consumed[1][cls]) % DATA_MOD
        return 0 if diff > DATA_MOD // 2 else diff

    def outputs(self, active):
        ok, avail = [], []
        for c in range(3):
            on = active and self.init[c]
            ok.append(int(on and (self.infinite[0][c] or self.hdr_avail(c) > 0)))
            avail.append(0 if not on else 0xFFF if self.infinite[1][c] else self.data_avail(c))
        return ok, avail


@cocotb.test()
async def test_partner_credits(dut):
    """InitFC, UpdateFC, takes and gives with the modular counters."""
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    models = [PartnerModel() for _ in range(NL)]
    active = [0] * NL
    # what the partner has made available, ahead of the switch's view
    sent = [[[0, 0, 0], [0, 0, 0]] for _ in range(NL)]
    errors = []
    inits = {}
    for p in range(NL):
        inits[p] = [(rng.choice([0, rng.randint(1, 40)]), rng.choice([0, rng.randint(8, 400)])) for _ in range(3)]
    for cycle in range(3000):
        await FallingEdge(dut.clk)
        # check this cycle's outputs against the model
        ok_all = int(dut.cred_egr_hdr_ok.value)
        avail_all = int(dut.cred_egr_data_avail.value)
        for p in range(NL):
            ok, avail = models[p].outputs(active[p])
            for c in range(3):
                if field(ok_all, 1, 3 * p + c) != ok[c] or field(avail_all, 12, 3 * p + c) != avail[c]:
                    errors.append(f"cycle {cycle} port {p} class {c}: ok {field(ok_all, 1, 3 * p + c)}/{ok[c]} "
                                  f"avail {field(avail_all, 12, 3 * p + c)}/{avail[c]}")
        fc = [0] * 5
        take = [0] * 3
        give = [0] * 4
        for p in range(NL):
            m = models[p]
            # the offer is registered, so it follows the link state of the last cycle
            was_active = active[p]
            phase = (cycle + 200 * p) % 1500
            if phase == 5:
                active[p] = 0
            fc_now = None
            if 10 <= phase < 16 and not active[p]:
                c = (phase - 10) % 3
                fc_now = (1, c, inits[p][c][0], inits[p][c][1])
            elif phase == 20:
                active[p] = 1
                sent[p] = [[inits[p][c][0] for c in range(3)], [inits[p][c][1] for c in range(3)]]
            elif active[p] and rng.random() < 0.1:
                c = rng.randrange(3)
                sent[p][0][c] = (sent[p][0][c] + rng.randint(0, 3)) % HDR_MOD
                sent[p][1][c] = (sent[p][1][c] + rng.randint(0, 40)) % DATA_MOD
                fc_now = (0, c, sent[p][0][c], sent[p][1][c])
            if fc_now:
                fc[0] |= 1 << p
                fc[1] |= fc_now[0] << p
                fc[2] |= fc_now[1] << (2 * p)
                fc[3] |= fc_now[2] << (8 * p)
                fc[4] |= fc_now[3] << (12 * p)
            # the egress takes only what it was offered
            ok, avail = m.outputs(was_active)
            taken = None
            if active[p] and rng.random() < 0.4:
                c = rng.randrange(3)
                want = rng.randint(0, 16)
                if ok[c] and avail[c] >= want:
                    taken = (c, want)
                    take[0] |= 1 << p
                    take[1] |= c << (2 * p)
                    take[2] |= want << (12 * p)
            given = None
            if active[p] and rng.random() < 0.1:
                c = rng.randrange(3)
                hdr = min(m.consumed[0][c] % HDR_MOD, 1) if not m.infinite[0][c] else 0
                data = min(m.consumed[1][c] % DATA_MOD, rng.randint(0, 8)) if not m.infinite[1][c] else 0
                if hdr or data:
                    given = (c, hdr, data)
                    give[0] |= 1 << p
                    give[1] |= c << (2 * p)
                    give[2] |= hdr << (8 * p)
                    give[3] |= data << (12 * p)
            if fc_now:
                m.fc(fc_now[0], fc_now[1], fc_now[2], fc_now[3], active[p])
            if not active[p]:
                m.consumed = [[0, 0, 0], [0, 0, 0]]
            else:
                if taken:
                    m.consumed[0][taken[0]] = (m.consumed[0][taken[0]] + 1) % HDR_MOD
                    m.consumed[1][taken[0]] = (m.consumed[1][taken[0]] + taken[1]) % DATA_MOD
                if given:
                    m.consumed[0][given[0]] = (m.consumed[0][given[0]] - given[1]) % HDR_MOD
                    m.consumed[1][given[0]] = (m.consumed[1][given[0]] - given[2]) % DATA_MOD
        dut.dll_cred_dl_active.value = sum(a << p for p, a in enumerate(active))
        dut.dll_cred_fc_valid.value = fc[0]
        dut.dll_cred_fc_init.value = fc[1]
        dut.dll_cred_fc_cls.value = fc[2]
        dut.dll_cred_fc_hdr.value = fc[3]
        dut.dll_cred_fc_data.value = fc[4]
        dut.egr_cred_take_valid.value = take[0]
        dut.egr_cred_take_cls.value = take[1]
        dut.egr_cred_take_data.value = take[2]
        dut.egr_cred_give_valid.value = give[0]
        dut.egr_cred_give_cls.value = give[1]
        dut.egr_cred_give_hdr.value = give[2]
        dut.egr_cred_give_data.value = give[3]
    for e in errors[:10]:
        dut._log.error(e)
    assert not errors


class LocalModel:
    """Advertised limits of one port, from the specification's rules."""

    def __init__(self, up):
        self.rsv = UP_RSV if up else DS_RSV
        self.max = UP_MAX if up else DS_MAX
        self.adv = [list(self.rsv[0]), list(self.rsv[1])]
        self.held = [[0, 0, 0], [0, 0, 0]]
        self.received = [[0, 0, 0], [0, 0, 0]]
        self.lent = [False] * 3
        self.owe = [[0, 0, 0], [0, 0, 0]]
        # freed credits reach the limits one cycle after the return
        self.back_prev = [[0, 0, 0], [0, 0, 0]]
        self.ret_prev = [[0, 0, 0], [0, 0, 0]]

    def target(self, c):
        """Space given to the partner: the reservation and what is still owed of a loan."""
        return self.rsv[0][c] + self.owe[0][c], self.rsv[1][c] + self.owe[1][c]

    def lend(self, c):
        self.lent[c] = True
        for k in range(2):
            loan = self.max[k][c] - self.rsv[k][c]
            self.adv[k][c] += loan
            self.owe[k][c] = loan

    def give_back(self, c, hdr, data):
        """Freed credits repay a loan first, the rest go to the partner."""
        for k, amount in ((0, hdr), (1, data)):
            pay = min(amount, self.owe[k][c])
            self.owe[k][c] -= pay
            self.adv[k][c] += amount - pay
        if self.lent[c] and self.owe[0][c] == 0 and self.owe[1][c] == 0:
            self.lent[c] = False

    def link_down(self, c, hdr, data):
        """Freed credits still repay a loan, which ends once the cells held
        fit the reservation; the limit restarts at what is still given."""
        for k, amount in ((0, hdr), (1, data)):
            self.owe[k][c] -= min(amount, self.owe[k][c])
        fits = self.held[0][c] <= self.rsv[0][c] and self.held[1][c] <= self.rsv[1][c]
        if self.lent[c] and (fits or (self.owe[0][c] == 0 and self.owe[1][c] == 0)):
            self.lent[c] = False
            self.owe[0][c] = self.owe[1][c] = 0
        for k in range(2):
            self.adv[k][c] = self.rsv[k][c] + self.owe[k][c] - self.held[k][c]


@cocotb.test()
async def test_local_credits(dut):
    """Returned credits, UpdateFC requests, lending and a link restart."""
    rng = random.Random(12)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    models = [LocalModel(p < 2) for p in range(NL)]
    active = [1] * NL
    errors = []
    dut.sb_cred_pool_free.value = 4000
    dut.sb_cred_used.value = (1 << (39 * NL)) - 1
    lends = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk)
        adv_h = int(dut.cred_dll_adv_hdr.value)
        adv_d = int(dut.cred_dll_adv_data.value)
        lim_h = int(dut.cred_ing_lim_hdr.value)
        for p in range(NL):
            m = models[p]
            for c in range(3):
                h = field(adv_h, 8, 3 * p + c)
                d = field(adv_d, 12, 3 * p + c)
                if field(lim_h, 8, 3 * p + c) != h:
                    errors.append("ingress limit differs from the advertised one")
                # lending shows as a jump of the limit to the maximum
                th, td = m.target(c)
                if not m.lent[c] and (h - m.adv[0][c]) % HDR_MOD == m.max[0][c] - m.rsv[0][c] != 0:
                    m.lend(c)
                    lends += 1
                th, td = m.target(c)
                if active[p]:
                    if h != m.adv[0][c] % HDR_MOD or d != m.adv[1][c] % DATA_MOD:
                        errors.append(f"cycle {cycle} port {p} class {c}: adv {h}/{d}, model {m.adv[0][c] % HDR_MOD}"
                                      f"/{m.adv[1][c] % DATA_MOD}")
                    # what the partner may still send plus what the switch holds
                    out_h = (h - m.received[0][c]) % HDR_MOD + m.held[0][c]
                    out_d = (d - m.received[1][c]) % DATA_MOD + m.held[1][c]
                    if cells_bound(out_h, out_d) > cells_bound(th, td):
                        errors.append(f"cycle {cycle} port {p} class {c}: {out_h}/{out_d} credits out, "
                                      f"above the space for {th}/{td}")
        # partner traffic and returns
        rx = [0] * 3
        drops = [0] * 3
        held_drops = 0
        ret = [0] * 3
        for p in range(NL):
            m = models[p]
            back = [[0, 0, 0], [0, 0, 0]]
            ret_back = [[0, 0, 0], [0, 0, 0]]
            phase = (cycle + 700 * p) % 2000
            if phase == 1000:
                active[p] = 0
            elif phase == 1010:
                active[p] = 1
                m.received = [[0, 0, 0], [0, 0, 0]]
            if active[p] and rng.random() < 0.5:
                c = rng.randrange(3)
                data = rng.randint(0, 16)
                room_h = (m.adv[0][c] - m.received[0][c]) % HDR_MOD
                room_d = (m.adv[1][c] - m.received[1][c]) % DATA_MOD
                if room_h >= 1 and room_d >= data:
                    drop = rng.random() < 0.05
                    if drop:
                        drops[0] |= 1 << p
                        drops[1] |= c << (2 * p)
                        drops[2] |= data << (12 * p)
                    else:
                        rx[0] |= 1 << p
                        rx[1] |= c << (2 * p)
                        rx[2] |= data << (6 * p)
                    m.received[0][c] += 1
                    m.received[1][c] += data
                    if drop:
                        back[0][c] += 1
                        back[1][c] += data
                    else:
                        m.held[0][c] += 1
                        m.held[1][c] += data
                        m.pending = getattr(m, "pending", [])
                        m.pending.append((cycle + rng.randint(5, 60), c, data))
            pend = getattr(m, "pending", [])
            pend.sort()
            if pend and pend[0][0] <= cycle:
                _, c, data = pend.pop(0)
                # a kept TLP that the ingress drops later returns like a commit
                if not (drops[0] >> p) & 1 and rng.random() < 0.2:
                    drops[0] |= 1 << p
                    drops[1] |= c << (2 * p)
                    drops[2] |= data << (12 * p)
                    held_drops |= 1 << p
                else:
                    ret[0] |= 1 << p
                    ret[1] |= c << (2 * p)
                    ret[2] |= data << (6 * p)
                ret_back[0][c] += 1
                ret_back[1][c] += data
                back[0][c] += 1
                back[1][c] += data
            for c in range(3):
                m.held[0][c] -= m.ret_prev[0][c]
                m.held[1][c] -= m.ret_prev[1][c]
                if active[p]:
                    m.give_back(c, m.back_prev[0][c], m.back_prev[1][c])
                else:
                    m.link_down(c, m.back_prev[0][c], m.back_prev[1][c])
            m.back_prev, m.ret_prev = back, ret_back
        dut.dll_cred_dl_active.value = sum(a << p for p, a in enumerate(active))
        dut.ing_cred_rx_valid.value = rx[0]
        dut.ing_cred_rx_cls.value = rx[1]
        dut.ing_cred_rx_data.value = rx[2]
        dut.ing_cred_ret_valid.value = drops[0]
        dut.ing_cred_ret_cls.value = drops[1]
        dut.ing_cred_ret_data.value = drops[2]
        dut.ing_cred_ret_held.value = held_drops
        dut.voq_cred_ret_valid.value = ret[0]
        dut.voq_cred_ret_cls.value = ret[1]
        dut.voq_cred_ret_data.value = ret[2]
    dut._log.info("%d loans granted", lends)
    if lends == 0:
        errors.append("no queue borrowed from the pool")
    for e in errors[:10]:
        dut._log.error(e)
    assert not errors


@cocotb.test()
async def test_update_requests(dut):
    """A starved partner gets an UpdateFC at once, a trickle on the timer."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    dut.sb_cred_pool_free.value = 0
    dut.dll_cred_dl_active.value = (1 << NL) - 1
    # port 2 posted: the partner uses every header credit
    for _ in range(16):
        await FallingEdge(dut.clk)
        dut.ing_cred_rx_valid.value = 1 << 2
        dut.ing_cred_rx_cls.value = 0
        dut.ing_cred_rx_data.value = 0
    await FallingEdge(dut.clk)
    dut.ing_cred_rx_valid.value = 0
    for _ in range(100):
        await FallingEdge(dut.clk)
        if int(dut.cred_dll_upd_req.value):
            raise AssertionError("update request without freed credits")
    # one header returns: the partner is starved, so ask at once
    dut.voq_cred_ret_valid.value = 1 << 2
    dut.voq_cred_ret_cls.value = 0
    dut.voq_cred_ret_data.value = 0
    await FallingEdge(dut.clk)
    dut.voq_cred_ret_valid.value = 0
    seen = None
    for n in range(6):
        await FallingEdge(dut.clk)
        if (int(dut.cred_dll_upd_req.value) >> 6) & 1:
            seen = n
            break
    assert seen is not None, "no update request for a starved partner"
    # a non-posted request returns while the partner still has credits
    dut.ing_cred_rx_valid.value = 1 << 2
    dut.ing_cred_rx_cls.value = 1 << 4
    await FallingEdge(dut.clk)
    dut.ing_cred_rx_valid.value = 0
    dut.voq_cred_ret_valid.value = 1 << 2
    dut.voq_cred_ret_cls.value = 1 << 4
    await FallingEdge(dut.clk)
    dut.voq_cred_ret_valid.value = 0
    seen = None
    for n in range(UPD_TIMER + 10):
        await FallingEdge(dut.clk)
        if (int(dut.cred_dll_upd_req.value) >> 7) & 1:
            seen = n
            break
    assert seen is not None and seen >= UPD_TIMER - 4, f"timer request at {seen}"


async def reset(dut):
    for name in ["dll_cred_fc_valid", "dll_cred_fc_init", "dll_cred_fc_cls", "dll_cred_fc_hdr", "dll_cred_fc_data",
                 "dll_cred_dl_active", "egr_cred_take_valid", "egr_cred_take_cls", "egr_cred_take_data",
                 "egr_cred_give_valid", "egr_cred_give_cls", "egr_cred_give_hdr", "egr_cred_give_data",
                 "voq_cred_ret_valid", "voq_cred_ret_cls", "voq_cred_ret_data", "ing_cred_rx_valid",
                 "ing_cred_rx_cls", "ing_cred_rx_data", "ing_cred_ret_valid", "ing_cred_ret_cls", "ing_cred_ret_data",
                 "ing_cred_ret_held", "sb_cred_used", "sb_cred_pool_free", "dll_cred_rx_start"]:
        getattr(dut, name).value = 0
    dut.dll_cred_dl_active.value = (1 << NL) - 1
    dut.dll_cred_rx_drained.value = (1 << NL) - 1
    dut.ing_cred_idle.value = (1 << NL) - 1
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1


CNT_W = 13


@cocotb.test()
async def test_pool_handover(dut):
    """A loan is repaid as the borrower's cells come back, and on link loss, so
    another port can borrow the same cells."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    loan = 44
    # the buffer has room for one slot loan, and DS0 and DS1 posted are busy
    dut.sb_cred_pool_free.value = loan
    dut.sb_cred_used.value = 40 << (CNT_W * 6) | 40 << (CNT_W * 9)

    def lent(port):
        return int(dut.g_port[port].u_local.local_lent_q.value) & 1

    async def wait_for(cond, limit, what):
        for n in range(limit):
            await FallingEdge(dut.clk)
            if cond():
                return n
        raise AssertionError(f"{what} not within {limit} cycles")

    await wait_for(lambda: lent(2) or lent(3), 40, "a first loan")
    first, second = (2, 3) if lent(2) else (3, 2)
    dut.sb_cred_pool_free.value = 0
    assert not lent(second)

    # the borrower's partner sends 8-byte writes on its whole allowance, freed later
    sent = []
    for cycle in range(400):
        await FallingEdge(dut.clk)
        dut.ing_cred_rx_valid.value = 0
        dut.voq_cred_ret_valid.value = 0
        if cycle < 32:
            dut.ing_cred_rx_valid.value = 1 << first
            dut.ing_cred_rx_cls.value = 0
            dut.ing_cred_rx_data.value = 8 << (6 * first)
            sent.append(cycle + 40)
        elif sent and sent[0] <= cycle:
            sent.pop(0)
            dut.voq_cred_ret_valid.value = 1 << first
            dut.voq_cred_ret_cls.value = 0
            dut.voq_cred_ret_data.value = 8 << (6 * first)
        if not lent(first):
            break
    else:
        raise AssertionError("the loan was never repaid")
    assert not sent or len(sent) < 32, "repaid before any cell came back"
    dut.ing_cred_rx_valid.value = 0
    dut.voq_cred_ret_valid.value = 0
    dut.sb_cred_pool_free.value = loan
    waited = await wait_for(lambda: lent(second), 40, "the second loan")
    dut._log.info("loan handed over %d cycles after it was repaid", waited)
    dut.sb_cred_pool_free.value = 0

    # a contained slot holds nothing above its reservation, so losing its link repays at once
    dut.dll_cred_dl_active.value = ((1 << NL) - 1) & ~(1 << second)
    await wait_for(lambda: not lent(second), 4, "the repayment on link loss")


@cocotb.test()
async def test_loan_returned_with_cells(dut):
    """A loan goes back to the pool cell by cell as its borrower's credits are
    repaid."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    loan = 44
    dut.sb_cred_pool_free.value = loan
    dut.sb_cred_used.value = 40 << (CNT_W * 6)
    port = 2

    def lent():
        return int(dut.g_port[port].u_local.local_lent_q.value) & 1

    def total():
        return int(dut.credit_lent_total_q.value)

    for _ in range(40):
        await FallingEdge(dut.clk)
        if lent():
            break
    assert lent(), "no loan"
    dut.sb_cred_pool_free.value = 0
    dut.sb_cred_used.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert total() == loan, f"{total()} cells lent, expected {loan}"

    # the partner sends 24 8-byte writes of its 32 headers and stops
    for n in range(24):
        await FallingEdge(dut.clk)
        dut.ing_cred_rx_valid.value = 1 << port
        dut.ing_cred_rx_cls.value = 0
        dut.ing_cred_rx_data.value = 8 << (6 * port)
    await FallingEdge(dut.clk)
    dut.ing_cred_rx_valid.value = 0

    # every write is freed, one every four cycles
    seen = []
    for n in range(24):
        await FallingEdge(dut.clk)
        dut.voq_cred_ret_valid.value = 1 << port
        dut.voq_cred_ret_cls.value = 0
        dut.voq_cred_ret_data.value = 8 << (6 * port)
        await FallingEdge(dut.clk)
        dut.voq_cred_ret_valid.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk)
        seen.append(total())
    for _ in range(6):
        await FallingEdge(dut.clk)
    dut._log.info("cells lent after each freed write: %s", seen)
    errors = []
    if any(b > a for a, b in zip(seen, seen[1:])):
        errors.append("the loan grew while it was repaid")

    # 16 headers and 128 data credits were lent, so the sixteenth freed
    # write repays the loan
    # the pool total follows a free by four cycles, so it shows the eighth free
    # two samples later
    if seen[9] > loan // 2:
        errors.append(f"{seen[9]} cells lent after more than half the loan was repaid")
    if lent() or total() != 0:
        errors.append(f"loan still held ({total()} cells) after it was repaid")
    for e in errors:
        dut._log.error(e)
    assert not errors


async def borrow(dut, port):
    """Let a slot's posted queue borrow, and close the pool behind it."""
    dut.sb_cred_pool_free.value = 44
    dut.sb_cred_used.value = 40 << (CNT_W * 3 * port)
    for _ in range(40):
        await FallingEdge(dut.clk)
        if int(dut.g_port[port].u_local.local_lent_q.value) & 1:
            break
    else:
        raise AssertionError("no loan")
    dut.sb_cred_pool_free.value = 0
    dut.sb_cred_used.value = 0


async def receive(dut, port, writes, data):
    """The ingress reports posted writes it keeps, one a cycle."""
    for _ in range(writes):
        await FallingEdge(dut.clk)
        dut.ing_cred_rx_valid.value = 1 << port
        dut.ing_cred_rx_cls.value = 0
        dut.ing_cred_rx_data.value = data << (6 * port)
    await FallingEdge(dut.clk)
    dut.ing_cred_rx_valid.value = 0


async def free(dut, port, writes, data):
    """The queues commit posted writes of a port, one a cycle."""
    for _ in range(writes):
        await FallingEdge(dut.clk)
        dut.voq_cred_ret_valid.value = 1 << port
        dut.voq_cred_ret_cls.value = 0
        dut.voq_cred_ret_data.value = data << (6 * port)
    await FallingEdge(dut.clk)
    dut.voq_cred_ret_valid.value = 0


@cocotb.test()
async def test_loan_kept_for_late_receive(dut):
    """A link loss ends a loan only once the receive drain is empty and the
    ingress has reported every received TLP it took, so a late report never
    lands on the reservation alone."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    port = 2
    others = ((1 << NL) - 1) & ~(1 << port)

    def lent():
        return int(dut.g_port[port].u_local.local_lent_q.value) & 1

    await borrow(dut, port)

    # the partner sends within its reservation, and the link drops with three
    # more writes in the receive drain while the ingress is idle
    await receive(dut, port, 3, 32)
    dut.dll_cred_dl_active.value = others
    dut.dll_cred_rx_drained.value = others
    for _ in range(8):
        await FallingEdge(dut.clk)
        assert lent(), "the loan ended while the drain still held TLPs"

    # the drain passes them to the ingress
    dut.ing_cred_idle.value = others
    for _ in range(3):
        dut.dll_cred_rx_start.value = 1 << port
        await FallingEdge(dut.clk)
    dut.dll_cred_rx_start.value = 0
    dut.dll_cred_rx_drained.value = (1 << NL) - 1
    for _ in range(8):
        await FallingEdge(dut.clk)
        assert lent(), "the loan ended while the ingress still held received TLPs"

    # the three late writes pass the reservation, so the loan stays
    await receive(dut, port, 3, 32)
    dut.ing_cred_idle.value = (1 << NL) - 1
    for _ in range(8):
        await FallingEdge(dut.clk)
    assert lent(), "the loan ended while the held credits passed the reservation"

    # once enough is freed for the held credits to fit, the loan ends
    await free(dut, port, 3, 32)
    for _ in range(8):
        await FallingEdge(dut.clk)
        if not lent():
            break
    assert not lent(), "the loan did not end"


@cocotb.test()
async def test_loan_ends_under_injected_completions(dut):
    """Completions injected into a slot whose link is down keep its ingress
    busy, and the loan still ends once every received TLP is reported."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    port = 3
    others = ((1 << NL) - 1) & ~(1 << port)

    def lent():
        return int(dut.g_port[port].u_local.local_lent_q.value) & 1

    await borrow(dut, port)
    for _ in range(2):
        dut.dll_cred_rx_start.value = 1 << port
        await FallingEdge(dut.clk)
    dut.dll_cred_rx_start.value = 0

    # the ingress never goes idle from here on
    dut.ing_cred_idle.value = others
    dut.dll_cred_dl_active.value = others
    for _ in range(6):
        await FallingEdge(dut.clk)
        assert lent(), "the loan ended before the ingress reported its TLPs"
    await receive(dut, port, 2, 16)
    ended = None
    for n in range(8):
        await FallingEdge(dut.clk)
        if not lent():
            ended = n
            break
    assert ended is not None, "the loan was held by injected completions"
    dut._log.info("loan ended %d cycles after the last report", ended)

    # a nullified TLP is never reported, and holds the loan until the ingress settles
    await borrow_again(dut, port, others)


async def borrow_again(dut, port, others):
    dut.dll_cred_dl_active.value = (1 << NL) - 1
    await borrow(dut, port)
    dut.dll_cred_rx_start.value = 1 << port
    await FallingEdge(dut.clk)
    dut.dll_cred_rx_start.value = 0
    dut.dll_cred_dl_active.value = others
    for _ in range(10):
        await FallingEdge(dut.clk)
        assert int(dut.g_port[port].u_local.local_lent_q.value) & 1, "the loan ended with a TLP unreported"
    dut.ing_cred_idle.value = (1 << NL) - 1
    for _ in range(6):
        await FallingEdge(dut.clk)
    assert not int(dut.g_port[port].u_local.local_lent_q.value) & 1, "the loan outlived a settled ingress"
