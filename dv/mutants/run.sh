#!/usr/bin/env bash
# =============================================================================
# run.sh
# Applies one mutant to a copy and runs its test
# =============================================================================
#
# dv/mutants/run.sh --one ID          (from make, under its job server)
# dv/mutants/run.sh --summary ID ...
#
# A mutant is killed when its test fails in simulation, the cycle watchdog
# included. A build failure or a wall-clock time-out is not a kill.

set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
[[ -f $table ]] || {
  echo "ERROR: $table missing"
  exit 1
}

# -----------------------------------------------------------------------------
# Verdicts and counts
# -----------------------------------------------------------------------------

if [[ $1 == --summary ]]; then
  shift
  (($# > 0)) || {
    echo "ERROR: no mutant selected"
    exit 1
  }
  killed=0
  survived=0
  listed=0
  broken=0
  for id in "$@"; do
    verdict=$(cat "build/mutants/$id/verdict" 2> /dev/null || echo "$id: no verdict")
    echo "$verdict"
    case $verdict in
      *killed*) killed=$((killed + 1)) ;;
      *"line gone"* | *"does not build"*) broken=$((broken + 1)) ;;
      *SURVIVED*)
        if [[ " ${MUTANT_LISTED:-} " == *" $id "* ]]; then
          listed=$((listed + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      *) survived=$((survived + 1)) ;;
    esac
  done
  echo "mutants: $killed killed, $survived survived, $listed survivors listed as waived" \
    "or known issues, $broken not built or gone"
  ((survived == 0))
  exit
fi

# -----------------------------------------------------------------------------
# One mutant: copy the tree, change one line, run its test
# -----------------------------------------------------------------------------

[[ $1 == --one && $# == 2 ]] || {
  echo "ERROR: usage: run.sh --one ID | --summary ID ..."
  exit 1
}
id=$2
IFS=$'\t' read -r _ file line _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n ${test:-} ]] || {
  echo "ERROR: $id is not in $table"
  exit 1
}
dir=build/mutants/$id
rm -rf "$dir"
mkdir -p "$dir"
git ls-files -z | xargs -0 cp --parents -t "$dir"

if ! python3 - "$dir/$file" "$line" "$old" "$new" << 'PY'; then
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# The drawn line, or its text alone where edits above it moved it
if line > len(lines) or lines[line - 1].strip() != old:
    places = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    if len(places) != 1:
        sys.exit(1)
    line = places[0]
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  echo "$id: line gone" > "$dir/verdict"
  exit 0
fi

# The copy's build reuses the compiler cache of the clean build. A top-level
# run ends at its first failed check, which is all a kill needs.
TIMEFORMAT="mutant time: %R s wall, %U s user, %S s system"
{
  time SIM_ARGS=+stop_at_error ${MAKE:-make} --no-print-directory -C "$dir" \
    "build/test/$test/result" > "$dir/make.log" 2>&1
} 2> "$dir/time.log"
verdict=$(cat "$dir/build/test/$test/result" 2> /dev/null || echo "FAIL no result")
case $verdict in
  PASS*) echo "$id: SURVIVED ($test)" ;;
  "FAIL build"*) echo "$id: does not build" ;;
  "FAIL exit code 124"*) echo "$id: wall-clock time-out, not a kill ($test)" ;;
  "FAIL no result") echo "$id: no result, not a kill ($test)" ;;
  *) echo "$id: killed by $test" ;;
esac > "$dir/verdict"

# Each copy holds a whole build of several hundred megabytes. Keep the test's
# logs and the verdict, and drop the rest, so that the mutants together need
# little disk.
for log in build.log run.log; do
  [[ -f $dir/build/test/$test/$log ]] && mv "$dir/build/test/$test/$log" "$dir/test_$log"
done
find "$dir" -mindepth 1 -maxdepth 1 ! -name verdict ! -name make.log \
  ! -name time.log ! -name 'test_*.log' -exec rm -rf {} +
