#!/usr/bin/env python3
"""Checks the mutant run against the table: every row must have a result, a survivor fails unless
it is waived (at most two) or listed as a known issue, a proof row must be proven, and a row cut by
the time limit fails. With MUTANT_ROWS set, only the rows it lists are checked."""
import collections
import os
import sys

table, results, waivers, known = sys.argv[1:5]
rows = [line.rstrip("\n").split("\t") for line in open(table)][1:]
fields = {line.split("\t")[0]: line.rstrip("\n").split("\t")[1:] for line in open(results) if line.strip()}
outcome = {ident: values[0] for ident, values in fields.items()}
waived = {}
for line in open(waivers):
    if line.strip() and not line.startswith("#"):
        ident, reason = line.rstrip("\n").split("\t", 1)
        waived[ident] = reason
listed = set()
for line in open(known):
    if line.startswith("mutant "):
        listed.add(line.split()[1])
selected = set(os.environ.get("MUTANT_ROWS", "").split())
if len(waived) > 2:
    sys.exit(f"FAIL mutants: {len(waived)} waivers, at most two are allowed")
status = 0
killed = 0
proven = collections.Counter()
survivors = 0
skipped = 0
for row in rows:
    ident, unit, target = row[0], row[1], row[7]
    result = outcome.get(ident)
    method = target.split("-", 1)[0]
    timing = ", ".join(fields.get(ident, [])[1:])
    if selected and ident not in selected:
        skipped += 1
        print(f"NOT RUN  {ident} {unit} ({target}), not in MUTANT_ROWS")
    elif method in ("eqy", "sby") and result == "proven":
        proven[method] += 1
        print(f"PROVEN   {ident} {unit} equivalent by {target} ({timing})")
    elif method in ("eqy", "sby"):
        print(f"FAIL     {ident} {unit}: proof {target} {result or 'no result'}")
        status = 1
    elif result == "killed":
        killed += 1
        print(f"KILLED   {ident} {unit} by {target} ({timing})")
    elif result == "survived" and ident in waived:
        survivors += 1
        print(f"WAIVED   {ident} {unit}: {waived[ident]}")
    elif result == "survived" and ident in listed:
        survivors += 1
        print(f"KNOWN    {ident} {unit} survived against {target}")
    else:
        print(f"FAIL     {ident} {unit}: {result or 'no result'}")
        status = 1
run = len(rows) - skipped
print(f"mutants: {run} of {len(rows)} rows run, {killed} killed by a test, "
      f"{proven['eqy']} proven equivalent by eqy, {proven['sby']} proven equivalent by an sby miter, "
      f"{survivors} surviving (waived or known)")
sys.exit(status)
