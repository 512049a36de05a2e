#!/usr/bin/env bash
# =============================================================================
# run_zcomp.sh : synthesize and time thb_zcomp alone
# =============================================================================
# Run from the repository root. Needs FLOW_HOME for the ASAP7 libraries.
set -euo pipefail

out=build/codec/syn
lib_src="${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM"
mkdir -p "$out/lib"

# Slow-corner RVT libraries, unpacked outside the repository
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$lib_src/asap7sc7p5t_${name}.lib.gz" >"$out/lib/${name}.lib"
done
cp "$lib_src/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"

export ZCOMP_OUT="$out"
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c syn/codec/zcomp_syn.tcl
sta -no_init -exit syn/codec/zcomp_sta.tcl | tee "$out/sta.log"
