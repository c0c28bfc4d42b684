#!/usr/bin/env bash
# Runs every SymbiYosys task under formal/
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/formal

shopt -s nullglob
files=(formal/*/*.sby)
if [ "${#files[@]}" -eq 0 ]; then
  echo "formal: no .sby file found"
  exit 1
fi

status=0
for sby_file in "${files[@]}"; do
  log=build/formal/$(basename "$sby_file" .sby).log
  if sby -f "$sby_file" > "$log" 2>&1; then
    echo "formal: PASS $sby_file"
  else
    echo "formal: FAIL $sby_file, see $log"
    tail -20 "$log"
    status=1
  fi
  grep -E "DONE|successful proof|returned pass" "$log" | sed "s/^/    /"
done
exit "$status"
