#!/usr/bin/env bash
# Unit-by-unit layout at layout size: pnr.sh OUT_DIR [UNIT ..]
set -uo pipefail
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
root=$(cd "$(dirname "$0")/.." && pwd)
tools=$root/tools
out=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
shift || true
units=${*:-ingress decision ctrl dict_lookup score lane_sched hash tokenizer normalizer framer}
cores=${PNR_CORES:-$(nproc)}

# Slow-corner cells, then the macros the RAM wrapper can pick
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for name in SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
done
for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram_32x46; do
  libs+=("$lib_dir/$macro.lib")
done
export PNR_LIBS="${libs[*]}"

# Top parameters of the layout build that a unit declares
unit_parameters() {
  local file=$root/rtl/tjw_$1.v
  sed -n 's/^-G//p' "$root/rtl/tjw_waf_layout.f" | while read -r setting; do
    if grep -q "parameter *${setting%%=*}\b" "$file"; then
      echo "$setting"
    fi
  done
}

# Routed netlist against the RTL. eqcheck refuses inputs in its working folder, so they go one folder below.
prove_unit() {
  local unit=$1 work=$2
  local eq=$work/eq
  local parameters=() lib_options=() quoted=()
  rm -rf "$eq"
  mkdir -p "$eq/in"
  for setting in $(unit_parameters "$unit"); do
    parameters+=(-G "$setting")
  done
  for lib in "${libs[@]}"; do
    lib_options+=(--lib "$lib")
    quoted+=("'$lib'")
  done
  (cd "$root" && gatesyn ref --top "tjw_$unit" "${lib_options[@]}" -I rtl -D TJW_ASAP7_MACROS=1 \
    "${parameters[@]}" --findings "$eq/in/ref.found" -o "$eq/in/ref.v" \
    -F rtl/tjw_common.f -F "rtl/tjw_$unit.f") > "$eq/ref.log" 2>&1 || return 4
  cp "$work/results/asap7/$unit/base/6_final.v" "$eq/in/routed.v" || return 5
  cp -r "$work/syn/stages" "$eq/in/stages"

  # An x of the RTL (a read past the end of a vector, say) may take any value in the netlist
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$eq/in/ref.found"; then
    golden_x=dont_care
  fi

  local IFS=,
  cat > "$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: 'tjw_$unit'
verilog_design2_top: 'tjw_$unit'
liberty_files: [${quoted[*]}]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: ${PNR_PROOF_SECONDS:-1800}
threads: $cores
report_json: report.json
log_file: eqcheck.log
JOB
  (cd "$eq" && eqcheck --config job.yaml) > "$eq/run.log" 2>&1
}

status=0
for unit in $units; do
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
    (cd "$root" && gatesyn tools/pnr_synth.tcl "$unit" "$work/syn" "$cores" $(unit_parameters "$unit")) \
      > "$work/syn/synth.log" 2>&1 || { echo "$unit: synthesis failed"; status=1; continue; }

    echo "== $unit: layout"
    "${flow[@]}" > "$work/flow.log" 2>&1 || echo "$unit: flow stopped, see $work/flow.log"
  fi
  "${flow[@]}" RUN_SCRIPT="$root/syn/report_corners.tcl" RUN_LOG_NAME_STEM=corners run \
    > "$work/corners.log" 2>&1

  echo "== $unit: equivalence"
  prove_unit "$unit" "$work"
  echo $? > "$work/eq/exit_code"

  python3 "$tools/pnr_results.py" "$work" > "$work/result.txt" || status=1
  cat "$work/result.txt"
done

python3 "$tools/pnr_results.py" --table "$out" $units || status=1
exit $status
