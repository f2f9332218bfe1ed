#!/usr/bin/env bash
# Compile and run one test: sim.sh [--verilator] [--compile-only] [--seed N] [--random-init MODULE]..
# --work DIR --top TOP ARGS, where ARGS are the compile's lists and options and the run's +plusargs
set -euo pipefail

engine=poppy
compile_only=0
seed=1
random_modules=()
work=""
top=""
compile_args=()
run_args=()

while [ $# -gt 0 ]; do
  case "$1" in
    --verilator) engine=verilator ;;
    --compile-only) compile_only=1 ;;
    --seed) seed=$2; shift ;;
    --random-init) random_modules+=("$2"); shift ;;
    --work) work=$2; shift ;;
    --top) top=$2; shift ;;
    +incdir+* | +define+*) compile_args+=("$1") ;;
    +*) run_args+=("$1") ;;
    *) compile_args+=("$1") ;;
  esac
  shift
done

if [ -z "$work" ] || [ -z "$top" ]; then
  echo "sim.sh: --work and --top are required" >&2
  exit 2
fi
mkdir -p "$work"

if [ "$engine" = poppy ]; then
  # One cache for every test, so a build is compiled once and each run reuses it.
  options=(--cache "${SIM_CACHE:-$work/cache}" --top "$top" --seed "$seed")
  if [ "$compile_only" = 1 ]; then
    exec poppy sim --lint-only "${options[@]}" "${compile_args[@]}"
  fi
  if [ ${#random_modules[@]} -gt 0 ]; then
    options+=("--two-state=random:$seed")
    for module in "${random_modules[@]}"; do
      options+=(--two-state-module "$module")
    done
  fi
  exec poppy sim "${options[@]}" "${compile_args[@]}" "${run_args[@]}"
fi

# Verilator, with every register and unset variable drawn at random from the seed. The tests are
# inlined into one initial block of several hundred thousand lines, which the C++ compiler takes
# over half an hour to optimize, so the generated code is compiled without optimization.
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O0" \
  --top-module "$top" -Mdir "$work/obj" -o "V$top" -j "${SIM_BUILD_JOBS:-$(nproc)}" \
  "${compile_args[@]}" > "$work/verilator_build.log" 2>&1 \
  || { cat "$work/verilator_build.log"; exit 3; }
if [ "$compile_only" = 1 ]; then
  exit 0
fi
exec "$work/obj/V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" "${run_args[@]}"
