#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
cores=$(nproc)
jobs=${MUTANT_JOBS:-$(( cores > 3 ? cores / 2 : 1 ))}
limit=${MUTANT_TIMEOUT:-1800}
max_waivers=2
export root out limit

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

run_test() {
  local dir=$1 test=$2 log=$3 rc=0
  timeout --kill-after=30 "$limit" make -C "$dir" --no-print-directory -j2 FAIL_FAST=1 "$test" > "$log" 2>&1 || rc=$?
  judge "$log" "$rc"
}

# a suite that passed in make test after the last change to the tree needs no second run
baseline() {
  local test=$1 dir=$out/base-$1 rc=$root/build/test/${1#test-}.rc
  if [ -f "$rc" ] && [ "$(cat "$rc")" = 0 ] &&
     [ -z "$(find "$root" -path "$root/build" -prune -o -path "$root/.git" -prune -o -newer "$rc" -type f -print -quit)" ]; then
    echo "passed in make test (build/test/${1#test-}.log)" > "$out/base-$test.log"
    echo passed > "$out/base-$test.result"
    return
  fi
  copy_tree "$dir"
  run_test "$dir" "$test" "$out/base-$test.log" > "$out/base-$test.result"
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
export -f copy_tree apply_fault judge run_test baseline mutant

# each catching test must pass on the unchanged tree
tests=$(cut -f6 <<< "$rows" | sort -u)
{
  for test in $tests; do printf 'baseline\0%s\0' "$test"; done
  while IFS= read -r row; do printf 'mutant\0%s\0' "$row"; done <<< "$rows"
} | xargs -0 -n 2 -P "$jobs" bash -c '"$0" "$1"'

status=0
killed=0
survived=0
waived=0
for test in $tests; do
  result=$(cat "$out/base-$test.result")
  if [ "$result" != passed ]; then
    echo "baseline $test: $result (see build/mutants/base-$test.log)"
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
