#!/usr/bin/env bash
# Usage: dv/sva/selftest.sh OUTDIR
# Applies each fault of dv/sva/faults.tsv to its own copy of the tree, runs
# one case of the read-port arbiter's unit testbench on the large build, and
# passes a row only if the named assertion fails in that run. A fault whose
# text is not found exactly once, or a copy that does not build, fails.
set -u
out=${1:?usage: dv/sva/selftest.sh OUTDIR}
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
status=0

while IFS=$'\t' read -r id file old new class case_name assertion; do
  case $id in \#* | id | "") continue ;; esac
  copy=$out/$id/tree
  rm -rf "$out/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -co --exclude-standard -z | xargs -0 cp --parents -t "$copy")

  # FAULT
  if ! OLD=$old NEW=$new python3 - "$copy/$file" << 'PY'; then
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
    echo "FAIL selftest-$id (fault text not found exactly once in $file)"
    status=1
    continue
  fi

  # RUN
  log=$out/$id/run.log
  (cd "$copy" && RDARB_CLASSES=$class RDARB_CASES=$case_name dv/unit/rdarb/run.sh large "$out/$id/unit") > "$log" 2>&1
  if grep -q "FAIL ${class}_build" "$log"; then
    echo "FAIL selftest-$id (the faulty copy does not build; see $log)"
    status=1
  elif grep -rqs "Assertion failed in .*\.$assertion" "$out/$id/unit"; then
    echo "PASS selftest-$id ($assertion fired in ${class}_$case_name)"
  else
    echo "FAIL selftest-$id ($assertion did not fire in ${class}_$case_name; see $log)"
    status=1
  fi
done < "$root/dv/sva/faults.tsv"
exit $status
