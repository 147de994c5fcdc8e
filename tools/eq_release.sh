#!/usr/bin/env bash
# A unit's RTL against an earlier revision's at layout size: eq_release.sh OUT_DIR REVISION UNIT
# Each side is synthesized, and each netlist is proved against the other side's RTL.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
tools=$root/tools
out=$(mkdir -p "$1" && cd "$1" && pwd)
revision=$2
unit=$3
cores=${EQ_CORES:-$(nproc)}
source "$tools/layout_env.sh"

# The revision's sources and constraints
release=$out/sources
rm -rf "$release"
mkdir -p "$release"
git -C "$root" archive "$revision" rtl syn | tar -x -C "$release" || exit 1

status=0
for side in current release; do
  tree=$root
  other=$release
  if [ "$side" = release ]; then
    tree=$release
    other=$root
  fi
  work=$out/$side-netlist
  rm -rf "$work"
  mkdir -p "$work/syn"

  echo "== $unit: synthesis of the $side RTL"
  (cd "$tree" && gatesyn "$tools/pnr_synth.tcl" "$unit" "$work/syn" "$cores" $(unit_parameters "$unit")) \
    > "$work/syn/synth.log" 2>&1 || { echo "$unit: synthesis of the $side RTL failed"; status=1; continue; }

  echo "== $unit: $side netlist against the other RTL"
  prove_netlist "$work/eq" "$other" "$work/syn/tjw_$unit.v" "$work/syn/stages" "$unit" \
    --budget "${EQ_SECONDS:-1800}"
  code=$?
  echo "$code" > "$work/eq/exit_code"
  grep -m1 "Verdict" "$work/eq/run.log"
  [ "$code" = 0 ] || status=1
done
exit $status
