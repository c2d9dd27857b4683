#!/usr/bin/env bash
# usage: formal/prove.sh PROOF TASK BUILD_DIR
# runs one task of formal/PROOF.sby and prints one result line
set -uo pipefail

proof=$1
task=$2
build=$3
config=formal/$proof.sby
workdir=$build/${proof}_$task
mkdir -p "$build"

# an option or the engine of this task, as the configuration gives it
setting() {
  awk -v task="$task" -v key="$1" '
    /^\[/ { section = $0; next }
    section != "[options]" && section != "[engines]" { next }
    {
      line = $0
      if (match(line, /^[a-z_]+: /)) {
        if (substr(line, 1, RLENGTH - 2) != task) next
        line = substr(line, RLENGTH + 1)
      }
      if (line == "") next
      if (section == "[engines]" && key == "engine") { print line; exit }
      split(line, word, " ")
      if (section == "[options]" && word[1] == key) { print word[2]; exit }
    }' "$config"
}

mode=$(setting mode)
depth=$(setting depth)
engine=$(setting engine)
depth=${depth:-20}

case "$mode:$engine" in
  prove:abc\ pdr*) kind="full proof by PDR" ;;
  prove:*)         kind="full proof by k-induction, depth $depth" ;;
  bmc:*)           kind="bounded proof, depth $depth" ;;
  cover:*)         kind="every cover reached within depth $depth" ;;
  *)               kind="mode $mode" ;;
esac

sby -f -d "$workdir" "$config" "$task" > "$workdir.log" 2>&1
read -r status _ seconds < "$workdir/status" 2> /dev/null || status=ERROR

if [ "$status" = PASS ]; then
  echo "$proof $task: PASS, $kind ($engine), ${seconds}s"
  exit 0
fi

echo "$proof $task: FAIL ($status), $kind ($engine), see $workdir.log"
grep -E 'failed assertion|unreached cover|ERROR' "$workdir.log" | sed 's/^/  /' | head -n 20
exit 1
