#!/usr/bin/env bash
# Full-size synthesis and timing: synth.sh OUT_DIR
set -euo pipefail
out=${1:-build/synth}
mkdir -p "$out"
gatesyn "$(dirname "$0")/synth.tcl" "$out" "$(nproc)" 2>&1 | tee "$out/synth.log"
