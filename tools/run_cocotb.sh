#!/usr/bin/env bash
# Runs one cocotb test module on the simulator and checks its results file.
# Usage: run_cocotb.sh -t TOP -m MODULE -p PYTHONPATH -b BUILD_DIR [-f FILES.f]... [-G NAME=VALUE]...
#        [-D MACRO[=VALUE]]... [-s SEED] [-k TESTCASE_FILTER] [-x KNOWN_FAILURES] [-r SUMMARY] [-R STATE_SEED]
#        [extra source files]
set -euo pipefail
random_state="" top="" module="" pypath="" build="" seed=1 filter="" known=/dev/null summary=/dev/null
args=()
while getopts "t:m:p:b:f:G:D:s:k:x:r:R:" opt; do
  case $opt in
    t) top=$OPTARG ;;
    m) module=$OPTARG ;;
    p) for d in ${OPTARG//:/ }; do pypath="$pypath${pypath:+:}$(realpath "$d")"; done ;;
    b) build=$OPTARG ;;
    f) args+=(-F "$(realpath "$OPTARG")") ;;
    G) args+=(-G "$OPTARG") ;;
    D) args+=(-D "$OPTARG") ;;
    s) seed=$OPTARG ;;
    k) filter=$OPTARG ;;
    x) known=$OPTARG ;;
    r) summary=$OPTARG ;;
    R) random_state=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
srcs=()
# Random start state of every register of the top, drawn from the given seed
[ -n "$random_state" ] && args+=("--two-state=random:$random_state" --two-state-module "$top")
for f in "$@"; do srcs+=("$(realpath "$f")"); done
[ -n "$top" ] && [ -n "$module" ] && [ -n "$build" ] || { echo "run_cocotb: -t, -m and -b are required" >&2; exit 2; }
mkdir -p "$build"
build=$(cd "$build" && pwd)
py=$(python3 -m cocotb_tools.config --python-bin)
export PYGPI_PYTHON_BIN=$py
export GPI_USERS="$(python3 -m cocotb_tools.config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYTHONPATH="$pypath${PYTHONPATH:+:$PYTHONPATH}"
[ -n "$filter" ] && export COCOTB_TEST_FILTER=$filter
rm -f "$build/results.xml"
set +e
(cd "$build" && poppy sim "${args[@]}" "${srcs[@]}" --top "$top" --seed "$seed" --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)") > "$build/sim.log" 2>&1
rc=$?
set -e
if [ ! -s "$build/results.xml" ]; then
  tail -40 "$build/sim.log"
  echo "run_cocotb: $module on $top wrote no results (simulator exit $rc)" >&2
  exit 1
fi
set +e
python3 "$(dirname "$0")/../dv/results.py" check "$build/results.xml" "$module" "$known" "$summary"
st=$?
asserts=$(grep -c "^ERROR:" "$build/sim.log" || true)
if [ "$asserts" -gt 0 ]; then
  grep "^ERROR:" "$build/sim.log" | sort | uniq -c | head -10
  echo "$module: $asserts assertion failures"
  st=1
fi
if [ $st -ne 0 ]; then grep -E "FAIL|Error" "$build/sim.log" | head -20; fi
exit $st
