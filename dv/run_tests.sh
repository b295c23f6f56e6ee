#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : runs of a test plan on parallel processes
# =============================================================================
#
# run_tests.sh [-j JOBS] [-t TITLE] OUT_DIR PLAN
#
# Each line of the plan is a run name, a tab and a shell command. A name
# ending in ".*" stands for one run per test that the command's binary lists
# with --list. Such a run replaces {test} in the command by the test name, or
# appends +test=NAME when the command holds no {test}. Any command may use
# {name} for the name of its run.
#
# A run passes when its command exits with 0 and its log holds no line that
# begins with FAIL. A run of one listed test must also report one passed test.
# A binary that lists no test fails the plan.

set -uo pipefail

# =============================================================================
# One run, called by xargs
# =============================================================================
if [ "${1:-}" = --one ]; then
  out=$2
  name=${3%%$'\t'*}
  command=${3#*$'\t'}
  TIMEFORMAT='%R %U %S'
  { time bash -c "$command" > "$out/log/$name.log" 2>&1 < /dev/null; } 2> "$out/log/$name.time"
  echo "$? $(cat "$out/log/$name.time")" > "$out/log/$name.status"
  exit 0
fi

jobs=2
title=test
while getopts j:t: option; do
  case $option in
    j) jobs=$OPTARG ;;
    t) title=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ $# -ne 2 ]; then
  echo "usage: run_tests.sh [-j JOBS] [-t TITLE] OUT_DIR PLAN" >&2
  exit 2
fi
out=$1
plan=$2

mkdir -p "$out"
rm -rf "$out/log"
mkdir -p "$out/log"
runs=$out/runs.txt
times=$out/times.txt
listing_failed=()

# =============================================================================
# Runs of the plan
# =============================================================================
: > "$runs"
while IFS= read -r line || [ -n "$line" ]; do
  [ -n "${line//[[:space:]]/}" ] || continue
  name=${line%%$'\t'*}
  command=${line#*$'\t'}
  if [ "$name" = "$line" ] || [ -z "$name" ] || [ -z "$command" ]; then
    echo "$title: plan line without a name and a command: $line" >&2
    exit 2
  fi
  case $name in
    *.\*)
      suite=${name%.\*}
      binary=${command%% *}
      tests=$("$binary" --list 2> "$out/log/$suite.list.log")
      if [ $? -ne 0 ] || [ -z "$tests" ]; then
        listing_failed+=("$suite")
        continue
      fi
      [[ $command == *"{test}"* ]] || command="$command +test={test}"
      for test in $tests; do
        each=${command//\{test\}/$test}
        printf '%s\teach\t%s\n' "$suite.$test" "${each//\{name\}/$suite.$test}" >> "$runs"
      done
      ;;
    *)
      printf '%s\tone\t%s\n' "$name" "${command//\{name\}/$name}" >> "$runs"
      ;;
  esac
done < "$plan"

duplicates=$(cut -f1 "$runs" | sort | uniq -d)
if [ -n "$duplicates" ]; then
  echo "$title: runs named twice in the plan:" $duplicates >&2
  exit 2
fi

# Longest first by the times of the last run. Runs without a time start
# first, single runs before listed tests, since the single runs are the long
# benches.
order=$out/order.txt
awk -F'\t' -v times="$times" '
  BEGIN { while ((getline line < times) > 0) { split(line, f, " "); known[f[1]] = f[2] } }
  { print (($1 in known) ? known[$1] : ($2 == "one" ? 1e9 + 1 : 1e9)) "\t" NR "\t" $0 }
' "$runs" | sort -t$'\t' -k1,1gr -k2,2n | cut -f3,5- > "$order"

count=$(wc -l < "$runs")
echo "$title: $count runs on $jobs processes"
start=$(date +%s)
xargs -d '\n' -n 1 -P "$jobs" "$0" --one "$out" < "$order"
elapsed=$(( $(date +%s) - start ))

# =============================================================================
# Summary
# =============================================================================
passed=0
failures=()
: > "$times.new"
touch "$times"
while IFS=$'\t' read -r name kind command; do
  log=$out/log/$name.log
  status=missing
  [ -f "$out/log/$name.status" ] && read -r status real user system < "$out/log/$name.status"
  [ "$status" = missing ] || echo "$name $real $user $system" >> "$times.new"
  why=""
  if [ "$status" = missing ]; then
    why="did not run"
  elif [ "$status" -ne 0 ]; then
    why="exit status $status"
  fi
  if grep -q '^FAIL' "$log" 2> /dev/null; then
    why=${why:-"a check failed"}
  elif [ "$kind" = each ] && ! grep -Eq '^1 passed, 0 failed$' "$log" 2> /dev/null; then
    why=${why:-"no passing test reported"}
  fi
  lines=$(grep -E '^(PASS|FAIL)' "$log" 2> /dev/null)
  if [ -n "$lines" ]; then
    echo "$lines"
  elif [ -z "$why" ]; then
    echo "PASS $name"
  fi
  if [ -z "$why" ]; then
    passed=$((passed + 1))
  else
    [ -n "$lines" ] || echo "FAIL $name: $why"
    failures+=("$name: $why, log $log")
  fi
done < "$runs"
cpu=$(awk '{ s += $3 + $4 } END { printf "%d", s }' "$times.new")
awk 'FNR == NR { t[$1] = $0; next } !($1 in t) { t[$1] = $0 } END { for (n in t) print t[n] }' \
  "$times.new" "$times" | sort > "$times.merged"
mv "$times.merged" "$times"
rm -f "$times.new"

for suite in "${listing_failed[@]}"; do
  echo "FAIL $suite: the binary listed no test, log $out/log/$suite.list.log"
  failures+=("$suite: no test listed")
done

echo "$title: $passed of $((count + ${#listing_failed[@]})) runs passed in $elapsed s, $cpu s of CPU time"
if [ ${#failures[@]} -gt 0 ]; then
  echo "$title: failing runs"
  printf '  %s\n' "${failures[@]}"
  exit 1
fi
exit 0
