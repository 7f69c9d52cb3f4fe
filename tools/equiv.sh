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
    -G*) sources+=(-G "${word#-G}") ;;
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
# guides the search. A large unit's stages are written as one gzip member
# whose header time field holds a length that eqcheck checks ("it is too
# long"), so such a stage is unpacked, extended and packed again with that
# field grown by the added bytes.
extend_packed() {
  python3 - "$1" "$2" << 'EOF_PY'
import struct, sys, zlib
stage, boxes_file = sys.argv[1], sys.argv[2]
raw = open(stage, "rb").read()
flags = raw[3]
if raw[:3] != b"\x1f\x8b\x08" or flags & 0x06:
    sys.exit("unexpected gzip header in " + stage)
size_field = struct.unpack("<I", raw[4:8])[0]
end = 10
for bit in (0x08, 0x10):
    if flags & bit:
        end = raw.index(b"\x00", end) + 1
text = zlib.decompressobj(-15).decompress(raw[end:])
boxes = open(boxes_file, "rb").read()
if not text.endswith(b"\n"):
    boxes = b"\n" + boxes
data = text + boxes
head = raw[:4] + struct.pack("<I", size_field + len(boxes)) + raw[8:end]
packer = zlib.compressobj(6, zlib.DEFLATED, -15)
body = packer.compress(data) + packer.flush()
tail = struct.pack("<II", zlib.crc32(data), len(data) & 0xFFFFFFFF)
open(stage, "wb").write(head + body + tail)
EOF_PY
}

if [[ -s $out_dir/in/ref.v.boxes ]]; then
  for stage in "$out_dir"/in/stages/*.v; do
    if gzip -t "$stage" 2> /dev/null; then
      extend_packed "$stage" "$out_dir/in/ref.v.boxes" || fail "stage $stage could not be extended"
    else
      cat "$out_dir/in/ref.v.boxes" >> "$stage"
    fi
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
