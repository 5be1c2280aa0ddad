#!/usr/bin/env bash
# Proves the mutant of one table row equivalent to its original line.
# Usage: prove.sh ID WORK_DIR
# The row's test names the method: sby-ID runs the SymbiYosys miter of ID.sby, eqy-ID runs eqy on
# ID.eqy. Either holds both versions of the row's file, whichever of the two the tree carries, so
# the proof runs the same in the repository and in a mutant copy of run.sh. PROOF_TIMEOUT is the
# wall-clock limit of one proof run in seconds; a run cut by it fails.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../.." && pwd)
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
limit=${PROOF_TIMEOUT:-600}
id=$1
work=$2

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z "$row" ]]; then
  echo "FAIL $id: no such row in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ old new test <<<"$row"
method=${test%%-*}
config="$here/$id.$method"
if [[ "$test" != "$method-$id" || ! -f "$config" ]]; then
  echo "FAIL $id: the row's test $test has no proof in $here"
  exit 1
fi

rm -rf "$work"
mkdir -p "$work"

# both versions of the line
text=$(sed -n "${line}p" "$repo/$file" | sed 's/^ *//;s/ *$//')
if [[ "$text" == "$old" ]]; then
  cp "$repo/$file" "$work/original.sv"
  from=$old to=$new source=original target=mutant
elif [[ "$text" == "$new" ]]; then
  cp "$repo/$file" "$work/mutant.sv"
  from=$new to=$old source=mutant target=original
else
  echo "FAIL $id: line $line of $file holds neither the old nor the new text"
  exit 1
fi
FROM="$from" TO="$to" LINE="$line" python3 - "$work/$source.sv" "$work/$target.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
number = int(os.environ["LINE"]) - 1
lines[number] = lines[number].replace(os.environ["FROM"], os.environ["TO"], 1)
open(sys.argv[2], "w").write("\n".join(lines))
PY
if cmp -s "$work/original.sv" "$work/mutant.sv"; then
  echo "FAIL $id: the mutant is the original"
  exit 1
fi

# the miter instantiates both copies, so the mutant's module is renamed
module=$(basename "$file" .sv)
if [[ "$method" == sby ]]; then
  sed -i "s/^module $module\$/module ${module}_mutant/" "$work/mutant.sv"
  grep -q "^module ${module}_mutant\$" "$work/mutant.sv" || {
    echo "FAIL $id: module $module not found in $file"
    exit 1
  }
fi
sed "s|@repo@|$repo|g" "$config" >"$work/$id.$method"

start=$SECONDS
case $method in
  sby)
    tasks=$(awk '/^\[/ { on = ($0 == "[tasks]"); next } on && NF { print $1 }' "$config")
    for task in ${tasks:-prove}; do
      run="$work/$task"
      [[ -n "$tasks" ]] || task=""
      status=0
      (cd "$work" && timeout "$limit" sby -f -d "$run" "$id.sby" $task >"$run.log" 2>&1) || status=$?
      result=$(awk '{print $1}' "$run/status" 2>/dev/null || true)
      if [[ "$result" != PASS ]]; then
        echo "FAIL $id ${task:-proof}: ${result:-no result} (exit $status), see $run.log"
        exit 1
      fi
      echo "$id ${task:-proof}: PASS"
    done
    ;;
  eqy)
    status=0
    (cd "$work" && timeout "$limit" eqy -f -d "$work/eqy" "$id.eqy" >"$work/eqy.log" 2>&1) || status=$?
    if [[ $status -ne 0 ]] || ! grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
      echo "FAIL $id: eqy exit $status, see $work/eqy.log"
      exit 1
    fi
    echo "$id eqy: PASS"
    ;;
esac
echo "PASS $test: the mutant of line $line of $file is equivalent to the original ($((SECONDS - start)) s)"
