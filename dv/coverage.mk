REPO ?= $(CURDIR)
BUILD ?= $(REPO)/build
RTL_F ?= rtl/rh_top.f
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COV_CONFIGS := small default
comma := ,
override COV_TARGET := 90

define COV_SUMMARY
import collections, pathlib, re, sys

cov_dir, cfg, target, repo = pathlib.Path(sys.argv[1]), sys.argv[2], float(sys.argv[3]), pathlib.Path(sys.argv[4])
run_status = int(sys.argv[5])
runs = sys.argv[6] if len(sys.argv) > 6 else f"configuration {cfg}, cases of the list top"

def fatal(message):
    print(f"FAIL coverage [{cfg}]\n  {message}")
    sys.exit(1)

# exclusions, of RTL functions and of cover bins
exclusions = []
bin_exclusions = {}
path = repo / "dv" / "coverage_exclusions.txt"
if path.exists():
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not parts[2]:
            fatal(f"coverage_exclusions.txt line {number} needs file | function NAME | reason "
                  "or file | bin NAME [CONFIG...] | reason")
        kind, _, rest = parts[1].partition(" ")
        if kind == "bin":
            name, *configs = rest.split()
            if not configs or cfg in configs:
                bin_exclusions[name] = [parts[2], 0]
        else:
            exclusions.append([parts[0], parts[1], parts[2], 0])

def function_lines(name, function):
    lines, inside = set(), False
    for number, text in enumerate((repo / name).read_text().splitlines(), 1):
        if re.search(rf"\bfunction\b.*\b{function}\s*\(", text):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", text):
                inside = False
    return lines

spans = {}
def excluded(name, line):
    for rule in exclusions:
        if rule[0] != name:
            continue
        kind, _, function = rule[1].partition(" ")
        if kind != "function" or not function:
            fatal(f"exclusion {rule[0]} | {rule[1]} is not of the form function NAME")
        if (name, function) not in spans:
            if not (repo / name).exists():
                fatal(f"exclusion names a missing file {name}")
            spans[(name, function)] = function_lines(name, function)
        if line in spans[(name, function)]:
            rule[3] += 1
            return True
    return False

# points, folded over instances
merged = cov_dir / "merged.dat"
points = collections.defaultdict(int)
for line in merged.read_text(errors="replace").splitlines():
    if not line.startswith("C '"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", line)
    if not match:
        fatal(f"unparsed line in merged.dat: {line[:120]}")
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    kind = fields.get("t")
    if kind is None:
        fatal(f"point without a type in merged.dat: {line[:120]}")
    if kind == "covergroup":
        key = ("covergroup", fields.get("f", ""), fields.get("h", ""))
    else:
        key = (kind, fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))
    points[key] = max(points[key], int(match.group(2)))

files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
uncovered = []
cover_bins = []
for key, count in sorted(points.items()):
    kind, name = key[0], key[1]
    if kind == "covergroup":
        cover_bins.append((key[2], count))
        continue
    if kind not in ("line", "branch") or not name.startswith("rtl/"):
        continue
    if excluded(name, key[2]):
        files[name]["excluded"] += 1
        continue
    files[name][kind][1] += 1
    if count:
        files[name][kind][0] += 1
    else:
        uncovered.append(f"{name}:{key[2]} {kind} {key[4]}")

if not files:
    fatal("no RTL line points in merged.dat")
for rule in exclusions:
    if rule[3] == 0:
        fatal(f"exclusion {rule[0]} | {rule[1]} matches no point")

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

out = []
out.append(f"RTL line coverage, {runs}")
out.append("")
out.append(f"{'file':48} {'lines':>15} {'branches':>15} {'excl':>5}")
totals = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
for name, entry in sorted(files.items()):
    line_hit, line_all = entry["line"]
    branch_hit, branch_all = entry["branch"]
    out.append(f"{name:48} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
               f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}% {entry['excluded']:5}")
    for kind in ("line", "branch"):
        totals[kind][0] += entry[kind][0]
        totals[kind][1] += entry[kind][1]
    totals["excluded"] += entry["excluded"]
line_pct = percent(*totals["line"])
branch_pct = percent(*totals["branch"])
all_hit = totals["line"][0] + totals["branch"][0]
all_total = totals["line"][1] + totals["branch"][1]
out.append("")
out.append(f"line points {totals['line'][0]}/{totals['line'][1]} {line_pct:.1f}%")
out.append(f"branch points {totals['branch'][0]}/{totals['branch'][1]} {branch_pct:.1f}%")
out.append(f"overall {all_hit}/{all_total} {percent(all_hit, all_total):.1f}%")
out.append(f"excluded points {totals['excluded']}")

def combined(entry):
    return percent(entry["line"][0] + entry["branch"][0], entry["line"][1] + entry["branch"][1])

out.append("")
out.append("lowest files")
for name, entry in sorted(files.items(), key=lambda item: combined(item[1]))[:8]:
    out.append(f"  {name} {combined(entry):.1f}%")

out.append("")
if not cover_bins:
    fatal("no cover point bins in merged.dat")
for name, _ in cover_bins:
    if name in bin_exclusions:
        bin_exclusions[name][1] += 1
for name, (reason, found) in bin_exclusions.items():
    if not found:
        fatal(f"cover bin exclusion {name} matches no bin")
counted = [(name, count) for name, count in cover_bins if name not in bin_exclusions]
hit_bins = [name for name, count in counted if count]
out.append(f"cover points {len(hit_bins)}/{len(counted)} bins hit, {len(bin_exclusions)} excluded")
for name, count in cover_bins:
    mark = "excl" if name in bin_exclusions else "hit " if count else "MISS"
    out.append(f"  {mark} {name} {count}")

failures = []
if run_status != 0:
    failures.append("case list did not pass")
for name in (cov_dir / "missing.txt").read_text().split():
    failures.append(f"case {name} wrote no coverage data")
if line_pct < target:
    failures.append(f"line coverage {line_pct:.1f}% below {target:.0f}%")
if branch_pct < target:
    failures.append(f"branch coverage {branch_pct:.1f}% below {target:.0f}%")
for name, count in counted:
    if not count:
        failures.append(f"cover point {name} not hit")

(cov_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")

# known issues, every failure line must match a pattern listed for coverage
known = []
issues = repo / "dv" / "tests" / "known_issues.txt"
if issues.exists():
    for line in issues.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        case, config, pattern, reason = (part.strip() for part in line.split(" | ", 3))
        if case == "coverage" and config in (cfg, "*"):
            known.append((re.compile(pattern), reason))
reasons = set()
for failure in failures:
    match = next((issue for issue in known if issue[0].search(failure)), None)
    if match is None or failure == "case list did not pass":
        reasons = None
        break
    reasons.add(match[1])

out.append("")
if not failures:
    verdict, code = "PASS", 0
elif reasons:
    verdict, code = "KNOWN-FAIL", 0
else:
    verdict, code = "FAIL", 1
out.append(f"{verdict} coverage [{cfg}] lines {line_pct:.1f}% branches {branch_pct:.1f}%")
out.extend(f"  {failure}" for failure in failures)
if code == 0 and failures:
    out.extend(f"  known issue: {reason}" for reason in sorted(reasons))
text = "\n".join(out) + "\n"
(cov_dir / "summary.txt").write_text(text)
print(text, end="")
sys.exit(code)
endef
export COV_SUMMARY

.PHONY: coverage coverage-regress $(addprefix coverage-,$(COV_CONFIGS))

# every shipped build is measured on its own, from the coverage data of its test-top cases
coverage: $(addprefix coverage-,$(COV_CONFIGS))

# merge and summary of the case folders under $(2) into $(1), for the exclusions of $(3), after
# the case runs whose status files are $(4), described by $(5)
define cov_report
@dir=$(1); mkdir -p $$dir; \
	for status in $(4); do \
	  test -f $$status || { echo "FAIL coverage: the case list of $$status did not run"; exit 1; }; \
	done; \
	run_status=$$(cat $(4) | sort -n | tail -1); \
	rm -f $$dir/merged.dat; \
	cases=$$(for folder in $(2); do ls -d $$folder/cases/*/ 2>/dev/null; done); \
	[ -n "$$cases" ] || { echo "FAIL coverage: no case folders in $(2)"; exit 1; }; \
	files=""; : > $$dir/missing.txt; for case in $$cases; do \
	  if [ -s $$case/coverage.dat ]; then files="$$files $$case/coverage.dat"; \
	  else basename $$case >> $$dir/missing.txt; fi; \
	done; [ -n "$$files" ] || { echo "FAIL coverage: no case wrote coverage data"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $$dir/merged.dat $$files > $$dir/merge.log 2>&1 \
	  || { cat $$dir/merge.log; echo "FAIL coverage: merge failed"; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $$dir/annotated $$dir/merged.dat > $$dir/annotate.log 2>&1 \
	  || { cat $$dir/annotate.log; echo "FAIL coverage: annotation failed"; exit 1; }; \
	cd $(REPO) && $(PYTHON) -c "$$COV_SUMMARY" $$dir $(3) $(COV_TARGET) $(REPO) $$run_status "$(5)"
endef

$(addprefix coverage-,$(COV_CONFIGS)): coverage-%: top-run-%
	$(call cov_report,$(BUILD)/tb-$*,$(BUILD)/tb-$*,$*,$(BUILD)/tb-$*/run.status,configuration $*$(comma) cases of the list top)

# The default build with the list regress as well, whose three-pass case reaches the bins that
# the CI cases cannot afford, so the exclusions of the default build do not hold here.
COV_REGRESS_CASES := $(BUILD)/tb-default $(BUILD)/regress-default
COV_REGRESS_STATUS := $(addsuffix /run.status,$(COV_REGRESS_CASES))

coverage-regress: top-run-default regress-run
	$(call cov_report,$(BUILD)/coverage-regress,$(COV_REGRESS_CASES),regress,$(COV_REGRESS_STATUS),configuration default$(comma) cases of the lists top and regress)
