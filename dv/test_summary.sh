#!/usr/bin/env bash
# Prints one line per test and the count line. Arguments are the build
# folder, the known-failing list and test:build pairs. Exits non-zero when a
# test did not pass, unless it is listed as known failing and its first error
# is a shortfall of a figure that its line names.
set -uo pipefail

build=$1
known_list=$2
shift 2

declare -A known_reason known_figures
status=0
if [ -f "$known_list" ]; then
  while IFS= read -r line; do
    read -r name fields <<< "${line%%#*}"
    [ -n "$name" ] || continue
    why=$(sed -n -e 's/^[^#]*#[[:space:]]*//p' <<< "$line")
    if [ -z "$why" ]; then
      echo "FAIL $known_list: $name has no reason"
      status=1
    fi
    known_reason[$name]=$why
    known_figures[$name]=$(sed -n -e 's/^.*figure=\([a-z0-9_,]*\).*$/\1/p' <<< "$fields")
  done < "$known_list"
fi

# A run accepted as known failing exited with 1, its first error is the line
# of the testbench's figure check, and every figure that fell short is named
figure_error='^FAIL exit code 1: ERROR figure [a-z0-9_]+: [0-9.]+ below [0-9.]+$'
accepted() {
  local outcome=$1 short=$2 named=$3 figure
  [[ $outcome =~ $figure_error ]] || return 1
  for figure in $short; do
    [[ ",$named," == *",$figure,"* ]] || return 1
  done
}

passed=0
failed=0
declared=" "
for entry in "$@"; do
  test_name=${entry%%:*}
  build_name=${entry#*:}
  declared+="$test_name "
  seconds=0
  cpu=-
  short=
  if [ -f "$build/$test_name/result" ]; then
    IFS='|' read -r outcome seconds cpu short < "$build/$test_name/result"
    cpu=${cpu:--}
  elif [ -f "$build/$build_name/build.failed" ]; then
    outcome="NOBUILD log in $build/$build_name/build.log"
  else
    outcome="NOT RUN"
  fi

  if [ "$outcome" = "PASS" ]; then
    passed=$((passed + 1))
    if [ -n "${known_reason[$test_name]+set}" ]; then
      printf '%-11s %-32s %5ss %7s cpu  passes although listed as known failing\n' PASS "$test_name" "$seconds" "$cpu"
    else
      printf '%-11s %-32s %5ss %7s cpu\n' PASS "$test_name" "$seconds" "$cpu"
    fi
  else
    failed=$((failed + 1))
    if [ -n "${known_reason[$test_name]+set}" ] && accepted "$outcome" "$short" "${known_figures[$test_name]}"; then
      printf '%-11s %-32s %5ss %7s cpu  %s (%s)\n' KNOWN-FAIL "$test_name" "$seconds" "$cpu" "$outcome" \
        "${known_reason[$test_name]}"
    else
      case "$outcome" in
        NOBUILD* | "NOT RUN") detail=$outcome ;;
        *) detail="$outcome, log in $build/$test_name/run.log" ;;
      esac
      if [ -n "${known_reason[$test_name]+set}" ]; then
        detail+=", and $known_list accepts only a shortfall of figure=${known_figures[$test_name]}"
      fi
      printf '%-11s %-32s %5ss %7s cpu  %s\n' FAIL "$test_name" "$seconds" "$cpu" "$detail"
      status=1
    fi
  fi
done

for name in "${!known_reason[@]}"; do
  [ $# -gt 1 ] || break
  case "$declared" in
    *" $name "*) ;;
    *) echo "note: $known_list lists $name, which is not a declared test" ;;
  esac
done

echo "$passed passed, $failed failed"
exit $status
