#!/usr/bin/env bash
# usage: scripts/formal.sh [dv/formal/NAME.sby ...]
set -euo pipefail
export TMPDIR=/tmp

out=build/formal
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-3600}

# FORMAL_DEPTH=ci runs each bounded task at the CI depth that its .sby file
# gives next to the full depth, where the two differ
export FORMAL_DEPTH=${FORMAL_DEPTH:-full}
if [ "$FORMAL_DEPTH" != full ] && [ "$FORMAL_DEPTH" != ci ]; then
  echo "error: FORMAL_DEPTH is $FORMAL_DEPTH, expected full or ci"
  exit 1
fi

# proofs at once, also limited by memory: half of it for the proofs, at most
# FORMAL_TASK_GB for each, above the largest peak measured (about 0.5 GB)
task_gb=${FORMAL_TASK_GB:-2}
memory_gb=$(awk '/^MemTotal:/ { print int($2 / 1048576) }' /proc/meminfo 2>/dev/null || echo 0)
if [ "${memory_gb:-0}" -gt 0 ]; then
  memory_jobs=$((memory_gb / 2 / task_gb))
  [ "$memory_jobs" -lt 1 ] && memory_jobs=1
  [ "$jobs" -gt "$memory_jobs" ] && jobs=$memory_jobs
fi
mkdir -p "$out"
previous=""
[ -f "$out/results.tsv" ] && previous=$(cat "$out/results.tsv")
rm -f "$out/summary.txt" "$out/results.tsv"

if [ $# -gt 0 ]; then
  files=("$@")
else
  shopt -s nullglob
  files=(dv/formal/*.sby)
  shopt -u nullglob
fi
if [ ${#files[@]} -eq 0 ]; then
  echo "error: no proofs found (dv/formal/*.sby)"
  exit 1
fi
for file in "${files[@]}"; do
  if [ ! -f "$file" ]; then
    echo "error: $file does not exist"
    exit 1
  fi
done

missing=()
for tool in sby yosys yosys-abc yosys-smtbmc timeout python3; do
  command -v "$tool" >/dev/null 2>&1 || missing+=("$tool")
done
if [ ${#missing[@]} -gt 0 ]; then
  echo "error: missing tools: ${missing[*]}"
  exit 1
fi

# one line per task: file, name, task, mode, depth and the solvers its engines call
plan=$(python3 - "${files[@]}" <<'EOF'
import json, subprocess, sys
from pathlib import Path

SOLVERS = {"yices": "yices-smt2", "z3": "z3", "boolector": "boolector", "bitwuzla": "bitwuzla",
           "cvc4": "cvc4", "cvc5": "cvc5", "mathsat": "mathsat", "pono": "pono", "btormc": "btormc",
           "suprove": "suprove", "avy": "avy", "rIC3": "rIC3"}

def options(file, task):
    command = ["sby", "--dumpcfg", file] + ([task] if task else [])
    text = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    section, found = "", {}
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[options]" and line:
            key, _, value = line.partition(" ")
            found[key] = value.strip()
    return found

for file in sys.argv[1:]:
    name = Path(file).stem
    try:
        info = json.loads(subprocess.run(["sby", "--dumptaskinfo", file], capture_output=True,
                                         text=True, check=True).stdout)
    except (subprocess.CalledProcessError, json.JSONDecodeError) as error:
        sys.exit(f"error: sby cannot read {file}: {error}")
    for task, entry in info.items():
        found = options(file, task)
        mode = found.get("mode", entry.get("mode", "?"))
        depth = "unbounded" if mode in ("prove", "live") else found.get("depth", "20")
        tools = set()
        for engines in entry.get("engines", {}).values():
            for engine in engines:
                words = [word for word in engine if not word.startswith("-")]
                if words[0] == "abc":
                    tools.add("yosys-abc")
                elif words[0] == "smtbmc":
                    solver = next((word for word in words[1:] if word in SOLVERS), "yices")
                    tools.update(("yosys-smtbmc", SOLVERS[solver]))
                elif len(words) > 1 and words[1] in SOLVERS:
                    tools.add(SOLVERS[words[1]])
        print("\t".join([file, name, task or "-", mode, depth, " ".join(sorted(tools)) or "-"]))
EOF
) || {
  echo "error: the proof files cannot be read"
  exit 1
}

while IFS=$'\t' read -r file name task mode depth tools; do
  [ "$tools" = "-" ] && continue
  for tool in $tools; do
    command -v "$tool" >/dev/null 2>&1 || missing+=("$tool ($name $task)")
  done
done <<<"$plan"
if [ ${#missing[@]} -gt 0 ]; then
  echo "error: missing solvers: ${missing[*]}"
  exit 1
fi

# a task passes only with PASS in its status file, so a time-out, an unknown or a crash fails
prove() {
  local file=$1 name=$2 task=$3 mode=$4 depth=$5
  local work=$out/$name log result seconds cpu code=0 status
  local arguments=("$file")
  if [ "$task" != "-" ]; then
    work=$out/${name}_$task
    arguments+=("$task")
  fi
  log=$work.log
  rm -f "$work.result"
  seconds=$SECONDS
  timeout -k 60 "$limit" sby -f -d "$work" "${arguments[@]}" >"$log" 2>&1 || code=$?
  seconds=$((SECONDS - seconds))
  # processor time of yosys and the engines, as the summary of sby gives it
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$log" | tail -n 1)
  cpu=${cpu:-0}
  status=$(cut -d' ' -f1 "$work/status" 2>/dev/null || true)
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    result="FAIL time-out after $limit s"
  elif [ "$status" = PASS ] && [ "$code" -eq 0 ]; then
    result=PASS
  else
    result="FAIL status ${status:-missing}, exit code $code"
  fi
  if [ "$mode" = prove ]; then
    line="$name $task ($mode, $depth, $seconds s, $cpu s of processor time)"
  else
    line="$name $task ($mode, depth $depth, $seconds s, $cpu s of processor time)"
  fi
  echo "$result" >"$work.result"
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$name" "$task" "$mode" "$depth" "$seconds" "$cpu" "$result" \
    >"$work.tsv"
  if [ "$result" = PASS ]; then
    # a passed task keeps its logs, status and cover traces, the models and sources take the disk
    find "$work" ! -type d ! -name '*.log' ! -name '*.txt' ! -name '*.xml' ! -name '*.vcd' \
      ! -name status ! -name PASS -delete 2>/dev/null || true
    find "$work" -mindepth 1 -type d -empty -delete 2>/dev/null || true
    echo "PASS $line"
  else
    echo "${result%% *} $line: ${result#FAIL }, see $log"
  fi
}

# an interrupted run stops its tasks, each timeout passes the signal on to sby
stop_tasks() {
  for pid in $(jobs -p); do
    pkill -TERM -P "$pid" 2>/dev/null || true
  done
  wait
  echo "formal: interrupted"
  exit 1
}
trap stop_tasks INT TERM

# longest tasks first, by the times of the last run here or else by processor
# times at the CI depth
slow="ro_order cover 400
lnk_rx_align any 300
ro_order bmc 260
ctl_commit bmc 230
ro_order small 216
latency bmc 178
ro_order contents 150
ro_order records 137
lnk_rx_align wide4 134
lnk_rx_align link0 125
lnk_rx_align link4 125
lnk_rx_align link8 125"
plan=$(awk -F'\t' -v previous="$previous" -v slow="$slow" '
  BEGIN {
    n = split(slow, lines, "\n")
    for (i = 1; i <= n; i++) { split(lines[i], word, " "); seconds[word[1] " " word[2]] = word[3] }
    n = split(previous, lines, "\n")
    for (i = 2; i <= n; i++) { split(lines[i], word, "\t"); if (word[5] + 0 > 0) seconds[word[1] " " word[2]] = word[5] }
  }
  { key = $2 " " $3; print (key in seconds ? seconds[key] : 0) "\t" NR "\t" $0 }
' <<<"$plan" | sort -t$'\t' -k1,1nr -k2,2n | cut -f3-)

echo "formal: $(wc -l <<<"$plan") tasks at $FORMAL_DEPTH depth, $jobs at once, time limit $limit s per task"
start=$SECONDS
running=0
while IFS=$'\t' read -r file name task mode depth tools; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  prove "$file" "$name" "$task" "$mode" "$depth" &
  running=$((running + 1))
done <<<"$plan"
wait

passed=0
failed=0
cpu_total=0
printf 'proof\ttask\tmode\tdepth\tseconds\tcpu\tresult\n' >"$out/results.tsv"
while IFS=$'\t' read -r file name task mode depth tools; do
  work=$out/$name
  [ "$task" != "-" ] && work=$out/${name}_$task
  if [ -f "$work.tsv" ] && [ "$(cat "$work.result")" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  if [ -f "$work.tsv" ]; then
    cpu_total=$((cpu_total + $(cut -f6 "$work.tsv")))
    cat "$work.tsv" >>"$out/results.tsv"
  else
    printf '%s\t%s\t%s\t%s\t\t\tFAIL no result\n' "$name" "$task" "$mode" "$depth" >>"$out/results.tsv"
  fi
done <<<"$plan"

echo "formal: $passed passed, $failed failed in $((SECONDS - start)) s ($cpu_total s of processor time, $FORMAL_DEPTH depth)" |
  tee "$out/summary.txt"
[ "$failed" -eq 0 ]
