REPO ?= $(CURDIR)
BUILD ?= $(REPO)/build
RTL_F ?= rtl/rh_top.f
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COV_CFG ?= small
COV_DIR ?= $(BUILD)/cov-$(COV_CFG)
COV_CONFIGS := small default
# both builds run side by side under make -j, so each takes half of the machine
COV_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))
COV_OPT ?= -O0
override COV_TARGET := 90

COV_SHAPE_default := 32 4 40
COV_SHAPE_small := 8 2 24

# package and interface first, the top last, cover points and new models in between
COV_TB_MIDDLE := $(filter-out dv/tb/rh_tb_pkg.sv dv/tb/rh_tb_if.sv dv/tb/tb_top.sv, \
  $(patsubst $(REPO)/%,%,$(sort $(wildcard $(REPO)/dv/tb/*.sv))))
COV_TB_SRC := dv/tb/rh_tb_pkg.sv dv/tb/rh_tb_if.sv $(COV_TB_MIDDLE) dv/tb/tb_top.sv

COV_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
  --x-assign unique --x-initial unique -j $(COV_JOBS) --build-jobs $(COV_JOBS) -CFLAGS $(COV_OPT) \
  --coverage-line --coverage-user +incdir+rtl/common --top-module tb_top \
  +define+RH_FAN_IN=$(word 1,$(COV_SHAPE_$(COV_CFG))) \
  +define+RH_LANES=$(word 2,$(COV_SHAPE_$(COV_CFG))) \
  +define+RH_MAX_KEY=$(word 3,$(COV_SHAPE_$(COV_CFG)))

# The case runner only passes its own plusargs, so every case calls this wrapper, which
# points the coverage file into the case folder. Cases run in parallel would otherwise
# overwrite one coverage.dat in the working folder.
define COV_WRAPPER
#!/bin/sh
out=./results.txt
for arg in "$$@"; do
  case $$arg in +results=*) out=$${arg#+results=} ;; esac
done
exec "$${0%/*}/obj/Vtb_top" "$$@" "+verilator+coverage+file+$${out%/*}/coverage.dat"
endef
export COV_WRAPPER

define COV_SUMMARY
import collections, pathlib, re, sys

cov_dir, cfg, target, repo = pathlib.Path(sys.argv[1]), sys.argv[2], float(sys.argv[3]), pathlib.Path(sys.argv[4])
run_status = int(sys.argv[5])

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
out.append(f"RTL line coverage, configuration {cfg}, cases of the list top")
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

.PHONY: coverage coverage-build coverage-run coverage-report $(addprefix coverage-,$(COV_CONFIGS))

# every shipped build is measured on its own
coverage: $(addprefix coverage-,$(COV_CONFIGS))

$(addprefix coverage-,$(COV_CONFIGS)): coverage-%:
	@$(MAKE) --no-print-directory coverage-report COV_CFG=$*

coverage-build:
	@mkdir -p $(COV_DIR)
	@date +%s > $(COV_DIR)/start
	@echo "coverage build: $(COV_CFG)"
	@cd $(REPO) && $(VERILATOR) $(COV_FLAGS) -f $(RTL_F) $(COV_TB_SRC) -Mdir $(COV_DIR)/obj -o Vtb_top \
	  > $(COV_DIR)/build.log 2>&1 || { tail -40 $(COV_DIR)/build.log; echo "FAIL coverage build"; exit 1; }
	@printf '%s\n' "$$COV_WRAPPER" > $(COV_DIR)/Vtb_top
	@chmod +x $(COV_DIR)/Vtb_top
	@echo "coverage build [$(COV_CFG)] $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) )) s"

# stale coverage files of earlier runs must not enter the merge
coverage-run: coverage-build
	@rm -rf $(COV_DIR)/cases $(COV_DIR)/run.status $(COV_DIR)/merged.dat
	@cd $(REPO) && $(PYTHON) dv/tests/rh_run.py --list top --cfg $(COV_CFG) --build $(COV_DIR) \
	  --jobs $(COV_JOBS) > $(COV_DIR)/run.log 2>&1; echo $$? > $(COV_DIR)/run.status; \
	  cat $(COV_DIR)/run.log

coverage-report: coverage-run
	@test -f $(COV_DIR)/run.status || { echo "FAIL coverage: the case list did not run"; exit 1; }
	@cases=$$(ls -d $(COV_DIR)/cases/*/ 2>/dev/null); \
	[ -n "$$cases" ] || { echo "FAIL coverage: no case folders in $(COV_DIR)/cases"; exit 1; }; \
	files=""; : > $(COV_DIR)/missing.txt; for dir in $$cases; do \
	  if [ -s $$dir/coverage.dat ]; then files="$$files $$dir/coverage.dat"; \
	  else basename $$dir >> $(COV_DIR)/missing.txt; fi; \
	done; [ -n "$$files" ] || { echo "FAIL coverage: no case wrote coverage data"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$files > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage: merge failed"; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 \
	  || { cat $(COV_DIR)/annotate.log; echo "FAIL coverage: annotation failed"; exit 1; }; \
	cd $(REPO) && $(PYTHON) -c "$$COV_SUMMARY" $(COV_DIR) $(COV_CFG) $(COV_TARGET) $(REPO) $$(cat $(COV_DIR)/run.status); \
	status=$$?; echo "coverage build and run [$(COV_CFG)] $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) )) s"; exit $$status
