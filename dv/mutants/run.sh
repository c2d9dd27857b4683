#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
# The test column is a suite target, optionally with the cases to run and a cycle limit per case:
# test-data:decode_small,abort_in_load:400000 runs those two cases of test-data, each stopped by the
# testbench after 400,000 cycles.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
# A decode core row that first fails late in the default run takes most of that run, which is
# more than 1,900 s of CPU time on a 2.0 GHz machine.
limit=${MUTANT_TIMEOUT:-3000}
max_waivers=2
export root out limit

# The copies build their models with the flags of make test, whose compiler cache then serves the
# unchanged copies, and those differ from a row's copy in one line. Each run takes two cores at
# most, as the rows run side by side.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/build/ccache CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=true
fi
export MAKE_ARGS="--no-print-directory -j2 FAIL_FAST=1 VERILATOR_JOBS=2"

rows=$(awk -F '\t' -v pick=" $* " '!/^#/ && $1 != "id" && (pick == "  " || index(pick, " " $1 " "))' "$table")
if [ -z "$rows" ]; then
  echo "mutants: no rows to run in dv/mutants/mutants.tsv"
  exit 0
fi

rm -rf "$out"
mkdir -p "$out"

# copy of the working tree without build products
copy_tree() {
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# replace the line holding the old text, nearest to where it was drawn
apply_fault() {
  python3 - "$@" <<'EOF'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().splitlines(keepends=True)
hits = [i for i, t in enumerate(text) if t.strip() == old]
if not hits:
    sys.exit(1)
i = min(hits, key=lambda i: abs(i + 1 - line))
indent = text[i][:len(text[i]) - len(text[i].lstrip())]
text[i] = indent + new + "\n"
open(path, "w").write("".join(text))
EOF
}

# a run counts only if the suite printed its closing line
judge() {
  local log=$1 rc=$2 closing
  closing=$(grep -E '^[A-Za-z0-9_-]+: [0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
  if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    echo timeout
  elif [ -z "$closing" ]; then
    echo error
  elif [ "$rc" = 0 ] && [ "$(echo "$closing" | awk '{print $4}')" = 0 ]; then
    echo passed
  else
    echo failed
  fi
}

# suite[:cases[:cycles]] to make arguments; each run writes under its own folder of the copy
run_test() {
  local dir=$1 test=$2 log=$3 name=${4:-$(slug "$2")} rc=0 suite cases cycles
  IFS=: read -r suite cases cycles <<< "$test"
  # shellcheck disable=SC2086
  timeout --kill-after=30 "$limit" make -C "$dir" $MAKE_ARGS "$suite" RUN_ROOT="build/partial/$name" \
    CASES="${cases//,/ }" CASE_ARGS="${cycles:++cycle_limit=$cycles}" > "$log" 2>&1 || rc=$?
  judge "$log" "$rc"
}

# file name of a test column
slug() { tr ':,' '__' <<< "$1"; }

# the unchanged copy of one suite, with its models built and the time that took
build_base() {
  local suite=$1 dir=$out/base-$1 cases start
  cases=$(grep -E "^$suite(:|\$)" <<< "$tests" | head -n 1 | cut -s -d: -f2)
  if in_schema "$suite"; then
    return
  fi
  copy_tree "$dir"
  start=$SECONDS
  # shellcheck disable=SC2086
  make -C "$dir" $MAKE_ARGS "models-${suite#test-}" CASES="${cases//,/ }" > "$out/base-$suite.build.log" 2>&1 || true
  echo $((SECONDS - start)) > "$out/base-$suite.build_time"
  grep -cE "^$suite(:|\$)" <<< "$tests" > "$out/base-$suite.left"
}

# One test on the unchanged copy of its suite, which must pass. The last test of a suite removes
# the copy, because the copies of every suite would not fit on a small disk beside the rows.
baseline() {
  local test=$1 suite=${1%%:*}
  if in_schema "$suite"; then
    env -u PCP_MUTANT bash -c 'run_test "$0" "$1" "$2" "$3"' "$schema" "$test" "$out/base-$(slug "$test").log" \
      "base-$(slug "$test")" > "$out/base-$(slug "$test").result"
    return
  fi
  run_test "$out/base-$suite" "$test" "$out/base-$(slug "$test").log" > "$out/base-$(slug "$test").result"
  flock "$out/base-$suite.left" bash -c \
    'left=$(($(cat "$0") - 1)); echo $left > "$0"; [ $left -gt 0 ] || rm -rf "$1"' "$out/base-$suite.left" "$out/base-$suite"
}

mutant() {
  local id file line old new test waiver dir result start=$SECONDS
  IFS=$'\t' read -r id file line old new test waiver <<< "$1"
  if grep -qx "$id" <<< "$placed"; then
    result=$(PCP_MUTANT=${id#m} run_test "$schema" "$test" "$out/$id.log" "$id")
    case $result in
      failed) result=killed ;;
      passed) result=survived ;;
    esac
    echo "$result" > "$out/$id.result"
    echo $((SECONDS - start)) > "$out/$id.time"
    return
  fi
  dir=$out/$id
  copy_tree "$dir"
  if ! apply_fault "$dir/$file" "$line" "$old" "$new"; then
    result=gone
  else
    result=$(run_test "$dir" "$test" "$out/$id.log")
    case $result in
      failed) result=killed ;;
      passed) result=survived ;;
    esac
  fi
  echo "$result" > "$out/$id.result"
  echo $((SECONDS - start)) > "$out/$id.time"
  if [ "$result" = killed ]; then rm -rf "$dir"; else rm -rf "$dir/build"; fi
}

# one item of the work list: a baseline test or a row
run_item() {
  case $1 in
    base*) baseline "${1#*$'\t'}" ;;
    *) mutant "${1#*$'\t'}" ;;
  esac
}
in_schema() { grep -qx "$1" <<< "$schema_suites"; }
export -f copy_tree apply_fault judge run_test slug build_base baseline mutant run_item in_schema

# Rows of the Verilator suites share one copy, in which schema.py puts each fault behind its row's
# number and PCP_MUTANT picks one at run time, so that each suite's models are built once for all
# of them. With no number set the copy is the unchanged design, line for line. Rows of another
# shape, and those of the suites that run on the simulator, get a copy of their own. The DMA's
# rows run its cases on the simulator's build, whose model aborted at exit after an expected
# assertion failure when built from the shared copy, so they keep a copy each as well.
schema=$out/schema
verilated=" test-core test-data test-enc test-list test-nodes test-prof test-rank test-top "
candidates=$(awk -F '\t' -v suites="$verilated" '{ split($6, part, ":") } index(suites, " " part[1] " ")' <<< "$rows")
placed=
if [ -n "$candidates" ]; then
  copy_tree "$schema"
  placed=$(python3 "$root/dv/mutants/schema.py" "$schema" <<< "$candidates")
fi
schema_suites=$(awk -F '\t' -v ids=" $(echo $placed) " 'index(ids, " " $1 " ") { split($6, part, ":"); print part[1] }' \
  <<< "$rows" | sort -u)
export schema placed schema_suites
echo "mutants: $(grep -c . <<< "$placed") rows share one copy, $(($(grep -c . <<< "$rows") - $(grep -c . <<< "$placed"))) have their own"

# A whole suite that make test passed on these same sources is not run again on an unchanged copy,
# because that run was the same. Its log stands as the baseline.
from_make_test() {
  local name=${1#test-} log=$root/build/test/${1#test-}.log
  [ "$(cat "$root/build/test/$name.rc" 2> /dev/null)" = 0 ] &&
    grep -qE "^$name: [0-9]+ passed, 0 failed\$" "$log" &&
    [ -z "$(find "$root/rtl" "$root/dv" "$root/sw" "$root/tools" "$root/Makefile" -newer "$log" -type f -print -quit)" ]
}
tests=$(cut -f6 <<< "$rows" | sort -u)
run_tests=
for test in $tests; do
  if [[ $test != *:* ]] && from_make_test "$test"; then
    echo passed > "$out/base-$(slug "$test").result"
    echo "baseline $test: passed in make test (build/test/${test#test-}.log)"
  else
    run_tests+="$test"$'\n'
  fi
done
tests=$(sed '/^$/d' <<< "$run_tests")
export tests

# The shared copy's models come first, one suite after another so that the top-level and data
# suites share the compiled design, with every core. A suite whose table names it whole builds
# every configuration, and one named only with cases the default build alone.
for suite in $(grep -x -e test-data -e test-top <<< "$schema_suites") \
             $(grep -v -x -e test-data -e test-top <<< "$schema_suites"); do
  whole=$(cut -f6 <<< "$rows" | grep -cx -- "$suite" || true)
  start=$SECONDS
  # shellcheck disable=SC2086
  make -C "$schema" --no-print-directory -j"$jobs" VERILATOR_JOBS="$jobs" FAIL_FAST=1 "models-${suite#test-}" \
    $([ "$whole" -gt 0 ] || echo CASES=any) > "$out/schema-$suite.build.log" 2>&1 || true
  echo "schema $suite: models built in $((SECONDS - start)) s"
done

# The unchanged copy of each other suite is built next, which also fills the compiler cache for
# its rows. Every catching test must pass on its copy, or on the shared copy with no fault chosen.
if [ -n "$tests" ]; then
  cut -d: -f1 <<< "$tests" | sort -u | tr '\n' '\0' | xargs -0 -n 1 -P "$jobs" bash -c 'build_base "$0"'
fi

# The baseline tests and the rows then run side by side, the longest first. A test is expected
# to take its suite's build, and for a whole suite the time that make test gave it, since a row
# rebuilds part of the models and runs the same test. A baseline goes ahead of a row of the same
# expected time.
expected() {
  local test=$1 suite=${1%%:*} build run=0
  build=$(cat "$out/base-$suite.build_time" 2>/dev/null || echo 0)
  [ "$suite" != "$test" ] || run=$(cat "$root/build/test/${suite#test-}.time" 2>/dev/null || echo 0)
  echo $((build + run))
}
{
  for test in $tests; do
    printf '%s\t0\tbase\t%s\n' "$(expected "$test")" "$test"
  done
  while IFS= read -r row; do
    printf '%s\t1\trow\t%s\n' "$(expected "$(cut -f6 <<< "$row")")" "$row"
  done <<< "$rows"
} | sort -t $'\t' -k1,1nr -k2,2n -s | cut -f3- | tr '\n' '\0' | xargs -0 -n 1 -P "$jobs" bash -c 'run_item "$0"'

status=0
killed=0
survived=0
waived=0
for test in $(cut -f6 <<< "$rows" | sort -u); do
  result=$(cat "$out/base-$(slug "$test").result" 2>/dev/null || echo error)
  if [ "$result" != passed ]; then
    echo "baseline $test: $result (see build/mutants/base-$(slug "$test").log)"
    status=1
  fi
done
while IFS=$'\t' read -r id file line old new test waiver; do
  result=$(cat "$out/$id.result" 2>/dev/null || echo error)
  printf '%s %-9s %4s s  %s:%s %s\n' "$id" "$result" "$(cat "$out/$id.time" 2>/dev/null || echo '?')" "$file" "$line" \
    "$test"
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  elif [ -n "$waiver" ]; then
    waived=$((waived + 1))
    echo "  waived: $waiver"
  else
    survived=$((survived + 1))
    status=1
  fi
done <<< "$rows"
if [ "$(awk -F '\t' '!/^#/ && $1 != "id" && $7 != ""' "$table" | wc -l)" -gt $max_waivers ]; then
  echo "mutants: more than $max_waivers rows are waived"
  status=1
fi
echo "mutants: $killed killed, $survived not killed, $waived waived"
exit $status
