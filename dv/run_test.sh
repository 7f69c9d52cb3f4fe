#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Build, run and judge one simulation test
# =============================================================================
#
# dv/run_test.sh NAME TOP FILE_LIST [-build-option ...] [+plusarg ...]
# dv/run_test.sh --summary NAME ...

set -uo pipefail

# Summary of results already written
if [[ $1 == --summary ]]; then
  shift
  passed=0
  failed=0
  status=0
  for name in "$@"; do
    result=$(cat "build/test/$name/result" 2> /dev/null || echo "FAIL no result")
    echo "$name: $result"
    case $result in
      PASS*) passed=$((passed + 1)) ;;
      KNOWN*) failed=$((failed + 1)) ;;
      *) failed=$((failed + 1)) status=1 ;;
    esac
  done
  echo "$passed passed, $failed failed"
  ((passed + failed > 0)) || status=1
  exit $status
fi

name=$1
top=$2
list=$3
shift 3
dir=build/test/$name
build_options=()
plusargs=()
for word in "$@"; do
  case $word in
    +*) plusargs+=("$word") ;;
    *) build_options+=("$word") ;;
  esac
done
rm -rf "$dir"
mkdir -p "$dir"

# Tests that share a top, a file list and build options share one build
# (only under make, which clears them at the start of every run)
key=$(printf '%s\n' "$top" "$list" "${build_options[@]}" | sha1sum | cut -c1-12)
shared=build/test/_build/$key
[[ -n ${SHARE_BUILD:-} ]] || shared=$dir/build
mkdir -p "$shared"

# Build and run
verdict=PASS
if ! flock "$shared/lock" bash -c '
  if [[ -e $1/done ]]; then [[ -x $1/sim ]]; exit; fi
  touch "$1/done"
  verilator --binary --timing --assert --x-assign unique --x-initial unique \
    --timescale 1ns/1ps -CFLAGS -O1 -j 0 -f "$2" --top-module "$3" "${@:4}" \
    --Mdir "$1" -o sim > "$1/build.log" 2>&1' _ "$shared" "$list" "$top" "${build_options[@]}"; then
  cp "$shared/build.log" "$dir/build.log" 2> /dev/null
  verdict="FAIL build (see $dir/build.log)"
else
  cp "$shared/build.log" "$dir/build.log"
  timeout 900 "$shared/sim" +verilator+rand+reset+2 +verilator+seed+1 "${plusargs[@]}" \
    > "$dir/run.log" 2>&1
  code=$?
  if ((code != 0)); then
    verdict="FAIL exit code $code (see $dir/run.log)"
  elif grep -qE 'ERROR|%Error|%Fatal|[Aa]ssertion failed' "$dir/run.log"; then
    verdict="FAIL error in $dir/run.log"
  elif ! grep -q 'TEST PASSED' "$dir/run.log"; then
    verdict="FAIL no pass line in $dir/run.log"
  fi
fi

# Known failures are reported without failing the run
if [[ -n ${KNOWN_FAILURE:-} ]]; then
  case $verdict in
    PASS) verdict="PASS, although listed as a known failure ($KNOWN_FAILURE)" ;;
    *) verdict="KNOWN FAILURE ($KNOWN_FAILURE): ${verdict#FAIL }" ;;
  esac
fi
echo "$verdict" > "$dir/result"
