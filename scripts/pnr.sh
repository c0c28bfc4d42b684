#!/usr/bin/env bash
# Layout of each unit given (default: every syn/pnr/*.mk), one after the other.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
cores=${PNR_CORES:-2}
work=${PNR_WORK:-$root/build/pnr}
stage=${PNR_STAGE:-finish}
export TMPDIR=/tmp

# Time reset recovery and removal as well. The flow buffers the reset nets
# after global placement, and the sign-off figures must include these checks.
export SAE_TIME_RESETS=1

for shared in syn/config.mk syn/constraints.sdc syn/pnr/corner_slack.tcl; do
  if [ ! -f "$shared" ]; then
    echo "pnr: $shared is missing"
    exit 1
  fi
done

if [ $# -gt 0 ]; then
  units=("$@")
else
  units=()
  for config in syn/pnr/*.mk; do
    units+=("$(basename "$config" .mk)")
  done
fi

# One run of the flow for $unit with $config up to ORFS target $2 on $1 threads, into its flow.log
run_flow() {
  make --no-print-directory -C "$FLOW_HOME" --file="$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$config" WORK_HOME="$work/$unit" NUM_CORES="$1" \
    POST_FINAL_REPORT_TCL="$root/syn/pnr/corner_slack.tcl" "$2" > "$work/$unit/flow.log" 2>&1
}

status=0
for unit in "${units[@]}"; do
  config=$root/syn/pnr/$unit.mk
  if [ ! -f "$config" ]; then
    echo "pnr: no settings for unit $unit ($config)"
    status=1
    continue
  fi

  # Start each unit from a clean work area so that no stale result is reported.
  rm -rf "$work/$unit"
  mkdir -p "$work/$unit"

  # Commit of the sources, with a mark when the worktree differs from it
  commit=$(git rev-parse --short=7 HEAD)
  if [ -n "$(git status --porcelain --untracked-files=no -- rtl syn scripts/pnr.sh)" ]; then
    commit="$commit+"
  fi
  echo "$commit" > "$work/$unit/commit.txt"
  echo "pnr: $unit on $cores cores, log $work/$unit/flow.log"
  run_flow "$cores" "$stage"
  flow_status=$?

  # OpenROAD now and then crashes in its multi-threaded timing search (signal 6
  # or 11 with sta::DispatchQueue or sta::Latches in the stack). The flow is make-based, so we run the stage that crashed again on
  # one thread and then go on with the rest on all cores. The log of every
  # crash is kept as flow-crash-N.log, and a unit gets at most three repeats.
  for repeat in 1 2 3; do
    log=$work/$unit/flow.log
    if [ $flow_status -eq 0 ] || ! grep -q -E "sta::(DispatchQueue::dispatch_thread_handler|Latches::)" "$log" ||
      ! grep -q -E "Signal (6|11) received" "$log"; then
      break
    fi
    # The stage's target is its odb, which a crash never writes, or for the
    # final report its log, which has to go before make will run it again
    output=$(grep -o -E "[^ ]*/base/[0-9][0-9a-z_]*\.(odb|log)\] Error" "$log" | tail -1 | sed -E 's|\] Error$||')
    failed=$(basename "$output" | sed -E 's#\.(odb|log)$##')
    case "$output" in
      */logs/*.log) rm -f "$output" ;;
    esac
    case "$failed" in
      1*) target=synth ;;
      2*) target=floorplan ;;
      3*) target=place ;;
      4*) target=cts ;;
      5_1*) target=grt ;;
      5*) target=route ;;
      *) target=finish ;;
    esac
    mv "$log" "$work/$unit/flow-crash-$repeat.log"
    echo "pnr: $unit: OpenROAD crashed in its timing search in $failed, repeating $target on one thread (log flow-crash-$repeat.log)"
    run_flow 1 "$target"
    flow_status=$?
    if [ $flow_status -eq 0 ]; then
      mv "$log" "$work/$unit/flow-repeat-$repeat.log"
      run_flow "$cores" "$stage"
      flow_status=$?
    fi
  done
  if [ $flow_status -ne 0 ]; then
    echo "pnr: $unit flow FAILED, tail of $work/$unit/flow.log:"
    tail -20 "$work/$unit/flow.log"
    status=1
  fi
done

# A run stopped early (PNR_STAGE=grt, for example) has no sign-off reports.
if [ "$stage" != finish ]; then
  echo "pnr: stopped after ORFS target $stage, no summary"
  exit "$status"
fi

python3 scripts/pnr_report.py --work "$work" "${units[@]}" || status=1
exit "$status"
