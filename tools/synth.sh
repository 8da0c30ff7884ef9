#!/usr/bin/env bash
# usage: synth.sh TOP FILELIST
set -u -o pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
cd "$repo"

fail() {
  echo "synth: $*" >&2
  exit 1
}

[ $# -eq 2 ] || fail "usage: synth.sh TOP FILELIST"
top=$1
filelist=$2

command -v gatesyn >/dev/null || fail "gatesyn is not installed"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$filelist" ] || fail "$filelist is missing"
platform=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}
[ -f "$platform/config.mk" ] || fail "no platform in $platform"

# slow-corner Liberty files and barred cells of the platform
platform_var() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
    make -s --no-print-directory -f "$platform/config.mk" PLATFORM_DIR="$platform" \
    --eval "print-var: ; @echo \$($1)" print-var
}
libs=$(platform_var WC_NLDM_LIB_FILES) || fail "cannot read the platform's Liberty list"
dont_use=$(platform_var DONT_USE_CELLS) || fail "cannot read the platform's barred cells"
[ -n "$libs" ] || fail "the platform names no slow-corner Liberty files"
[ -n "$dont_use" ] || fail "the platform names no barred cells"
for lib in $libs; do
  [ -f "$lib" ] || fail "$lib is missing"
done

files=$(python3 scripts/lint.py files "$filelist" | tr '\n' ' ') || fail "cannot read $filelist"
for file in $files; do
  [ -f "$file" ] || fail "$file, named in $filelist, is missing"
done

# RAM wrappers that the file list reads
ram_modules=
for module in cs_ram_sp cs_ram_1r1w; do
  case " $files " in
    *"/$module.v "*) ram_modules="$ram_modules $module" ;;
  esac
done

# gate-level runs build the RAM wrappers with their macros and read the
# macros' views of the layout
macro_libs=
if [ "${SYNTH_MACROS:-0}" = 1 ]; then
  python3 layout/macro_views.py "$platform" build/macros >/dev/null ||
    fail "cannot write the RAM macro views"
  macro_libs=$(ls build/macros/lib/*.lib 2>/dev/null | tr '\n' ' ')
  [ -n "$macro_libs" ] || fail "no macro Liberty files in build/macros/lib"
  files=$(for file in $files $(python3 scripts/lint.py files rtl/common/macro.f); do echo "$file"; done |
    awk '!seen[$0]++' | tr '\n' ' ')
  ram_modules=
  export SYNTH_DEFINES=CS_RAM_MACRO
  export SYNTH_MACRO_LIBS=$macro_libs
fi

out=build/synth/${SYNTH_RUN:-$top}
rm -rf "$out"
mkdir -p "$out"

export SYNTH_TOP=$top
export SYNTH_OUT=$out
export SYNTH_LIBS=$libs
export SYNTH_DONT_USE=$dont_use
export SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)}
export SYNTH_MEMORY_BITS=${SYNTH_MEMORY_BITS:-32768}
export SYNTH_RAM_MODULES=$ram_modules
export SYNTH_INCLUDE=rtl/include
export SYNTH_FILES=$files
export SYNTH_SDC=syn/cs_switch.sdc
export SYNTH_PATHS=${SYNTH_PATHS:-200}
export SYNTH_KEEP=${SYNTH_KEEP:-}

[ -z "$SYNTH_KEEP" ] || echo "synth: units built once: $SYNTH_KEEP"
[ -z "${SYNTH_PARAMS:-}" ] || echo "synth: parameters $SYNTH_PARAMS"
echo "synth: $top from $filelist (files dated $(stat -c %y $files | sort | tail -1 | cut -c1-16))"
gatesyn --run-record "$out/run.json" tools/synth.tcl >"$out/synth.log" 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  grep -E '^(ERROR|Warning)' "$out/synth.log" | head -20 >&2
  fail "$top: synthesis ended with exit code $rc, see $out/synth.log"
fi

python3 tools/synth_check.py "$out" "$top" || fail "$top: reports are incomplete, see $out"
