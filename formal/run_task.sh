#!/bin/bash
# One SymbiYosys task on one core, timed
#
# Usage: run_task.sh SBY LIMIT FORMAL_DIR FILE.sby TASK RUN
# TASK is "-" for a file without tasks. Writes RUN.log (the tool's output) and
# RUN.time ("wall cpu exit", seconds) in FORMAL_DIR, and the work folder RUN.
set -u

sby=$1
limit=$2
formal_dir=$3
file=$4
task=$5
run=$6

if [ "$task" = "-" ]; then
  task=
fi

# The make jobserver is hidden from the tool, so -j 1 holds even under make -j
# and the number of tasks at once is set by the caller alone.
start=$(date +%s)
env -u MAKEFLAGS -u MFLAGS timeout --kill-after=30 "$limit" \
  "$sby" -f -j 1 -d "$formal_dir/$run" "$file" $task > "$formal_dir/$run.log" 2>&1
status=$?
end=$(date +%s)

# The times builtin must run in this shell, because a subshell has no children
times > "$formal_dir/$run.times"
cpu=$(awk 'NR == 2 {
  total = 0
  for (i = 1; i <= NF; i++) {
    split($i, part, "m")
    sub("s", "", part[2])
    total += part[1] * 60 + part[2]
  }
  printf "%.0f", total
}' "$formal_dir/$run.times")
rm -f "$formal_dir/$run.times"

echo "$((end - start)) $cpu $status" > "$formal_dir/$run.time"
