#!/usr/bin/env bash
# usage: run_test.sh BINARY FOLDER TEST SEED [PLUSARG...]
# Runs one top-level test on one seed, then parses its egress frames back through scapy.
set -u
binary=$1
folder=$2
test=$3
seed=$4
shift 4
python=${PYTHON:-python3}

log=$folder/$test.seed$seed.log
egress=$folder/$test.seed$seed.egress.txt
coverage=${COVERAGE_PREFIX:-$folder/coverage}.$test.$seed.dat
status=PASS

rm -f "$egress" "$coverage"
timeout "${RUN_TIMEOUT:-900}" "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  +test="$test" +egress="$egress" +verilator+coverage+file+"$coverage.part" "$@" > "$log" 2>&1 || status=FAIL
grep -q "^PASS $test " "$log" || status=FAIL

# a run that wrote no egress file has already failed above
if [ -f "$egress" ]; then
  "$python" dv/scripts/check_headers.py "$egress" >> "$log" 2>&1 || status=FAIL
else
  echo "FAIL check_headers: no egress file $egress" >> "$log"
  status=FAIL
fi

# coverage counts only from a passing run
if [ "$status" = PASS ] && [ -f "$coverage.part" ]; then
  mv -f "$coverage.part" "$coverage"
else
  rm -f "$coverage.part"
fi

grep -E "^(PASS|FAIL) " "$log"
[ "$status" = PASS ] || { grep -E "^(ERROR|MISS) " "$log" | head -n 20; echo "FAIL $test seed $seed (log $log)"; }
[ "$status" = PASS ]
