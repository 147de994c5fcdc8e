#!/usr/bin/env bash
# Unit-by-unit layout at layout size: pnr.sh OUT_DIR [UNIT ..]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
tools=$root/tools
out=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
shift || true
units=${*:-waf ingress decision ctrl dict_lookup score lane_sched hash tokenizer normalizer framer h2 byte_arbiter}
cores=${PNR_CORES:-$(nproc)}

source "$tools/layout_env.sh"

# Routed netlist against the RTL
prove_unit() {
  prove_netlist "$2/eq" "$root" "$2/results/asap7/$1/base/6_final.v" "$2/syn/stages" "$1" --routed \
    --budget "${PNR_PROOF_SECONDS:-1800}"
}

# Whole block at layout size: gate netlist, smoke test and reset from unknown values on the simulator
netlist_checks() {
  local work=$1
  local defines=() parameters=() setting start
  if [ "${PNR_KEEP:-0}" != 1 ] || [ ! -f "$work/syn/tjw_waf.v" ]; then
    rm -rf "$work"
    mkdir -p "$work/syn"
    echo "== waf: synthesis"
    (cd "$root" && gatesyn tools/pnr_synth.tcl waf "$work/syn" "$cores" $(unit_parameters waf)) \
      > "$work/syn/synth.log" 2>&1 || { echo "waf: synthesis failed"; return 1; }
  fi

  # Cell models without timing, macro models, and the port checker alone, since the unit checkers look inside
  # units. The cells' own 10 ps precision can't hold the clock period, so the time scale is overridden.
  sed '/^bind tjw_waf /,$d' "$root/dv/checkers/tjw_waf_checker.sv" > "$work/tjw_waf_checker.sv"
  for setting in $(unit_parameters waf); do
    parameters+=("$setting")
    defines+=("-D TJW_NETLIST_${setting}")
  done
  {
    echo "-nospecify"
    echo "--timescale-override 1ns/1ps"
    echo "+incdir+$root/rtl"
    printf '%s\n' "${defines[@]}"
    ls "$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v "$FLOW_HOME/platforms/asap7/verilog/stdcell/empty.v"
    ls "$root"/syn/models/*.v
    echo "$work/syn/tjw_waf.v"
    echo "$work/tjw_waf_checker.sv"
    echo "$root/dv/netlist/tjw_waf_checker_bind.sv"
  } > "$work/netlist.f"

  echo "== waf: smoke test on the netlist"
  start=$(date +%s)
  # The testbench takes the dictionary size from the environment where the netlist has no parameter
  env "${parameters[@]}" "$tools/run_cocotb.sh" -t tjw_waf -m test_tjw_netlist_smoke \
    -p "$root/dv/netlist:$root/dv/tb:$root/dv/model" -b "$work/smoke" -s 1 -f "$work/netlist.f" > "$work/smoke.log" 2>&1
  echo $? > "$work/smoke/exit_code"
  echo $(($(date +%s) - start)) > "$work/smoke/seconds"

  echo "== waf: reset from unknown values"
  start=$(date +%s)
  env "${parameters[@]}" "$tools/run_cocotb.sh" -t tjw_waf -m test_tjw_reset_unknown -p "$root/dv/netlist" \
    -b "$work/reset" -s 1 -f "$work/netlist.f" > "$work/reset.log" 2>&1
  echo $? > "$work/reset/exit_code"
  echo $(($(date +%s) - start)) > "$work/reset/seconds"
}

# Units laid out from a netlist with kept modules, whose proof goes module by module (none by default,
# since kept borders cost the framer 64% more cells and 160 ps)
module_units=" ${PNR_MODULE_UNITS:-} "

kept_modules() {
  sed -n 's/^\(tjw_\w*\)\.v$/\1/p' "$root/rtl/tjw_$1.f" | grep -vx "tjw_$1"
}

# Routed netlist against the synthesized one with kept modules, then each kept module against its RTL
prove_by_modules() {
  local unit=$1 work=$2
  local eq=$work/eq
  local parameters=() lib_options=()
  rm -rf "$eq"
  mkdir -p "$eq/routed/in"
  proof_options "$unit"
  cp "$work/syn/tjw_$unit.v" "$eq/routed/in/synth.v"
  cp "$work/results/asap7/$unit/base/6_final.v" "$eq/routed/in/routed.v" || return 5
  cp -r "$work/syn/stages" "$eq/routed/in/stages"
  python3 "$tools/eq_job.py" "$eq/routed/job.yaml" --design in/synth.v --design in/routed.v \
    --top "tjw_$unit" --top "tjw_$unit" "${lib_options[@]}" --clock clk --hints in/stages --routed \
    --budget "${PNR_PROOF_SECONDS:-1800}" --threads "$cores" || return 6
  (cd "$eq/routed" && eqcheck --config job.yaml) > "$eq/routed/run.log" 2>&1
  local routed=$?
  echo "$unit: routed against synthesized netlist, exit $routed"

  python3 "$tools/pnr_prove_modules.py" --root "$root" --netlist "$work/syn/tjw_$unit.v" --top "tjw_$unit" \
    --file-list "tjw_$unit.f" --kept "$(kept_modules "$unit" | tr '\n' ' ')" --out "$eq/modules" \
    "${lib_options[@]}" "${parameters[@]}" --budget "${PNR_PROOF_SECONDS:-1800}" --threads "$cores" \
    > "$eq/modules.log" 2>&1
  local modules=$?
  cat "$eq/modules.log"
  [ $routed -ne 0 ] && return $routed
  return $modules
}

status=0
for unit in $units; do
  if [ "$unit" = waf ]; then
    netlist_checks "$out/waf"
    python3 "$tools/pnr_results.py" "$out/waf" > "$out/waf/result.txt" || status=1
    cat "$out/waf/result.txt"
    continue
  fi
  work=$out/$unit
  flow=(make -C "$work" -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" TJW_UNIT="$unit" WORK_HOME="$work"
    OPENROAD_EXE=/usr/local/bin/laypnr SYNTH_NETLIST_FILES="$work/syn/tjw_$unit.v"
    NUM_CORES="$cores")

  # PNR_KEEP=1 keeps a finished layout and redoes only the reports and the proof
  if [ "${PNR_KEEP:-0}" != 1 ] || [ ! -f "$work/results/asap7/$unit/base/6_final.odb" ]; then
    rm -rf "$work"
    mkdir -p "$work/syn"

    echo "== $unit: synthesis"
    keep=""
    if [[ $module_units == *" $unit "* ]]; then
      keep=$(kept_modules "$unit" | tr '\n' ' ')
    fi
    (cd "$root" && PNR_KEEP_MODULES="$keep" gatesyn tools/pnr_synth.tcl "$unit" "$work/syn" "$cores" \
      $(unit_parameters "$unit")) \
      > "$work/syn/synth.log" 2>&1 || { echo "$unit: synthesis failed"; status=1; continue; }

    echo "== $unit: layout"
    "${flow[@]}" > "$work/flow.log" 2>&1 || echo "$unit: flow stopped, see $work/flow.log"
  fi
  "${flow[@]}" RUN_SCRIPT="$root/syn/report_corners.tcl" RUN_LOG_NAME_STEM=corners run \
    > "$work/corners.log" 2>&1

  echo "== $unit: equivalence"
  if [[ $module_units == *" $unit "* ]]; then
    prove_by_modules "$unit" "$work"
  else
    prove_unit "$unit" "$work"
  fi
  echo $? > "$work/eq/exit_code"

  python3 "$tools/pnr_results.py" "$work" > "$work/result.txt" || status=1
  cat "$work/result.txt"
done

python3 "$tools/pnr_results.py" --table "$out" $units || status=1
exit $status
