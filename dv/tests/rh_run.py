#!/usr/bin/env python3
"""Generate, simulate and check the top-level cases of one list."""

import argparse
import concurrent.futures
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


def cases_for(list_name, cfg):
    """Cases of a list that run on a build. Cases of the list range also run on the range builds."""
    names = []
    for path in sorted((HERE / "cases").glob("*.json")):
        case = json.loads(path.read_text())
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
    gen = subprocess.run([sys.executable, str(HERE / "rh_case_gen.py"), "--case", name, "--cfg", cfg,
                          "--out", str(case_dir)], capture_output=True, text=True)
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

    if args.list not in LISTS:
        print(f"FAIL unknown list {args.list}, lists are {', '.join(LISTS)}")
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
    print(f"{args.list} [{args.cfg}]: {len(names) - len(failed) - len(known)} passed, "
          f"{len(failed)} failed, {len(known)} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
