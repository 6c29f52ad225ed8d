#!/usr/bin/env bash
# Usage: dv/formal/run.sh OUTDIR [PROOF...]
# Runs every formal proof and prints one PASS or FAIL line per proof. An
# undecided, timed-out or broken proof is a FAIL.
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

# Proof name, .sby file, task and time limit in seconds. The limits allow
# for a loaded machine; the allocator proofs are not expected to finish.
PROOFS=(
  "wbuf_int wbuf.sby int 900"
  "wbuf_fp wbuf.sby fp 900"
  "alloc_int alloc.sby int 300"
  "alloc_fp alloc.sby fp 300"
  "ckpt_small ckpt.sby small 900"
  "ckpt_large ckpt.sby large 900"
  "rdarb_int rdarb.sby int 900"
  "rdarb_fp rdarb.sby fp 900"
)

# FORMAL BUILD
# The small build with three registers in each of four banks, so that tags
# are four bits wide. Every other constant is the small build's own.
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
  echo "FAIL formal/config (expected 7 changed constants in the small build, found $changed)"
  exit 1
fi
export FORMAL_CFG=$CFG

# RUN
# Proofs run FORMAL_JOBS at a time, and their lines are printed in order.
prove() {
  local name=$1 sby=$2 task=$3 limit=${PROOF_TIMEOUT:-$4} work start rc seconds status reason depth how
  work=$OUT/$name
  start=$(date +%s)
  # File paths in the .sby files are relative to this folder
  (cd "$HERE" && timeout "$limit" sby -f -d "$work" "$sby" "$task") > "$OUT/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  status=$(cat "$work/status" 2>/dev/null | awk '{print $1}')
  if [ $rc -eq 124 ]; then
    echo "FAIL formal/$name (timed out after ${limit} s)"
    return
  fi
  if [ "$status" != PASS ] || [ $rc -ne 0 ]; then
    reason=$(grep -m1 -E 'failed assertion|ERROR|did not return' "$OUT/$name.log" | sed 's/^SBY [0-9:]* //')
    echo "FAIL formal/$name (${status:-no status}: ${reason:-see $OUT/$name.log})"
    return
  fi
  # Which engine decided, and the depth of a bounded proof
  if grep -q 'successful proof by k-induction' "$OUT/$name.log"; then
    depth=$(grep -m1 -E '^depth ' "$work/config.sby" | awk '{print $2}')
    how="smtbmc k-induction at depth ${depth:-20}, unbounded"
  elif grep -q 'engine_[0-9]* (abc pdr) returned PASS' "$OUT/$name.log"; then
    how="abc pdr, unbounded"
  elif grep -qE '^mode bmc' "$work/config.sby"; then
    depth=$(grep -m1 -E '^depth ' "$work/config.sby" | awk '{print $2}')
    how="smtbmc bmc, depth ${depth:-20}"
  else
    echo "FAIL formal/$name (passed, but the log names no engine result)"
    return
  fi
  echo "PASS formal/$name ($how, ${seconds} s)"
}
export -f prove
export OUT HERE

: > "$OUT/selected.txt"
for entry in "${PROOFS[@]}"; do
  read -r name sby task limit <<< "$entry"
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then
    continue
  fi
  rm -f "$OUT/$name.result"
  echo "$name $sby $task $limit" >> "$OUT/selected.txt"
done
xargs -P "${FORMAL_JOBS:-4}" -L 1 bash -c 'prove "$1" "$2" "$3" "$4" > "$OUT/$1.result"' _ < "$OUT/selected.txt"

failed=0
while read -r name _; do
  if [ -s "$OUT/$name.result" ]; then
    cat "$OUT/$name.result"
    grep -q '^PASS ' "$OUT/$name.result" || failed=$((failed + 1))
  else
    echo "FAIL formal/$name (no result)"
    failed=$((failed + 1))
  fi
done < "$OUT/selected.txt"

if [ $failed -ne 0 ]; then
  exit 1
fi
