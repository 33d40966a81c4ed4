#!/usr/bin/env bash
# usage: scripts/lint.sh [full|formal ...]
set -euo pipefail

out=build/lint
mkdir -p "$out"
if [ $# -gt 0 ]; then
  builds=("$@")
else
  builds=(full formal)
fi

verilator_waivers=()
slang_waivers=()
[ -f lint/verilator.vlt ] && verilator_waivers=(lint/verilator.vlt)
[ -f lint/slang.toml ] && slang_waivers=(--waiver-file lint/slang.toml)

show() {
  head -n 40 "$1"
  echo "(full log in $1)"
}

failed=0
summary=()
for build in "${builds[@]}"; do
  lists=(rtl/build_"$build".f rtl/il_l1calo_chk.f)
  if ! python3 scripts/filelist.py "${lists[@]}"; then
    summary+=("$build: file list incomplete, not linted")
    failed=1
    continue
  fi

  # verilator
  log=$out/${build}_verilator.log
  if verilator --lint-only -Wall "${verilator_waivers[@]}" -f "${lists[0]}" -f "${lists[1]}" >"$log" 2>&1; then
    verilator_result=clean
  else
    verilator_result="$(grep -c '^%Warning' "$log" || true) warnings, $(grep "^%Error" "$log" | grep -vc "Exiting due to" || true) errors"
    show "$log"
    failed=1
  fi

  # slang
  log=$out/${build}_slang.log
  if slang --error-limit 0 "${slang_waivers[@]}" -f "${lists[0]}" -f "${lists[1]}" >"$log" 2>&1 &&
    grep -q '^Build succeeded: 0 errors, 0 warnings' "$log"; then
    slang_result=clean
  else
    slang_result="$(grep -c ': warning:' "$log" || true) warnings, $(grep -c ': error:' "$log" || true) errors"
    show "$log"
    failed=1
  fi

  summary+=("$build: verilator $verilator_result, slang $slang_result")
done

for line in "${summary[@]}"; do
  echo "lint $line"
done
exit $failed
