#!/usr/bin/env bash
# usage: dv/tb/gen.sh <test> <outdir> [ilmodel.gen options]
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 <test> <outdir> [ilmodel.gen options]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
export PYTHONPATH="$root/dv/model${PYTHONPATH:+:$PYTHONPATH}"
export PYTHONDONTWRITEBYTECODE=1
exec python3 -m ilmodel.gen --test "$1" --out "$2" "${@:3}"
