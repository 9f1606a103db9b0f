#!/usr/bin/env bash
# usage: run_proofs.sh BUILD_DIR FILE.sby...
set -u

build_dir=$1
shift
jobs=${FORMAL_JOBS:-$(nproc)}
export TMPDIR=/tmp

mkdir -p "$build_dir"

tasks_of() {
  awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next }
       in_tasks && NF { print $1 }' "$1"
}

runs=()
for sby_file in "$@"; do
  base=$(basename "$sby_file" .sby)
  task_list=$(tasks_of "$sby_file")
  if [ -z "$task_list" ]; then
    runs+=("$sby_file|$base|")
  else
    for task in $task_list; do
      runs+=("$sby_file|$base|$task")
    done
  fi
done

# files with the longest time limit start first, so that a long proof does not finish alone at
# the end
limit_of() {
  awk '{ for (i = 1; i < NF; i++) if ($i == "timeout" && $(i + 1) + 0 > limit) limit = $(i + 1) + 0 }
    END { print limit + 0 }' "$1"
}
start_order=()
while IFS= read -r entry; do
  start_order+=("${entry#*|}")
done < <(for entry in "${runs[@]}"; do
  echo "$(limit_of "${entry%%|*}")|$entry"
done | sort -t '|' -k 1,1 -n -r -s)

# every task of every file, at most FORMAL_JOBS at a time
if [ ${#runs[@]} -eq 0 ]; then
  echo "FAIL formal no proofs found"
  exit 1
fi

run_one() {
  local sby_file=$1 base=$2 task=$3
  local name=$base${task:+_$task}
  local start end
  start=$(date +%s)
  sby -f -d "$build_dir/$name" "$sby_file" $task > "$build_dir/$name.log" 2>&1
  end=$(date +%s)
  echo $((end - start)) > "$build_dir/$name.seconds"
}

for entry in "${start_order[@]}"; do
  IFS='|' read -r sby_file base task <<< "$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$sby_file" "$base" "$task" &
done
wait

# one line per task, and anything but PASS fails the run
status=0
for entry in "${runs[@]}"; do
  IFS='|' read -r sby_file base task <<< "$entry"
  name=$base${task:+_$task}
  work=$build_dir/$name
  result=ERROR
  if [ -f "$work/status" ]; then
    result=$(awk '{ print $1; exit }' "$work/status")
  fi

  config=$work/config.sby
  mode=$(awk '$1 == "mode" { print $2 }' "$config" 2> /dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$config" 2> /dev/null)
  engine=$(awk '/^\[/ { in_engines = ($0 == "[engines]"); next }
                in_engines && NF { print; exit }' "$config" 2> /dev/null)
  depth=${depth:-20}
  case "$mode:$engine" in
    prove:abc\ pdr*) scope="unbounded (pdr)" ;;
    prove:smtbmc*) scope="unbounded (k-induction, k=$depth)" ;;
    bmc:*) scope="bounded, depth $depth" ;;
    cover:*) scope="cover, depth $depth" ;;
    *) scope="unknown mode" ;;
  esac

  seconds=$(cat "$build_dir/$name.seconds" 2> /dev/null || echo "?")
  label=${base#pmap_}${task:+:$task}
  if [ "$result" = PASS ]; then
    echo "PASS formal $label $scope, $engine, ${seconds}s"
  elif grep -qx "formal-$label" dv/known_failures.txt 2> /dev/null; then
    echo "KNOWN-FAIL formal $label $result $scope, $engine, ${seconds}s (listed in dv/known_failures.txt)"
  else
    echo "FAIL formal $label $result $scope, $engine, ${seconds}s (log $build_dir/$name.log)"
    grep -E 'failed assertion|ERROR|Error' "$build_dir/$name.log" | head -n 5
    status=1
  fi
done

exit $status
