#!/usr/bin/env bash
# Fails on any RTL file that verible-verilog-format would change
set -uo pipefail
cd "$(dirname "$0")/.."

# The RTL is written in Verible's default style. A flag added here applies to every file.
flags=()

if ! command -v verible-verilog-format > /dev/null; then
  echo "format: verible-verilog-format not found"
  exit 1
fi

mapfile -t files < <(find rtl -name '*.sv' -o -name '*.svh' | sort)
if [ "${#files[@]}" -eq 0 ]; then
  echo "format: no RTL files found"
  exit 1
fi

status=0
for file in "${files[@]}"; do
  if ! verible-verilog-format --verify "${flags[@]}" "$file" > /dev/null 2>&1; then
    echo "format: $file differs from the Verible output"
    verible-verilog-format "${flags[@]}" "$file" | diff -u "$file" - | head -20
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "format: FAILED, fix with verible-verilog-format --inplace${flags[*]:+ ${flags[*]}} FILE"
else
  echo "format: ${#files[@]} files match"
fi
exit "$status"
