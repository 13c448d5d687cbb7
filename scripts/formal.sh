#!/usr/bin/env bash
# Formal proofs

set -u
cd "$(dirname "$0")/.."

SBY=${SBY:-sby}
TIME_LIMIT=${FORMAL_TIME_LIMIT:-300}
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
passed=0
failed=0

for proof in "${PROOFS[@]}"; do
  read -r name script task <<<"$proof"
  log="$BUILD/$name.log"
  echo "formal: $name ($script $task)"

  # Run the proof; a missing tool, an error, a time-out or an unknown result fails
  start=$(date +%s)
  if command -v "$SBY" >/dev/null; then
    (cd formal && timeout --kill-after=10 "$TIME_LIMIT" "$SBY" -f -d "../$BUILD/$name" "$script" "$task") >"$log" 2>&1
    code=$?
  else
    echo "formal: $SBY not found" >"$log"
    code=127
  fi
  seconds=$(($(date +%s) - start))

  # Name the depth: full for an unbounded proof, else the bound of the script
  mode=$(sed -n "s/^$task: mode //p" "formal/$script")
  bound=$(sed -n "s/^$task: depth //p" "formal/$script")
  if [ "$mode" = prove ]; then depth=full; else depth="depth=${bound:-20}"; fi

  if [ $code -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name $depth ${seconds}s"
  else
    failed=$((failed + 1))
    status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
    [ $code -eq 124 ] && status="TIMEOUT"
    echo "FAIL $name $depth ${seconds}s ${status:-ERROR} (see $log)"
    grep -E 'Assert failed|summary: .*(failed|returned)' "$log" | sed 's/^/  /' | head -n 8
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
