#!/usr/bin/env bash
# usage: keep.sh DATA LOG STATUS
# Keeps the coverage a run wrote to DATA.part as DATA when the run passed, and removes both when it
# did not, because a failing run counts for nothing.
data=$1
log=$2
status=$3

if [ "$status" -eq 0 ] && [ -f "$data.part" ] && grep -q '^PASS' "$log" && ! grep -qE '^FAIL|%Error' "$log"; then
  mv -f "$data.part" "$data"
else
  rm -f "$data.part" "$data"
fi
