#!/usr/bin/env bash
# Usage: dv/run_top_faults.sh OUTDIR [ID...]
# Applies each fault of dv/tests/top/faults.tsv (or the rows named) to its own
# copy of the tree, builds the top level of the row's build on Verilator and
# runs the row's test from dv/tests/top/tests.list. A row passes only if the
# test fails with the row's message in its log. A fault that does not match
# exactly once, or a copy that does not build, fails the row.
set -u
out=${1:?usage: dv/run_top_faults.sh OUTDIR [ID...]}
shift
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
status=0

while IFS=$'\t' read -r id file pattern replacement build test message; do
  case $id in \#* | id | "") continue ;; esac
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  copy=$out/$id/tree
  rm -rf "$out/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -co --exclude-standard -z | xargs -0 cp --parents -t "$copy")

  # FAULT
  if ! PATTERN=$pattern REPLACEMENT=$replacement python3 - "$copy/$file" << 'PY'; then
import os, re, sys
path = sys.argv[1]
text = open(path).read()
new, count = re.subn(os.environ["PATTERN"], os.environ["REPLACEMENT"], text)
if count != 1:
    sys.exit(1)
open(path, "w").write(new)
PY
    echo "FAIL top-fault-$id (pattern not matched exactly once in $file)"
    status=1
    continue
  fi

  # RUN
  grep -P "^$test\t|^$test " "$root/dv/tests/top/tests.list" > "$out/$id/test.list"
  if [ ! -s "$out/$id/test.list" ]; then
    echo "FAIL top-fault-$id (no test $test in the test list)"
    status=1
    continue
  fi
  (cd "$copy" && dv/run_top.sh "$build" verilator "$out/$id/run" "$out/$id/test.list") > "$out/$id/run.log" 2>&1
  log=$out/$id/run/$test.log
  if grep -q "FAIL build" "$out/$id/run.log"; then
    echo "FAIL top-fault-$id (the faulty copy does not build; see $out/$id/run.log)"
    status=1
  elif grep -q "^FAIL $test" "$out/$id/run.log" && grep -q "$message" "$log"; then
    echo "PASS top-fault-$id ($test fails: $(grep -m1 "$message" "$log"))"
  else
    echo "FAIL top-fault-$id ($test did not fail with \"$message\"; see $log)"
    status=1
  fi
done < "$root/dv/tests/top/faults.tsv"
exit $status
