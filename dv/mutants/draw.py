#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each fault from a fixed operator list.

The rows are deliberate test bugs: each is applied to a copy of the repository by run.sh, never
to the product.

Rows are appended to mutants.tsv, never rewritten. Usage:
  draw.py UNIT TEST_TARGET COUNT FILE...
Half of the draws (rounded up) come from control lines, the rest from data lines.
"""
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(HERE, "mutants.tsv")
SEED_NAME = "rhine-mutant-draw"

# fixed operator list, tried in order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?= )", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" \+ ", " - "),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|count|last|end|full|empty|kill|quiet|credit|pending|busy|grant|gnt|req)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|logic|\)|\(|begin|end\b|end\s*$|default|assert|assume|cover|a_|c_)")


def candidates(path):
    rows = []
    in_sva = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_sva = True
            if in_sva:
                if stripped.startswith("`endif"):
                    in_sva = False
                continue
            if not stripped or SKIP.match(stripped):
                continue
            if re.search(r"\bgenvar\b|\bfor\s*\(", text):
                continue
            if mutate(text) is not None:
                rows.append((number, text.rstrip("\n")))
    return rows


def shuffled(lines):
    seed = subprocess.run(["bash", "-c", f"yes {SEED_NAME} | head -c 65536"],
                          capture_output=True, check=True).stdout
    seed_path = os.path.join(HERE, ".seed")
    with open(seed_path, "wb") as handle:
        handle.write(seed)
    try:
        out = subprocess.run(["shuf", f"--random-source={seed_path}"],
                             input="\n".join(lines) + "\n", capture_output=True,
                             text=True, check=True).stdout
    finally:
        os.remove(seed_path)
    return [line for line in out.splitlines() if line]


LVALUE = re.compile(r"^\s*[\w.\[\]:'+\-*/% ]*$")


def operator_match(pattern, text):
    # a non-blocking assignment is not a compare, so its arrow is never mutated
    for match in re.finditer(pattern, text):
        if match.group(0).startswith("<=") and LVALUE.match(text[:match.start()]):
            continue
        return match
    return None


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = operator_match(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def main():
    unit, target, count = sys.argv[1], sys.argv[2], int(sys.argv[3])
    files = sys.argv[4:]
    existing = set()
    next_id = 1
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for row in handle:
                if row.startswith("id\t"):
                    continue
                fields = row.rstrip("\n").split("\t")
                existing.add((fields[2], fields[3]))
                next_id = max(next_id, int(fields[0][1:]) + 1)
    control, data = [], []
    for path in files:
        for number, text in candidates(path):
            key = f"{path}\t{number}"
            if (path, str(number)) in existing:
                continue
            (control if CONTROL_WORDS.search(text) else data).append(key)
    want_control = (count + 1) // 2
    picks = shuffled(control)[:want_control]
    picks += shuffled(data)[:count - len(picks)]
    if len(picks) < count:
        picks += [key for key in shuffled(control) if key not in picks][:count - len(picks)]
    new_rows = []
    for key in picks:
        path, number = key.split("\t")
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        mutated = mutate(text)
        kind = "control" if key in control else "data"
        new_rows.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t{target}")
        next_id += 1
    header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if header:
            handle.write("id\tunit\tfile\tline\tkind\told\tnew\ttest\n")
        for row in new_rows:
            handle.write(row + "\n")
    print("\n".join(new_rows))


if __name__ == "__main__":
    main()
