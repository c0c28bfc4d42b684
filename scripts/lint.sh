#!/usr/bin/env bash
# Verilator -Wall and slang over every build given as CHANNELS:LATENT
set -uo pipefail
cd "$(dirname "$0")/.."

status=0
for build in "$@"; do
  channels=${build%%:*}
  latent=${build##*:}

  echo "lint: verilator ${channels}/${latent}"
  verilator --lint-only -Wall lint/verilator.vlt -f rtl/sae.f --top-module sae_top \
    -GCHANNELS="$channels" -GLATENT="$latent" || status=1

  echo "lint: slang ${channels}/${latent}"
  slang -f lint/slang.f -f rtl/sae.f --top sae_top \
    -G CHANNELS="$channels" -G LATENT="$latent" || status=1
done

if [ "$status" -ne 0 ]; then
  echo "lint: FAILED"
fi
exit "$status"
