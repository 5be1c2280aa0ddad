"""Transaction-level reference model of one Rhine-MSE job."""

import heapq
from dataclasses import dataclass, field

import numpy as np

ADDR_LIMIT = 1 << 48
ADDR_MASK = ADDR_LIMIT - 1

# completion status codes
OK = 0x00
BAD_FIELD_COUNT = 0x01
BAD_FIELD = 0x02
FIELD_OUTSIDE = 0x03
KEY_TOO_LONG = 0x04
BAD_TRACE_LEN = 0x05
BAD_RUN_LEN = 0x06
SCRATCH_SMALL = 0x07
ADDRESS_WRAP = 0x08
WINDOW_OVERLAP = 0x09
BAD_ALIGN = 0x0A
BUS_ERROR = 0x10
WINDOW_FAULT = 0x11
CHECK_ERROR = 0x12
ABORTED = 0x13

STATUS_NAMES = {
    OK: "OK", BAD_FIELD_COUNT: "BAD_FIELD_COUNT", BAD_FIELD: "BAD_FIELD",
    FIELD_OUTSIDE: "FIELD_OUTSIDE", KEY_TOO_LONG: "KEY_TOO_LONG",
    BAD_TRACE_LEN: "BAD_TRACE_LEN", BAD_RUN_LEN: "BAD_RUN_LEN",
    SCRATCH_SMALL: "SCRATCH_SMALL", ADDRESS_WRAP: "ADDRESS_WRAP",
    WINDOW_OVERLAP: "WINDOW_OVERLAP", BAD_ALIGN: "BAD_ALIGN",
    BUS_ERROR: "BUS_ERROR", WINDOW_FAULT: "WINDOW_FAULT",
    CHECK_ERROR: "CHECK_ERROR", ABORTED: "ABORTED",
}

# unit numbers in the detail field
UNIT_HOST = 0
UNIT_EXTRACT = 1
UNIT_RUNGEN = 2
UNIT_FETCH = 3
UNIT_WRITER = 4
UNIT_GATHER = 5

TYPE_UNSIGNED = 0
TYPE_SIGNED = 1
TYPE_FLOAT = 2

PAGE = 4096


@dataclass(frozen=True)
class Cfg:
    fan_in: int = 32
    lanes: int = 4
    max_key: int = 40

    @property
    def beat(self):
        return self.lanes * 16


@dataclass
class Field:
    offset: int
    size: int
    big_endian: bool
    ftype: int
    descending: bool

    @staticmethod
    def decode(word):
        return Field(offset=word & 0xFF,
                     size=1 << ((word >> 8) & 3),
                     big_endian=bool((word >> 10) & 1),
                     ftype=(word >> 11) & 3,
                     descending=bool((word >> 13) & 1))

    def encode(self):
        return (self.offset | ((self.size.bit_length() - 1) << 8)
                | (int(self.big_endian) << 10) | (self.ftype << 11)
                | (int(self.descending) << 13))


@dataclass
class Descriptor:
    tag: int = 0
    flags: int = 0
    count: int = 0
    field_count: int = 1
    run_log2: int = 0
    hdr_base: int = 0
    hdr_stride: int = 240
    trace_len: int = 240
    trace_base: int = 0
    scratch_base: int = 0
    scratch_size: int = 0
    index_base: int = 0
    trace_out_base: int = 0
    fields: list = field(default_factory=lambda: [0] * 8)

    @property
    def gather(self):
        return bool(self.flags & 1)

    def used_fields(self):
        return [Field.decode(w) for w in self.fields[:max(0, min(self.field_count, 8))]]

    def pack(self):
        out = bytearray(128)

        def put(offset, width, value):
            out[offset:offset + width] = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "little")

        put(0x00, 4, self.tag)
        put(0x04, 4, self.flags)
        put(0x08, 4, self.count)
        put(0x0C, 1, self.field_count)
        put(0x0D, 1, self.run_log2)
        put(0x10, 8, self.hdr_base)
        put(0x18, 4, self.hdr_stride)
        put(0x1C, 4, self.trace_len)
        put(0x20, 8, self.trace_base)
        put(0x28, 8, self.scratch_base)
        put(0x30, 8, self.scratch_size)
        put(0x38, 8, self.index_base)
        put(0x40, 8, self.trace_out_base)
        for number, word in enumerate(self.fields[:8]):
            put(0x48 + 4 * number, 4, word)
        return bytes(out)

    @staticmethod
    def unpack(raw):
        def get(offset, width):
            return int.from_bytes(raw[offset:offset + width], "little")

        return Descriptor(tag=get(0x00, 4), flags=get(0x04, 4), count=get(0x08, 4),
                          field_count=get(0x0C, 1), run_log2=get(0x0D, 1),
                          hdr_base=get(0x10, 8), hdr_stride=get(0x18, 4),
                          trace_len=get(0x1C, 4), trace_base=get(0x20, 8),
                          scratch_base=get(0x28, 8), scratch_size=get(0x30, 8),
                          index_base=get(0x38, 8), trace_out_base=get(0x40, 8),
                          fields=[get(0x48 + 4 * n, 4) for n in range(8)])


def key_length(fields):
    return sum(f.size for f in fields)


def record_bytes(key_len):
    if key_len <= 8:
        return 16
    if key_len <= 24:
        return 32
    return 48


def record_key_pad(rec_bytes):
    return rec_bytes - 8


def record_cap_log2(rec_bytes):
    return {16: 12, 32: 11, 48: 10}[rec_bytes]


def index_hash(index):
    index &= 0xFFFFFFFF
    return (index ^ (index << 11)) & 0xFFFFFFFF


def index_checksum(indexes):
    values = np.asarray(indexes, dtype=np.uint64) & np.uint64(0xFFFFFFFF)
    hashed = (values ^ (values << np.uint64(11))) & np.uint64(0xFFFFFFFF)
    return int(hashed.sum(dtype=np.uint64) & np.uint64(0xFFFFFFFF))


def round_up(value, unit):
    return -(-value // unit) * unit


def round_down(value, unit):
    return value // unit * unit


# run and pass planning

@dataclass
class Plan:
    rec_bytes: int
    run_log2: int
    run_len: int
    runs: int
    passes: int
    region_bytes: int
    regions: int

    @property
    def scratch_need(self):
        return self.region_bytes * self.regions


def plan_job(desc, cfg, global_reg=1):
    fields = desc.used_fields()
    rec = record_bytes(key_length(fields))
    cap = record_cap_log2(rec)
    requested = desc.run_log2 if desc.run_log2 != 0 else cap
    exponent = min(requested, cap)
    global_cap = (global_reg >> 8) & 0x1F
    if global_cap != 0:
        exponent = min(exponent, max(global_cap, 4))
    run_len = 1 << exponent
    runs = -(-desc.count // run_len)
    passes = 0
    remaining = runs
    while True:
        remaining = -(-remaining // cfg.fan_in)
        passes += 1
        if remaining <= 1:
            break
    region = round_up(desc.count * rec, PAGE)
    regions = 1 if passes == 1 else 2
    return Plan(rec_bytes=rec, run_log2=exponent, run_len=run_len, runs=runs,
                passes=passes, region_bytes=region, regions=regions)


# rings

def ring_log2(size_reg):
    """Log2 of the entries of a ring whose SIZE register holds size_reg, all 32 bits."""
    return size_reg if 1 <= size_reg <= 16 else 1


# GLOBAL as each job takes it

GLOBAL_RESET = 0x1


class GlobalRegister:
    """GLOBAL values that each descriptor can take, following the host's steps in order.

    A job takes GLOBAL in the cycle its descriptor is accepted, when HEAD moves past it.
    Software sees only the write responses, the doorbells and the HEAD values it reads,
    so a descriptor rung but not yet seen passed by HEAD can take any value written meanwhile.
    """

    def __init__(self, value=GLOBAL_RESET):
        self.value = value
        self.placed = {}
        self.pending = {}
        self.choices = {}

    def place(self, ring, uid):
        self.placed.setdefault(ring, []).append(uid)

    def doorbell(self, ring):
        for uid in self.placed.pop(ring, []):
            self.choices.setdefault(uid, set()).add(self.value)
            self.pending.setdefault(ring, []).append(uid)

    def write(self, value):
        self.value = value
        for uids in self.pending.values():
            for uid in uids:
                self.choices[uid].add(value)

    def head_reached_tail(self, ring):
        self.pending.pop(ring, None)

    def reset(self):
        self.value = GLOBAL_RESET
        self.placed.clear()
        self.pending.clear()

    def taken(self, uid):
        return sorted(self.choices.get(uid, ()))


# windows

@dataclass
class Window:
    name: str
    lo: int
    hi: int
    read: bool
    write: bool

    def rounded(self, beat):
        return round_down(self.lo, beat), round_up(self.hi, beat)


def job_windows(desc, cfg):
    if desc.count == 0:
        return []
    fields = desc.used_fields()
    extent = max(f.offset + f.size for f in fields)
    count = desc.count
    hdr_base = desc.hdr_base & ADDR_MASK
    windows = [Window("header", hdr_base, hdr_base + (count - 1) * desc.hdr_stride + extent, True, False)]
    if desc.gather:
        base = desc.trace_base & ADDR_MASK
        windows.append(Window("trace", base, base + count * desc.trace_len, True, False))
    if desc.scratch_size & ADDR_MASK:
        base = desc.scratch_base & ADDR_MASK
        windows.append(Window("scratch", base, base + (desc.scratch_size & ADDR_MASK), True, True))
    base = desc.index_base & ADDR_MASK
    windows.append(Window("index", base, base + 4 * count, desc.gather, True))
    if desc.gather:
        base = desc.trace_out_base & ADDR_MASK
        windows.append(Window("trace_out", base, base + count * desc.trace_len, False, True))
    return windows


# validation in the order of the specification

def validate(desc, cfg, global_reg=1):
    if not 1 <= desc.field_count <= 8:
        return BAD_FIELD_COUNT
    fields = desc.used_fields()
    for f in fields:
        if f.ftype == 3 or (f.ftype == TYPE_FLOAT and f.size not in (4, 8)):
            return BAD_FIELD
    for f in fields:
        if f.offset + f.size > desc.hdr_stride or f.offset + f.size > 256:
            return FIELD_OUTSIDE
    if key_length(fields) > cfg.max_key:
        return KEY_TOO_LONG
    if not (1 <= desc.hdr_stride <= 65536 and 240 <= desc.trace_len <= 65536):
        return BAD_TRACE_LEN
    if not (desc.run_log2 == 0 or 4 <= desc.run_log2 <= 31):
        return BAD_RUN_LEN
    if (desc.scratch_base & ADDR_MASK) % PAGE or (desc.index_base & ADDR_MASK) % 4:
        return BAD_ALIGN
    plan = plan_job(desc, cfg, global_reg)
    if desc.count and (desc.scratch_size & ADDR_MASK) < plan.scratch_need:
        return SCRATCH_SMALL
    windows = job_windows(desc, cfg)
    if any(w.hi > ADDR_LIMIT for w in windows):
        return ADDRESS_WRAP
    for w in windows:
        if not w.write:
            continue
        wlo, whi = w.rounded(cfg.beat)
        for other in windows:
            if other is w:
                continue
            olo, ohi = other.rounded(cfg.beat)
            if wlo < ohi and olo < whi:
                return WINDOW_OVERLAP
    return OK


# key normalization

def normalize_field(headers, f):
    """Return the mapped big-endian bytes of one field for every header (count x size, uint8)."""
    raw = np.array(headers[:, f.offset:f.offset + f.size], dtype=np.uint8)
    if not f.big_endian:
        raw = raw[:, ::-1].copy()
    if f.ftype == TYPE_SIGNED:
        raw[:, 0] ^= 0x80
    elif f.ftype == TYPE_FLOAT:
        negative = (raw[:, 0] & 0x80) != 0
        raw[negative] ^= 0xFF
        raw[~negative, 0] ^= 0x80
    if f.descending:
        raw ^= 0xFF
    return raw


def build_keys(headers, fields):
    columns = [normalize_field(headers, f) for f in fields]
    if not columns:
        return np.zeros((headers.shape[0], 0), dtype=np.uint8)
    return np.concatenate(columns, axis=1)


def sort_order(keys):
    """Stable ascending order of byte-string keys."""
    count = keys.shape[0]
    if count == 0:
        return np.zeros(0, dtype=np.int64)
    width = keys.shape[1]
    packed = np.ascontiguousarray(keys).view(np.dtype((np.void, width))).ravel()
    as_bytes = [bytes(item) for item in packed]
    return np.array(sorted(range(count), key=as_bytes.__getitem__), dtype=np.int64)


def chunk_order(rank, chunk):
    positions = np.arange(rank.shape[0], dtype=np.int64)
    return np.lexsort((rank, positions // chunk))


def make_records(keys, order, rec_bytes):
    count = keys.shape[0]
    records = np.zeros((count, rec_bytes), dtype=np.uint8)
    pad = record_key_pad(rec_bytes)
    records[:, :keys.shape[1]] = keys[order]
    records[:, pad:pad + 4] = order.astype("<u4").view(np.uint8).reshape(count, 4)
    return records


@dataclass
class JobResult:
    status: int
    detail: int = 0
    count: int = 0
    checksum: int = 0
    plan: Plan = None
    keys: np.ndarray = None
    index: np.ndarray = None
    scratch: dict = None
    trace_out: np.ndarray = None

    def completion(self, tag):
        entry = bytearray(32)
        entry[0:4] = (tag & 0xFFFFFFFF).to_bytes(4, "little")
        entry[4] = self.status
        entry[5:8] = (self.detail & 0xFFFFFF).to_bytes(3, "little")
        entry[8:12] = (self.count & 0xFFFFFFFF).to_bytes(4, "little")
        entry[12:16] = (self.checksum & 0xFFFFFFFF).to_bytes(4, "little")
        return bytes(entry)


def run_job(desc, headers, cfg, global_reg=1, traces=None):
    """Predict the outcome of a job that meets no bus error and no abort.

    headers holds count rows of hdr_stride bytes, traces count rows of trace_len bytes.
    """
    status = validate(desc, cfg, global_reg)
    if status != OK:
        return JobResult(status=status)
    plan = plan_job(desc, cfg, global_reg)
    if desc.count == 0:
        return JobResult(status=OK, plan=plan, index=np.zeros(0, dtype=np.int64), scratch={})

    fields = desc.used_fields()
    keys = build_keys(headers, fields)
    order = sort_order(keys)
    rank = np.empty(desc.count, dtype=np.int64)
    rank[order] = np.arange(desc.count)

    # scratch contents left by the last pass that wrote each region
    scratch = {}
    for step in range(plan.passes):
        region = step % 2
        chunk = plan.run_len * cfg.fan_in ** step
        scratch[region] = make_records(keys, chunk_order(rank, chunk), plan.rec_bytes)

    trace_out = None
    if desc.gather and traces is not None:
        trace_out = traces[order]

    return JobResult(status=OK, count=desc.count, checksum=index_checksum(order), plan=plan,
                     keys=keys, index=order, scratch=scratch, trace_out=trace_out)


def window_fault(unit):
    """Completion of a job that issued a request outside its windows. The output written before
    the refused request stays in memory, and count and checksum are 0."""
    return JobResult(status=WINDOW_FAULT, detail=unit << 2)


def index_patch(index, changes):
    """The index list with the words at the given positions replaced, as the memory returns them."""
    out = np.array(index, dtype=np.int64)
    for position, value in changes:
        out[position] = value
    return out


# outcome when scratch region 0 is altered between run generation and the first merge pass

def apply_corruption(records, change, rec_bytes):
    """Return a copy of region-0 records with one change applied.

    change is ("swap", p, q) to exchange two records, or ("duplicate", p, q) to give
    record p the trace index of record q.
    """
    out = records.copy()
    kind, first, second = change
    pad = record_key_pad(rec_bytes)
    if kind == "swap":
        out[[first, second]] = out[[second, first]]
    elif kind == "duplicate":
        out[first, pad:pad + 4] = out[second, pad:pad + 4]
    else:
        raise ValueError(f"unknown scratch change {kind}")
    return out


def merge_pass(records, run_len, fan_in, rec_bytes):
    """One merge pass over runs of run_len records, as an order-keeping merge of each group."""
    pad = record_key_pad(rec_bytes)
    count = records.shape[0]
    group_len = run_len * fan_in
    out = []
    for start in range(0, count, group_len):
        runs = [[bytes(records[i]) for i in range(lo, min(lo + run_len, count))]
                for lo in range(start, min(start + group_len, count), run_len)]
        # heapq.merge takes the earlier run on equal keys, as the tree does by run id
        out.extend(heapq.merge(*runs, key=lambda record: record[:pad]))
    return np.frombuffer(b"".join(out), dtype=np.uint8).reshape(count, rec_bytes)


def run_corrupted_job(desc, headers, cfg, global_reg, changes):
    """Predict a job whose region 0 was altered after run generation.

    Returns the normal result with the completion, index list and region 0 replaced by
    what the output check sees. The check compares keys of consecutive outputs, the
    number of indexes written and the index checksum against that of 0 to count - 1.
    """
    result = run_job(desc, headers, cfg, global_reg)
    plan = result.plan
    pad = record_key_pad(plan.rec_bytes)
    records = make_records(result.keys, chunk_order(np.argsort(result.index, kind="stable"),
                                                    plan.run_len), plan.rec_bytes)
    for change in changes:
        records = apply_corruption(records, change, plan.rec_bytes)
    region0 = records.copy()
    run_len = plan.run_len
    for _ in range(plan.passes):
        records = merge_pass(records, run_len, cfg.fan_in, plan.rec_bytes)
        run_len *= cfg.fan_in
    index = records[:, pad:pad + 4].copy().view("<u4").ravel().astype(np.int64)
    keys = [bytes(row[:pad]) for row in records]
    detail = 0
    if any(keys[i] < keys[i - 1] for i in range(1, len(keys))):
        detail |= 1
    if len(index) != desc.count:
        detail |= 2
    if index_checksum(index) != index_checksum(np.arange(desc.count)):
        detail |= 4
    status = CHECK_ERROR if detail else OK
    return JobResult(status=status, detail=detail, count=0 if detail else desc.count,
                     checksum=0 if detail else index_checksum(index), plan=plan,
                     keys=result.keys, index=index, scratch={0: region0})
