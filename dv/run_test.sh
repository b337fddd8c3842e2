#!/usr/bin/env bash
# Runs one test binary in its own folder and records its outcome in "result"
set -uo pipefail

name=$1
binary=$2
timeout_seconds=$3
run_dir=$4
shift 4

mkdir -p "$run_dir"
cd "$run_dir"
rm -f result coverage.dat

start=$(date +%s)
timeout --kill-after=10 "$timeout_seconds" "$binary" +verilator+rand+reset+2 "$@" > run.log 2>&1
exit_code=$?
elapsed=$(($(date +%s) - start))

# CPU seconds of the run, user and system. The shell's own times must be
# written from this shell, because a pipe would run them in a subshell.
times > cpu_times
cpu=$(awk 'NR == 2 { gsub(/[ms]/, " "); printf "%.1f", $1 * 60 + $2 + $3 * 60 + $4 }' cpu_times)

# Verilator's own closing report lines start with "- " and are not the test's
last_line=$(grep -v '^- ' run.log | sed '/^[[:space:]]*$/d' | tail -n 1)

# The first error is a testbench ERROR or FAIL line or a Verilator %Error or
# %Fatal line, which is how a design assertion reports
first_error=$(grep -m 1 -E '^(ERROR|FAIL) |%(Error|Fatal)' run.log | tr '|' '/')
short_figures=$(sed -n -e 's/^ERROR figure \([a-z0-9_]*\): .*/\1/p' run.log | sort -u | xargs)

if [ $exit_code -eq 124 ] || [ $exit_code -eq 137 ]; then
  outcome="TIMEOUT after $timeout_seconds s"
elif [ $exit_code -ne 0 ] || [ "$last_line" != "PASS $name" ]; then
  outcome="FAIL exit code $exit_code: ${first_error:-no error line}"
else
  outcome="PASS"
fi

echo "$outcome|$elapsed|$cpu|$short_figures" > result
echo "${outcome%% *} $name"
