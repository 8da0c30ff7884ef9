#!/usr/bin/env bash
# usage: gate.sh [RUN...]
# Gate-level runs in Poppy: every routed netlist of make pnr started from
# unknown state through reset, and the unit tests of dv/gate/units.txt and
# dv/gate/benches.txt on netlists synthesized with the RAM macros.
set -u -o pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
cd "$repo"

fail() {
  echo "gate: $*" >&2
  exit 1
}

command -v poppy >/dev/null || fail "poppy is not installed"
command -v cocotb-config >/dev/null || fail "cocotb is not installed"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
cells=$(ls "$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v "$FLOW_HOME"/platforms/asap7/verilog/stdcell/empty.v)
macros=$(ls "$repo"/dv/macros/*.v)
python=$(command -v python3)
vpi=$(cocotb-config --lib-name-path vpi icarus)
export PYGPI_PYTHON_BIN=$python
GPI_USERS="$(cocotb-config --libpython);$($python -m cocotb_tools.config --pygpi-entry-point)"
export GPI_USERS

# One cocotb module on one netlist, in DIR. A failed test still exits 0, so
# the results file decides. A run past GATE_LIMIT seconds fails. Sets
# run_total, run_failed and run_note.
simulate() {
  local dir=$1 top=$2 netlist=$3 module=$4 path=$5 filter=$6 settings=$7 options=$8
  local sources=
  for source in $netlist; do sources="$sources $repo/$source"; done
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$dir" && env $settings COCOTB_TEST_MODULES=$module COCOTB_TOPLEVEL=$top \
    COCOTB_RESULTS_FILE=results.xml ${filter:+COCOTB_TEST_FILTER=$filter} \
    PYTHONPATH=$path GATE_NETLIST=$repo/${netlist%% *} \
    /usr/bin/time -f "%e s, %M kB" -o time.txt timeout "${GATE_LIMIT:-7200}" \
    poppy sim --top "$top" --timescale-override 1ns/1ps -nospecify $options -vpi "$vpi" \
    $cells $macros $sources </dev/null >sim.log 2>&1)
  local rc=$?
  [ ! -f "$dir/time.txt" ] || grep -q ' kB$' "$dir/time.txt" || rc=1
  run_total=0
  run_failed=0
  run_note=
  if [ $rc -eq 124 ] || grep -q 'status 124' "$dir/time.txt" 2>/dev/null; then
    run_note="stopped after ${GATE_LIMIT:-7200} s"
    return 1
  fi
  if [ ! -f "$dir/results.xml" ]; then
    run_note="no results"
    return 1
  fi
  run_total=$(grep -o '<testcase' "$dir/results.xml" | wc -l)
  run_failed=$(grep -o '<failure\|<error\|<skipped' "$dir/results.xml" | wc -l)
  [ "$run_total" -gt 0 ] && [ "$run_failed" -eq 0 ]
}

# A named run of one cocotb module, in one simulator or, with EACH set to
# each, in one simulator per test as the unit's pytest file runs them.
run_netlist() {
  local name=$1 top=$2 netlist=$3 module=$4 path=$5 filter=${6:-} settings=${7:-} options=${8:-}
  local each=${9:-one} tests=${10:-}
  local dir=build/gate/$name started=$SECONDS total=0 failed_tests=0 notes=
  rm -rf "$dir"
  if [ "$each" = each ]; then
    for test in $tests; do
      simulate "$dir/$test" "$top" "$netlist" "$module" "$path" "^$module\.$test\$" \
        "$settings" "$options"
      if [ -n "$run_note" ]; then
        notes="$notes$test: $run_note; "
        failed_tests=$((failed_tests + 1))
        total=$((total + 1))
      else
        total=$((total + run_total))
        failed_tests=$((failed_tests + run_failed))
      fi
    done
  else
    simulate "$dir" "$top" "$netlist" "$module" "$path" "$filter" "$settings" "$options"
    total=$run_total
    failed_tests=$run_failed
    notes=$run_note
  fi
  local seconds=$((SECONDS - started))
  if [ "$total" -gt 0 ] && [ "$failed_tests" -eq 0 ] && [ -z "$notes" ]; then
    echo "ok   gate $name: $total tests in $seconds s"
    return 0
  fi
  echo "FAIL gate $name: $failed_tests of $total tests failed in $seconds s${notes:+ (${notes%; })}, see $dir"
  grep -rh --include=sim.log 'Error' "$dir" | sort | uniq -c | sort -rn | head -3
  return 1
}

passed=0
failed=0
count() {
  if "$@"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}

# start from unknown state: every routed unit, or the runs named, unless
# only unit or top-level runs are named
found=0
[ $# -eq 0 ] && [ -n "${GATE_UNITS:-}${GATE_TOP:-}" ] && found=-1
for netlist in build/pnr/*/*.routed.v; do
  [ $found -ge 0 ] && [ -f "$netlist" ] || continue
  run=$(basename "$(dirname "$netlist")")
  if [ $# -gt 0 ] && [[ " $* " != *" $run "* ]]; then
    continue
  fi
  found=1
  top=$(basename "$netlist" .routed.v)
  count run_netlist "reset_$run" "$top" "$netlist" reset_x "$repo/dv/gate"
done
if [ $found -eq 0 ]; then
  echo "FAIL gate reset: no routed netlist, run make pnr first"
  failed=$((failed + 1))
fi

# netlist of a module with the parameters of a test and the RAM macros,
# once per call of this script; GATE_SYNTH=0 takes the netlist of an
# earlier run
declare -A built
unit_netlist() {
  local module=$1 params=$2 run
  run=gate_$module
  for setting in ${params//,/ }; do run=${run}_${setting//=/}; done
  netlist=build/synth/$run/$module.v
  [ -n "${built[$run]:-}" ] && return 0
  if [ "${GATE_SYNTH:-1}" != 0 ] || [ ! -f "$netlist" ]; then
    local unit=${module#cs_}
    local filelist=rtl/$unit/$unit.f
    [ -f "$filelist" ] || filelist=rtl/common/common.f
    SYNTH_MACROS=1 SYNTH_RUN=$run SYNTH_PARAMS="${params//,/ }" SYNTH_THREADS=${SYNTH_THREADS:-2} \
      bash tools/synth.sh "$module" "$filelist" </dev/null >/dev/null || return 1
  fi
  built[$run]=1
}

# the tests left out, as a filter of the cocotb module's tests
test_filter() {
  [ "$2" = - ] || echo "^$1\.(?!(${2//,/|})\$)"
}

selected() {
  [ -z "${GATE_UNITS:-}" ] || [[ " $GATE_UNITS " == *" $1 "* ]]
}

# unit tests, unless routed runs or only top-level tests are named;
# GATE_UNITS names runs of the two tables. Every unit netlist starts from a
# random two-state value, as the unit tests do in Verilator, because the
# tests read data outputs that have no reset.
if [ $# -eq 0 ] && { [ -z "${GATE_TOP:-}" ] || [ -n "${GATE_UNITS:-}" ]; }; then
  while read -r name top params dir module each settings left_out; do
    selected "$name" || continue
    [ "$params" = - ] && params=
    [ "$settings" = - ] && settings=
    if ! unit_netlist "$top" "$params"; then
      echo "FAIL gate unit_$name: synthesis failed, see ${netlist%/*}"
      failed=$((failed + 1))
      continue
    fi
    tests=
    if [ "$each" = each ]; then
      tests=$(python3 dv/gate/tests.py "$dir/$module.py" "${left_out#-}") ||
        fail "cannot list the tests of $dir/$module.py"
    fi
    count run_netlist "unit_$name" "$top" "$netlist" "$module" "$repo/$dir:$repo/dv" \
      "$(test_filter "$module" "$left_out")" "${settings//,/ }" \
      "--two-state=random:${GATE_SEED:-1} --two-state-module $top" "$each" "$tests"
  done < <(grep -v '^#' dv/gate/units.txt | awk 'NF')

  while read -r name top bench units dir module bench_params settings left_out; do
    selected "$name" || continue
    [ "$settings" = - ] && settings=
    specs=()
    ok=1
    for unit in ${units//;/ }; do
      module_name=${unit%%:*}
      params=
      [[ $unit == *:* ]] && params=${unit#*:}
      if ! unit_netlist "$module_name" "$params"; then
        echo "FAIL gate unit_$name: synthesis of $module_name failed, see ${netlist%/*}"
        ok=0
        break
      fi
      specs+=("$unit@$netlist")
    done
    if [ $ok -eq 0 ]; then
      failed=$((failed + 1))
      continue
    fi
    if ! files=$(python3 dv/gate/bench.py "$bench" "build/gate/bench_$name" "${specs[@]}"); then
      echo "FAIL gate unit_$name: cannot write the testbench for the netlists"
      failed=$((failed + 1))
      continue
    fi
    options="--two-state=random:${GATE_SEED:-1} -I $repo/rtl/include"
    for setting in ${bench_params//,/ }; do
      [ "$setting" = - ] || options="$options -G $setting"
    done
    for file in $files; do
      [ "$(basename "$file")" = "$(basename "$bench")" ] && continue
      options="$options --two-state-module $(sed -n 's/^module \([A-Za-z0-9_]*\)(.*/\1/p' "$file" | head -1)"
    done
    count run_netlist "unit_$name" "$top" "$(echo $files)" "$module" "$repo/$dir:$repo/dv" \
      "$(test_filter "$module" "$left_out")" "${settings//,/ }" "$options"
  done < <(grep -v '^#' dv/gate/benches.txt | awk 'NF')
fi

# top-level tests on the netlist of the four-slot build, only where
# GATE_TOP names them (as MODULE.TEST of dv/top); the units of GATE_KEEP are
# built once each, as in the full synthesis
if [ -n "${GATE_TOP:-}" ]; then
  netlist=build/synth/gate_cs_switch_slots4/cs_switch.v
  params=$(sed -n 's|^-G||p' rtl/cs_switch_slots4.f | tr '\n' ' ')
  if [ "${GATE_SYNTH:-1}" != 0 ] || [ ! -f "$netlist" ]; then
    started=$SECONDS
    SYNTH_MACROS=1 SYNTH_RUN=gate_cs_switch_slots4 SYNTH_PARAMS="$params" SYNTH_KEEP="${GATE_KEEP:-}" \
      SYNTH_THREADS=${SYNTH_THREADS:-2} bash tools/synth.sh cs_switch rtl/cs_switch_slots4.f \
      </dev/null >/dev/null || fail "synthesis of the four-slot build failed, see ${netlist%/*}"
    echo "gate: four-slot netlist in $((SECONDS - started)) s"
  fi
  options="--two-state=random:${GATE_SEED:-1}"
  for part in $(sed -n 's/^module \([A-Za-z0-9_]*\)(.*/\1/p' "$netlist"); do
    options="$options --two-state-module $part"
  done
  for test in $GATE_TOP; do
    dir=build/gate/top_${test##*.}
    count run_netlist "top_${test##*.}" cs_switch "$netlist" "top.${test%.*}" "$repo/dv/top:$repo/dv" \
      "^top\.$test\$" "CS_NUM_SLOTS=4 CS_SEED=1 CS_LONG=0 CS_TRACE_DIR=$repo/$dir CS_FIGURE_FILE=$repo/$dir/figures.txt" \
      "$options"
  done
fi

echo "gate: $passed passed, $failed failed"
[ $failed -eq 0 ]
