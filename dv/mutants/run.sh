#!/usr/bin/env bash
# =============================================================================
# run.sh
# Applies each mutant to a copy and runs its test
# =============================================================================
#
# dv/mutants/run.sh [ID ...]   (default: every row whose test is in MUTANT_TESTS)
#
# A mutant is killed when its test fails in simulation, the cycle watchdog
# included. A build failure or a wall-clock time-out is not a kill.

set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
[[ -f $table ]] || { echo "ERROR: $table missing"; exit 1; }

ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk -F'\t' -v tests=" ${MUTANT_TESTS:-} " \
    'NR > 1 && index(tests, " " $7 " ") { print $1 }' "$table")
fi
((${#ids[@]} > 0)) || { echo "ERROR: no mutant selected"; exit 1; }

# One mutant: copy the tree, change one line, run its test
run_one() {
  local id=$1 file line old new test dir verdict
  IFS=$'\t' read -r _ file line _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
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
    return
  fi
  make --no-print-directory -C "$dir" JOBS=1 "build/test/$test/result" > "$dir/make.log" 2>&1
  verdict=$(cat "$dir/build/test/$test/result" 2> /dev/null || echo "FAIL no result")
  case $verdict in
    PASS*) echo "$id: SURVIVED ($test)" ;;
    "FAIL build"*) echo "$id: does not build" ;;
    "FAIL exit code 124"*) echo "$id: wall-clock time-out, not a kill ($test)" ;;
    *) echo "$id: killed by $test" ;;
  esac > "$dir/verdict"
}

jobs_max=$(nproc)
for id in "${ids[@]}"; do
  while (($(jobs -r | wc -l) >= jobs_max)); do wait -n; done
  run_one "$id" &
done
wait

killed=0
survived=0
listed=0
broken=0
for id in "${ids[@]}"; do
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
echo "mutants: $killed killed, $survived survived, $listed survivors listed as waived or known issues, $broken not built or gone"
((survived == 0))
