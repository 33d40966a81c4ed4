#!/usr/bin/env bash
# usage: scripts/formal.sh [dv/formal/NAME.sby ...]
set -euo pipefail
export TMPDIR=/tmp

out=build/formal
mkdir -p "$out"
if [ $# -gt 0 ]; then
  jobs=("$@")
else
  shopt -s nullglob
  jobs=(dv/formal/*.sby)
  shopt -u nullglob
fi
if [ ${#jobs[@]} -eq 0 ]; then
  echo "error: no proofs found (dv/formal/*.sby)"
  exit 1
fi

passed=0
failed=0
for job in "${jobs[@]}"; do
  name=$(basename "$job" .sby)
  log=$out/$name.log

  # every task must end in PASS, an unknown or an error counts as a failure
  if sby -f --prefix "$out/$name" "$job" >"$log" 2>&1 &&
    grep -q 'DONE (PASS' "$log" && ! grep 'DONE (' "$log" | grep -qv 'DONE (PASS'; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    result=$(grep -o 'DONE ([A-Z]*' "$log" | cut -c7- | sort -u | paste -sd, -)
    echo "FAIL $name (${result:-no result}), see $log"
  fi
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
