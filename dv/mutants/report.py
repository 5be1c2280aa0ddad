#!/usr/bin/env python3
"""Checks the mutant run against the table: every row must have a result, a survivor fails unless
it is waived (at most two) or listed as a known issue, and a row cut by the time limit fails."""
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
if len(waived) > 2:
    sys.exit(f"FAIL mutants: {len(waived)} waivers, at most two are allowed")
status = 0
killed = 0
for row in rows:
    ident, unit, target = row[0], row[1], row[7]
    result = outcome.get(ident)
    if result == "killed":
        killed += 1
        print(f"KILLED   {ident} {unit} by {target} ({', '.join(fields[ident][1:])})")
    elif result == "survived" and ident in waived:
        print(f"WAIVED   {ident} {unit}: {waived[ident]}")
    elif result == "survived" and ident in listed:
        print(f"KNOWN    {ident} {unit} survived against {target}")
    else:
        print(f"FAIL     {ident} {unit}: {result or 'no result'}")
        status = 1
print(f"mutants: {killed} of {len(rows)} killed")
sys.exit(status)
