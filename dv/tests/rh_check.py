#!/usr/bin/env python3
"""Compare a testbench result file with the reference model and with lexsort."""

import argparse
import json
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))

import rh_lexsort as lexsort  # noqa: E402
import rh_model as model  # noqa: E402

from rh_case_gen import CONFIGS, UNITS  # noqa: E402

# The specification has the block take an error a few cycles after its response. An ABORT
# matched this many cycles after the response must find the error taken.
ERROR_TAKEN_BY = 16


class Results:
    def __init__(self, path):
        self.lines = []
        self.regs = []
        self.completions = []
        self.cpl_writes = []
        self.aborts = []
        self.patches = []
        self.dumps = {}
        self.measures = {}
        self.tries = []
        self.races = []
        self.midouts = []
        self.handovers = []
        self.ring_reads = []
        self.cpl_entries = []
        self.records = []
        self.abort_errors = {}
        self.error_responses = {}
        self.gate_pairs = []
        self.drained = 0
        self.errors = []
        self.watchdog = None
        self.monitor = None
        self.error_count = None
        self.config = None
        self.ended = False
        self.unparsed = []
        self.parse(path)

    def parse(self, path):
        dump_addr = None
        dump_chunks = []
        with open(path) as handle:
            for raw in handle:
                words = raw.split()
                if not words:
                    continue
                tag = words[0]
                if tag == "D" and dump_addr is not None:
                    dump_chunks.append(bytes.fromhex(words[1]))
                    continue
                if dump_addr is not None:
                    self.dumps[dump_addr] = b"".join(dump_chunks)
                    dump_addr = None
                if tag == "DUMP":
                    dump_addr = int(words[1], 16)
                    dump_chunks = []
                elif tag == "CONFIG":
                    self.config = [int(w) for w in words[1:4]]
                elif tag == "REG":
                    self.regs.append((int(words[1], 16), int(words[2], 16), int(words[3])))
                elif tag == "CPL":
                    self.completions.append({
                        "tag": int(words[1], 16), "status": int(words[2], 16),
                        "detail": int(words[3], 16), "count": int(words[4], 16),
                        "checksum": int(words[5], 16), "reserved": int(words[6]),
                        "cycle": int(words[7])})
                elif tag == "CPLWRITE":
                    self.cpl_writes.append((int(words[1]), int(words[2], 16)))
                elif tag == "ABORT":
                    self.aborts.append((int(words[1], 16), int(words[2]), int(words[3])))
                elif tag == "CORRUPT":
                    self.patches.append((int(words[1]), int(words[2], 16), int(words[3])))
                elif tag == "TRIES":
                    self.tries.append((int(words[1], 16), int(words[2])))
                elif tag == "RACE":
                    self.races.append([int(w) for w in words[1:13]])
                elif tag == "MIDOUT":
                    self.midouts.append([int(w) for w in words[1:11]])
                elif tag == "HANDOVER":
                    self.handovers.append([int(w) for w in words[1:8]])
                elif tag == "RINGREAD":
                    self.ring_reads.append((int(words[1]), int(words[2], 16), int(words[3], 16)))
                elif tag == "RINGCPL":
                    self.cpl_entries.append((int(words[1]), int(words[2], 16), int(words[3], 16),
                                             int(words[4])))
                elif tag == "RECORDS":
                    self.records.append([int(w) for w in words[1:6]])
                elif tag == "ABORTERR":
                    tag_value, gate, offset, calibration, write, cycle = words[1:7]
                    self.abort_errors[int(tag_value, 16)] = {
                        "gate": int(gate), "offset": int(offset), "write": int(write),
                        "calibration": int(calibration), "cycle": int(cycle)}
                elif tag == "BUSERRRESP":
                    self.error_responses[int(words[1])] = {
                        "cycle": int(words[2]), "write": int(words[3]), "id": int(words[4], 16),
                        "resp": int(words[5]), "rungen_bytes": int(words[6]),
                        "rungen_last": int(words[7])}
                elif tag == "GATEPAIR":
                    self.gate_pairs.append([int(w) for w in words[1:6]])
                elif tag == "DRAINED":
                    self.drained += 1
                elif tag == "MEASURE":
                    self.measures[words[1]] = float(words[2])
                elif tag == "MON":
                    self.monitor = [int(w) for w in words[1:5]]
                elif tag == "ERRORS":
                    self.error_count = int(words[1])
                elif tag == "ERROR":
                    self.errors.append(raw.strip())
                elif tag == "WATCHDOG":
                    self.watchdog = raw.strip()
                elif tag == "END":
                    self.ended = True
                elif tag in ("IRQPOLLS", "CYCLES", "WAITWIN", "RESET", "POLL", "EVENTS", "HOLD", "RELEASE",
                             "SLOT", "ARHOLD", "QUIET", "QUIETFROM", "QUIETEND", "ERRNTH",
                             "WAITBEATS", "ERRGATE"):
                    pass
                else:
                    self.unparsed.append(raw.strip())
        if dump_addr is not None:
            self.dumps[dump_addr] = b"".join(dump_chunks)


def first_difference(expected, seen):
    length = min(len(expected), len(seen))
    for position in range(length):
        if expected[position] != seen[position]:
            return position
    return length if len(expected) != len(seen) else None


def check_order_invariants(keys, index, count):
    """Permutation, keys non-decreasing, ties in input order."""
    if sorted(index.tolist()) != list(range(count)):
        missing = sorted(set(range(count)) - set(index.tolist()))
        return f"index list is not a permutation (first missing {missing[:1]})"
    ordered = [bytes(row) for row in keys[index]]
    for position in range(1, count):
        if ordered[position] < ordered[position - 1]:
            return f"key decreases at position {position}"
        if ordered[position] == ordered[position - 1] and index[position] < index[position - 1]:
            return f"equal keys out of input order at position {position}"
    return None


class Checker:
    def __init__(self, case_dir, results_path):
        self.dir = pathlib.Path(case_dir)
        self.meta = json.loads((self.dir / "case.json").read_text())
        self.data = np.load(self.dir / "data.npz")
        self.cfg = CONFIGS[self.meta["cfg"]]
        self.results = Results(results_path)
        self.failures = []
        self.notes = []

    def fail(self, message):
        self.failures.append(message)

    def run(self):
        res = self.results
        if res.watchdog:
            self.fail(f"watchdog: {res.watchdog}")
        if not res.ended:
            self.fail("result file has no END line (simulation did not finish)")
        for line in res.errors[:5]:
            self.fail(line)
        if res.ended and res.error_count != 0:
            self.fail(f"testbench reported {res.error_count} errors")
        if res.ended and res.monitor is None:
            self.fail("monitor summary missing")
        elif res.monitor is not None and res.monitor[3] != 0:
            self.fail(f"monitor saw {res.monitor[3]} requests outside windows")
        for line in res.unparsed[:3]:
            self.fail(f"unparsed result line: {line}")
        if res.config is not None and res.config != self.meta["cfg_values"]:
            self.fail(f"testbench built for {res.config}, case wants {self.meta['cfg_values']}")
        self.check_registers()
        self.check_tries()
        self.check_races()
        self.check_abort_landing()
        self.check_ring_addresses()
        self.check_records()
        self.check_jobs()
        self.check_error_timing()
        self.check_measures()
        return not self.failures

    def check_registers(self):
        expected = self.meta["reads"]
        seen = self.results.regs
        if len(seen) != len(expected) and self.results.ended:
            self.fail(f"{len(seen)} register reads logged, {len(expected)} expected")
        for number, (want, got) in enumerate(zip(expected, seen)):
            if want["expect"] is None:
                continue
            mask = want["mask"]
            if got[2] != 0:
                self.fail(f"read {number} of {want['reg']}: response {got[2]}")
            if (got[1] & mask) != (want["expect"] & mask):
                self.fail(f"read {number} of {want['reg']}: expected {want['expect'] & mask:08x} "
                          f"(mask {mask:08x}), seen {got[1] & mask:08x}")

    def check_tries(self):
        """Completion write attempts of a job, counted by the port monitor."""
        expected = self.meta.get("tries", [])
        seen = self.results.tries
        if len(seen) != len(expected) and self.results.ended:
            self.fail(f"{len(seen)} write attempt counts logged, {len(expected)} expected")
        for want, (tag, count) in zip(expected, seen):
            if tag != want["tag"] or count != want["expect"]:
                self.fail(f"job {want['job']} tag {want['tag']:08x}: {want['expect']} completion "
                          f"write attempts expected, seen {count}")

    def check_races(self):
        """A doorbell and a CTRL write that disables the rings, placed around each other.

        No descriptor read starts after the edge of the CTRL write response, and one that has
        started is accepted. A doorbell answered after that edge therefore starts no read. With
        the CTRL response after the doorbell response the specification gives no read latency,
        so either outcome is allowed, but a read that happened must be accepted, and once
        STATUS bits 9 and 10 are clear neither HEAD nor the reads may move again.
        """
        expected = self.meta.get("races", [])
        seen = self.results.races
        if len(seen) != len(expected) and self.results.ended:
            self.fail(f"{len(seen)} race points logged, {len(expected)} expected")
        left = []
        late = []
        taken = []
        for want, line in zip(expected, seen):
            (ring, delay, ctrl_first, tail_done, ctrl_done, head_before, head_settled, head_later,
             reads_before, reads_settled, reads_later, read_cycle) = line
            size = 1 << want["log2"]
            name = (f"race job {want['job']} ring {ring} "
                    f"{'CTRL' if ctrl_first else 'doorbell'} first, delay {delay}")
            offset = ctrl_done - tail_done
            moved = (head_settled - head_before) % size
            reads = reads_settled - reads_before
            if moved > 1:
                self.fail(f"{name}: HEAD moved by {moved} for one entry")
            if reads != moved:
                self.fail(f"{name}: {reads} descriptor reads, HEAD moved by {moved}")
            if head_later != head_settled or reads_later != reads_settled:
                self.fail(f"{name}: HEAD {head_settled} to {head_later}, reads {reads_settled} to "
                          f"{reads_later} after STATUS bits 9 and 10 were clear")
            if offset < 0 and (moved or reads):
                self.fail(f"{name}: CTRL answered {-offset} cycles before the doorbell, "
                          f"yet the descriptor was read")
            if not moved:
                left.append(offset)
            elif read_cycle > ctrl_done:
                late.append((offset, read_cycle - ctrl_done))
            else:
                taken.append(offset)
        # a sweep that never reaches one of the outcomes tests nothing
        if expected and (not left or not (late or taken)):
            self.fail(f"race sweep misses an outcome: not read at CTRL offsets {sorted(left)}, "
                      f"read with the request after the CTRL response at {sorted(late)}, "
                      f"read before it at {sorted(taken)}")
        elif expected:
            self.notes.append(f"RACE not read at CTRL offsets {sorted(set(left))}")
            self.notes.append("RACE read request after the CTRL response at offsets "
                              + " ".join(f"{o}(+{d})" for o, d in sorted(set(late))))
            self.notes.append(f"RACE read request before the CTRL response at offsets "
                              f"{sorted(set(taken))}")

    def check_abort_landing(self):
        """Print where each ABORT landed in its job's index list. The testbench checks the
        bounds, and a missing line means the check did not run."""
        res = self.results
        for kind, expected, seen in (("MIDOUT", self.meta.get("midouts", []), res.midouts),
                                     ("HANDOVER", self.meta.get("handovers", []), res.handovers)):
            if len(seen) != len(expected) and res.ended:
                self.fail(f"{len(seen)} {kind} lines logged, {len(expected)} expected")
        for job, abort, first, last, written, total, behind, runs, runs_total, reads in res.midouts:
            self.notes.append(f"MIDOUT job {job} ABORT at cycle {abort}, index beats from {first}, "
                              f"last before the ABORT at {last} ({abort - last} cycles before), "
                              f"{written} of {total} bytes written; job {behind} runs {runs} of "
                              f"{runs_total} bytes, {reads} scratch reads")
        for job, abort, last, after, done, behind, first in res.handovers:
            self.notes.append(f"HANDOVER job {job} last index beat {last - abort:+d}, "
                              f"{after} index bytes after the ABORT, completion {done - abort:+d}; "
                              f"job {behind} first index beat {first - abort:+d} "
                              f"({first - last:+d} after job {job}'s last)")

    def check_ring_addresses(self):
        """Descriptor reads and completion entries at the addresses that the rings as laid out
        give, in ring order. A descriptor can be read in more than one burst, so bursts that
        continue one another inside one 128-byte entry count as one read."""
        if "ring_reads" not in self.meta:
            return
        res = self.results
        bases = {int(ring): base for ring, base in self.meta["ring_bases"].items()}
        names = {0: "high", 1: "normal"}
        seen = {ring: [] for ring in bases}
        last = {ring: None for ring in bases}
        for _, lo, hi in res.ring_reads:
            ring = next((r for r, base in bases.items() if base <= lo < base + 0x10000), None)
            if ring is None:
                self.fail(f"descriptor read {lo:012x}..{hi:012x} in neither ring")
                continue
            entry = bases[ring] + (lo - bases[ring]) // 128 * 128
            if hi > entry + 128:
                self.fail(f"descriptor read {lo:012x}..{hi:012x} crosses a 128-byte entry")
            if last[ring] is not None and last[ring][0] == entry and last[ring][1] == lo:
                last[ring] = (entry, hi)
                continue
            seen[ring].append(lo)
            last[ring] = (entry, hi)
        for ring, base in bases.items():
            want = self.meta["ring_reads"][str(ring)]
            got = seen[ring]
            self.notes.append(f"RINGS {names[ring]} descriptor reads at base + "
                              + " ".join(f"{addr - base:#x}" for addr in got))
            position = first_difference(want, got)
            if position is not None:
                self.fail(f"{names[ring]} ring descriptor read {position}: expected base + "
                          f"{want[position] - base:#x}, seen "
                          + (f"base + {got[position] - base:#x}" if position < len(got) else "nothing")
                          + f" ({len(got)} reads, {len(want)} expected)")
        want = self.meta["cpl_addrs"]
        got = [addr for _, addr, _, _ in res.cpl_entries]
        base = min(want) if want else 0
        self.notes.append("RINGS completion entries at base + "
                          + " ".join(f"{addr - base:#x}" for addr in got))
        for _, addr, tag, full in res.cpl_entries:
            if not full:
                self.fail(f"completion write at {addr:012x} strobes part of its 32 bytes")
        position = first_difference(want, got)
        if position is not None:
            self.fail(f"completion entry {position}: expected base + {want[position] - base:#x}, seen "
                      + (f"base + {got[position] - base:#x}" if position < len(got) else "nothing")
                      + f" ({len(got)} entries, {len(want)} expected)")

    def check_records(self):
        """PERF_RECORDS counts the index entries written since the reset, so it equals the
        strobed index-list bytes at the port divided by 4, over every job."""
        expected = self.meta.get("records", [])
        seen = self.results.records
        if len(seen) != len(expected) and self.results.ended:
            self.fail(f"{len(seen)} PERF_RECORDS reads logged, {len(expected)} expected")
        for want, (uid, value, total, job_bytes, cycle) in zip(expected, seen):
            job = self.meta["jobs"][str(want["job"])]
            list_bytes = 4 * model.Descriptor.unpack(bytes.fromhex(job["desc"])).count
            self.notes.append(f"RECORDS cycle {cycle}: PERF_RECORDS {value}, index bytes strobed "
                              f"{total} ({total // 4} entries), job {uid} {job_bytes} of {list_bytes}")
            if total % 4:
                self.fail(f"{total} index bytes strobed, not whole entries")
            if value != (total // 4) & 0xFFFFFFFF:
                self.fail(f"PERF_RECORDS {value} at cycle {cycle}, expected {total // 4} from the "
                          f"{total} index bytes strobed at the port")
            # an abort outside the list, or a list not written in full, leaves the check empty
            if job["expect"] == "aborted" and not 0 < job_bytes < list_bytes:
                self.fail(f"job {uid} wrote {job_bytes} of {list_bytes} index bytes, so the abort "
                          f"did not land inside its index list")
            elif job["expect"] == "model" and job_bytes != list_bytes:
                self.fail(f"job {uid} strobed {job_bytes} index bytes, expected {list_bytes}")

    def check_error_timing(self):
        """Gated error responses at the cycles the case asked for, errors that had to meet run
        generation, and the drain checks of the testbench, each of which must have run."""
        res = self.results
        if res.drained != self.meta.get("drained", 0) and res.ended:
            self.fail(f"{res.drained} DRAINED lines logged, {self.meta.get('drained', 0)} expected")
        pairs = self.meta.get("pairs", [])
        if len(res.gate_pairs) != len(pairs) and res.ended:
            self.fail(f"{len(res.gate_pairs)} error pairs logged, {len(pairs)} expected")
        for want, (first, second, spacing, first_sent, second_sent) in zip(pairs, res.gate_pairs):
            if [first, second] != want["gates"] or spacing != want["spacing"]:
                self.fail(f"error pair {first} {second} {spacing} logged, {want} expected")
                continue
            if not first_sent or not second_sent or second_sent - first_sent != spacing:
                self.fail(f"error responses {first} and {second} at cycles {first_sent} and "
                          f"{second_sent}, expected {spacing} cycles apart")
            for uid, sent in zip(want["jobs"], (first_sent, second_sent)):
                seen = res.error_responses.get(uid)
                earliest = min(s for u, s in zip(want["jobs"], (first_sent, second_sent)) if u == uid)
                if seen is None or seen["cycle"] != earliest:
                    self.fail(f"job {uid}: first error response at "
                              f"{seen['cycle'] if seen else 'no cycle'}, expected cycle {earliest}")
                    break
            self.notes.append(f"PAIR error responses at cycles {first_sent} and {second_sent} "
                              f"(jobs {want['jobs'][0]} and {want['jobs'][1]})")
        for want in self.meta.get("rungen_errors", []):
            uid = want["job"]
            job = self.meta["jobs"][str(uid)]
            desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
            plan = model.plan_job(desc, self.cfg, job["global"])
            total = desc.count * plan.rec_bytes
            seen = res.error_responses.get(uid)
            if seen is None:
                self.fail(f"job {uid}: no error response reached the port")
                continue
            gap = seen["cycle"] - seen["rungen_last"]
            self.notes.append(f"RUNGEN job {uid} error response at cycle {seen['cycle']}, "
                              f"{seen['rungen_bytes']} of {total} run bytes written, last run "
                              f"beat {gap} cycles before")
            if not 0 < seen["rungen_bytes"] < min(total, want["within"]):
                self.fail(f"job {uid}: the error response came with {seen['rungen_bytes']} of "
                          f"{total} run bytes written, so not while run generation wrote its "
                          f"first {want['within']} bytes")

    def check_error_abort(self, name, uid, job, entry):
        """An ABORT placed around the response of a gated error of the same job.

        The offset is the cycle of the error response less that of the ABORT match. An ABORT
        matched before the response reaches the port leaves the block no error to take, so the
        job must end ABORTED. The block takes an error a few cycles after its response, so an
        ABORT matched in the response's cycle or shortly after may give either status, and one
        matched ERROR_TAKEN_BY cycles or more after it must give BUS_ERROR. The bound runs from
        the ABORT write for ABORTED and from the error response for BUS_ERROR.
        """
        res = self.results
        record = next((e for e in self.meta["error_aborts"] if e["job"] == uid), None)
        placed = res.abort_errors.get(job["tag"])
        response = res.error_responses.get(uid)
        if record is None or placed is None:
            self.fail(f"{name}: no ABORT was placed at its error")
            return
        if response is None:
            self.fail(f"{name}: no error response of the job reached the port")
            return
        offset = response["cycle"] - placed["cycle"]
        if offset != record["offset"] or placed["write"] != placed["calibration"]:
            self.fail(f"{name}: error response {offset:+d} cycles from the ABORT match, the case "
                      f"means {record['offset']:+d} (register write {placed['write']} cycles, "
                      f"{placed['calibration']} before)")
        if offset > 0:
            allowed = (model.ABORTED,)
        elif offset > -ERROR_TAKEN_BY:
            allowed = (model.ABORTED, model.BUS_ERROR)
        else:
            allowed = (model.BUS_ERROR,)
        unit = UNITS[record["unit"]]
        details = {model.ABORTED: 0, model.BUS_ERROR: (unit << 2) | record["resp"]}
        status = entry["status"]
        seen = (status, entry["detail"], entry["count"], entry["checksum"])
        if status not in allowed or seen != (status, details[status], 0, 0):
            wants = " or ".join(f"status {s:02x} detail {details[s]:06x}" for s in allowed)
            self.fail(f"{name}: error response {offset:+d} cycles from the ABORT match, expected "
                      f"{wants} with count 0, seen status {seen[0]:02x} detail {seen[1]:06x} "
                      f"count {seen[2]} checksum {seen[3]:08x}")
        write = next((w[0] for w in res.cpl_writes if w[1] == job["tag"]), None)
        if write is None:
            self.fail(f"{name}: no completion write seen")
            return
        start = placed["cycle"] if status == model.ABORTED else response["cycle"]
        if write - start > 4096:
            self.fail(f"{name}: completion written {write - start} cycles after the "
                      f"{'ABORT' if status == model.ABORTED else 'error response'}, more than 4096")
        # the abort misses only a job whose completion was committed before the match
        if "irq_read" in record and record["irq_read"] < len(res.regs):
            missed = bool(res.regs[record["irq_read"]][1] & 0x4)
            if status == model.ABORTED and missed:
                self.fail(f"{name}: ended ABORTED, yet IRQ_STATUS bit 2 says the ABORT missed")
            elif write < placed["cycle"] and not missed:
                self.fail(f"{name}: completion written before the ABORT match, yet IRQ_STATUS "
                          f"bit 2 is clear")
        elif "irq_read" in record:
            self.fail(f"{name}: IRQ_STATUS read missing")
        self.notes.append(f"ABORTERR {name}: error response {offset:+d} cycles from the ABORT "
                          f"match, status {status:02x}, completion {write - placed['cycle']:+d} "
                          f"cycles from the ABORT match and {write - response['cycle']:+d} from "
                          f"the error response")

    def check_jobs(self):
        by_tag = {}
        for entry in self.results.completions:
            by_tag.setdefault(entry["tag"], []).append(entry)
        known_tags = {job["tag"] for job in self.meta["jobs"].values()}
        for tag in by_tag:
            if tag not in known_tags:
                self.fail(f"completion with unknown tag {tag:08x}")
        for uid, job in sorted(self.meta["jobs"].items(), key=lambda item: int(item[0])):
            if not job["submitted"]:
                continue
            entries = by_tag.get(job["tag"], [])
            same_tag = [j for j in self.meta["jobs"].values() if j["tag"] == job["tag"] and j["submitted"]]
            if job["expect"] == "none":
                continue
            if len(same_tag) == 1 and len(entries) != 1:
                self.fail(f"job {uid} tag {job['tag']:08x}: {len(entries)} completions")
                continue
            if not entries:
                self.fail(f"job {uid} tag {job['tag']:08x}: no completion")
                continue
            entry = entries.pop(0)
            self.check_job(int(uid), job, entry)

    def expected_result(self, uid, job):
        desc = model.Descriptor.unpack(bytes.fromhex(job["desc"]))
        headers = self.data[f"headers_{uid}"] if f"headers_{uid}" in self.data else None
        traces = self.data[f"traces_{uid}"] if f"traces_{uid}" in self.data else None
        return desc, model.run_job(desc, headers, self.cfg, job["global"], traces)

    def check_job(self, uid, job, entry):
        name = f"job {uid} tag {job['tag']:08x}"
        expect = job["expect"]
        desc, result = self.expected_result(uid, job)
        if entry["reserved"]:
            self.fail(f"{name}: reserved completion bytes not zero")

        if expect == "aborted":
            abort = next((a for a in self.results.aborts if a[0] == job["tag"]), None)
            write = next((w for w in self.results.cpl_writes if w[1] == job["tag"]), None)
            if abort is None:
                self.fail(f"{name}: abort was never issued")
                return
            if write is not None and write[0] < abort[1] and entry["status"] != model.ABORTED:
                self.fail(f"{name}: completed before the ABORT write, so the abort was not exercised")
            elif entry["status"] != model.ABORTED or entry["count"] or entry["checksum"]:
                self.fail(f"{name}: expected ABORTED with count 0, seen status {entry['status']:02x} "
                          f"count {entry['count']} checksum {entry['checksum']:08x}")
            return
        if expect == "abort_any":
            # an abort that meets the job's end may find it finished, and then the job is exact
            abort = next((a for a in self.results.aborts if a[0] == job["tag"]), None)
            write = next((w for w in self.results.cpl_writes if w[1] == job["tag"]), None)
            if abort is None:
                self.fail(f"{name}: abort was never issued")
                return
            if entry["status"] == model.ABORTED:
                if entry["count"] or entry["checksum"]:
                    self.fail(f"{name}: ABORTED with count {entry['count']} checksum "
                              f"{entry['checksum']:08x}")
                if write is not None and write[0] - abort[1] > 4096:
                    self.fail(f"{name}: completion written {write[0] - abort[1]} cycles after the "
                              f"ABORT write, more than 4096")
                return
            if write is None or write[0] > abort[1]:
                self.fail(f"{name}: status {entry['status']:02x} after the ABORT write, "
                          f"expected ABORTED")
                return
            expect = "model"
        if expect.startswith("error_abort"):
            self.check_error_abort(name, uid, job, entry)
            return
        if expect.startswith("bus_error"):
            # alternatives, as bus_error:fetch:3|writer:2, where the order of two errors is free
            wants = []
            for choice in expect.split(":", 1)[1].split("|"):
                parts = choice.split(":")
                resp = int(parts[1]) if len(parts) > 1 else 2
                wants.append((model.BUS_ERROR, (UNITS[parts[0]] << 2) | resp, 0, 0))
            seen = (entry["status"], entry["detail"], entry["count"], entry["checksum"])
            if seen not in wants:
                self.fail(f"{name}: expected status {wants[0][0]:02x} detail "
                          + " or ".join(f"{want[1]:06x}" for want in wants)
                          + f" count 0, seen status {seen[0]:02x} detail {seen[1]:06x} "
                          f"count {seen[2]} checksum {seen[3]:08x}")
            elif len(wants) > 1:
                self.notes.append(f"{name}: BUS_ERROR detail {seen[1]:06x}")
            return

        if expect == "check_error":
            self.check_corrupted(name, job, desc, entry)
            return
        if expect.startswith("window_fault"):
            self.check_window_fault(name, job, desc, result, entry)
            return

        want = (result.status, result.detail, result.count, result.checksum)
        seen = (entry["status"], entry["detail"], entry["count"], entry["checksum"])
        if want != seen:
            self.fail(f"{name}: completion expected status {want[0]:02x} detail {want[1]:06x} "
                      f"count {want[2]} checksum {want[3]:08x}, seen status {seen[0]:02x} "
                      f"detail {seen[1]:06x} count {seen[2]} checksum {seen[3]:08x}")
        if result.status != model.OK or desc.count == 0:
            return
        self.check_outputs(name, job, desc, result)

    def check_outputs(self, name, job, desc, result):
        dumps = self.results.dumps
        count = desc.count
        raw = dumps.get(desc.index_base)
        if raw is None or len(raw) != 4 * count:
            self.fail(f"{name}: index list not dumped")
            return
        index = np.frombuffer(raw, dtype="<u4").astype(np.int64)
        position = first_difference(result.index, index)
        if position is not None:
            self.fail(f"{name}: index list position {position}: expected {result.index[position]}, "
                      f"seen {index[position] if position < len(index) else 'nothing'}")
        headers = self.data[f"headers_{job['uid']}"]
        reference = lexsort.lexsort_order(headers, desc.fields[:desc.field_count])
        position = first_difference(reference, result.index)
        if position is not None:
            self.fail(f"{name}: model and lexsort disagree at position {position}")
        problem = check_order_invariants(result.keys, index, count)
        if problem:
            self.fail(f"{name}: {problem}")
        if model.index_checksum(index) != result.checksum:
            self.fail(f"{name}: checksum of the written index list differs")

        if desc.gather:
            raw = dumps.get(desc.trace_out_base)
            expected = result.trace_out.tobytes()
            if raw is None:
                self.fail(f"{name}: trace output not dumped")
            elif raw != expected:
                offset = first_difference(expected, raw)
                self.fail(f"{name}: trace output byte {offset} (trace {offset // desc.trace_len}, "
                          f"byte {offset % desc.trace_len}): expected {expected[offset]:02x}, "
                          f"seen {raw[offset]:02x}")

        if job["dump_scratch"]:
            plan = result.plan
            for region, records in result.scratch.items():
                base = desc.scratch_base + region * plan.region_bytes
                raw = dumps.get(base)
                expected = records.tobytes()
                if raw is None:
                    self.fail(f"{name}: scratch region {region} not dumped")
                elif raw != expected:
                    offset = first_difference(expected, raw)
                    record, byte = divmod(offset, plan.rec_bytes)
                    self.fail(f"{name}: scratch region {region} record {record} byte {byte}: "
                              f"expected {expected[offset]:02x}, seen {raw[offset]:02x}")

    def check_window_fault(self, name, job, desc, result, entry):
        """A gather job whose index list the memory returned with trace indexes past count. The
        final pass wrote the whole list and its runs before gather read it."""
        unit = {"extract": 1, "rungen": 2, "fetch": 3, "writer": 4, "gather": 5}[job["expect"].split(":")[1]]
        fault = model.window_fault(unit)
        want = (fault.status, fault.detail, fault.count, fault.checksum)
        seen = (entry["status"], entry["detail"], entry["count"], entry["checksum"])
        if want != seen:
            self.fail(f"{name}: completion expected status {want[0]:02x} detail {want[1]:06x} "
                      f"count 0 checksum 0, seen status {seen[0]:02x} detail {seen[1]:06x} "
                      f"count {seen[2]} checksum {seen[3]:08x}")
        changes = [tuple(change) for change in job.get("index_changes", [])]
        patched = [p for p in self.results.patches
                   if desc.index_base <= p[1] < desc.index_base + 4 * desc.count]
        if not changes or len(patched) != 1:
            self.fail(f"{name}: {len(patched)} index-list patches applied, 1 expected")
        raw = self.results.dumps.get(desc.index_base)
        if raw is None or len(raw) != 4 * desc.count:
            self.fail(f"{name}: index list not dumped")
        else:
            index = np.frombuffer(raw, dtype="<u4").astype(np.int64)
            expected = model.index_patch(result.index, changes)
            position = first_difference(expected, index)
            if position is not None:
                self.fail(f"{name}: index list position {position}: expected {expected[position]}, "
                          f"seen {index[position] if position < len(index) else 'nothing'}")
        for region, records in result.scratch.items():
            raw = self.results.dumps.get(desc.scratch_base + region * result.plan.region_bytes)
            if raw is None:
                self.fail(f"{name}: scratch region {region} not dumped")
            elif raw != records.tobytes():
                offset = first_difference(records.tobytes(), raw)
                self.fail(f"{name}: scratch region {region} differs at byte {offset}")

    def check_corrupted(self, name, job, desc, entry):
        """A job whose region 0 the memory altered before the first merge pass read it."""
        uid = job["uid"]
        result = model.run_corrupted_job(desc, self.data[f"headers_{uid}"], self.cfg, job["global"],
                                         [tuple(change) for change in job["changes"]])
        plan = result.plan
        patched = [p for p in self.results.patches
                   if desc.scratch_base <= p[1] < desc.scratch_base + plan.region_bytes]
        if len(patched) != len(job["changes"]):
            self.fail(f"{name}: {len(patched)} of {len(job['changes'])} scratch changes applied")
        if result.status != model.CHECK_ERROR:
            self.fail(f"{name}: the model predicts status {result.status:02x} for the altered runs")
        want = (result.status, result.detail, result.count, result.checksum)
        seen = (entry["status"], entry["detail"], entry["count"], entry["checksum"])
        if want != seen:
            self.fail(f"{name}: completion expected status {want[0]:02x} detail {want[1]:06x} "
                      f"count {want[2]} checksum {want[3]:08x}, seen status {seen[0]:02x} "
                      f"detail {seen[1]:06x} count {seen[2]} checksum {seen[3]:08x}")

        # the output is written in spite of the failed check
        raw = self.results.dumps.get(desc.index_base)
        if raw is None or len(raw) != 4 * desc.count:
            self.fail(f"{name}: index list not dumped")
        else:
            index = np.frombuffer(raw, dtype="<u4").astype(np.int64)
            position = first_difference(result.index, index)
            if position is not None:
                self.fail(f"{name}: index list position {position}: expected "
                          f"{result.index[position]}, seen "
                          f"{index[position] if position < len(index) else 'nothing'}")
        raw = self.results.dumps.get(desc.scratch_base)
        expected = result.scratch[0].tobytes()
        if raw is None:
            self.fail(f"{name}: scratch region 0 not dumped")
        elif raw != expected:
            offset = first_difference(expected, raw)
            record, byte = divmod(offset, plan.rec_bytes)
            self.fail(f"{name}: scratch region 0 record {record} byte {byte}: "
                      f"expected {expected[offset]:02x}, seen {raw[offset]:02x}")

    def check_measures(self):
        for step in self.meta["measures"]:
            value = self.results.measures.get(step["name"])
            if value is None:
                self.fail(f"measure {step['name']} missing")
                continue
            line = f"MEASURE {step['name']} {value:g}"
            if "min" in step and value < step["min"]:
                self.fail(f"{line} below the target {step['min']}")
            elif "max" in step and value > step["max"]:
                self.fail(f"{line} above the target {step['max']}")
            self.notes.append(line)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case_dir")
    parser.add_argument("--results")
    args = parser.parse_args()
    results = args.results or str(pathlib.Path(args.case_dir) / "results.txt")
    checker = Checker(args.case_dir, results)
    try:
        passed = checker.run()
    except FileNotFoundError as error:
        checker.fail(str(error))
        passed = False
    for note in checker.notes:
        print(f"  {note}")
    for failure in checker.failures:
        print(f"  {failure}")
    label = f"{checker.meta['name']} [{checker.meta['cfg']}]"
    print(("PASS " if passed else "FAIL ") + label)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
