#!/usr/bin/env python3
"""Prints the source files named by a .f list, nested lists expanded, as absolute paths."""
import os
import sys


def expand(path, repo, out):
    with open(os.path.join(repo, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+incdir+"):
                continue
            if line.startswith("-f "):
                expand(line[3:].strip(), repo, out)
            elif os.path.join(repo, line) not in out:
                out.append(os.path.join(repo, line))


files = []
expand(sys.argv[2], sys.argv[1], files)
print(" ".join(files))
