#!/usr/bin/env bash
# =============================================================================
# synth.sh
# Synthesize one build with gatesyn and judge its setup slack
# =============================================================================

set -uo pipefail

if (($# < 4)); then
  echo "usage: tools/synth.sh OUT_DIR TOP SDC FILE_LIST... [-Gname=value ...]" >&2
  exit 2
fi

out_dir=$1
top=$2
sdc=$3
shift 3

fail() {
  echo "SYNTH FAIL $top: $*"
  echo "FAIL $*" > "$out_dir/result"
  exit 1
}

mkdir -p "$out_dir"
results=(netlist.v results.txt cells.txt estimate.txt timing.rpt timing_ends.rpt
  timing_inner.rpt timing_reset.rpt reset_untimed.txt slack_all.txt synth.log summary.txt result)
for file in "${results[@]}"; do
  rm -f "${out_dir:?}/$file"
done

if [[ -z ${FLOW_HOME:-} ]]; then
  fail "FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found"
fi
command -v gatesyn > /dev/null || fail "gatesyn is not on PATH"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

# The SDC tells the block from its units by DESIGN_NAME, as the layout flow
# sets it
echo "synth $top: $* -> $out_dir"
DESIGN_NAME=$top gatesyn tools/synth.tcl "$out_dir" "$top" "$sdc" "$@" > "$out_dir/synth.log" 2>&1
status=$?

grep -E '^(ERROR|Warning)' "$out_dir/synth.log" | head -40
if ((status != 0)); then
  fail "gatesyn exited with $status, see $out_dir/synth.log"
fi

# A constraint that cannot run leaves the block partly constrained, so it is
# an error here although gatesyn only warns. The one exception is a port
# delay against -reference_pin, which gatesyn reads as the clock at that pin.
# With an ideal clock that is the same time, so nothing is lost.
if grep 'SDC-002' "$out_dir/synth.log" |
  grep -qv -- '-reference_pin is read as the clock at that pin$'; then
  fail "the SDC holds a line that was not applied (SDC-002), see $out_dir/synth.log"
fi

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

for file in netlist.v results.txt timing.rpt timing_ends.rpt slack_all.txt; do
  [[ -s $out_dir/$file ]] || fail "$file was not written"
done
[[ -f $out_dir/reset_untimed.txt ]] || fail "reset_untimed.txt was not written"

cells=$(awk '$1 == "cells" { print $2 }' "$out_dir/results.txt")
registers=$(awk '$1 == "registers" { print $2 }' "$out_dir/results.txt")
area=$(awk '$1 == "area" { print $2 }' "$out_dir/results.txt")
[[ -n $cells && -n $registers && -n $area ]] || fail "results.txt cannot be read"

# First path of a report: end, slack, start and cells on the path
first_path() {
  awk '
    /^Endpoint / && !endpoint {
      endpoint = $2
      sub(/,$/, "", endpoint)
      slack = $4
      next
    }
    endpoint && /^Startpoint / && !start {
      start = $2
      sub(/,$/, "", start)
      next
    }
    start && / -> / && !done {
      rows++
      if (rows == 1 && index($0, start " -> ") > 0) launch = 1
    }
    start && /arrival at/ { done = 1 }
    END { if (endpoint && slack != "") print endpoint, slack, start, rows - launch }
  ' "$1"
}

read -r endpoint data_slack startpoint depth < <(first_path "$out_dir/timing.rpt")
if [[ -z ${data_slack:-} ]] || ! [[ $data_slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
  fail "no slack could be read from timing.rpt"
fi

# Recovery of the register resets. Only the two registers of the reset
# synchronizer may go untimed, behind the false path from the reset pin.
reset_slack=none
if [[ -s $out_dir/timing_reset.rpt ]] && ! grep -qx 'no path is found' "$out_dir/timing_reset.rpt"; then
  reset_slack=$(awk '/^Endpoint / { print $4; exit }' "$out_dir/timing_reset.rpt")
  [[ $reset_slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "timing_reset.rpt cannot be read"
fi
untimed=$(grep -cvE '(^|\.)(first_rst_n|sync_rst_n)\$' "$out_dir/reset_untimed.txt")
if ((untimed > 0)); then
  fail "$untimed registers have no timed reset path, see $out_dir/reset_untimed.txt"
fi

inner=none
if [[ -s $out_dir/timing_inner.rpt ]] && ! grep -qx 'no path is found' "$out_dir/timing_inner.rpt"; then
  read -r inner_end inner_slack inner_start inner_depth < <(first_path "$out_dir/timing_inner.rpt")
  [[ -n ${inner_slack:-} ]] || fail "timing_inner.rpt cannot be read"
  inner="$inner_slack from $inner_start to $inner_end, $inner_depth cells"
fi

# Every timed end must be a data end or a reset end
all_slack=$(head -n 1 "$out_dir/slack_all.txt")
awk -v all="$all_slack" -v data="$data_slack" -v reset="$reset_slack" 'BEGIN {
  least = data
  if (reset != "none" && reset + 0 < least + 0) least = reset
  difference = all - least
  if (difference < 0) difference = -difference
  exit (difference > 0.01)
}' || fail "worst slack $all_slack lies on an end outside the data and reset ends"

estimate=$(grep -o 'FLOW-040\] .*' "$out_dir/synth.log" | head -n 1)
estimate_slack=$(sed -nE 's/.* is met with (-?[0-9.]+) ps to spare.*/\1/p; s/.* is missed by ([0-9.]+) ps.*/-\1/p' <<< "$estimate")
missed=$(grep -o 'FLOW-042\] .*' "$out_dir/synth.log" | head -n 1)
latest=$(grep -o 'FLOW-046\] .*' "$out_dir/synth.log" | head -n 1)

{
  echo "top          $top"
  echo "cells        $cells"
  echo "registers    $registers"
  echo "area         $area"
  echo "slack        $data_slack"
  echo "startpoint   $startpoint"
  echo "endpoint     $endpoint"
  echo "depth        $depth"
  echo "inner        $inner"
  echo "reset slack  $reset_slack"
  echo "estimate     ${estimate_slack:-none}"
  echo "latest       ${latest:-none}"
  [[ -z $missed ]] || echo "missed       $missed"
} > "$out_dir/summary.txt"
cat "$out_dir/summary.txt"

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------

# Under FLOW-042 every path was built against a relaxed clock, so the path
# that FLOW-046 names is the one to mend first.
if [[ -n $missed ]]; then
  echo "clock out of reach for $top; ${latest:-no latest path was named}"
fi

if awk -v slack="$data_slack" 'BEGIN { exit !(slack < 0) }'; then
  fail "worst setup slack $data_slack ps from $startpoint to $endpoint"
fi
if [[ $reset_slack != none ]] && awk -v slack="$reset_slack" 'BEGIN { exit !(slack < 0) }'; then
  fail "worst recovery slack $reset_slack ps, see $out_dir/timing_reset.rpt"
fi

# The estimate also counts wires, the clock tree and the buffers that layout
# adds, which the report of the netlist lacks, so a miss there fails the run.
[[ -n $estimate_slack ]] || fail "the log holds no readable timing estimate (FLOW-040)"
if awk -v slack="$estimate_slack" 'BEGIN { exit !(slack < 0) }'; then
  fail "the estimate of the layout misses the clock by ${estimate_slack#-} ps"
fi

echo "PASS slack $data_slack recovery $reset_slack" > "$out_dir/result"
echo "SYNTH PASS $top: $cells cells, worst setup slack $data_slack ps, worst recovery slack $reset_slack ps"
