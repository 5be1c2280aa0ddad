#!/usr/bin/env python3
"""Turn a named case definition into a testbench script and the data the checker needs."""

import argparse
import hashlib
import json
import pathlib
import struct
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))

import rh_model as model  # noqa: E402

CONFIGS = {
    "default": model.Cfg(32, 4, 40),
    "small": model.Cfg(8, 2, 24),
    "wide": model.Cfg(64, 8, 40),
    "shortkey": model.Cfg(16, 8, 8),
    "narrow": model.Cfg(64, 2, 16),
}

REGISTERS = {
    "ID": 0x000, "VERSION": 0x004, "CONFIG": 0x008, "CTRL": 0x010, "STATUS": 0x014,
    "IRQ_STATUS": 0x018, "IRQ_ENABLE": 0x01C, "ABORT": 0x020, "GLOBAL": 0x024,
    "HRING_BASE_LO": 0x040, "HRING_BASE_HI": 0x044, "HRING_SIZE": 0x048,
    "HRING_HEAD": 0x04C, "HRING_TAIL": 0x050,
    "NRING_BASE_LO": 0x060, "NRING_BASE_HI": 0x064, "NRING_SIZE": 0x068,
    "NRING_HEAD": 0x06C, "NRING_TAIL": 0x070,
    "CRING_BASE_LO": 0x080, "CRING_BASE_HI": 0x084, "CRING_SIZE": 0x088,
    "CRING_HEAD": 0x08C, "CRING_TAIL": 0x090,
    "PERF_CYCLES": 0x0C0, "PERF_JOBS": 0x0C4, "PERF_RECORDS": 0x0C8, "PERF_WR_IDLE": 0x0CC,
}

TYPES = {"u": model.TYPE_UNSIGNED, "s": model.TYPE_SIGNED, "f": model.TYPE_FLOAT, "r": 3}
RINGS = {"high": 0, "normal": 1}
SIZE_RINGS = {"high": 0, "normal": 1, "completion": 2}
UNITS = {"host": 0, "extract": 1, "rungen": 2, "fetch": 3, "writer": 4, "gather": 5}
READ_CLIENTS = {"host": 0, "extract": 1, "fetch": 2, "gather": 3, "any": 4}
WRITE_CLIENTS = {"host": 0, "rungen": 1, "writer": 2, "gather": 3}

FLOAT32_SPECIAL = [0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FBFFFFF, 0xFFFFFFFF,
                   0x7F800000, 0xFF800000, 0x80000000, 0x00000000, 0x00000001, 0x80000001,
                   0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF]
FLOAT64_SPECIAL = [0x7FF8000000000000, 0xFFF8000000000000, 0x7FF0000000000001,
                   0xFFF0000000000001, 0x7FF0000000000000, 0xFFF0000000000000,
                   0x8000000000000000, 0x0000000000000000, 0x0000000000000001,
                   0x8000000000000001, 0x3FF0000000000000, 0xBFF0000000000000,
                   0x7FEFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF]

RING_BASE = 0x0000_0001_0000_0000
CPL_BASE = 0x0000_0001_0008_0000
JOB_BASE = 0x0000_0002_0000_0000


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def per_cfg(value, cfg_name):
    """A value given per build, with the default build's value for builds the case does not name."""
    if isinstance(value, dict):
        return value.get(cfg_name, value.get("any", value.get("default")))
    return value


class Allocator:
    def __init__(self, base, rng):
        self.next = base
        self.rng = rng

    def take(self, size, align=1, skew=True):
        """Place size bytes after a guard gap, misaligned within align when asked."""
        start = model.round_up(self.next + 4096, 4096)
        if skew and align < 64:
            start += int(self.rng.integers(0, 64 // align)) * align
        self.next = start + max(size, 1)
        return start


def mixed(value, salt, bits):
    digest = hashlib.blake2b(f"{value}/{salt}".encode(), digest_size=8).digest()
    return int.from_bytes(digest, "little") & ((1 << bits) - 1)


def field_values(rng, spec, count, size, run_len, earlier=()):
    """Raw integer values of one field, as stored before byte ordering."""
    kind = spec.get("values", "random")
    bits = 8 * size
    top = 1 << bits
    if kind.startswith("mix:") or kind.startswith("mix_low:"):
        # a function of an earlier field, so records that tie in that field tie here too and
        # records that differ there differ here, and a word of another record shows
        source = earlier[int(kind.split(":")[1])]
        salt = len(earlier)
        values = [mixed(value, salt, bits) for value in source]
        if kind.startswith("mix_low:"):
            values = [(value & ~0xFF) | int(low) for value, low in
                      zip(values, rng.integers(0, 256, count))]
        return values
    if kind == "random":
        raw = rng.integers(0, 256, (count, size))
        return [int.from_bytes(bytes(row.astype(np.uint8)), "little") for row in raw]
    if kind.startswith("small:"):
        return [int(v) for v in rng.integers(0, int(kind[6:]), count)]
    if kind.startswith("const:"):
        return [int(kind[6:], 0) % top] * count
    if kind == "const":
        return [int(rng.integers(0, min(top, 1 << 62)))] * count
    if kind == "lowbyte":
        base = int(rng.integers(0, min(top, 1 << 62))) & ~0xFF
        return [base | int(v) for v in rng.integers(0, 256, count)]
    if kind == "sequence":
        return [i % top for i in range(count)]
    if kind == "reverse":
        return [(count - i) % top for i in range(count)]
    if kind.startswith("smallest_run:"):
        chosen = int(kind.split(":")[1])
        runs = max(1, -(-count // run_len))
        chosen = chosen if chosen >= 0 else runs + chosen
        low = rng.integers(0, 1 << (bits - 2), count)
        high = rng.integers(1 << (bits - 2), 1 << (bits - 1), count) if bits > 2 else low
        return [int(low[i]) if i // run_len == chosen else int(high[i]) for i in range(count)]
    if kind == "signed_special":
        half = top >> 1
        specials = [half, half - 1, 0, top - 1, 1, half + 1, half - 2, top - 2]
        out = []
        for _ in range(count):
            pick = rng.random()
            if pick < 0.4:
                out.append(specials[int(rng.integers(0, len(specials)))])
            elif pick < 0.7:
                out.append(int(rng.integers(-8, 8)) % top)
            else:
                out.append(int(rng.integers(0, top, dtype=np.uint64)) if bits < 64
                           else int.from_bytes(rng.bytes(8), "little"))
        return out
    if kind.startswith("by_run:"):
        # each run covers its own slice of the range, overlapping the next by a percentage
        overlap = float(kind.split(":")[1]) / 100
        runs = max(1, -(-count // run_len))
        span = top // (runs + 1)
        reach = int(span * (1 + overlap))
        return [(i // run_len) * span + int(rng.integers(0, reach)) for i in range(count)]
    if kind.startswith("run_groups:"):
        # every run holds the same number of records of each group, so after run generation
        # group j fills the same positions of every run
        group = int(kind.split(":")[1])
        out = []
        for start in range(0, count, run_len):
            members = np.arange(min(run_len, count - start)) // group
            out.extend(int(value) for value in rng.permutation(members))
        return [value % top for value in out]
    if kind.startswith("smallest_first:"):
        # the first traces hold the smallest values of the job, in order
        first = int(kind.split(":")[1])
        rest = rng.integers(first, min(top, 1 << 62), count)
        return [i if i < first else int(rest[i]) for i in range(count)]
    if kind == "float_special":
        specials = FLOAT32_SPECIAL if size == 4 else FLOAT64_SPECIAL
        fmt = "<f" if size == 4 else "<d"
        out = []
        for _ in range(count):
            pick = rng.random()
            if pick < 0.35:
                out.append(specials[int(rng.integers(0, len(specials)))])
            elif pick < 0.5:
                out.append(int.from_bytes(struct.pack(fmt, float(rng.integers(-4, 4))), "little"))
            else:
                out.append(int.from_bytes(struct.pack(fmt, float(rng.normal(0, 1e3))), "little"))
        return out
    raise ValueError(f"unknown value kind {kind}")


# random multi-job cases

SIZES = (1, 2, 4, 8)


def random_sizes(rng, key_len):
    """Field sizes that add up to key_len, in one to eight fields."""
    low = -(-key_len // 8)
    high = min(8, key_len)
    for _ in range(200):
        fields = int(rng.integers(low, high + 1))
        sizes = []
        left = key_len
        for slot in range(fields, 0, -1):
            fits = [s for s in SIZES if s <= left - (slot - 1) and left - s <= 8 * (slot - 1)]
            if not fits:
                break
            size = int(rng.choice(fits))
            sizes.append(size)
            left -= size
        if left == 0 and len(sizes) == fields:
            return sizes
    raise ValueError(f"no field sizes for a {key_len}-byte key")


def random_field(rng, size, limit):
    ftype = "u"
    if rng.random() < 0.35:
        ftype = "s"
    if size in (4, 8) and rng.random() < 0.3:
        ftype = "f"
    spec = {"offset": int(rng.integers(0, limit - size + 1)), "size": size, "type": ftype,
            "endian": "big" if rng.random() < 0.5 else "little",
            "desc": bool(rng.random() < 0.3)}
    pick = rng.random()
    if ftype == "f" and pick < 0.5:
        spec["values"] = "float_special"
    elif ftype == "s" and pick < 0.4:
        spec["values"] = "signed_special"
    elif pick < 0.6:
        spec["values"] = "random"
    elif pick < 0.75:
        spec["values"] = f"small:{int(rng.integers(2, 24))}"
    elif pick < 0.82:
        spec["values"] = "const"
    elif pick < 0.9:
        spec["values"] = "lowbyte"
    else:
        spec["values"] = "sequence" if rng.random() < 0.5 else "reverse"
    return spec


def random_count(rng, cfg, budget):
    pick = rng.random()
    if pick < 0.06:
        return 0
    if pick < 0.25:
        return int(rng.integers(1, 3 * cfg.lanes + 1))
    if pick < 0.6:
        return int(rng.integers(16, 700))
    return int(rng.integers(700, max(701, budget)))


def tie_prefix(rng, fields, count, stride, groups):
    """Place the fields back to back and tie the first 8 key bytes in groups of records."""
    key_len = sum(spec["size"] for spec in fields)
    offset = int(rng.integers(0, min(stride, 256) - key_len + 1))
    group = int(rng.choice(groups))
    start = 0
    for spec in fields:
        spec["offset"] = offset
        if start == 0:
            prefixes = max(1, min(count // group, 1 << (8 * spec["size"])))
            spec["values"] = f"small:{prefixes}"
        elif start < 8:
            spec["values"] = "const"
        offset += spec["size"]
        start += spec["size"]


def random_job(rng, cfg, uid, settings):
    shortest, longest = settings.get("key_len", (1, cfg.max_key))
    key_len = int(rng.integers(min(shortest, cfg.max_key), min(longest, cfg.max_key) + 1))
    sizes = random_sizes(rng, key_len)
    stride = int(rng.integers(max(sizes), 300)) if rng.random() < 0.85 else int(rng.integers(300, 4000))
    limit = min(stride, 256)
    fields = [random_field(rng, size, limit) for size in sizes]
    count = random_count(rng, cfg, settings.get("max_count", 3000))
    if stride > 1000:
        count = min(count, 300)
    if "prefix_groups" in settings:
        stride = max(stride, key_len)
        tie_prefix(rng, fields, count, stride, settings["prefix_groups"])
    # the trace length only matters to validation unless gather is on
    trace_len = int(rng.choice([240, 241, 243, 255, 256, 1000, 1021, 4096, 4097, 65535, 65536,
                                int(rng.integers(240, 65537))]))
    gather = (bool(rng.random() < settings.get("gather", 0.3))
              and count * trace_len <= settings.get("gather_bytes", 300_000))
    run_log2 = 0 if rng.random() < 0.4 else int(rng.integers(4, 13))
    spec = {"count": count, "stride": stride, "trace_len": trace_len, "gather": gather,
            "run_log2": run_log2, "ring": "high" if rng.random() < 0.4 else "normal",
            "fields": fields}
    if count and rng.random() < 0.35:
        spec["scratch"] = "spare:" + str(int(rng.integers(1, 4)))
    return spec


def random_error(rng, spec, uid, cfg):
    """One bus error on a beat that the job must access, and the completion it gives."""
    places = [("header", "read", "extract"), ("index", "write", "writer"),
              ("scratch", "read", "fetch"), ("scratch", "write", "rungen")]
    if spec["gather"]:
        places += [("trace", "read", "gather"), ("trace_out", "write", "gather")]
    window, access, unit = places[int(rng.integers(0, len(places)))]
    resp = int(rng.choice([2, 3]))
    at = round(float(rng.uniform(0.0, 0.999)), 3)
    step = {"do": "error", "job": uid, "window": window, "access": access, "at": at,
            "resp": resp}
    return step, f"bus_error:{unit}:{resp}"


def expand_random(case, cfg_name):
    """A multi-job case drawn from the case name: jobs, memory, errors, aborts and GLOBAL."""
    cfg = CONFIGS[cfg_name]
    settings = case["random"]
    rng = np.random.default_rng(seed_of("random/" + case.get("seed", case["name"]) + "/" + cfg_name))
    read_low = int(rng.integers(1, 30))
    write_low = int(rng.integers(1, 15))
    memory = {
        "latency": [read_low, read_low + int(rng.integers(0, 200)),
                    write_low, write_low + int(rng.integers(0, 60))],
        "stall": [int(rng.integers(0, 35)) for _ in range(5)],
        "reorder": bool(rng.random() < 0.8),
        "interleave": bool(settings.get("interleave", True)),
    }
    jobs = []
    script = [{"do": "setup"}]
    global_reg = 1
    batches = int(rng.integers(2, 4))
    for batch in range(batches):
        if batch:
            if rng.random() < 0.7:
                cap = int(rng.choice([0, 0, 1, 4, 5, 6, 7, 9, 12]))
                check = 0 if rng.random() < 0.15 else 1
                new_global = (cap << 8) | check
                if new_global != global_reg:
                    script += [{"do": "wait_head", "ring": "high"},
                               {"do": "wait_head", "ring": "normal"},
                               {"do": "write", "reg": "GLOBAL", "value": new_global}]
                    global_reg = new_global
        first = len(jobs)
        for _ in range(int(rng.integers(2, settings.get("batch", 4) + 1))):
            spec = random_job(rng, cfg, len(jobs), settings)
            spec["global"] = global_reg
            jobs.append(spec)
        uids = list(range(first, len(jobs)))
        events = []
        for uid in uids:
            spec = jobs[uid]
            if not spec["count"]:
                continue
            pick = rng.random()
            if pick < settings.get("errors", 0.2):
                step, expect = random_error(rng, spec, uid, cfg)
                spec["expect"] = expect
                events.append(("error", step))
            elif pick < settings.get("errors", 0.2) + settings.get("aborts", 0.25):
                spec["expect"] = "abort_any"
                window = "scratch" if rng.random() < 0.7 else "header"
                if spec["gather"] and rng.random() < 0.5:
                    window = "trace_out"
                access = {"scratch": "any", "header": "r", "trace_out": "w"}[window]
                wait = int(rng.integers(1, 40))
                if "final_pass_aborts" in settings and rng.random() < settings["final_pass_aborts"]:
                    # index writes come from the final pass only, so this lands inside it
                    window, access = "index", "w"
                    bursts = -(-4 * spec["count"] // 1024)
                    wait = max(1, round(bursts * float(rng.uniform(0.25, 0.75))))
                events.append(("abort", [
                    {"do": "await", "job": uid, "window": window, "access": access,
                     "events": wait, "limit": 3_000_000},
                    {"do": "abort", "job": uid}]))
        script += [step for kind, step in events if kind == "error"]
        script.append({"do": "submit", "jobs": uids})
        for kind, steps in events:
            if kind == "abort":
                script += steps
    script.append({"do": "wait", "limit": 3_000_000})
    script.append({"do": "read", "reg": "STATUS", "expect": "0x1", "mask": "0xFF"})
    expanded = dict(case)
    expanded.update({"jobs": jobs, "script": script, "memory": memory,
                     "watchdog": settings.get("watchdog", 4_000_000)})
    return expanded


def expand_race(case):
    """One small job per point of a sweep of the doorbell against a CTRL write that disables
    the rings. The ring is enabled again after each point, so every job completes."""
    sweep = case["race_sweep"]
    jobs = []
    script = [{"do": "setup"}]
    counts = sweep.get("counts", [37])
    for number, (ctrl_first, delay) in enumerate(sweep["points"]):
        spec = json.loads(json.dumps(sweep["job"]))
        spec["count"] = counts[number % len(counts)]
        spec["ring"] = "high" if number % 2 == 0 else "normal"
        spec["tag"] = sweep.get("tag_base", 0x800) + number
        jobs.append(spec)
        script += [{"do": "race", "job": number, "delay": delay, "ctrl_first": bool(ctrl_first),
                    "ctrl": sweep.get("ctrl", 4)},
                   {"do": "write", "reg": "CTRL", "value": 7},
                   {"do": "wait", "completions": number + 1}]
    script.append({"do": "poll", "reg": "STATUS", "mask": "0x1", "expect": 1})
    script.append({"do": "read", "reg": "STATUS", "expect": "0x1", "mask": "0xFFF"})
    expanded = dict(case)
    expanded.update({"jobs": jobs, "script": script})
    return expanded


class CaseBuilder:
    def __init__(self, case, cfg_name, out_dir):
        self.case = case
        self.cfg_name = cfg_name
        self.cfg = CONFIGS[cfg_name]
        self.out = pathlib.Path(out_dir)
        self.rng = np.random.default_rng(seed_of(case.get("seed", case["name"]) + "/" + cfg_name))
        self.alloc = Allocator(JOB_BASE, self.rng)
        self.lines = []
        self.jobs = {}
        self.arrays = {}
        self.reads = []
        self.measures = []
        self.tries = []
        self.races = []
        self.midouts = []
        self.handovers = []
        self.records = []
        # gated errors by label, aborts placed at them, error pairs and errors during run generation
        self.gates = {}
        self.errors_armed = 0
        self.error_aborts = []
        self.pairs = []
        self.rungen_errors = []
        self.drained = 0
        # ring addresses expected at the port once ring logging is on
        self.ring_log = False
        self.ring_tail = {0: 0, 1: 0}
        self.ring_reads = {0: [], 1: []}
        self.cpl_next = 0
        self.cpl_addrs = []
        self.global_reg = model.GLOBAL_RESET
        self.ring_log2 = case.get("ring_log2", {"high": 4, "normal": 4})
        self.cpl_log2 = case.get("cpl_log2", 5)
        self.cpl_base = CPL_BASE

    def emit(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def mem(self, addr, data):
        data = bytes(data)
        for offset in range(0, len(data), 64):
            chunk = data[offset:offset + 64]
            value = int.from_bytes(chunk, "little")
            self.emit("MEM", f"{addr + offset:x}", len(chunk), f"{value:x}")

    # jobs

    def build_job(self, uid, spec):
        cfg = self.cfg
        count = int(per_cfg(spec.get("count", 100), self.cfg_name))
        stride = int(spec.get("stride", 240))
        trace_len = int(spec.get("trace_len", 240))
        gather = bool(spec.get("gather", False))
        fields = []
        for fspec in per_cfg(spec["fields"], self.cfg_name):
            size = int(fspec["size"])
            field = model.Field(offset=int(fspec["offset"]), size=size,
                                big_endian=fspec.get("endian", "big") == "big",
                                ftype=TYPES[fspec.get("type", "u")],
                                descending=bool(fspec.get("desc", False)))
            fields.append((field, fspec))
        words = [f.encode() for f, _ in fields] + [0] * (8 - len(fields))
        desc = model.Descriptor(tag=int(spec.get("tag", 0x100 + uid)), flags=int(gather),
                                count=count, field_count=len(fields),
                                run_log2=int(per_cfg(spec.get("run_log2", 0), self.cfg_name)),
                                hdr_stride=stride, trace_len=trace_len, fields=words[:8])

        # headers
        global_reg = self.job_globals[uid]
        if "global" in spec and int(spec["global"]) != global_reg:
            raise ValueError(f"job {uid} is drawn for GLOBAL {int(spec['global']):#x}, "
                             f"the script gives it {global_reg:#x}")
        headers = self.rng.integers(0, 256, (count, max(stride, 1)), dtype=np.uint8)
        probe = model.Descriptor(**{**desc.__dict__})
        plan = model.plan_job(probe, cfg, global_reg)
        earlier = []
        for field, fspec in fields:
            if field.offset + field.size > headers.shape[1]:
                earlier.append([0] * count)
                continue
            values = field_values(self.rng, fspec, count, field.size, plan.run_len, earlier)
            earlier.append(values)
            order = "big" if field.big_endian else "little"
            for i, value in enumerate(values):
                headers[i, field.offset:field.offset + field.size] = list(
                    int(value).to_bytes(field.size, order))

        # placement
        extent = max((f.offset + f.size for f, _ in fields), default=1)
        hdr_span = (count - 1) * stride + extent if count else 64
        desc.hdr_base = self.alloc.take(max(count * stride, hdr_span))
        if gather:
            desc.trace_base = self.alloc.take(count * trace_len)
        scratch_mode = spec.get("scratch", "exact")
        need = plan.scratch_need
        if scratch_mode == "exact":
            desc.scratch_size = need
        elif scratch_mode == "short":
            desc.scratch_size = max(0, need - 4096)
        elif scratch_mode.startswith("spare:"):
            desc.scratch_size = need + 4096 * int(scratch_mode[6:])
        else:
            desc.scratch_size = int(scratch_mode)
        desc.scratch_base = self.alloc.take(max(desc.scratch_size, 4096), align=4096, skew=False)
        desc.index_base = self.alloc.take(4 * count, align=4)
        if gather:
            desc.trace_out_base = self.alloc.take(count * trace_len)

        # descriptor overrides for illegal cases
        for key, value in spec.get("override", {}).items():
            if key == "fields":
                for number, word in value.items():
                    desc.fields[int(number)] = int(word, 0) if isinstance(word, str) else int(word)
            elif isinstance(value, str) and value.startswith("="):
                setattr(desc, key, getattr(desc, value[1:]))
            elif isinstance(value, str) and value.startswith("+"):
                setattr(desc, key, getattr(desc, key) + int(value[1:], 0))
            else:
                setattr(desc, key, int(value, 0) if isinstance(value, str) else int(value))

        if count:
            self.mem(desc.hdr_base, headers.tobytes()[:hdr_span])
        traces = None
        if gather and count:
            traces = self.rng.integers(0, 256, (count, trace_len), dtype=np.uint8)
            self.mem(desc.trace_base, traces.tobytes())

        status = model.validate(desc, cfg, global_reg)
        intent = per_cfg(spec.get("intent"), self.cfg_name)
        if intent is not None and status != int(intent):
            raise ValueError(f"job {uid} validates to {status:#x}, the case means {int(intent):#x}")
        if "run_groups" in spec and status == model.OK:
            self.check_run_groups(uid, desc, headers, global_reg, int(spec["run_groups"]))
        windows = model.job_windows(desc, cfg) if status == model.OK else []
        self.jobs[uid] = {
            "uid": uid, "tag": desc.tag, "ring": RINGS[spec.get("ring", "normal")],
            "desc": desc.pack().hex(), "global": global_reg,
            "expect": per_cfg(spec.get("expect", "model"), self.cfg_name),
            "windows": [[w.name, w.lo, w.hi, int(w.read), int(w.write)] for w in windows],
            "dump_scratch": bool(spec.get("dump_scratch", True)),
            "submitted": False,
            "changes": [],
        }
        self.arrays[f"headers_{uid}"] = headers
        if traces is not None:
            self.arrays[f"traces_{uid}"] = traces

    def check_run_groups(self, uid, desc, headers, global_reg, group):
        """Runs that start on stream-buffer boundaries and hold group j at positions
        group x j to group x j + group - 1, tied in every key word but the last."""
        result = model.run_job(desc, headers, self.cfg, global_reg)
        plan = result.plan
        if plan.passes != 1 or plan.run_len * plan.rec_bytes % 4096:
            raise ValueError(f"job {uid} needs one pass over runs of whole 4 KiB buffers")
        records = result.scratch[0]
        position = np.arange(desc.count) % plan.run_len
        prefix = records[:, :8].astype(np.uint64) @ (np.uint64(1) << np.arange(56, -8, -8, dtype=np.uint64))
        if not np.array_equal(prefix, (position // group).astype(np.uint64)):
            raise ValueError(f"job {uid} runs do not hold group j at the same positions")
        tied = 8 * ((result.keys.shape[1] - 1) // 8)
        for start in range(0, desc.count, group):
            block = records[start:start + group, :tied]
            if (block != block[0]).any():
                raise ValueError(f"job {uid} group at record {start} differs before its last word")

    # script steps

    def setup(self, step):
        for name, ring in RINGS.items():
            self.emit("RING", ring, f"{RING_BASE + ring * 0x10000:x}", self.ring_log2.get(name, 4))
            self.ring_tail[ring] = 0
        self.cpl_base = int(str(step.get("cpl_base", CPL_BASE)), 0)
        self.emit("CRING", f"{self.cpl_base:x}", self.cpl_log2)
        self.cpl_next = 0
        self.emit("W", "10", f"{step.get('ctrl', 7):x}")

    def post(self, uid):
        job = self.jobs[uid]
        ring = job["ring"]
        name = next(key for key, value in RINGS.items() if value == ring)
        if self.ring_log:
            self.ring_reads[ring].append(RING_BASE + ring * 0x10000 + 128 * self.ring_tail[ring])
            if job["expect"] != "none":
                self.cpl_addrs.append(self.cpl_base + 32 * self.cpl_next)
                self.cpl_next = (self.cpl_next + 1) % (1 << self.cpl_log2)
        self.ring_tail[ring] = (self.ring_tail[ring] + 1) % (1 << self.ring_log2.get(name, 4))
        self.emit("JOB", uid, f"{job['tag']:x}", len(job["windows"]))
        for name, lo, hi, read, write in job["windows"]:
            self.emit("WIN", name, f"{lo:x}", f"{hi:x}", read, write)
        value = int.from_bytes(bytes.fromhex(job["desc"]), "little")
        self.emit("DESC", job["ring"], uid, f"{value:x}")
        job["submitted"] = True

    def race(self, step):
        uid = step["job"]
        self.post(uid)
        ring = self.jobs[uid]["ring"]
        name = next(key for key, value in RINGS.items() if value == ring)
        self.emit("RACE", ring, int(step["delay"]), f"{int(step.get('ctrl', 4)):x}",
                  int(step.get("ctrl_first", False)), int(step.get("limit", 100_000)))
        self.races.append({"job": uid, "ring": ring, "delay": int(step["delay"]),
                           "ctrl_first": bool(step.get("ctrl_first", False)),
                           "log2": int(self.ring_log2.get(name, 4))})

    def submit(self, step):
        uids = step.get("jobs", list(self.jobs))
        rings = []
        for uid in uids:
            job = self.jobs[uid]
            self.post(uid)
            if job["ring"] not in rings:
                rings.append(job["ring"])
            if step.get("doorbell_each", False):
                self.emit("DOORBELL", job["ring"])
        if not step.get("doorbell_each", False):
            for ring in rings:
                self.emit("DOORBELL", ring)

    def run(self):
        case = self.case
        memory = case.get("memory", {})
        self.emit("WATCHDOG", int(case.get("watchdog", 2_000_000)))
        latency = memory.get("latency", [1, 40, 1, 20])
        self.emit("LAT", *latency)
        self.emit("STALL", *memory.get("stall", [15, 15, 15, 15, 15]))
        self.emit("REORDER", int(memory.get("reorder", True)))
        self.emit("INTERLEAVE", int(memory.get("interleave", False)))
        if "global" in case:
            value = per_cfg(case["global"], self.cfg_name)
            self.global_reg = int(value, 0) if isinstance(value, str) else value
            self.emit("W", "24", f"{self.global_reg:x}")

        script = case.get("script")
        if script is None:
            script = [{"do": "setup"}, {"do": "submit"}, {"do": "wait"}]
        specs = case.get("jobs", [])
        self.job_globals = self.global_values(specs, script)
        for uid, spec in enumerate(specs):
            self.build_job(uid, spec)

        completions = 0
        for step in script:
            action = step["do"]
            if action == "setup":
                self.setup(step)
            elif action == "submit":
                self.submit(step)
            elif action == "wait":
                target = step.get("completions")
                if target is None:
                    target = sum(1 for j in self.jobs.values()
                                 if j["submitted"] and j["expect"] != "none")
                completions = max(completions, target)
                self.emit("WAITCPL", completions, int(step.get("limit", 1_500_000)))
            elif action == "wait_head":
                self.emit("WAITHEAD", RINGS[step["ring"]], int(step.get("limit", 3_000_000)))
            elif action == "poll":
                mask = step.get("mask", "0xFFFFFFFF")
                self.emit("POLL", f"{self.reg_addr(step['reg']):x}", f"{int(mask, 0):x}",
                          f"{int(str(step['expect']), 0):x}", int(step.get("limit", 100_000)))
            elif action == "reset_block":
                self.emit("RESETBLOCK", int(step.get("low", 4)))
                completions = 0
            elif action == "cycles":
                self.emit("WAITCYC", int(step["n"]))
            elif action == "write":
                value = step["value"]
                value = int(value, 0) if isinstance(value, str) else value
                self.emit("W", f"{self.reg_addr(step['reg']):x}", f"{value & 0xFFFFFFFF:x}")
            elif action == "read":
                self.emit("R", f"{self.reg_addr(step['reg']):x}")
                self.reads.append(self.expected_read(step))
            elif action == "irq":
                self.emit("IRQ")
                self.reads.append({"reg": "irq", "expect": int(step["expect"]), "mask": 1})
            elif action == "reset_read":
                self.emit("RESETREAD", int(step.get("low", 4)), int(step.get("delay", 2)),
                          f"{self.reg_addr(step['reg']):x}")
                self.reads.append(self.expected_read(step))
                completions = 0
            elif action == "reset":
                self.emit("RESET", int(step.get("low", 4)))
                completions = 0
            elif action == "await":
                self.emit("WAITWINOR" if step.get("or_limit", False) else "WAITWIN",
                          step["job"], step["window"], step.get("access", "any"),
                          int(per_cfg(step["events"], self.cfg_name)),
                          int(step.get("limit", 500_000)))
            elif action == "events":
                self.emit("EVENTS", step["job"], step["window"], step.get("access", "any"),
                          int(per_cfg(step.get("at_most", 0), self.cfg_name)), int("at_most" in step))
            elif action == "abort":
                tag = step.get("tag")
                if tag is None:
                    tag = self.jobs[step["job"]]["tag"]
                tag = int(tag, 0) if isinstance(tag, str) else int(tag)
                self.emit("ABORT", f"{tag:x}")
            elif action == "error":
                self.error_range(step)
            elif action == "error_burst":
                self.error_burst(step)
            elif action == "corrupt":
                self.corrupt_scratch(step)
            elif action == "active":
                self.emit("ACTIVE", step["job"], int(step.get("expect", True)))
            elif action == "race":
                self.race(step)
            elif action == "tries":
                self.emit("TRIES", f"{self.jobs[step['job']]['tag']:x}")
                self.tries.append({"job": step["job"], "tag": self.jobs[step["job"]]["tag"],
                                   "expect": int(step["expect"])})
            elif action == "error_cring":
                # every completion write to the ring as it stands fails
                resp = int(per_cfg(step.get("resp", 2), self.cfg_name))
                self.emit("ERR", f"{self.cpl_base:x}",
                          f"{self.cpl_base + (32 << self.cpl_log2):x}", resp, 2)
            elif action == "move_cring":
                base = int(str(step["base"]), 0)
                self.emit("CMOVE", f"{base:x}", int(step["log2"]), int(step["index"]))
                self.cpl_base = base
                self.cpl_log2 = int(step["log2"])
            elif action == "hold_reads":
                # read bursts of a slot requested from here on wait for the cycles or a release
                self.emit("HOLD", int(step["slot"]), READ_CLIENTS[step.get("client", "any")],
                          int(per_cfg(step.get("cycles", 0), self.cfg_name)))
            elif action == "hold_end":
                self.emit("HOLDEND")
            elif action == "release_reads":
                self.emit("RELEASE")
            elif action == "hold_ar":
                # ARREADY low for the given cycles from the next clock edge
                self.emit("ARHOLD", int(per_cfg(step["cycles"], self.cfg_name)))
            elif action == "quiet":
                self.emit("QUIET", step["job"])
            elif action == "slot":
                self.emit("SLOT", step["job"], int(step["slot"]))
            elif action == "abort_in_output":
                self.abort_in_output(step)
            elif action == "handover":
                self.emit("HANDOVER", step["job"], step["next"])
                self.handovers.append({"job": step["job"], "next": step["next"]})
            elif action == "clear_errors":
                self.emit("ERRCLR")
                self.errors_armed = 0
                self.gates = {}
            elif action == "abort_at_error":
                self.abort_at_error(step)
            elif action == "error_pair":
                self.error_pair(step)
            elif action == "abort_miss":
                self.abort_miss(step)
            elif action == "drained":
                self.emit("DRAINED")
                self.drained += 1
            elif action == "error_during_rungen":
                # the job's first error response must come after the first run bytes and before
                # the end of the first within bytes
                self.rungen_errors.append({"job": step["job"], "within": int(step["within"])})
            elif action == "ring_size":
                self.ring_size(step)
            elif action == "ring_log":
                # descriptor reads and completion writes are printed and checked from here on
                self.emit("RINGLOG")
                self.ring_log = True
            elif action == "corrupt_index":
                self.corrupt_index(step)
            elif action == "await_index_beats":
                self.emit("WAITBEATS", step["job"], int(per_cfg(step["beats"], self.cfg_name)),
                          int(step.get("limit", 500_000)))
            elif action == "records":
                self.emit("RECORDS", step["job"])
                self.records.append({"job": step["job"]})
            elif action == "memory":
                if "latency" in step:
                    self.emit("LAT", *step["latency"])
                if "stall" in step:
                    self.emit("STALL", *step["stall"])
            elif action == "measure_rate":
                self.emit("MEASURE_RATE", step["name"], step["job"])
                self.measures.append(step)
            elif action == "measure_idle":
                self.emit("MEASURE_IDLE", step["name"], *step["jobs"])
                self.measures.append(step)
            elif action == "measure_abort":
                self.emit("MEASURE_ABORT", step["name"], step["job"])
                self.measures.append(step)
            elif action == "measure_bus_error":
                # cycles from the job's first error response to its completion entry, and the
                # requests of its slot in between
                self.emit("MEASURE_BUSERR", step["name"], step["job"])
                self.measures.append({"name": step["name"] + "_cycles", "max": step["max"]})
                self.measures.append({"name": step["name"] + "_requests"})
                self.measures.append({"name": step["name"] + "_last_request"})
            else:
                raise ValueError(f"unknown step {action}")

        self.dump_outputs()
        self.emit("END")

    def global_values(self, specs, script):
        """GLOBAL of every job, from the order of GLOBAL writes, doorbells and HEAD reads."""
        register = model.GlobalRegister(self.global_reg)
        for step in script:
            action = step["do"]
            if action == "write" and self.reg_addr(step["reg"]) == REGISTERS["GLOBAL"]:
                value = step["value"]
                register.write(int(value, 0) if isinstance(value, str) else value)
            elif action == "submit":
                rings = []
                for uid in step.get("jobs", range(len(specs))):
                    ring = RINGS[specs[uid].get("ring", "normal")]
                    register.place(ring, uid)
                    if step.get("doorbell_each", False):
                        register.doorbell(ring)
                    elif ring not in rings:
                        rings.append(ring)
                for ring in rings:
                    register.doorbell(ring)
            elif action == "race":
                ring = RINGS[specs[step["job"]].get("ring", "normal")]
                register.place(ring, step["job"])
                register.doorbell(ring)
            elif action == "wait_head":
                register.head_reached_tail(RINGS[step["ring"]])
            elif action in ("reset", "reset_block", "reset_read"):
                register.reset()
        values = []
        for uid in range(len(specs)):
            taken = register.taken(uid)
            if len(taken) > 1:
                raise ValueError(f"job {uid} can take GLOBAL "
                                 + " or ".join(f"{value:#x}" for value in taken))
            values.append(taken[0] if taken else self.global_reg)
        return values

    @staticmethod
    def reg_addr(name):
        return REGISTERS[name] if name in REGISTERS else int(name, 0)

    def expected_read(self, step):
        expect = per_cfg(step.get("expect"), self.cfg_name)
        if expect == "config":
            expect = self.cfg.fan_in | (self.cfg.lanes << 8) | (self.cfg.max_key << 16)
        elif isinstance(expect, str):
            expect = int(expect, 0)
        mask = step.get("mask", 0xFFFFFFFF)
        mask = int(mask, 0) if isinstance(mask, str) else mask
        return {"reg": step["reg"], "expect": expect, "mask": mask}

    def error_range(self, step):
        job = self.jobs[step["job"]]
        window = next(w for w in job["windows"] if w[0] == step["window"])
        lo, hi = window[1], window[2]
        if step["window"] == "header":
            # a beat that holds key bytes, so the block has to read it
            desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
            record = int(desc.count * float(step.get("at", 0.5)))
            point = lo + record * desc.hdr_stride + desc.used_fields()[0].offset
        elif step["window"] == "scratch":
            # inside region 0, which run generation writes and the first pass reads
            desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
            plan = model.plan_job(desc, self.cfg, job["global"])
            point = lo + int(desc.count * plan.rec_bytes * float(step.get("at", 0.5)))
        else:
            point = lo + int((hi - lo) * float(step.get("at", 0.5)))
        point = point // self.cfg.beat * self.cfg.beat
        resp = int(step.get("resp", 2))
        access = {"read": 1, "write": 2, "both": 3}[step.get("access", "read")]
        self.emit("ERR", f"{point:x}", f"{point + self.cfg.beat:x}", resp, access)

    def error_burst(self, step):
        """An error response on the nth burst of one client that starts inside a window of the
        job, or inside its last tail bytes, counted from this step. A read burst carries it on one
        beat, or on every beat."""
        job = self.jobs[step["job"]]
        window = next(w for w in job["windows"] if w[0] == step["window"])
        lo = model.round_down(window[1], self.cfg.beat)
        hi = model.round_up(window[2], self.cfg.beat)
        # only bursts that start in the last tail bytes of the window count
        if "tail" in step:
            lo = max(lo, hi - int(step["tail"]))
        write = step["access"] == "write"
        client = (WRITE_CLIENTS if write else READ_CLIENTS)[step["client"]]
        beat = step.get("beat", "all")
        nth = int(per_cfg(step["nth"], self.cfg_name))
        label = step.get("gate")
        if label is not None:
            if label in self.gates:
                raise ValueError(f"gate {label} named twice")
            self.gates[label] = {"index": self.errors_armed, "job": step["job"],
                                 "unit": step["client"],
                                 "resp": int(step.get("resp", 2))}
        self.errors_armed += 1
        self.emit("ERRNTH", f"{lo:x}", f"{hi:x}", int(write), client, nth,
                  int(step.get("resp", 2)), -1 if beat == "all" else int(beat), int(label is not None))

    def abort_at_error(self, step):
        """An ABORT of the job matched offset cycles after the response of a gated error of the
        same job, or before it when offset is negative."""
        uid = step["job"]
        gate = self.gates[step["error"]]
        if gate["job"] != uid:
            raise ValueError(f"gate {step['error']} belongs to job {gate['job']}, not job {uid}")
        offset = int(step["offset"])
        self.emit("ABORTERR", f"{self.jobs[uid]['tag']:x}", gate["index"], offset,
                  int(step.get("limit", 200_000)))
        self.error_aborts.append({"job": uid, "offset": offset, "gate": gate["index"],
                                  "unit": gate["unit"], "resp": gate["resp"]})

    def error_pair(self, step):
        """Two gated errors whose responses arrive spacing cycles apart, the first one first."""
        first, second = (self.gates[label] for label in step["errors"])
        spacing = int(step["spacing"])
        self.emit("GATEPAIR", first["index"], second["index"], spacing,
                  int(step.get("limit", 200_000)))
        self.pairs.append({"gates": [first["index"], second["index"]],
                           "jobs": [first["job"], second["job"]], "spacing": spacing})

    def abort_miss(self, step):
        """IRQ_STATUS read after an abort placed at an error, then bit 2 cleared."""
        uid = step["job"]
        record = next((e for e in self.error_aborts if e["job"] == uid), None)
        if record is None:
            raise ValueError(f"job {uid} has no abort placed at an error")
        record["irq_read"] = len(self.reads)
        self.emit("R", f"{REGISTERS['IRQ_STATUS']:x}")
        self.reads.append({"reg": "IRQ_STATUS", "expect": None, "mask": 0xFFFFFFFF})
        self.emit("W", f"{REGISTERS['IRQ_STATUS']:x}", "4")

    def abort_in_output(self, step):
        """Where an ABORT landed in the job's index list, and whether the next job's runs were
        all written then. The testbench fails the case unless index bytes were written before
        the ABORT, at least min_left bytes were still to come and the last index beat came at
        most max_gap cycles before it, and unless the next job had made next_reads scratch
        reads by then."""
        uid, behind = step["job"], step["next"]
        if self.jobs[uid]["expect"] != "aborted":
            raise ValueError(f"job {uid} is not expected to end aborted")
        desc = model.Descriptor.unpack(bytes.fromhex(self.jobs[behind]["desc"]))
        plan = model.plan_job(desc, self.cfg, self.jobs[behind]["global"])
        own = model.Descriptor.unpack(bytes.fromhex(self.jobs[uid]["desc"]))
        min_left = int(per_cfg(step.get("min_left", 1), self.cfg_name))
        if not 0 < min_left < 4 * own.count:
            raise ValueError(f"job {uid} has {4 * own.count} index bytes, min_left {min_left}")
        self.emit("MIDOUT", uid, behind, int(per_cfg(step.get("max_gap", 64), self.cfg_name)),
                  min_left, desc.count * plan.rec_bytes,
                  int(per_cfg(step.get("next_reads", 0), self.cfg_name)))
        self.midouts.append({"job": uid, "next": behind})

    def corrupt_scratch(self, step):
        """Alter region 0 of a job at the first read of the beats that hold the change.

        The specification orders every read of job data after the write response of that
        data, so the changed bytes are final when that read arrives.
        """
        uid = step["job"]
        job = self.jobs[uid]
        desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
        change = tuple(step["change"])
        headers = self.arrays[f"headers_{uid}"]
        clean = model.run_corrupted_job(desc, headers, self.cfg, job["global"], job["changes"])
        job["changes"].append(change)
        altered = model.run_corrupted_job(desc, headers, self.cfg, job["global"], job["changes"])
        if altered.plan.passes < 2:
            raise ValueError(f"job {uid} has one pass, so region 0 is not an intermediate run")
        intent = step.get("intent")
        if intent is not None and (altered.status, altered.detail) != (model.CHECK_ERROR, int(intent)):
            raise ValueError(f"job {uid} change {change} gives status {altered.status:#x} "
                             f"detail {altered.detail:#x}, the case means detail {int(intent):#x}")
        before = clean.scratch[0].tobytes()
        after = altered.scratch[0].tobytes()
        changed = [i for i in range(len(after)) if after[i] != before[i]]
        first, last = changed[0], changed[-1] + 1
        lo = model.round_down(desc.scratch_base + first, self.cfg.beat)
        hi = model.round_up(desc.scratch_base + last, self.cfg.beat)
        if hi - lo > 64:
            raise ValueError(f"job {uid} change {change} spans more than 64 bytes")
        chunk = after[lo - desc.scratch_base:hi - desc.scratch_base]
        self.emit("CORRUPT", f"{lo:x}", f"{hi:x}", f"{lo:x}", len(chunk),
                  f"{int.from_bytes(chunk, 'little'):x}")

    def ring_size(self, step):
        """A SIZE register written with any 32-bit value while its ring is disabled, with HEAD and
        TAIL set to 0. The host lays the ring out with the entries the value gives."""
        ring = SIZE_RINGS[step["ring"]]
        value = int(str(step["value"]), 0) & 0xFFFFFFFF
        log2 = model.ring_log2(value)
        if ring == 2:
            self.cpl_log2 = log2
            self.cpl_next = 0
        else:
            self.ring_log2[step["ring"]] = log2
            self.ring_tail[ring] = 0
            # Memory past the ring holds descriptors of field count 0, so a read there ends in a
            # refused job rather than in a job at random addresses.
            clear = int(step.get("clear", 0))
            if clear:
                self.mem(RING_BASE + ring * 0x10000 + (128 << log2), bytes(clear - (128 << log2)))
        self.emit("RINGSIZE", ring, f"{value:x}", log2)

    def corrupt_index(self, step):
        """Index-list words of a gather job that the memory returns changed to trace indexes from
        count up. The memory patches the final list at the first read of its beats, which gather
        makes only after the list's write responses."""
        uid = step["job"]
        job = self.jobs[uid]
        desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
        if not desc.gather:
            raise ValueError(f"job {uid} does not gather")
        position = int(desc.count * float(step.get("at", 0.5)))
        changes = [(position + number, desc.count + int(offset))
                   for number, offset in enumerate(step["offsets"])]
        if not 1 <= len(changes) <= 4 or position + len(changes) > desc.count:
            raise ValueError(f"job {uid} index changes {changes} do not fit its list")
        for _, value in changes:
            if not desc.count <= value <= desc.count + 1000:
                raise ValueError(f"job {uid} index value {value} is not from count to count + 1000")
            # the trace that gather asks for must lie outside every window of every job
            lo = model.round_down(desc.trace_base + value * desc.trace_len, self.cfg.beat)
            hi = model.round_up(desc.trace_base + (value + 1) * desc.trace_len, self.cfg.beat)
            for other in self.jobs.values():
                for name, wlo, whi, _, _ in other["windows"]:
                    wlo = model.round_down(wlo, self.cfg.beat)
                    whi = model.round_up(whi, self.cfg.beat)
                    # the first beat of trace count can share a beat with the last trace
                    if name == "trace" and other is job:
                        continue
                    if lo < whi and wlo < hi:
                        raise ValueError(f"job {uid} trace {value} meets the {name} window of "
                                         f"job {other['uid']}")
        job["index_changes"] = changes
        lo = desc.index_base + 4 * changes[0][0]
        chunk = np.array([value for _, value in changes], dtype="<u4").tobytes()
        self.emit("CORRUPT", f"{model.round_down(lo, self.cfg.beat):x}",
                  f"{model.round_up(lo + len(chunk), self.cfg.beat):x}", f"{lo:x}", len(chunk),
                  f"{int.from_bytes(chunk, 'little'):x}")

    def dump_outputs(self):
        for uid, job in self.jobs.items():
            fault = job["expect"].startswith("window_fault")
            if not job["submitted"] or not (fault or job["expect"] in ("model", "check_error", "abort_any")):
                continue
            desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
            if model.validate(desc, self.cfg, job["global"]) != model.OK or desc.count == 0:
                continue
            plan = model.plan_job(desc, self.cfg, job["global"])
            self.emit("DUMP", f"{desc.index_base:x}", 4 * desc.count)
            # the trace output of a faulted gather is left part written
            if desc.gather and not fault:
                self.emit("DUMP", f"{desc.trace_out_base:x}", desc.count * desc.trace_len)
            if job["dump_scratch"]:
                for region in range(plan.regions if plan.passes > 1 else 1):
                    self.emit("DUMP", f"{desc.scratch_base + region * plan.region_bytes:x}",
                              desc.count * plan.rec_bytes)

    def write(self):
        self.out.mkdir(parents=True, exist_ok=True)
        (self.out / "case.txt").write_text("\n".join(self.lines) + "\n")
        meta = {"name": self.case["name"], "cfg": self.cfg_name,
                "cfg_values": [self.cfg.fan_in, self.cfg.lanes, self.cfg.max_key],
                "jobs": self.jobs, "reads": self.reads, "measures": self.measures,
                "tries": self.tries, "races": self.races, "midouts": self.midouts,
                "handovers": self.handovers, "records": self.records,
                "error_aborts": self.error_aborts, "pairs": self.pairs,
                "rungen_errors": self.rungen_errors, "drained": self.drained}
        if self.ring_log:
            meta["ring_reads"] = {str(ring): reads for ring, reads in self.ring_reads.items()}
            meta["ring_bases"] = {str(ring): RING_BASE + ring * 0x10000 for ring in RINGS.values()}
            meta["cpl_addrs"] = self.cpl_addrs
        (self.out / "case.json").write_text(json.dumps(meta, indent=1))
        np.savez_compressed(self.out / "data.npz", **self.arrays)


def load_case(name):
    path = HERE / "cases" / f"{name}.json"
    return json.loads(path.read_text())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--cfg", default="default", choices=sorted(CONFIGS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", help="named seed, which draws the data afresh")
    args = parser.parse_args()
    case = load_case(args.case)
    if args.seed:
        case["seed"] = case.get("seed", case["name"]) + "/" + args.seed
        case["name"] = f"{case['name']}@{args.seed}"
    if "random" in case:
        case = expand_random(case, args.cfg)
    if "race_sweep" in case:
        case = expand_race(case)
    builder = CaseBuilder(case, args.cfg, args.out)
    builder.run()
    builder.write()


if __name__ == "__main__":
    main()
