#!/usr/bin/env bash
# Test runner with a pass/fail verdict
#
# Usage: run_test.sh NAME DIR COMMAND [ARGS...]
# Runs COMMAND in DIR with its output in DIR/run.log. The test passes when it exits 0 and the last
# line of its log starts with "PASS "; DIR/status then holds "pass", otherwise "fail".
set -u

name=$1
folder=$2
shift 2

cd "$folder" || exit 1
rm -f status
start=$SECONDS
TIMEFORMAT='%1U %1S'
{ time { "$@" > run.log 2>&1; code=$?; }; } 2> run.time
read -r user system < run.time
last=$(tail -n 1 run.log)
if [ $code -eq 0 ] && [[ "$last" == PASS\ * ]]; then
  echo pass > status
else
  echo fail > status
fi
echo "$name: $last (exit $code, $((SECONDS - start)) s, CPU ${user} s user ${system} s system)"
