#!/bin/sh
# Run one task of a property file and write its line of the results table
# usage: run_task.sh BUILD_DIR GROUP TASK
set -u
build=$1
group=$2
task=$3
sby_file=dv/formal/utm_$group.sby
work=$build/${group}_$task

# The task's own timeout ends the engines. sby can hang after a timeout, so an
# outer timeout kills it a minute later. ABC hangs when TMPDIR is long or TERM
# is unset or dumb. MAKEFLAGS is cleared so that sby keeps its own job slots.
limit=$(sby --dumpcfg "$sby_file" "$task" | sed -n 's/^timeout //p')
case $limit in
  '' | *[!0-9]*)
    printf '%-28s %-34s\n' "${group}_$task" "NO TIMEOUT IN $sby_file" | tee "$build/${group}_$task.result"
    exit 1
    ;;
esac
start=$(date +%s)
MAKEFLAGS= TMPDIR=/tmp TERM=xterm timeout -k 10 $((limit + 60)) \
  sby -f -d "$work" "$sby_file" "$task" > "$work.log" 2>&1
result=$?
seconds=$(($(date +%s) - start))

# Processor seconds of sby and its engines, which is about the wall time the
# task takes on a quiet core. A redirected builtin runs in this shell, where
# times sees the children. An engine that sby stops at its timeout may never be
# waited for, so a task that did not end on its own gets no figure.
times > "$work.times"
processor=$(tail -n 1 "$work.times" | awk '{ split($1, user, "m"); split($2, sys, "m");
  printf "%d", user[1] * 60 + user[2] + sys[1] * 60 + sys[2] + 0.5 }')
if [ $result -ne 0 ]; then
  processor=-
fi

# Status, bound and the step of an expected failure
status=$(cut -d' ' -f1 "$work/status" 2> /dev/null)
if grep -q '^mode prove' "$work/config.sby" 2> /dev/null; then
  bound=unbounded
else
  bound=$(sed -n 's/^depth /depth-/p' "$work/config.sby" 2> /dev/null)
fi
if [ "$status" = FAIL ] && grep -q '^expect fail' "$work/config.sby"; then
  step=$(grep -o 'failed assertion .* step [0-9]*' "$work/logfile.txt" | sed 's/.* step //' | head -n 1)
  status="FAIL(expected, step ${step:-?})"
fi
if [ $result -ne 0 ]; then
  status="${status:-NO STATUS} (rc $result)"
fi
printf '%-28s %-34s %-10s %6s %9s\n' "${group}_$task" "$status" "${bound:-?}" "$seconds" \
  "$processor" | tee "$work.result"
exit $result
