#!/usr/bin/env bash
# Applies each mutant of the table to its own copy of the repository and runs the mutant's test there.
# Usage: run.sh RESULT_FILE [UNIT...]
# MUTANT_TABLE names another table of the same columns, MUTANT_TIMEOUT the wall-clock limit of one
# row in seconds (a row cut by it is no kill), and MUTANT_ROWS limits the run to the rows it lists.
# A row whose test is eqy-ID or sby-ID is a proof that the mutant is equivalent to the original,
# so it is proven when that target passes and unproven when it fails.
set -uo pipefail
repo=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
limit=${MUTANT_TIMEOUT:-2700}
result=$1
shift
units=" $* "
rows=" ${MUTANT_ROWS:-} "
work="$repo/build/mutants"
mkdir -p "$work/bin"
: >"$result"

# The tests of the copies build through this wrapper. It compiles the C++ at -O0 whatever level
# a unit's makefile asks for, because a unit build at -O1 or -Os costs more CPU time than the run
# that kills the mutant, and the level never changes what the test checks. It also marks the copy
# when a build fails, because a mutant that does not build is no kill.
verilator_path=$(command -v verilator)
cat >"$work/bin/verilator" <<WRAPPER
#!/bin/sh
"$verilator_path" "\$@" -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 && exit 0
status=\$?
echo "verilator exit \$status" >>"\$MUTANT_COPY/build-failed"
exit \$status
WRAPPER
chmod +x "$work/bin/verilator"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$repo" && git archive HEAD | tar -x -C "$copy")
  local text
  text=$(sed -n "${line}p" "$copy/$file")
  if [[ "$(echo "$text" | sed 's/^ *//;s/ *$//')" != "$old" ]]; then
    echo -e "$id\tline-gone" >>"$result"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
lines[number] = lines[number].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
PY
  # wall and CPU seconds of the test, children included
  local status start=$SECONDS
  local TIMEFORMAT='%U %S'
  { time (cd "$copy" && MUTANT_COPY="$copy" PATH="$work/bin:$PATH" timeout "$limit" make -s "$target" \
    >"$copy/test.log" 2>&1); } 2>"$copy/time.txt"
  status=$?
  local seconds=$((SECONDS - start))
  local cpu
  cpu=$(awk '{printf "%.0f", $1 + $2}' "$copy/time.txt")
  if [[ $status -eq 124 ]]; then
    echo -e "$id\ttimeout\t${seconds} s\t${cpu} cpu-s" >>"$result"
  elif [[ "$target" =~ ^(eqy|sby)- ]]; then
    if [[ $status -eq 0 ]]; then
      echo -e "$id\tproven\t${seconds} s\t${cpu} cpu-s" >>"$result"
    else
      echo -e "$id\tunproven\t${seconds} s\t${cpu} cpu-s" >>"$result"
    fi
  elif [[ -e "$copy/build-failed" ]]; then
    echo -e "$id\tbuild-error\t${seconds} s\t${cpu} cpu-s" >>"$result"
  elif [[ $status -eq 0 ]]; then
    echo -e "$id\tsurvived\t${seconds} s\t${cpu} cpu-s" >>"$result"
  else
    echo -e "$id\tkilled\t${seconds} s\t${cpu} cpu-s" >>"$result"
  fi
  rm -rf "$copy/build"
}

while IFS=$'\t' read -r id unit file line kind old new target; do
  [[ "$id" == "id" ]] && continue
  [[ "$units" == "  " || "$units" == *" $unit "* ]] || continue
  [[ "$rows" == "  " || "$rows" == *" $id "* ]] || continue
  run_one "$id" "$file" "$line" "$old" "$new" "$target" &
  while [[ $(jobs -r | wc -l) -ge ${MUTANT_JOBS:-4} ]]; do sleep 1; done
done <"$table"
wait
sort -o "$result" "$result"
cat "$result"
