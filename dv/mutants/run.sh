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
limit=${MUTANT_TIMEOUT:-1200}
max_waivers=2
export root out limit

# the copies differ from the tree in one line, so the compiler cache that make test filled serves
# most of each build
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/build/ccache CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=true
fi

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

# suite[:cases[:cycles]] to make arguments
run_test() {
  local dir=$1 test=$2 log=$3 rc=0 suite cases cycles
  IFS=: read -r suite cases cycles <<< "$test"
  timeout --kill-after=30 "$limit" make -C "$dir" --no-print-directory -j2 FAIL_FAST=1 "$suite" \
    CASES="${cases//,/ }" CASE_ARGS="${cycles:++cycle_limit=$cycles}" > "$log" 2>&1 || rc=$?
  judge "$log" "$rc"
}

# file name of a test column
slug() { tr ':,' '__' <<< "$1"; }

# every test of one suite must pass on the unchanged tree; they share one copy and its build
baseline() {
  local suite=$1 dir=$out/base-$1 test
  copy_tree "$dir"
  for test in $(grep -E "^$suite(:|\$)" <<< "$tests"); do
    run_test "$dir" "$test" "$out/base-$(slug "$test").log" > "$out/base-$(slug "$test").result"
  done
  rm -rf "$dir"
}

mutant() {
  local id file line old new test waiver dir result
  IFS=$'\t' read -r id file line old new test waiver <<< "$1"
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
  [ "$result" != killed ] || rm -rf "$dir"
}
export -f copy_tree apply_fault judge run_test slug baseline mutant

# each catching test passes on the unchanged tree first, which also fills the compiler cache
tests=$(cut -f6 <<< "$rows" | sort -u)
export tests
cut -d: -f1 <<< "$tests" | sort -u | tr '\n' '\0' | xargs -0 -n 1 -P "$jobs" bash -c 'baseline "$0"'
while IFS= read -r row; do printf '%s\0' "$row"; done <<< "$rows" | xargs -0 -n 1 -P "$jobs" bash -c 'mutant "$0"'

status=0
killed=0
survived=0
waived=0
for test in $tests; do
  result=$(cat "$out/base-$(slug "$test").result" 2>/dev/null || echo error)
  if [ "$result" != passed ]; then
    echo "baseline $test: $result (see build/mutants/base-$(slug "$test").log)"
    status=1
  fi
done
while IFS=$'\t' read -r id file line old new test waiver; do
  result=$(cat "$out/$id.result" 2>/dev/null || echo error)
  printf '%s %-9s %s:%s %s\n' "$id" "$result" "$file" "$line" "$test"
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
