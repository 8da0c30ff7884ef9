"""Transaction model of the request tracker and TLP header helpers.

Written from the tracker's specification in doc/units/ort.rst and from the
completion rules of the PCI Express Base Specification (Completion Rules,
Byte Count and Lower Address).
"""

FMT_3DW = 0b000
FMT_4DW = 0b001
FMT_3DW_D = 0b010
FMT_4DW_D = 0b011

TYPE_MEM = 0b00000
TYPE_MEM_LK = 0b00001
TYPE_IO = 0b00010
TYPE_CFG0 = 0b00100
TYPE_CPL = 0b01010
TYPE_CPL_LK = 0b01011
TYPE_FETCHADD = 0b01100
TYPE_SWAP = 0b01101
TYPE_CAS = 0b01110

CPL_SC = 0
CPL_UR = 1
CPL_CA = 4

KIND_RD = 0
KIND_WR = 1
KIND_AT = 2

UP_ENTRIES = 1024
UP_PER_PATH = 512
DS_ENTRIES = 128


def dwords_to_int(dws):
    value = 0
    for i, dw in enumerate(dws):
        value |= (dw & 0xFFFFFFFF) << (32 * i)
    return value


def int_to_dwords(value, count):
    return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(count)]


def request_header(fmt, tlp_type, rid, tag, length=1, fbe=0xF, lbe=0x0,
                   addr=0, tc=0, attr=0):
    """A request header as a 128-bit integer, dword 0 in bits 31:0."""
    dw0 = ((fmt << 29) | (tlp_type << 24) | (((tag >> 9) & 1) << 23)
           | (tc << 20) | (((tag >> 8) & 1) << 19) | (((attr >> 2) & 1) << 18)
           | ((attr & 3) << 12) | (length & 0x3FF))
    dw1 = (rid << 16) | ((tag & 0xFF) << 8) | (lbe << 4) | fbe
    if fmt & 1:
        dws = [dw0, dw1, (addr >> 32) & 0xFFFFFFFF, addr & 0xFFFFFFFC]
    else:
        dws = [dw0, dw1, addr & 0xFFFFFFFC, 0]
    return dwords_to_int(dws)


def mem_read(rid, tag, length, fbe=0xF, lbe=0xF, addr=0x1000):
    if length == 1:
        lbe = 0
    return request_header(FMT_3DW, TYPE_MEM, rid, tag, length, fbe, lbe, addr)


def completion_header(rid, tag, bcnt, length=0, status=CPL_SC, laddr=0,
                      cid=0x0100, locked=False, tc=0, attr=0):
    """A completion header as a 96-bit integer."""
    fmt = FMT_3DW_D if length else FMT_3DW
    tlp_type = TYPE_CPL_LK if locked else TYPE_CPL
    dw0 = ((fmt << 29) | (tlp_type << 24) | (((tag >> 9) & 1) << 23)
           | (tc << 20) | (((tag >> 8) & 1) << 19) | (((attr >> 2) & 1) << 18)
           | ((attr & 3) << 12) | (length & 0x3FF))
    dw1 = (cid << 16) | (status << 13) | (bcnt & 0xFFF)
    dw2 = (rid << 16) | ((tag & 0xFF) << 8) | (laddr & 0x7F)
    return dwords_to_int([dw0, dw1, dw2])


def header_fields(hdr):
    dw0, dw1, dw2, dw3 = int_to_dwords(hdr, 4)
    fmt = dw0 >> 29
    return {
        "fmt": fmt,
        "type": (dw0 >> 24) & 0x1F,
        "tag": ((dw0 >> 23) & 1) << 9 | ((dw0 >> 19) & 1) << 8 | ((dw1 >> 8) & 0xFF),
        "rid": dw1 >> 16,
        "len": dw0 & 0x3FF,
        "fbe": dw1 & 0xF,
        "lbe": (dw1 >> 4) & 0xF,
        "addr_lo": dw3 if fmt & 1 else dw2,
        "tc": (dw0 >> 20) & 7,
        "attr": ((dw0 >> 18) & 1) << 2 | ((dw0 >> 12) & 3),
    }


def request_kind(hdr):
    f = header_fields(hdr)
    if f["type"] in (TYPE_FETCHADD, TYPE_SWAP, TYPE_CAS):
        return KIND_AT
    if f["fmt"] & 2:
        return KIND_WR
    return KIND_RD


def _lead(fbe):
    for i in range(4):
        if fbe >> i & 1:
            return i
    return 0


def request_bytes(hdr):
    """Byte count of the first completion, per the Byte Count rules."""
    f = header_fields(hdr)
    dwords = f["len"] or 1024
    if f["type"] in (TYPE_FETCHADD, TYPE_SWAP):
        return dwords * 4
    if f["type"] == TYPE_CAS:
        return dwords * 2
    if f["type"] not in (TYPE_MEM, TYPE_MEM_LK):
        return 4
    fbe, lbe = f["fbe"], f["lbe"]
    if dwords == 1:
        if fbe == 0:
            return 1
        first = _lead(fbe)
        last = max(i for i in range(4) if fbe >> i & 1)
        return last - first + 1
    trail = next((3 - i for i in (3, 2, 1, 0) if lbe >> i & 1), 3)
    return dwords * 4 - _lead(fbe) - trail


def request_laddr(hdr):
    f = header_fields(hdr)
    return (f["addr_lo"] & 0x7C) | _lead(f["fbe"])


def cpl_fields(hdr):
    dw0, dw1, dw2 = int_to_dwords(hdr, 3)
    length = dw0 & 0x3FF
    bc = dw1 & 0xFFF
    return {
        "key": ((dw2 >> 16) << 10) | ((dw0 >> 23) & 1) << 9
        | ((dw0 >> 19) & 1) << 8 | ((dw2 >> 8) & 0xFF),
        "bcnt": bc or 4096,
        "status": (dw1 >> 13) & 7,
        "has_data": bool(dw0 >> 30 & 1),
        "dwords": length or 1024,
        "laddr": dw2 & 0x7F,
        "cid": dw1 >> 16,
        "type": (dw0 >> 24) & 0x1F,
        "fmt": dw0 >> 29,
        "tc": (dw0 >> 20) & 7,
        "attr": ((dw0 >> 18) & 1) << 2 | ((dw0 >> 12) & 3),
    }


def req_key(hdr):
    f = header_fields(hdr)
    return (f["rid"] << 10) | f["tag"]


class Hold:
    """A hit that has not closed yet, with the update it will apply."""

    def __init__(self, port, last, rest, void=False):
        self.port = port
        self.last = last
        self.rest = rest
        self.void = void
        self.voided_at = None


class Entry:
    def __init__(self, idx, path):
        self.idx = idx
        self.path = path
        self.keyed = False
        self.key = None
        self.hdr = None
        self.remaining = 0
        self.holds = []
        # sent on a link that is still up, or written off: not walked
        self.sent = False
        # a write-off is never walked again, whatever happens to its path
        self.written_off = False
        # cycles of the write-offs that marked the entry
        self.marks = []

    @property
    def locked(self):
        return bool(self.holds)

    def __repr__(self):
        return f"Entry(idx={self.idx} rem={self.remaining} holds={len(self.holds)})"


class Table:
    """One tracker table: reservation, commit, lookup with lock, close."""

    def __init__(self, entries, regions=1, per_path=None):
        self.entries = entries
        self.regions = regions
        self.per_path = per_path or entries
        self.slots = {}

    def region_of(self, idx):
        return idx // (self.entries // self.regions)

    def carried(self, path):
        return sum(1 for e in self.slots.values() if e.path == path)

    def region_free(self, region):
        size = self.entries // self.regions
        return [i for i in range(region * size, (region + 1) * size)
                if i not in self.slots]

    def reserve(self, idx, region, up=False):
        assert idx not in self.slots, f"entry {idx} reserved twice"
        assert self.region_of(idx) == region
        self.slots[idx] = Entry(idx, region)
        self.slots[idx].sent = up

    def path_down(self, path):
        for e in self.slots.values():
            if e.path == path and not e.written_off:
                e.sent = False

    def commit(self, idx, hdr):
        e = self.slots[idx]
        assert not e.keyed
        e.keyed = True
        e.hdr = hdr
        e.key = req_key(hdr)
        e.remaining = request_bytes(hdr)

    def free(self, idx):
        e = self.slots.pop(idx)
        assert not e.keyed

    def supersede(self, key):
        """A new request of a key that a live entry still holds frees it."""
        e = self.find(key)
        if e is not None:
            assert not e.locked
            del self.slots[e.idx]
        return e

    def find(self, key):
        for e in self.slots.values():
            if e.keyed and e.key == key:
                return e
        return None

    def lookup(self, cpl, port=None, cycle=None):
        """Return ('hit', entry), ('wait', entry), ('void', entry) or
        ('stale', None).

        A lookup that meets an entry held by its own port is judged against
        the newest hold, as if every hold closes good. It waits when that hold
        is void or last, or when the byte count differs from its update. A
        hold voided by a close of the same cycle still counts as good, and the
        hit it passes is void as well ('void').
        """
        e = self.find(cpl["key"])
        if e is None:
            return "stale", None
        any_status = cpl["status"] != CPL_SC
        if e.holds:
            newest = e.holds[-1]
            fresh = newest.void and newest.voided_at == cycle
            if newest.port != port or (newest.void and not fresh) or newest.last:
                return "wait", e
            if any_status or cpl["bcnt"] == newest.rest:
                return ("void" if fresh else "hit"), e
            return "wait", e
        if any_status or cpl["bcnt"] == e.remaining:
            return "hit", e
        return "stale", None

    def hold(self, e, port, cpl, void=False):
        last, rest = self.update_of(cpl)
        e.holds.append(Hold(port, last, rest, void))

    @staticmethod
    def update_of(cpl):
        carried = cpl["dwords"] * 4 - (cpl["laddr"] & 3)
        last = (cpl["status"] != CPL_SC or not cpl["has_data"]
                or carried >= cpl["bcnt"])
        return last, cpl["bcnt"] - carried

    def close(self, e, cpl, good, cycle=None):
        """Close the oldest hold of the entry; return True when it was void."""
        assert e.holds
        held = e.holds.pop(0)
        if held.void:
            return True
        if not good:
            for later in e.holds:
                if not later.void:
                    later.void = True
                    later.voided_at = cycle
            return False
        last, rest = self.update_of(cpl)
        if last:
            del self.slots[e.idx]
        else:
            e.remaining = rest
        return False
