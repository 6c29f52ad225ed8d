#!/usr/bin/env bash
# Usage: dv/formal/run.sh OUTDIR [PROOF...]
# Runs every formal proof and prints one PASS or FAIL line per proof and the
# totals. An undecided, timed-out or broken proof, or one without a log, is a
# FAIL. FORMAL_JOBS proofs run at a time (JOBS where it is not set), at most
# four.
set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 OUTDIR [PROOF...]" >&2
  exit 2
fi
OUT=$1
shift
HERE=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$HERE/../.." && pwd)
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

jobs=${FORMAL_JOBS:-${JOBS:-$(nproc)}}
if ! [ "$jobs" -ge 1 ] 2>/dev/null; then
  jobs=1
fi
if [ "$jobs" -gt 4 ]; then
  jobs=4
fi

# Proof name, .sby file, task and time limit in seconds, longest first. With
# four at a time the limits add up to under ten minutes in the worst case.
PROOFS=(
  "count_small count.sby prove 480"
  "ckpt_large ckpt.sby large 300"
  "wbuf_int wbuf.sby int 300"
  "wbuf_fp wbuf.sby fp 300"
  "ckpt_small ckpt.sby small 180"
  "rdarb_fp rdarb.sby fp 120"
  "rdarb_int rdarb.sby int 120"
  "alloc_int alloc.sby int 120"
  "alloc_fp alloc.sby fp 120"
  "alloc_int_cover alloc.sby int_cover 60"
  "alloc_fp_cover alloc.sby fp_cover 60"
  "count_small_cover count.sby cover 60"
)

# Run only when named, to keep the formal run of CI short. The allocator at
# the four-bank size takes about two minutes a proof.
EXTRA=(
  "alloc_int_banks4 alloc.sby int_banks4 600"
  "alloc_fp_banks4 alloc.sby fp_banks4 600"
  "count_small_bmc count.sby bmc 600"
)

# FORMAL BUILD
# The small build with three registers in each of four banks, so that tags
# are four bits wide. Every other constant is the small build's own. The
# allocator also has a two-bank build of its own under alloc/.
CFG=$OUT/cfg
mkdir -p "$CFG"
sed -e 's/^localparam TAG_W .*/localparam TAG_W           = 4;/' \
  -e 's/^localparam ENTRY_W .*/localparam ENTRY_W         = 2;/' \
  -e 's/^localparam INT_BANK_REGS .*/localparam INT_BANK_REGS   = 3;/' \
  -e 's/^localparam FP_BANK_REGS .*/localparam FP_BANK_REGS    = 3;/' \
  -e 's/^localparam INT_REGS .*/localparam INT_REGS        = 12;/' \
  -e 's/^localparam FP_REGS .*/localparam FP_REGS         = 12;/' \
  -e 's/^localparam TAG_SPACE .*/localparam TAG_SPACE       = 16;/' \
  "$ROOT/rtl/small/alp_cfg.vh" > "$CFG/alp_cfg.vh"
changed=$(diff "$ROOT/rtl/small/alp_cfg.vh" "$CFG/alp_cfg.vh" | grep -c '^>')
if [ "$changed" -ne 7 ]; then
  echo "FAIL config (expected 7 changed constants in the small build, found $changed)"
  echo "0 passed, 1 failed"
  exit 1
fi
export FORMAL_CFG=$CFG

# The rename count proof uses the small build with 2-bit tags, as the
# rename proofs of the mutant flow do.
RENAME=$OUT/rename_cfg
mkdir -p "$RENAME"
sed -e 's/^localparam TAG_W .*/localparam TAG_W           = 2;/' \
  -e 's/^localparam TAG_SPACE .*/localparam TAG_SPACE       = 4;/' \
  "$ROOT/rtl/small/alp_cfg.vh" > "$RENAME/alp_cfg.vh"
changed=$(diff "$ROOT/rtl/small/alp_cfg.vh" "$RENAME/alp_cfg.vh" | grep -c '^>')
if [ "$changed" -ne 2 ]; then
  echo "FAIL config (expected 2 changed constants in the rename build, found $changed)"
  echo "0 passed, 1 failed"
  exit 1
fi
export RENAME_CFG=$RENAME

# RUN
prove() {
  local name=$1 sby=$2 task=$3 limit=${PROOF_TIMEOUT:-$4} work log start rc seconds status reason depth how
  work=$OUT/$name
  log=$OUT/$name.log
  rm -rf "$work" "$log"
  start=$(date +%s)
  # File paths in the .sby files are relative to this folder. The time limit
  # covers the whole process group, engines included.
  (cd "$HERE" && timeout -k 10 "$limit" sby -f -d "$work" "$sby" "$task") > "$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if [ ! -s "$log" ]; then
    echo "FAIL $name (no log)"
    return
  fi
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "FAIL $name (timed out after ${limit} s)"
    return
  fi
  status=$(awk '{print $1}' "$work/status" 2>/dev/null)
  if [ "$status" != PASS ] || [ $rc -ne 0 ]; then
    reason=$(grep -m1 -E 'Assert failed|Unreached cover|failed assertion|ERROR|did not return' "$log" | sed 's/^SBY [0-9:]* \[[^]]*\] //')
    echo "FAIL $name (${status:-no status}: ${reason:-see $log})"
    return
  fi

  # Which engine decided, and the depth of a bounded run
  depth=$(grep -m1 -E '^depth ' "$work/config.sby" | awk '{print $2}')
  if grep -qE '^mode cover' "$work/config.sby"; then
    if grep -q 'Unreached cover' "$log" || ! grep -q 'Reached cover statement' "$log"; then
      echo "FAIL $name (a cover statement was not reached)"
      return
    fi
    how="smtbmc cover, $(grep -c 'Reached cover statement' "$log") covers reached within depth ${depth:-20}"
  elif grep -q 'successful proof by k-induction' "$log"; then
    how="smtbmc k-induction at depth ${depth:-20}, unbounded"
  elif grep -q 'engine_[0-9]* (abc pdr) returned PASS' "$log"; then
    how="abc pdr, unbounded"
  elif grep -qE '^mode bmc' "$work/config.sby"; then
    if grep -q 'engine_[0-9]* (abc bmc3) returned PASS' "$log"; then
      how="abc bmc3, bounded at depth ${depth:-20}"
    else
      how="smtbmc bmc, bounded at depth ${depth:-20}"
    fi
  else
    echo "FAIL $name (passed, but the log names no engine result)"
    return
  fi
  echo "PASS $name ($how, ${seconds} s)"
}
export -f prove
export OUT HERE

: > "$OUT/selected.txt"
for entry in "${PROOFS[@]}" "${EXTRA[@]}"; do
  read -r name sby task limit <<< "$entry"
  if [ $# -eq 0 ] && printf '%s\n' "${EXTRA[@]}" | grep -q "^$name "; then
    continue
  fi
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then
    continue
  fi
  rm -f "$OUT/$name.result"
  echo "$name $sby $task $limit" >> "$OUT/selected.txt"
done
if [ $# -gt 0 ]; then
  for name in "$@"; do
    if ! grep -q "^$name " "$OUT/selected.txt"; then
      echo "$name - - 0" >> "$OUT/selected.txt"
    fi
  done
fi

start=$(date +%s)
grep -v ' - - 0$' "$OUT/selected.txt" |
  xargs -P "$jobs" -L 1 bash -c 'prove "$1" "$2" "$3" "$4" > "$OUT/$1.result"' _

# SUMMARY
# Lines are printed in list order, whatever order the proofs finished in.
passed=0
failed=0
while read -r name sby _; do
  if [ "$sby" = - ]; then
    echo "FAIL $name (no such proof)"
    failed=$((failed + 1))
  elif [ -s "$OUT/$name.result" ]; then
    cat "$OUT/$name.result"
    if grep -q '^PASS ' "$OUT/$name.result"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    echo "FAIL $name (no result)"
    failed=$((failed + 1))
  fi
done < "$OUT/selected.txt"

echo "formal run took $(($(date +%s) - start)) s with $jobs proofs at a time"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
