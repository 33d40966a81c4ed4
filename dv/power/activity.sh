#!/usr/bin/env bash
# usage: dv/power/activity.sh, or make activity
set -euo pipefail

test_name=power_low
out=build/activity

fail() {
  echo "activity: error: $*" >&2
  exit 1
}

mkdir -p "$out"
verilator --binary --timing --assert --x-assign unique --x-initial unique --timescale 1ns/1ps \
  -Wno-fatal --output-split 4000 --output-split-cfuncs 400 -CFLAGS -O1 -f dv/power/activity.f \
  --top-module tb_l1calo --build-jobs 2 -Mdir "$out/obj" >"$out/build.log" 2>&1 ||
  fail "build failed, see $out/build.log"
rm -rf "$out/$test_name"
PYTHONPATH=dv/model python3 -m ilmodel.gen --test "$test_name" --out "$out/$test_name/case" \
  >"$out/gen.log" 2>&1 || fail "generator failed, see $out/gen.log"
"$out/obj/Vtb_l1calo" +verilator+rand+reset+2 +verilator+seed+1 +test="$test_name" \
  +casedir="$(pwd)/$out/$test_name/case" >"$out/$test_name.log" 2>&1 ||
  fail "run failed, see $out/$test_name.log"
grep -q '^TEST PASSED' "$out/$test_name.log" || fail "$test_name did not pass, see $out/$test_name.log"
grep '^activity ' "$out/$test_name.log" || fail "no activity lines in $out/$test_name.log"
