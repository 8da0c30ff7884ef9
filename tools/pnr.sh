#!/usr/bin/env bash
# usage: pnr.sh [RUN...]
# Each run of layout/units.txt (all of them by default) is synthesized by
# gatesyn with the RAM macros and taken through the stock flow on laypnr.
set -u -o pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
cd "$repo"

fail() {
  echo "pnr: $*" >&2
  exit 1
}

command -v gatesyn >/dev/null || fail "gatesyn is not installed"
command -v laypnr >/dev/null || fail "laypnr is not installed"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
platform=$FLOW_HOME/platforms/asap7
[ -f "$platform/config.mk" ] || fail "no platform in $platform"

# RAM macro views of the layout
python3 layout/macro_views.py "$platform" build/macros || fail "cannot write the RAM macro views"

# slow-corner cells, barred cells and the macros of the layout configuration
config_var() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
    make -s --no-print-directory -f "$platform/config.mk" -f layout/config.mk \
    PLATFORM_DIR="$platform" LAYOUT_REPO="$repo" \
    --eval "print-var: ; @echo \$($1)" print-var
}
libs=$(config_var WC_NLDM_LIB_FILES) || fail "cannot read the slow-corner Liberty list"
dont_use=$(config_var DONT_USE_CELLS) || fail "cannot read the barred cells"
macro_libs=$(config_var ADDITIONAL_LIBS) || fail "cannot read the macro Liberty list"
[ -n "$macro_libs" ] || fail "the layout configuration lists no macro Liberty files"
for lib in $libs $macro_libs; do
  [ -f "$lib" ] || fail "$lib is missing"
done

runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  mapfile -t runs < <(grep -v '^#' layout/units.txt | awk 'NF {print $1}')
fi

# the verdict of a run, also kept beside its reports for layout/figures.py
verdict_line() {
  echo "$2"
  echo "$2" >"$1/result.txt"
  echo "commit $commit" >>"$1/result.txt"
  tool_figures "$1" >>"$1/result.txt"
}

# wall time and peak memory of synthesis and of the equivalence check, from
# the run records of gatesyn and eqcheck
tool_figures() {
  python3 - "$1" <<'EOF'
import json
import sys
from pathlib import Path

out = Path(sys.argv[1])
synth = out / "synth" / "run.json"
if synth.is_file():
    record = json.loads(synth.read_text()).get("volatile", {})
    print(f"synthesis_s {record.get('wall_s', 'unknown')}")
    print(f"synthesis_mb {record.get('peak_rss_mb', 'unknown')}")
report = out / "eq" / "report.json"
if report.is_file():
    record = json.loads(report.read_text())
    resources = record.get("resources", {})
    print(f"equivalence {'proved' if record.get('verdict') == 'EQUIVALENT' else 'not proved'}")
    print(f"equivalence_s {resources.get('wall_s', 'unknown')}")
    print(f"equivalence_mb {resources.get('peak_rss_mb', 'unknown')}")
EOF
}
commit=$(cat .commit 2>/dev/null || git rev-parse --short HEAD 2>/dev/null || echo unknown)

passed=0
failed=0
for run in "${runs[@]}"; do
  line=$(grep -v '^#' layout/units.txt | awk -v name="$run" '$1 == name')
  [ -n "$line" ] || fail "$run is not in layout/units.txt"
  read -r _ top filelist params <<<"$line"
  out=build/pnr/$run
  rm -rf "$out"
  mkdir -p "$out/synth"
  started=$(date +%s)

  # synthesis with the macros
  files=$( (python3 scripts/lint.py files "$filelist"; python3 scripts/lint.py files rtl/common/macro.f) |
    awk '!seen[$0]++' | tr '\n' ' ')
  SYNTH_TOP=$top SYNTH_OUT=$out/synth SYNTH_LIBS=$libs SYNTH_MACRO_LIBS=$macro_libs \
    SYNTH_DONT_USE=$dont_use SYNTH_THREADS=${SYNTH_THREADS:-2} \
    SYNTH_MEMORY_BITS=${SYNTH_MEMORY_BITS:-32768} SYNTH_RAM_MODULES= SYNTH_INCLUDE=rtl/include \
    SYNTH_FILES=$files SYNTH_SDC=syn/cs_switch.sdc SYNTH_PATHS=${SYNTH_PATHS:-200} SYNTH_KEEP= \
    SYNTH_PARAMS=$params SYNTH_DEFINES=CS_RAM_MACRO SYNTH_STAGES=$out/synth/stages \
    gatesyn --run-record "$out/synth/run.json" tools/synth.tcl >"$out/synth/synth.log" 2>&1
  if [ $? -ne 0 ] || ! python3 tools/synth_check.py "$out/synth" "$top" >/dev/null; then
    verdict_line "$out" "FAIL pnr $run: synthesis, see $out/synth"
    failed=$((failed + 1))
    continue
  fi

  # reference for the equivalence check, from the same sources as the
  # netlist; eqcheck wants its inputs one folder below the one it runs in
  mkdir -p "$out/eq/in"
  ref_args=()
  for lib in $libs $macro_libs; do ref_args+=(--lib "$lib"); done
  for setting in $params; do ref_args+=(-G "$setting"); done
  gatesyn ref --top "$top" "${ref_args[@]}" -D CS_RAM_MACRO -I rtl/include \
    -o "$out/eq/in/ref.v" --findings "$out/eq/ref.found" $files >"$out/eq/ref.log" 2>&1

  # layout
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/layout/config.mk" \
    WORK_HOME="$repo/$out/flow" LAYOUT_REPO="$repo" LAYOUT_TOP="$top" LAYOUT_NAME="$run" \
    SYNTH_NETLIST_FILES="$repo/$out/synth/$top.v" OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="${PNR_CORES:-2}" finish >"$out/flow.log" 2>&1
  rc=$?
  reports=$out/flow/reports/asap7/$run/base
  results=$out/flow/results/asap7/$run/base
  minutes=$((($(date +%s) - started + 59) / 60))
  drc=0
  [ -f "$reports/5_route_drc.rpt" ] && drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt")
  # A flow that stops after writing its routed netlist (extraction refuses a
  # layout with shorts) still gets the equivalence check and the gate run.
  if [ $rc -ne 0 ] || [ ! -f "$reports/signoff.txt" ]; then
    if [ ! -f "$results/6_final.v" ]; then
      verdict_line "$out" "FAIL pnr $run: the flow stopped (exit $rc, $minutes min, drc $drc), see $out/flow.log"
      failed=$((failed + 1))
      continue
    fi
    verdict=" flow=$rc drc=$drc"
    figures="the flow stopped after routing (exit $rc)"
  else
    # sign-off: every net routed, no router violation, no negative slack,
    # and a recovery and removal check at every asynchronous clear
    verdict=$(awk -v drc="$drc" '
      /_slack/ { if ($3 == "none" || $3 + 0 < 0) bad = bad " " $1 "_" $2 "=" $3 }
      /^unrouted_nets/ { if ($2 != 0) bad = bad " unrouted=" $2 }
      /^unchecked_resets/ { resets = 1; if ($2 != 0) bad = bad " unchecked_resets=" $2 }
      END {
        if (!resets) bad = bad " unchecked_resets=none"
        if (drc != 0) bad = bad " drc=" drc
        print (bad == "" ? "ok" : bad)
      }' "$reports/signoff.txt")
    figures=$(tr '\n' ' ' <"$reports/signoff.txt")
    cp "$reports/signoff.txt" "$out/signoff.txt"
  fi
  cp "$results/6_final.v" "$out/$top.routed.v"

  # equivalence of the routed netlist with the RTL, macros at their pins
  clocks="'clk'"
  resets="rst_n: 0"
  grep -q '^ *input pclk;' "$out/$top.routed.v" 2>/dev/null && clocks="'clk', 'pclk'"
  grep -q '^ *input presetn;' "$out/$top.routed.v" 2>/dev/null && resets="rst_n: 0, presetn: 0"
  cp "$out/$top.routed.v" "$out/eq/in/net.v" 2>/dev/null
  hints=
  if [ -d "$out/synth/stages" ]; then
    cp -r "$out/synth/stages" "$out/eq/in/st"
    hints="'in/st'"
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(for lib in $libs $macro_libs; do printf "'%s', " "$lib"; done | sed 's/, $//')]"
    echo "mode: replace"
    echo "golden_x: dont_care"
    echo "coarse_cells: true"
    echo "clock: [$clocks]"
    echo "reset: {$resets}"
    echo "reset_cycles: 2"
    echo "control_rule: off"
    [ -n "$hints" ] && echo "hints: [$hints]"
    echo "threads: ${EQ_THREADS:-3}"
    echo "budget_wall_s: ${EQ_WALL:-1800}"
    echo "report_json: report.json"
  } >"$out/eq/job.yaml"
  (cd "$out/eq" && eqcheck --config job.yaml >eqcheck.log 2>&1)
  eq_rc=$?
  if [ $eq_rc -eq 0 ]; then
    equivalence=equivalent
  else
    equivalence="not proved (exit $eq_rc)"
    verdict=$([ "$verdict" = ok ] && echo "" || echo "$verdict")" equivalence=$eq_rc"
  fi
  minutes=$((($(date +%s) - started + 59) / 60))
  if [ "$verdict" = ok ]; then
    verdict_line "$out" "ok   pnr $run ($minutes min): $figures drc $drc, $equivalence"
    passed=$((passed + 1))
  else
    verdict_line "$out" "FAIL pnr $run ($minutes min):$verdict; $figures drc $drc, $equivalence"
    failed=$((failed + 1))
  fi
done
echo "pnr: $passed passed, $failed failed"
[ $failed -eq 0 ]
