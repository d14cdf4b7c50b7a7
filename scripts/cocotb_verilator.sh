#!/usr/bin/env bash
# =============================================================================
# cocotb_verilator.sh : run one cocotb test module under Verilator
# =============================================================================
# usage: cocotb_verilator.sh BUILD_DIR TOPLEVEL TEST_MODULE PYTHONPATH FILELIST [simulator args...]
# A simulator argument -f FILE adds a file list, such as the cover checkers.
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 BUILD_DIR TOPLEVEL TEST_MODULE PYTHONPATH FILELIST [simulator args...]" >&2
  exit 2
fi

build_dir=$1; toplevel=$2; test_module=$3; pypath=$4; filelist=$5
shift 5

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)
python_bin=$(python3 -c 'import sys; print(sys.executable)')
jobs=$(sh "$root/scripts/cpus.sh")

fail() {
  echo "cocotb_verilator: $*" | tee -a "$build_dir/sim.log"
  exit 1
}

: > "$build_dir/sim.log"
[ -f "$root/$filelist" ] || [ -f "$filelist" ] || fail "file list $filelist not found"

# -----------------------------------------------------------------------------
# Simulator arguments in Verilator form
# -----------------------------------------------------------------------------

# Plusargs also reach the run, because tests read +define+ values through
# cocotb.plusargs just as they do on the event simulator.
compile_args=()
extra_lists=()
run_args=()
while [ $# -gt 0 ]; do
  arg=$1
  shift
  case $arg in
    +define+*)
      IFS=+ read -r -a defines <<< "${arg#+define+}"
      for define in "${defines[@]}"; do
        [ -n "$define" ] && compile_args+=("-D$define")
      done
      run_args+=("$arg")
      ;;
    +incdir+*)
      IFS=+ read -r -a dirs <<< "${arg#+incdir+}"
      for dir in "${dirs[@]}"; do
        [ -n "$dir" ] && compile_args+=("-I$dir")
      done
      ;;
    -D?* | -G?*=* | -I?*)
      compile_args+=("$arg")
      ;;
    -f)
      [ $# -gt 0 ] || fail "$arg needs a file list"
      extra_lists+=(-f "$1")
      shift
      ;;
    --seed=* | -seed=*)
      run_args+=("+verilator+seed+${arg#*=}")
      ;;
    --seed | -seed)
      [ $# -gt 0 ] || fail "$arg needs a value"
      run_args+=("+verilator+seed+$1")
      shift
      ;;
    --two-state=random:* | -initreg=random:*)
      run_args+=("+verilator+rand+reset+2" "+verilator+seed+${arg##*:}")
      ;;
    -initreg)
      [ $# -gt 0 ] || fail "$arg needs a value"
      case $1 in
        0 | 1)     run_args+=("+verilator+rand+reset+$1") ;;
        random)    run_args+=("+verilator+rand+reset+2") ;;
        random:*)  run_args+=("+verilator+rand+reset+2" "+verilator+seed+${1#random:}") ;;
        *)         fail "no Verilator form for -initreg $1" ;;
      esac
      shift
      ;;

    # Verilator randomizes every register, not only those of one module
    --two-state-module)
      [ $# -gt 0 ] || fail "$arg needs a value"
      shift
      ;;
    +*)
      run_args+=("$arg")
      ;;
    *)
      fail "no Verilator form for simulator argument '$arg'"
      ;;
  esac
done

# -----------------------------------------------------------------------------
# Model, one per file list and compile arguments
# -----------------------------------------------------------------------------

lib_dir=$("$python_bin" -m cocotb_tools.config --lib-dir)
share_dir=$("$python_bin" -m cocotb_tools.config --share)

# Warnings stay fatal. The RTL carries its lint waivers inline, so Verilator
# sees the same ones here as in make lint.
#
# Large evaluation functions are split, and the C++ is built at -O1. A single
# unsplit function of the top level kept the compiler busy for over ten
# minutes at -Os, where the split model builds in well under one.
#
# The cold code (constructors, the registration of every coverage point and
# the initial settling) runs once, so it is built at -O0. At -O1 the two files
# that register the top level's coverage points took 96 of the model's 289 CPU
# seconds, and 9 at -O0.
verilator_args=(
  --cc --exe
  --top-module "$toplevel"
  --prefix Vtop -o Vtop
  --vpi --public-flat-rw
  --timescale 1ns/1ps
  --timing
  --assert
  --coverage-line
  --coverage-user
  --output-split 20000
  --output-split-cfuncs 2000
  -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator"
  "${compile_args[@]}"
  -f "$filelist"
  "${extra_lists[@]}"
  "$share_dir/lib/verilator/verilator.cpp"
)

optimize=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

key=$( { verilator --version; "$python_bin" -m cocotb_tools.config --version 2>/dev/null || true
         printf '%s\n' "$root" "${verilator_args[@]}" "${optimize[@]}"; } | sha256sum | cut -c1-16)
model_dir=${NNQ_VERILATOR_MODELS:-$(dirname "$build_dir")/_models}/$toplevel-$key
mkdir -p "$model_dir"
echo "model $model_dir" >> "$build_dir/sim.log"

# Tests of one build share the model, so one of them builds it while the others
# wait on the lock. Verilator skips regeneration and make skips objects when
# nothing changed, so a built model costs about a second.
#
# Verilator's run-time library depends only on the compiler and its flags, so
# it is built once for every model with the same commands and copied into each.
# The copy comes after Verilator has rewritten Vtop.mk, on which its objects
# depend, or make would build them again.
make_args=(-s -j "$jobs" -C "$model_dir/obj" -f Vtop.mk --no-print-directory "${optimize[@]}")

build_model() {
  local library runtime object size split
  verilator -Mdir "$model_dir/obj" "${verilator_args[@]}" || return 1
  library=$(make "${make_args[@]}" --eval='nnq-library: ; @echo $(VK_GLOBAL_OBJS)' nnq-library) || return 1
  runtime=$(dirname "$model_dir")/_runtime-$( { c++ --version; make "${make_args[@]}" -n -B $library; } |
                                              sha256sum | cut -c1-16)
  mkdir -p "$runtime"
  (
    flock 8
    if [ ! -f "$runtime/built" ]; then
      make "${make_args[@]}" $library &&
        (cd "$model_dir/obj" && cp $library "$runtime/") &&
        touch "$runtime/built"
    fi
  ) 8> "$runtime/lock" || return 1
  for object in $library; do
    if [ ! "$model_dir/obj/$object" -nt "$model_dir/obj/Vtop.mk" ]; then
      cp "$runtime/$object" "$model_dir/obj/$object" || return 1
    fi
  done

  # A model of less than 10 MB of C++ is built as one file. Split into files,
  # it needs two precompiled headers of about 6 s each, and the SNR estimate's
  # testbench took 36 CPU seconds against 16 as one file.
  size=$(find "$model_dir/obj" -name '*.cpp' ! -name 'Vtop__ALL.cpp' -printf '%s\n' |
         awk '{ total += $1 } END { print total + 0 }')
  split=()
  if [ "$size" -lt 10000000 ]; then
    split=(VM_PARALLEL_BUILDS=0)
  fi
  make "${make_args[@]}" "${split[@]}"
}

cd "$root"
compile_start=$(date +%s.%N)
set +e
(
  flock 9
  build_model
) 9> "$model_dir/lock" > "$build_dir/compile.log" 2>&1
rc=$?
set -e
compile_end=$(date +%s.%N)
if [ $rc -ne 0 ]; then
  tail -n 40 "$build_dir/compile.log"
  fail "model build failed, see $build_dir/compile.log"
fi

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

abs_pypath=()
IFS=: read -r -a parts <<< "$pypath"
for part in "${parts[@]}"; do
  case $part in
    /*) abs_pypath+=("$part") ;;
    *)  abs_pypath+=("$root/$part") ;;
  esac
done

export COCOTB_TEST_MODULES=$test_module
export COCOTB_TOPLEVEL=$toplevel
export TOPLEVEL_LANG=verilog
export COCOTB_RESULTS_FILE=$build_dir/results.xml
export COCOTB_TRUST_INERTIAL_WRITES=${COCOTB_TRUST_INERTIAL_WRITES:-1}
export PYGPI_PYTHON_BIN=$python_bin
export GPI_USERS="$(cocotb-config --libpython);$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$(IFS=:; echo "${abs_pypath[*]}")${PYTHONPATH:+:$PYTHONPATH}

rm -f "$build_dir/results.xml" "$build_dir/coverage.dat"
run_start=$(date +%s.%N)
set +e
"$model_dir/obj/Vtop" "+verilator+coverage+file+$build_dir/coverage.dat" "${run_args[@]}" \
  >> "$build_dir/sim.log" 2>&1
rc=$?
set -e
run_end=$(date +%s.%N)

awk -v c0="$compile_start" -v c1="$compile_end" -v r0="$run_start" -v r1="$run_end" \
  'BEGIN { printf "compile %.1f s\nrun %.1f s\n", c1 - c0, r1 - r0 }' > "$build_dir/times.txt"

tail -n 40 "$build_dir/sim.log"
cat "$build_dir/times.txt"
[ $rc -eq 0 ] || echo "cocotb_verilator: simulation exited with $rc"
if [ ! -s "$build_dir/coverage.dat" ]; then
  echo "cocotb_verilator: no coverage data written"
  rc=1
fi
python3 "$root/scripts/check_results.py" "$build_dir/results.xml" || rc=1
exit $rc
