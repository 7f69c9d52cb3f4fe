#!/usr/bin/env bash
# =============================================================================
# equiv.sh
# Prove a netlist equal to its RTL with eqcheck
# =============================================================================

set -uo pipefail

if (($# < 5)); then
  echo "usage: tools/equiv.sh OUT_DIR NETLIST STAGES_DIR TOP FILE_LIST... [-Gname=value ...]" >&2
  exit 2
fi

out_dir=$1
netlist=$2
stages=$3
top=$4
shift 4

fail() {
  echo "EQUIV FAIL $top: $*"
  echo "FAIL $*" > "$out_dir/result"
  exit 1
}

rm -rf "$out_dir"
mkdir -p "$out_dir/in"

[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found"
command -v gatesyn > /dev/null || fail "gatesyn is not on PATH"
command -v eqcheck > /dev/null || fail "eqcheck is not on PATH"
[[ -s $netlist ]] || fail "no netlist at $netlist"
[[ -d $stages ]] || fail "no synthesis stages at $stages"

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder.
out_dir=$(realpath "$out_dir")
cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------

# The macro models are read for their ports and kept as black boxes.
sources=(-f rtl/ccd_macros_sim.f)
for word in "$@"; do
  case $word in
    -G*) sources+=(--parameter "${word#-G}") ;;
    *) sources+=(-f "$word") ;;
  esac
done

boxes=()
while read -r model; do
  boxes+=(--blackbox "$(basename "$model" .sv)")
done < <(grep -v '^//' rtl/ccd_macros_sim.f)

gatesyn ref --top "$top" --ignore-assertions "${boxes[@]}" \
  --findings "$out_dir/in/findings.txt" -o "$out_dir/in/ref.v" "${sources[@]}" \
  > "$out_dir/ref.log" 2>&1 || fail "the reference could not be written, see $out_dir/ref.log"

# Under golden_x: free the netlist must agree whatever an x of the reference
# holds, so the findings are kept for reading and do not widen the check.
[[ -s $out_dir/in/ref.v ]] || fail "no reference was written, see $out_dir/in/findings.txt"

# The stages name the macros without declaring them, and eqcheck then leaves
# every stage out of its search ("ladder left out"). The black boxes of the
# reference are added to the copies. Hints are never believed, so this only
# guides the search. The stages of a large unit are written compressed in a
# form of their own, which cannot be extended, so those are left as they are.
if [[ -s $out_dir/in/ref.v.boxes ]]; then
  for stage in "$out_dir"/in/stages/*.v; do
    gzip -t "$stage" 2> /dev/null || cat "$out_dir/in/ref.v.boxes" >> "$stage"
  done
fi

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
lib_list=$(printf "'%s', " "${libs[@]}")

# EQUIV_BUDGET (seconds of wall time, 3600) and EQUIV_THREADS (2) may be set
# from the environment.
cat > "$out_dir/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_BUDGET:-3600}
threads: ${EQUIV_THREADS:-2}
report_json: report.json
log_file: eqcheck.log
EOF

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

echo "equiv $top: $netlist -> $out_dir"
(cd "$out_dir" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
verdict=$(grep -o 'Verdict: .*' "$out_dir/run.log" | tail -n 1)
[[ -n $verdict ]] || verdict="no verdict line in run.log"

# Only exit 0 is a proof. Exit 2 is no answer and counts as a failure.
if ((status != 0)); then
  fail "eqcheck exited with $status: $verdict"
fi
echo "PASS ${verdict#Verdict: }" > "$out_dir/result"
echo "EQUIV PASS $top: ${verdict:0:120}"
