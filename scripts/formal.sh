#!/usr/bin/env bash
# Formal proofs

set -u
cd "$(dirname "$0")/.."

SBY=${SBY:-sby}
# Each proof process may use this many CPU seconds, and the whole proof this many seconds of wall
# time. The proofs take 63 to 158 CPU s on an idle machine and took up to 459 on a loaded one, so
# the CPU limit leaves twice the worst, and the wall limit is a third of CI's time.
CPU_LIMIT=${FORMAL_CPU_LIMIT:-900}
TIME_LIMIT=${FORMAL_TIME_LIMIT:-2400}
BUILD=build/formal

# Proofs: name, script, task
PROOFS=(
  "block block.sby bmc"
  "miss miss.sby prove"
  "sched sched.sby prove"
)
if [ $# -gt 0 ]; then
  selected=()
  for proof in "${PROOFS[@]}"; do
    for name in "$@"; do
      [ "${proof%% *}" = "$name" ] && selected+=("$proof")
    done
  done
  if [ ${#selected[@]} -ne $# ]; then
    echo "formal: unknown proof among: $*"
    echo "0 passed, 1 failed"
    exit 1
  fi
  PROOFS=("${selected[@]}")
fi

mkdir -p "$BUILD"
echo "formal: each proof may use ${CPU_LIMIT} CPU s a process and ${TIME_LIMIT} s of wall time"
passed=0
failed=0

# Run one proof and write its verdict line; a missing tool, an error, a time-out or an
# unknown result fails
run_proof() {
  local name=$1 script=$2 task=$3
  local log="$BUILD/$name.log"
  local start code seconds cpu mode bound depth status
  start=$(date +%s)
  rm -f "$BUILD/$name.times"
  if command -v "$SBY" >/dev/null; then
    (
      cd formal || exit 1
      ulimit -t "$CPU_LIMIT"
      timeout --kill-after=10 "$TIME_LIMIT" "$SBY" -f -d "../$BUILD/$name" "$script" "$task"
      code=$?
      times >"../$BUILD/$name.times"
      exit $code
    ) >"$log" 2>&1
    code=$?
  else
    echo "formal: $SBY not found" >"$log"
    code=127
  fi
  seconds=$(($(date +%s) - start))

  # Sum the user and system time of the proof's processes
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; ++i) { split($i, part, "m"); total += part[1] * 60 + part[2] } }
    END { printf "%.0f", total }' "$BUILD/$name.times" 2>/dev/null)

  # Name the depth: full for an unbounded proof, else the bound of the script
  mode=$(sed -n "s/^$task: mode //p" "formal/$script")
  bound=$(sed -n "s/^$task: depth //p" "formal/$script")
  if [ "$mode" = prove ]; then depth=full; else depth="depth=${bound:-20}"; fi

  if [ $code -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    echo "PASS $name $depth ${seconds}s, ${cpu:-unknown} CPU s" >"$BUILD/$name.verdict"
  else
    status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
    [ $code -eq 124 ] && status="TIMEOUT"
    {
      echo "FAIL $name $depth ${seconds}s, ${cpu:-unknown} CPU s, ${status:-ERROR} (see $log)"
      grep -E 'Assert failed|summary: .*(failed|returned)' "$log" | sed 's/^/  /' | head -n 8
    } >"$BUILD/$name.verdict"
  fi
}

# Run the proofs side by side, one engine each and at most one per core or per job of JOBS
cores=${JOBS:-$(nproc 2>/dev/null || echo 1)}
for proof in "${PROOFS[@]}"; do
  read -r name script task <<<"$proof"
  while [ "$(jobs -rp | wc -l)" -ge "$cores" ]; do
    wait -n
  done
  echo "formal: $name ($script $task)"
  rm -f "$BUILD/$name.verdict"
  run_proof "$name" "$script" "$task" &
done
wait

# Collect the verdicts; a proof without one failed
for proof in "${PROOFS[@]}"; do
  read -r name script task <<<"$proof"
  if [ -f "$BUILD/$name.verdict" ]; then
    cat "$BUILD/$name.verdict"
    if head -n 1 "$BUILD/$name.verdict" | grep -q '^PASS'; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    echo "FAIL $name left no verdict"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
