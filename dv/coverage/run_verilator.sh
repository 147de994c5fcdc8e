#!/usr/bin/env bash
# Line and branch coverage of the top-level cocotb tests, built once with Verilator.
# Usage: run_verilator.sh [-b BUILD_DIR] [-j JOBS] [-s SEED] [-x KNOWN_FAILURES] [-G NAME=VALUE]...
#        [-e MODULE_TO_SKIP]... [-R STATE_SEED] [-r] [MODULE...]
# -R starts from a random register state, -r reuses the model already built in BUILD_DIR.
# -j bounds the compile jobs and the test modules run at once, and defaults to $JOBS or every CPU.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=build/coverage jobs=${JOBS:-$(nproc)} seed=1 known=/dev/null
params=() skip=() reuse=0 state=()
while getopts "b:j:s:x:G:e:R:r" opt; do
  case $opt in
    b) build=$OPTARG ;;
    j) jobs=$OPTARG ;;
    s) seed=$OPTARG ;;
    x) known=$(realpath "$OPTARG") ;;
    G) params+=("$OPTARG") ;;
    e) skip+=("$OPTARG") ;;
    R) state=(+verilator+rand+reset+2 "+verilator+seed+$OPTARG") ;;
    r) reuse=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

modules=("$@")
if [ ${#modules[@]} -eq 0 ]; then
  for f in "$root"/dv/tests/test_*.py; do modules+=("$(basename "$f" .py)"); done
fi
for s in "${skip[@]}"; do
  for i in "${!modules[@]}"; do [ "${modules[$i]}" = "$s" ] && unset "modules[$i]"; done
done
modules=("${modules[@]}")

mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

# Build
lib_dir=$(python3 -m cocotb_tools.config --lib-dir)
share=$(python3 -m cocotb_tools.config --share)
gflags=()
for p in "${params[@]}"; do gflags+=("-G$p"); done
start=$SECONDS
if [ $reuse -eq 1 ] && [ -x "$build/obj/Vtop" ]; then
  echo "coverage: reusing $build/obj"
# Warnings stay in the log but do not stop the build, because lint is a separate step.
# Small output files halve the C++ compile time at no cost in simulation speed.
elif ! verilator -cc --exe -Mdir "$build/obj" --top-module tjw_waf --prefix Vtop -o Vtop \
  --vpi --assert --coverage-line --coverage-user --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --output-split 3000 --output-split-cfuncs 3000 \
  -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator" \
  -Irtl "${gflags[@]}" rtl/lint_waivers.vlt dv/coverage/cocotb_access.vlt \
  -F rtl/tjw_waf.f -F dv/checkers/tjw_checkers.f "$share/lib/verilator/verilator.cpp" \
  --build -j "$jobs" > "$build/build.log" 2>&1; then
  grep -E "%Error" "$build/build.log" | head -20
  echo "coverage: build failed, see $build/build.log" >&2
  exit 1
else
  echo "coverage: built tjw_waf in $((SECONDS - start)) s"
fi

# Test modules, at most JOBS at a time, one folder and one data file each
export PYGPI_PYTHON_BIN=$(python3 -m cocotb_tools.config --python-bin)
export GPI_USERS="$(python3 -m cocotb_tools.config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export COCOTB_TOPLEVEL=tjw_waf COCOTB_RANDOM_SEED=$seed COCOTB_TRUST_INERTIAL_WRITES=1
export PYTHONPATH="$root/dv/tests:$root/dv/tb:$root/dv/model${PYTHONPATH:+:$PYTHONPATH}"
for p in "${params[@]}"; do export "${p%%=*}=${p#*=}"; done

run_module() {
  local module=$1 dir=$build/run/$1
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$dir" && COCOTB_TEST_MODULES=$module COCOTB_RESULTS_FILE=$dir/results.xml \
    "$build/obj/Vtop" "${state[@]}" "+verilator+coverage+file+$dir/coverage.dat") > "$dir/sim.log" 2>&1 || true
}
start=$SECONDS
for m in "${modules[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  run_module "$m" &
done
wait
echo "coverage: ${#modules[@]} test modules ran in $((SECONDS - start)) s"

# Results: a failed test or assertion fails the run, but its coverage is still merged
status=0
rm -f "$build/results.txt"
data=()
for m in "${modules[@]}"; do
  dir=$build/run/$m
  if [ ! -s "$dir/results.xml" ]; then
    tail -20 "$dir/sim.log"
    echo "coverage: $m wrote no results" >&2
    status=1
  elif ! python3 dv/results.py check "$dir/results.xml" "$m" "$known" "$build/results.txt"; then
    status=1
  fi
  if grep -q "^%Error" "$dir/sim.log"; then
    grep "^%Error" "$dir/sim.log" | sort | uniq -c | head -10
    echo "coverage: $m hit assertion failures" >&2
    status=1
  fi
  [ -s "$dir/coverage.dat" ] && data+=("$dir/coverage.dat")
done
[ ${#data[@]} -gt 0 ] || { echo "coverage: no coverage data" >&2; exit 1; }

# Merge, annotate and summarize
verilator_coverage --write "$build/coverage.dat" "${data[@]}"
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/coverage.dat" > "$build/annotate.log"
python3 dv/coverage/summary.py "$build/coverage.dat" --exclusions dv/coverage/exclusions.txt \
  --uncovered "$build/uncovered.txt" | tee "$build/summary.txt" || status=1
exit $status
