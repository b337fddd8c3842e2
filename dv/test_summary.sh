#!/usr/bin/env bash
# Prints one line per test and the count line. Arguments are the build
# folder, the known-failing list and test:build pairs. Exits non-zero when a
# test not listed as known failing did not pass.
set -uo pipefail

build=$1
known_list=$2
shift 2

declare -A known_reason
status=0
if [ -f "$known_list" ]; then
  while IFS= read -r line; do
    name=$(sed -e 's/#.*//' <<< "$line" | xargs)
    [ -n "$name" ] || continue
    why=$(sed -n -e 's/^[^#]*#[[:space:]]*//p' <<< "$line")
    if [ -z "$why" ]; then
      echo "FAIL $known_list: $name has no reason"
      status=1
    fi
    known_reason[$name]=$why
  done < "$known_list"
fi

passed=0
failed=0
declared=" "
for entry in "$@"; do
  test_name=${entry%%:*}
  build_name=${entry#*:}
  declared+="$test_name "
  seconds=0
  cpu=-
  if [ -f "$build/$test_name/result" ]; then
    IFS='|' read -r outcome seconds cpu < "$build/$test_name/result"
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
    if [ -n "${known_reason[$test_name]+set}" ]; then
      printf '%-11s %-32s %5ss %7s cpu  %s (%s)\n' KNOWN-FAIL "$test_name" "$seconds" "$cpu" "$outcome" \
        "${known_reason[$test_name]}"
    else
      case "$outcome" in
        NOBUILD* | "NOT RUN") detail=$outcome ;;
        *) detail="$outcome, log in $build/$test_name/run.log" ;;
      esac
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
