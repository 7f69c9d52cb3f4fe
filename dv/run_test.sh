#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Build, run and judge simulation tests
# =============================================================================
#
# dv/run_test.sh --build NAME TOP FILE_LIST [-build-option ...]
# dv/run_test.sh --run TEST NAME [+plusarg ...]
# dv/run_test.sh --summary TEST ...

set -uo pipefail

mode=$1
shift

# -----------------------------------------------------------------------------
# Summary of results already written
# -----------------------------------------------------------------------------

if [[ $mode == --summary ]]; then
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

# -----------------------------------------------------------------------------
# Build into build/sim/NAME
# -----------------------------------------------------------------------------

# Verilation, then the generated makefile under the caller's job server, one
# object a file so that the compiler cache misses only what changed. The
# construction code is compiled without optimization. A failed build leaves no
# sim binary, which its tests report.
if [[ $mode == --build ]]; then
  name=$1
  top=$2
  list=$3
  shift 3
  dir=build/sim/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  # With line coverage the simulator reports a combinational loop through a
  # packed struct that the build without it does not; make lint judges the
  # same code
  coverage=(--coverage-line --coverage-user -Wno-UNOPTFLAT)
  if [[ ${COVERAGE:-1} == 0 ]]; then
    coverage=()
  else
    touch "$dir/coverage"
  fi
  # The data-flow optimizer numbers the temporaries it adds across the whole
  # model, so a one-line change renumbers the model's class and every file
  # that includes it, and a mutant copy missed the compiler cache in all of
  # them. It is left off, at a cost of about 2% in run time.
  optimize=(-fno-dfg)
  objcache=
  command -v ccache > /dev/null && objcache=ccache
  TIMEFORMAT="build time: %R s wall, %U s user, %S s system"
  {
    echo "build $name: $top $list $* ${coverage[*]}"
    time {
      verilator --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
        --timescale 1ns/1ps "${coverage[@]}" "${optimize[@]}" -f "$list" --top-module "$top" \
        "$@" --Mdir "$dir" -o sim &&
        ${MAKE:-make} --no-print-directory -C "$dir" -f "V$top.mk" OBJCACHE="$objcache" \
          OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
    }
  } > "$dir/build.log" 2>&1 || rm -f "$dir/sim"
  exit 0
fi

# -----------------------------------------------------------------------------
# Run one test on its build and judge it
# -----------------------------------------------------------------------------

[[ $mode == --run ]] || {
  echo "ERROR: unknown mode $mode"
  exit 1
}
name=$1
build=build/sim/$2
shift 2
dir=build/test/$name
rm -rf "$dir"
mkdir -p "$dir"
cp "$build/build.log" "$dir/build.log" 2> /dev/null

coverage=()
[[ -e $build/coverage ]] && coverage=("+verilator+coverage+file+$dir/coverage.dat")

# Plusargs of the caller, such as the mutant runs' stop at the first error
read -ra extra <<< "${SIM_ARGS:-}"

failure_lines='ERROR|%Error|%Fatal|[Aa]ssertion failed'
verdict=PASS
if [[ ! -x $build/sim ]]; then
  verdict="FAIL build (see $dir/build.log)"
else
  TIMEFORMAT="run time: %R s wall, %U s user, %S s system"
  {
    time timeout "${SIM_TIMEOUT:-900}" "$build/sim" +verilator+rand+reset+2 +verilator+seed+1 \
      "${coverage[@]}" "$@" "${extra[@]}" > "$dir/run.log" 2>&1
  } 2> "$dir/time.log"
  code=$?
  if ((code != 0)); then
    verdict="FAIL exit code $code (see $dir/run.log)"
  elif grep -qE "$failure_lines" "$dir/run.log"; then
    verdict="FAIL error in $dir/run.log"
  elif ! grep -q 'TEST PASSED' "$dir/run.log"; then
    verdict="FAIL no pass line in $dir/run.log"
  elif ((${#coverage[@]})) && [[ ! -s $dir/coverage.dat ]]; then
    verdict="FAIL no coverage data in $dir/coverage.dat"
  fi
fi

# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------

# A known failure passes CI only when it ends as listed. Its ending is a
# checker, then fields such as "port 0" and "frame 4", separated by commas,
# and optionally "; also" and more checkers that may fail later in the run.
# The first failure line must name the checker and carry each field as its
# first field of that name, and every later failure line must name a checker
# of the ending. The run must have stopped on its own with exit code 1.
# Errors that the testbench left unprinted cannot be judged, so that line
# counts as another failure.
closing_lines='TEST FAILED|Verilog \$stop'

trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  printf '%s' "${text%"${text##*[![:space:]]}"}"
}

first_field() {
  grep -oE "(^|[^[:alnum:]_-])$1 [0-9]+" <<< "$2" | head -n 1 | grep -oE "$1 [0-9]+\$"
}

judge_ending() {
  local expected also field line first named checker
  local -a fields more checkers failures
  IFS=';' read -r expected also <<< "$KNOWN_ENDING"
  IFS=',' read -ra fields <<< "$expected"
  checkers=("$(trim "${fields[0]}")")
  also=$(trim "${also#*also}")
  if [[ -n $also ]]; then
    IFS=',' read -ra more <<< "$also"
    for field in "${more[@]}"; do checkers+=("$(trim "$field")"); done
  fi
  mapfile -t failures < <(grep -E "$failure_lines" "$dir/run.log" | grep -vE "$closing_lines")
  first=${failures[0]:-}
  [[ -n $first ]] || { echo "no failure line"; return 1; }
  grep -qwF -- "${checkers[0]}" <<< "$first" || { echo "first failure: $first"; return 1; }
  for field in "${fields[@]:1}"; do
    field=$(trim "$field")
    [[ $(first_field "${field% *}" "$first") == "$field" ]] || { echo "first failure: $first"; return 1; }
  done
  for line in "${failures[@]:1}"; do
    named=0
    for checker in "${checkers[@]}"; do grep -qwF -- "$checker" <<< "$line" && named=1; done
    ((named)) || { echo "another failure: $line"; return 1; }
  done
}

if [[ -n ${KNOWN_FAILURE:-} ]]; then
  if [[ $verdict == PASS ]]; then
    verdict="PASS, although listed as a known failure ($KNOWN_FAILURE)"
  elif [[ -z ${KNOWN_ENDING:-} ]]; then
    verdict="FAIL known failure with no ending listed: ${verdict#FAIL }"
  elif [[ ${code:-none} != 1 ]]; then
    verdict="FAIL not the listed ending ($KNOWN_ENDING): ${verdict#FAIL }"
  elif found=$(judge_ending); then
    verdict="KNOWN FAILURE ($KNOWN_FAILURE): ended as listed, $KNOWN_ENDING"
  else
    verdict="FAIL not the listed ending ($KNOWN_ENDING), $found, in $dir/run.log"
  fi
fi
echo "$verdict" > "$dir/result"
