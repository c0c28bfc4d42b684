#!/usr/bin/env bash
# Yosys elaboration of every build given as CHANNELS:LATENT. Fails on a latch
# outside sae_clock_gate, a combinational loop, or an undriven or multiply
# driven net.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab

status=0
for build in "$@"; do
  channels=${build%%:*}
  latent=${build##*:}
  log=build/elab/elab_${channels}_${latent}.log

  echo "elab: yosys ${channels}/${latent}"
  if ! yosys -q -l "$log" -p "
      read_slang -f rtl/sae.f --top sae_top --keep-hierarchy -G CHANNELS=$channels -G LATENT=$latent
      hierarchy -top sae_top
      proc
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u sae_clock_gate*/* %d
      check -assert
    " > /dev/null; then
    echo "elab: ${channels}/${latent} FAILED, see $log"
    grep -E "ERROR|Warning" "$log" | head -40
    status=1
  fi
done
exit "$status"
