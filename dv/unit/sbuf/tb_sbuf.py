import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sbuf_model import (CELL_BITS, CLASSES, DWORDS, NUM_BANKS, ROW_BITS,
                        SbufModel, dword_parity, port_of, reservation)

NUM_SLOTS = 8
NUM_PORTS = NUM_SLOTS + 4
CELLS_PER_BANK = 128
CELL_W = 12
RD_LAT = 4
CNT_W = 13

# credits per class (P, NP, Cpl) that the default reservations are built from
UP_CREDITS = [(32, 256), (32, 32), (32, 256)]
DS_CREDITS = [(16, 128), (16, 16), (16, 128)]
DEFAULT_RESV = {"up": [88, 32, 88], "ds": [44, 16, 44]}

EVT_UNC_INTERNAL = 22
EVT_COR_INTERNAL = 46
EVT_SECDED_SBE = 49
EVT_SECDED_DBE = 50

# SBUF_CYCLES shortens the random runs for quick checks
CYCLES = int(os.environ.get("SBUF_CYCLES", "1500"))


def resv_map():
    resv = {}
    for port in range(NUM_SLOTS + 2):
        for cls in range(CLASSES):
            credits = UP_CREDITS if port < 2 else DS_CREDITS
            resv[(port, cls)] = reservation(*credits[cls])
    return resv


def bank_of(cell):
    return cell >> ROW_BITS


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Writer:
    def __init__(self, index):
        self.index = index
        self.queue = []
        self.excl = 0
        self.waited = 0
        self.max_wait = 0
        self.bad_parity = set()

    def push_tlp(self, cells, cls):
        for n in range(cells):
            data = random.getrandbits(CELL_BITS)
            self.queue.append((data, cls, n == 0))


class Env:
    """Drives every writer, reader and free port once per cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.model = SbufModel(NUM_SLOTS, CELLS_PER_BANK, resv_map())
        self.writers = [Writer(i) for i in range(NUM_PORTS)]
        self.rd_queue = [[] for _ in range(NUM_PORTS)]
        self.rd_expect = [[] for _ in range(NUM_PORTS)]
        self.rd_grants = [0] * NUM_PORTS
        self.rd_pending = [None] * NUM_PORTS
        self.free_queue = [[] for _ in range(NUM_PORTS)]
        self.granted = []
        self.inflight_reads = {}
        self.cycle = 0
        self.events = 0
        self.write_gate = [True] * NUM_PORTS
        self.checked_reads = 0
        self.uncorr_cells = set()
        self.sbe_seen = 0
        self.audit = None

    def idle_inputs(self):
        dut = self.dut
        dut.ing_sb_wr_req.value = 0
        dut.ing_sb_wr_cls.value = 0
        dut.ing_sb_wr_excl.value = 0
        dut.ing_sb_wr_data.value = 0
        dut.ing_sb_wr_par.value = 0
        dut.egr_sb_rd_req.value = 0
        dut.egr_sb_rd_cell.value = 0
        dut.voq_sb_free_valid.value = 0
        dut.voq_sb_free_cell.value = 0
        dut.voq_sb_free_cls.value = 0

    async def reset(self, cycles=4):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        for w in self.writers:
            w.queue.clear()
            w.excl = 0
            w.waited = 0
        for r in range(NUM_PORTS):
            self.rd_queue[r].clear()
            self.rd_expect[r].clear()
            self.free_queue[r].clear()
            self.rd_pending[r] = None
        self.inflight_reads.clear()
        self.granted.clear()
        self.uncorr_cells.clear()

    def start_clock(self):
        cocotb.start_soon(Clock(self.dut.clk, 2.5, unit="ns").start())

    async def step(self):
        """Advance one cycle: check outputs of the edge, drive the next inputs."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # write grants of this cycle
        gnt = int(dut.sb_ing_wr_gnt.value)
        cells = int(dut.sb_ing_wr_cell.value)
        if self.audit is not None and self.audit.snapshot is not None:
            self.audit.check(gnt, self.model)
        req = 0
        cls_vec = 0
        excl_vec = 0
        data_vec = 0
        par_vec = 0
        for w in self.writers:
            if gnt >> w.index & 1:
                assert w.queue, f"writer {w.index} granted without a request"
                data, cls, first = w.queue.pop(0)
                cell = field(cells, w.index, CELL_W)
                self.model.write(w.index, cell, cls, data)
                self.granted.append((w.index, cell, cls))
                w.excl = (0 if first else w.excl) | (1 << bank_of(cell))
                w.waited = 0
                # the data of the granted cell stays on the bus this cycle
                data_vec |= data << (CELL_BITS * w.index)
                par_vec |= self._par(w.index, data) << (DWORDS * w.index)
                if w.index in self._parity_fault:
                    self.uncorr_cells.add(cell)
                    self._parity_fault.discard(w.index)
                if w.queue:
                    if w.queue[0][2]:
                        w.excl = 0
                    req |= 1 << w.index
                    cls_vec |= w.queue[0][1] << (2 * w.index)
                    excl_vec |= w.excl << (NUM_BANKS * w.index)
            elif w.queue and (self.write_gate[w.index] or w.waited):
                data, cls, first = w.queue[0]
                if first:
                    w.excl = 0
                req |= 1 << w.index
                cls_vec |= cls << (2 * w.index)
                excl_vec |= w.excl << (NUM_BANKS * w.index)
                data_vec |= data << (CELL_BITS * w.index)
                par_vec |= self._par(w.index, data) << (DWORDS * w.index)
                w.waited += 1
                w.max_wait = max(w.max_wait, w.waited)
        dut.ing_sb_wr_req.value = req
        dut.ing_sb_wr_cls.value = cls_vec
        dut.ing_sb_wr_excl.value = excl_vec
        dut.ing_sb_wr_data.value = data_vec
        dut.ing_sb_wr_par.value = par_vec

        # read data due this cycle
        valid = int(dut.sb_egr_rd_valid.value)
        if valid:
            rdata = int(dut.sb_egr_rd_data.value)
            rpar = int(dut.sb_egr_rd_par.value)
            uncorr = int(dut.sb_egr_rd_uncorr.value)
        for r in range(NUM_PORTS):
            exp = self.rd_expect[r]
            if exp and exp[0][0] == self.cycle:
                assert valid >> r & 1, f"reader {r}: no data at cycle {self.cycle}"
                _, cell, data = exp.pop(0)
                got = field(rdata, r, CELL_BITS)
                bad = uncorr >> r & 1
                if cell in self.uncorr_cells:
                    assert bad, f"reader {r}: cell {cell:#x} not flagged uncorrectable"
                else:
                    assert not bad, f"reader {r}: cell {cell:#x} flagged uncorrectable"
                    assert got == data, f"reader {r}: cell {cell:#x} data mismatch"
                assert field(rpar, r, DWORDS) == dword_parity(got), f"reader {r}: parity"
                self.checked_reads += 1
                self.inflight_reads[cell] -= 1
            else:
                assert not (valid >> r & 1), f"reader {r}: unexpected data at cycle {self.cycle}"

        # frees
        fvalid = 0
        fcell = 0
        fcls = 0
        for f in range(NUM_PORTS):
            queue = self.free_queue[f]
            if queue and self.inflight_reads.get(queue[0], 0) == 0:
                cell = queue.pop(0)
                self.inflight_reads.pop(cell, None)
                _, cls = self.model.free(cell)
                self.uncorr_cells.discard(cell)
                fvalid |= 1 << f
                fcell |= cell << (CELL_W * f)
                fcls |= cls << (2 * f)
        dut.voq_sb_free_valid.value = fvalid
        dut.voq_sb_free_cell.value = fcell
        dut.voq_sb_free_cls.value = fcls

        # reads: a request stays up until granted
        rreq = 0
        rcell = 0
        for r in range(NUM_PORTS):
            if self.rd_pending[r] is None and self.rd_queue[r]:
                self.rd_pending[r] = self.rd_queue[r].pop(0)
            if self.rd_pending[r] is not None:
                rreq |= 1 << r
                rcell |= self.rd_pending[r] << (CELL_W * r)
        dut.egr_sb_rd_req.value = rreq
        dut.egr_sb_rd_cell.value = rcell
        if int(dut.sb_err_evt.value) >> EVT_SECDED_SBE & 1:
            self.sbe_seen += 1

        await ReadOnly()
        rgnt = int(dut.sb_egr_rd_gnt.value)
        for r in range(NUM_PORTS):
            if rgnt >> r & 1:
                assert rreq >> r & 1
                cell = self.rd_pending[r]
                self.rd_pending[r] = None
                self.rd_grants[r] += 1
                self.rd_expect[r].append((self.cycle + RD_LAT, cell, self.model.cells[cell]))
        self._rgnt = rgnt
        if self.audit is not None:
            self.audit.sample(dut, req, excl_vec)

    _parity_fault = set()

    def _par(self, index, data):
        par = dword_parity(data)
        if index in self._parity_fault:
            par ^= 1
        return par

    def read(self, reader, cell):
        self.inflight_reads[cell] = self.inflight_reads.get(cell, 0) + 1
        self.rd_queue[reader].append(cell)

    def free(self, port, cell):
        self.free_queue[port].append(cell)

    async def drain(self, limit=400):
        for _ in range(limit):
            busy = any(w.queue for w in self.writers) or any(self.rd_queue) \
                or any(self.rd_expect) or any(p is not None for p in self.rd_pending) \
                or any(self.free_queue)
            if not busy:
                break
            await self.step()
        else:
            raise AssertionError(
                f"traffic did not drain: writers {[len(w.queue) for w in self.writers]} "
                f"reads {[len(q) for q in self.rd_queue]} frees {[len(q) for q in self.free_queue]} "
                f"pending {self.rd_pending}")
        for _ in range(4):
            await self.step()

    def check_counts(self):
        used = int(self.dut.sb_cred_used.value)
        for port in range(NUM_SLOTS + 2):
            for cls in range(CLASSES):
                got = field(used, port * CLASSES + cls, CNT_W)
                assert got == self.model.used[(port, cls)], \
                    f"used of port {port} class {cls}: {got} != {self.model.used[(port, cls)]}"
        pool = int(self.dut.sb_cred_pool_free.value)
        assert pool == self.model.pool_free(), f"pool free {pool} != {self.model.pool_free()}"


class AllocAudit:
    """Records, for every writer refused in a cycle, whether a bank that it
    may use had a free cell: a bank of its home set with no read granted,
    outside the banks of its own TLP unless it was refused the cycle before."""

    def __init__(self):
        self.snapshot = None
        self.refused_prev = 0
        self.requests = 0
        self.refusals = 0
        self.violations = []
        self.other_free = 0

    def sample(self, dut, req, excl_vec):
        alloc = dut.u_alloc
        homes = [int(alloc.home_q[w].value) for w in range(NUM_PORTS)]
        busy = int(alloc.alloc_rd_busy.value)
        self.snapshot = (req, excl_vec, homes, busy)

    def check(self, gnt, model):
        req, excl_vec, homes, busy = self.snapshot
        self.snapshot = None
        used = [0] * NUM_BANKS
        for cell in model.cells:
            used[bank_of(cell)] += 1
        free = [b for b in range(NUM_BANKS) if used[b] < CELLS_PER_BANK and not busy >> b & 1]
        refused = 0
        for w in range(NUM_PORTS):
            if not req >> w & 1:
                continue
            self.requests += 1
            if gnt >> w & 1:
                continue
            refused |= 1 << w
            self.refusals += 1
            excl = field(excl_vec, w, NUM_BANKS)
            allowed = [b for b in free if homes[w] >> b & 1
                       and (self.refused_prev >> w & 1 or not excl >> b & 1)]
            if allowed:
                self.violations.append((w, allowed))
            if any(not homes[w] >> b & 1 for b in free):
                self.other_free += 1
        self.refused_prev = refused


async def start(dut, seed):
    random.seed(seed)
    env = Env(dut)
    env._parity_fault = set()
    dut.rst_n.value = 0
    env.start_clock()
    await env.reset()
    for _ in range(2):
        await env.step()
    assert int(dut.sb_init_done.value) == 1
    return env


@cocotb.test()
async def random_traffic(dut):
    """Random writers, readers and frees against the model, with a reset in mid-traffic."""
    env = await start(dut, 11)
    for phase in range(2):
        for cycle in range(CYCLES):
            for w in env.writers:
                if len(w.queue) < 4 and random.random() < 0.1:
                    w.push_tlp(random.randint(1, 8), random.randrange(CLASSES))
                env.write_gate[w.index] = random.random() < 0.85
            # read recently written cells, free them later
            while env.granted:
                writer, cell, cls = env.granted.pop(0)
                reader = random.randrange(NUM_PORTS)
                env.read(reader, cell)
                if random.random() < 0.3:
                    env.read(random.randrange(NUM_PORTS), cell)
                env.free(writer, cell)
            await env.step()
        if phase == 0:
            # reset with traffic in flight, then write in the first cycle after it
            await env.reset(3)
            env.writers[0].push_tlp(2, 0)
            env.write_gate = [True] * NUM_PORTS
            await env.step()
            assert int(dut.sb_ing_wr_gnt.value) == 0
    env.write_gate = [True] * NUM_PORTS
    await env.drain(limit=3000)
    for writer, cell, cls in env.granted:
        env.free(writer, cell)
    env.granted.clear()
    await env.drain()
    env.check_counts()
    dut._log.info("checked %d reads, longest writer wait %d cycles", env.checked_reads,
                  max(w.max_wait for w in env.writers))
    assert env.checked_reads > 2 * CYCLES


@cocotb.test()
async def fairness(dut):
    """Every reader hammers one bank, every writer asks each cycle."""
    env = await start(dut, 12)
    for w in env.writers:
        w.push_tlp(8, 0)
    await env.drain()
    first = list(env.granted)
    cells = [cell for _, cell, _ in first]
    env.granted.clear()
    bank_zero = [c for c in cells if bank_of(c) == 0] or cells[:1]
    env.rd_grants = [0] * NUM_PORTS
    rounds = 60
    for r in range(NUM_PORTS):
        for _ in range(rounds):
            env.read(r, bank_zero[0])
    for _ in range(rounds * NUM_PORTS // 2):
        await env.step()
    dut._log.info("reader grants on one bank: %s", env.rd_grants)
    assert max(env.rd_grants) - min(env.rd_grants) <= 1
    await env.drain(limit=rounds * NUM_PORTS + 50)
    # writers under full load
    for w in env.writers:
        w.max_wait = 0
        w.push_tlp(40, 1)
    await env.drain()
    waits = [w.max_wait for w in env.writers]
    dut._log.info("longest writer wait under full load: %s", waits)
    assert max(waits) <= 4
    for writer, cell, cls in env.granted:
        env.free(writer, cell)
    env.granted.clear()
    for writer, cell, cls in first:
        env.free(writer, cell)
    await env.drain()
    env.check_counts()


@cocotb.test()
async def x16_read_rate(dut):
    """Two readers of one x16 egress read 512-byte TLPs placed by the allocator."""
    env = await start(dut, 13)
    tlps = []
    measure = CYCLES
    readers = (0, 1)
    order = []
    for cycle in range(measure + 200):
        for w in env.writers:
            if len(w.queue) < 16:
                w.push_tlp(8, 0)
        while env.granted:
            writer, cell, cls = env.granted.pop(0)
            if writer in readers:
                order.append((writer, cell))
            else:
                env.read(random.choice([r for r in range(NUM_PORTS) if r not in readers]), cell)
            env.free(writer, cell)
        # the x16 egress alternates its two readers over the cells of its tlps
        for writer, cell in order:
            reader = min(readers, key=lambda r: len(env.rd_queue[r]) + (env.rd_pending[r] is not None))
            env.read(reader, cell)
        order.clear()
        if cycle == 100:
            base = env.rd_grants[0] + env.rd_grants[1]
            start_cycle = env.cycle
        await env.step()
        if cycle == measure + 99:
            rate = (env.rd_grants[0] + env.rd_grants[1] - base) / (env.cycle - start_cycle)
    dut._log.info("x16 egress read rate %.3f cells per cycle", rate)
    assert rate >= 1.23


@cocotb.test()
async def secded_injection(dut):
    """Single and double bit flips in the banks, and a write with bad parity."""
    env = await start(dut, 14)
    env.writers[4].push_tlp(6, 0)
    await env.drain()
    cells = [cell for _, cell, _ in env.granted]
    env.granted.clear()

    async def inject(cell, bits):
        await RisingEdge(dut.clk)
        ram = dut.g_bank[bank_of(cell)].u_ram
        mask = 0
        for b in bits:
            mask |= 1 << b
        ram.sim_inj_addr.value = cell & ((1 << ROW_BITS) - 1)
        ram.sim_inj_mask.value = mask
        ram.sim_inj_arm.value = 1

    sbe0 = int(dut.sb_sbe_count.value)
    dbe0 = int(dut.sb_dbe_count.value)
    await inject(cells[0], [5])
    await env.step()
    await inject(cells[1], [520])
    await env.step()
    await inject(cells[2], [100, 101])
    await env.step()
    env.uncorr_cells.add(cells[2])
    for cell in cells[:3]:
        env.read(7, cell)
    await env.drain()
    assert int(dut.sb_sbe_count.value) - sbe0 == 2
    assert int(dut.sb_dbe_count.value) - dbe0 == 1
    assert env.sbe_seen == 2

    # bad write parity: the cell reads back uncorrectable and an event is raised
    env._parity_fault = {5}
    env.writers[5].push_tlp(1, 2)
    seen = False
    for _ in range(10):
        await env.step()
        seen |= bool(int(dut.sb_err_evt.value) >> EVT_UNC_INTERNAL & 1)
    assert seen
    bad = [cell for w, cell, _ in env.granted if w == 5]
    env.granted.clear()
    env.read(8, bad[0])
    await env.drain()
    for cell in cells:
        env.free(4, cell)
    for cell in bad:
        env.free(5, cell)
    await env.drain()
    env.check_counts()


@cocotb.test()
async def reservation_exhaustion(dut):
    """Every port fills its reservation with 8-byte TLPs while the pool is exhausted."""
    env = await start(dut, 15)
    resv = env.model.resv
    for port, credits in (("up", UP_CREDITS), ("ds", DS_CREDITS)):
        assert [reservation(*c) for c in credits] == DEFAULT_RESV[port]
    # the pool is taken by slot DS7 beyond its posted reservation
    hog = NUM_PORTS - 1
    hog_cells = resv[(port_of(hog), 0)] + env.model.pool_cells
    hog_writer = env.writers[hog]
    for _ in range(hog_cells):
        hog_writer.push_tlp(1, 0)
    await env.drain(limit=hog_cells + 200)
    env.granted.clear()
    env.check_counts()
    assert env.model.pool_free() == 0
    for w in env.writers:
        w.max_wait = 0
    # each port sends 8-byte writes and completions up to its header credits
    for w in env.writers:
        port = port_of(w.index)
        if port == port_of(hog):
            continue
        share = 2 if port < 2 else 1
        credits = UP_CREDITS if port < 2 else DS_CREDITS
        for cls in (0, 2):
            hdr, data = credits[cls]
            for _ in range(min(hdr, data) // share):
                w.push_tlp(1, cls)
    await env.drain(limit=2000)
    env.granted.clear()
    env.check_counts()
    waits = [w.max_wait for w in env.writers]
    dut._log.info("longest writer wait with the buffer full: %s", waits)
    assert max(waits) <= 16


@cocotb.test()
async def overflow_to_pool(dut):
    """Every port and class takes two cells past its reservation from the pool."""
    env = await start(dut, 18)
    resv = env.model.resv
    extra = 2
    pool_start = int(dut.sb_cred_pool_free.value)
    assert pool_start == env.model.pool_cells
    for port in range(NUM_SLOTS + 2):
        writer = env.writers[2 * port if port < 2 else port + 2]
        for cls in range(CLASSES):
            for _ in range(resv[(port, cls)] + extra):
                writer.push_tlp(1, cls)
    await env.drain(limit=1000)
    env.check_counts()
    assert int(dut.sb_cred_pool_free.value) == pool_start - extra * CLASSES * (NUM_SLOTS + 2)
    for writer, cell, cls in env.granted:
        env.free(writer, cell)
    env.granted.clear()
    await env.drain(limit=1000)
    env.check_counts()
    assert int(dut.sb_cred_pool_free.value) == pool_start


@cocotb.test()
async def clean_reads_after_reset(dut):
    """Clean cells read back from reset leave both error counters at zero."""
    env = await start(dut, 16)
    assert int(dut.sb_sbe_count.value) == 0
    assert int(dut.sb_dbe_count.value) == 0
    env.writers[2].push_tlp(4, 1)
    await env.drain()
    cells = [cell for _, cell, _ in env.granted]
    env.granted.clear()
    for reader, cell in enumerate(cells):
        env.read(reader, cell)
    await env.drain()
    assert int(dut.sb_sbe_count.value) == 0
    assert int(dut.sb_dbe_count.value) == 0
    assert env.sbe_seen == 0
    for cell in cells:
        env.free(2, cell)
    await env.drain()
    env.check_counts()


@cocotb.test()
async def full_rate_writers(dut):
    """Twelve writers ask in every cycle while twelve readers load the banks."""
    env = await start(dut, 17)
    audit = AllocAudit()
    env.audit = audit
    written = []
    for cycle in range(240):
        for w in env.writers:
            if len(w.queue) < 8:
                w.push_tlp(8, cycle % CLASSES)
        while env.granted:
            written.append(env.granted.pop(0))
        for r in range(NUM_PORTS):
            if written and not env.rd_queue[r] and env.rd_pending[r] is None:
                env.read(r, random.choice(written)[1])
        await env.step()
    env.audit = None
    dut._log.info("%d writer requests, %d refused, %d of them while a bank outside the "
                  "writer's set was usable", audit.requests, audit.refusals, audit.other_free)
    assert not audit.violations, f"refused with a usable bank: {audit.violations[:5]}"
    assert audit.requests > 200 * NUM_PORTS
    await env.drain()
    written.extend(env.granted)
    env.granted.clear()
    for writer, cell, cls in written:
        env.free(writer, cell)
    await env.drain(limit=1000)
    env.check_counts()
