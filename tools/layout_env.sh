# Libraries, parameters and netlist proofs at layout size, sourced by pnr.sh and eq_release.sh with
# root and tools set
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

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

# Parameter and library options of a unit's proofs, into the caller's parameters and lib_options
proof_options() {
  local setting lib
  for setting in $(unit_parameters "$1"); do
    parameters+=(-G "$setting")
  done
  for lib in "${libs[@]}"; do
    lib_options+=(--lib "$lib")
  done
}

# A netlist against the RTL of a source tree: prove_netlist EQ_DIR TREE NETLIST STAGES UNIT [JOB OPTION ..].
# eqcheck refuses inputs in its working folder, so they go one folder below.
prove_netlist() {
  local eq=$1 tree=$2 netlist=$3 stages=$4 unit=$5
  shift 5
  local parameters=() lib_options=()
  rm -rf "$eq"
  mkdir -p "$eq/in"
  proof_options "$unit"
  (cd "$tree" && gatesyn ref --top "tjw_$unit" "${lib_options[@]}" -I rtl -D TJW_ASAP7_MACROS=1 \
    "${parameters[@]}" --findings "$eq/in/ref.found" -o "$eq/in/ref.v" \
    -F rtl/tjw_common.f -F "rtl/tjw_$unit.f") > "$eq/ref.log" 2>&1 || return 4
  cp "$netlist" "$eq/in/net.v" || return 5
  cp -r "$stages" "$eq/in/stages"

  python3 "$tools/eq_job.py" "$eq/job.yaml" --design in/ref.v,in/ref.v.boxes --design in/net.v,in/ref.v.boxes \
    --top "tjw_$unit" --top "tjw_$unit" "${lib_options[@]}" --findings "$eq/in/ref.found" --coarse-cells \
    --clock clk --hints in/stages --threads "$cores" "$@" || return 6
  (cd "$eq" && eqcheck --config job.yaml) > "$eq/run.log" 2>&1
}
