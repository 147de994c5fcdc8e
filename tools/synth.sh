#!/usr/bin/env bash
# Full-size synthesis and timing: synth.sh OUT_DIR
set -euo pipefail
out=${1:-build/synth}
mkdir -p "$out"
gatesyn "$(dirname "$0")/synth.tcl" "$out" "$(nproc)" 2>&1 | tee "$out/synth.log"
python3 "$(dirname "$0")/slack_by_unit.py" "$out/endpoints.txt" | tee "$out/slack_by_unit.txt"
