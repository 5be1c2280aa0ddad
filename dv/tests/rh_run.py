#!/usr/bin/env python3
"""Generate, simulate and check the top-level cases of one list."""

import argparse
import concurrent.futures
import hashlib
import json
import pathlib
import re
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent


def load_known_issues():
    """Lines of case, configuration, pattern and reason, separated by ' | '."""
    issues = []
    path = HERE / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            case, cfg, pattern, reason = (part.strip() for part in line.split(" | ", 3))
            issues.append((case, cfg, re.compile(pattern), reason))
    return issues


def known_failure(name, cfg, text, issues):
    """A failure is known only when every failure line matches a listed pattern."""
    # a bare measurement is a note, a measurement that misses its target is a failure
    lines = [line.strip() for line in text.splitlines()
             if line.startswith("  ") and not re.fullmatch(r"MEASURE \S+ \S+", line.strip())]
    patterns = [issue for issue in issues if issue[0] in (name, "*") and issue[1] in (cfg, "*")]
    if not lines or not patterns:
        return None
    reasons = set()
    for line in lines:
        match = next((issue for issue in patterns if issue[2].search(line)), None)
        if match is None:
            return None
        reasons.add(match[3])
    return "; ".join(sorted(reasons))


RANGE_BUILDS = ["wide", "shortkey", "narrow"]

# top runs in CI, regress holds the cases too long for the CI budget
LISTS = ("top", "measure", "random", "range", "regress")

# A case with named seeds runs once per seed in the list seeds, as CASE@SEED. The seed name
# draws the data and the simulator seed of the run.
SEED_LIST = "seeds"


def sim_seed_of(seed_name):
    return 1 + int.from_bytes(hashlib.sha256(seed_name.encode()).digest()[:4], "little") % 1_000_000


def cases_for(list_name, cfg):
    """Cases of a list that run on a build. Cases of the list range also run on the range builds."""
    names = []
    for path in sorted((HERE / "cases").glob("*.json")):
        case = json.loads(path.read_text())
        if list_name == SEED_LIST:
            if cfg in case.get("configs", ["default", "small"]):
                names += [f"{path.stem}@{seed}" for seed in case.get("seeds", [])]
            continue
        lists = case.get("lists", [])
        # lists given per build, for a case too long for the CI budget at one build only
        if isinstance(lists, dict):
            named = [name for names in lists.values() for name in names]
            lists = lists.get(cfg, [])
        else:
            named = lists
        unknown = [name for name in named if name not in LISTS]
        if unknown:
            raise ValueError(f"case {path.stem} names unknown lists {unknown}")
        builds = case.get("configs", ["default", "small"])
        if "range" in lists:
            builds = builds + RANGE_BUILDS
        if list_name in lists and cfg in builds:
            names.append(path.stem)
    return names


def run_one(name, cfg, build, timeout, seed):
    case_dir = build / "cases" / name
    case_dir.mkdir(parents=True, exist_ok=True)
    results = case_dir / "results.txt"
    if results.exists():
        results.unlink()
    started = time.time()
    base, _, seed_name = name.partition("@")
    extra = []
    if seed_name:
        extra = ["--seed", seed_name]
        seed = sim_seed_of(seed_name)
    gen = subprocess.run([sys.executable, str(HERE / "rh_case_gen.py"), "--case", base, "--cfg", cfg,
                          "--out", str(case_dir)] + extra, capture_output=True, text=True)
    if gen.returncode != 0:
        return name, False, f"FAIL {name} [{cfg}]\n  case generation failed\n{gen.stderr[-2000:]}", 0
    sim_log = case_dir / "sim.log"
    command = [str(build / "Vtb_top"), f"+case={case_dir / 'case.txt'}", f"+results={results}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}", "+verilator+error+limit+50"]
    try:
        with open(sim_log, "w") as log:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return name, False, f"FAIL {name} [{cfg}]\n  wall-clock time-out after {timeout} s", timeout
    if not results.exists():
        return name, False, f"FAIL {name} [{cfg}]\n  no result file, see {sim_log}", time.time() - started
    check = subprocess.run([sys.executable, str(HERE / "rh_check.py"), str(case_dir)],
                           capture_output=True, text=True)
    text = (check.stdout + check.stderr).rstrip()
    passed = check.returncode == 0
    # design assertions do not stop the run, but any of them fails the case
    fatal = [line for line in sim_log.read_text(errors="replace").splitlines()
             if "%Error" in line or "%Fatal" in line]
    if fatal:
        passed = False
        text = text.replace(f"PASS {name}", f"FAIL {name}", 1)
        # one line per distinct message, instance indexes folded
        distinct = dict.fromkeys(re.sub(r"(?<=\w)\[\d+\]", "[N]", line) for line in fatal
                                 if "Verilog $stop" not in line and "Aborting" not in line)
        lines = "\n".join(f"  simulator: {line}" for line in distinct)
        text = text.replace(f"FAIL {name}", f"{lines}\nFAIL {name}", 1)
    return name, passed, text, time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="top")
    parser.add_argument("--cfg", default="default")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--case", action="append")
    args = parser.parse_args()

    if args.list not in LISTS + (SEED_LIST,):
        print(f"FAIL unknown list {args.list}, lists are {', '.join(LISTS + (SEED_LIST,))}")
        return 1
    build = pathlib.Path(args.build).resolve()
    names = args.case or cases_for(args.list, args.cfg)
    if not names:
        print(f"FAIL no cases in list {args.list} for {args.cfg}")
        return 1
    if not (build / "Vtb_top").exists():
        print(f"FAIL testbench binary {build / 'Vtb_top'} missing")
        return 1
    issues = load_known_issues()
    failed = []
    known = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, args.cfg, build, args.timeout, args.seed)
                   for name in names]
        for future in futures:
            name, passed, text, seconds = future.result()
            reason = None if passed else known_failure(name, args.cfg, text, issues)
            if reason:
                text = text.replace(f"FAIL {name}", f"KNOWN-FAIL {name}", 1) + f"\n  known issue: {reason}"
                known.append(name)
            elif not passed:
                failed.append(name)
            print(f"{text}  ({seconds:.0f} s)", flush=True)
    if any("@" in name for name in names):
        if not seed_summary(names, build):
            failed.append("seed summary")
    print(f"{args.list} [{args.cfg}]: {len(names) - len(failed) - len(known)} passed, "
          f"{len(failed)} failed, {len(known)} known issues")
    return 1 if failed else 0


def seed_summary(names, build):
    """Each measured figure of a case over its seeds, and the lowest or highest against its target.
    A figure missing from a run fails the summary."""
    complete = True
    figures = {}
    for name in names:
        base, _, seed_name = name.partition("@")
        case_dir = build / "cases" / name
        seen = {}
        results = case_dir / "results.txt"
        if results.exists():
            for line in results.read_text(errors="replace").splitlines():
                words = line.split()
                if len(words) == 3 and words[0] == "MEASURE":
                    seen[words[1]] = float(words[2])
        try:
            steps = json.loads((case_dir / "case.json").read_text())["measures"]
        except (OSError, ValueError, KeyError):
            steps = []
        if not steps:
            print(f"SEEDS {name}: no measurement found")
            complete = False
        for step in steps:
            value = seen.get(step["name"])
            if value is None:
                print(f"SEEDS {name}: {step['name']} missing")
                complete = False
            figures.setdefault((base, step["name"], step.get("min"), step.get("max")), []).append(
                (seed_name, value))
    for (base, figure, low, high), values in figures.items():
        print(f"SEEDS {base} {figure}")
        for seed_name, value in values:
            text = "missing" if value is None else f"{value:g}"
            print(f"  {seed_name:10s} {text}")
        measured = [(value, seed_name) for seed_name, value in values if value is not None]
        if not measured:
            continue
        if high is not None and low is None:
            value, seed_name = max(measured)
            verdict = "met" if value <= high else "missed"
            print(f"  highest {value:g} ({seed_name}), target at most {high}, {verdict}")
        else:
            value, seed_name = min(measured)
            target = "none" if low is None else f"at least {low}"
            verdict = "" if low is None else (", met" if value >= low else ", missed")
            print(f"  lowest {value:g} ({seed_name}), target {target}{verdict}")
    return complete


if __name__ == "__main__":
    sys.exit(main())
