#!/usr/bin/env bash
# Compile and run one test: sim.sh [--verilator [--coverage]] [--compile-only] [--seed N]
# [--random-init MODULE].. --work DIR --top TOP ARGS, where ARGS are the compile's lists and options
# and the run's +plusargs
set -euo pipefail

engine=poppy
coverage=0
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
    --coverage) coverage=1 ;;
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

# Verilator, with every register and unset variable drawn at random from the seed. One build serves
# every test with the same top, lists and options: it sits in the cache under a key made from them,
# and a lock lets the first test build it while the others wait. Verilator and make skip what is
# up to date. Every test runs in a process of its own. These test processes, like all testbench
# code that waits, become coroutines, which are most of the C++ but run only once, so their files
# are compiled at -O0 and the design's at -O1 (SIM_OPT). The -O0 files take the precompiled header
# of the slow files, which is built at -O0 too, because the compiler refuses one of another level.
options=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 20000)
if [ "$coverage" = 1 ]; then
  options+=(--coverage-line --coverage-user)
fi
key=$(printf '%s\n' "$top" "${options[@]}" "${compile_args[@]}" | md5sum | cut -c1-16)
build="${SIM_CACHE:-$work/cache}/verilator-$key"
jobs="${SIM_BUILD_JOBS:-$(nproc)}"
mkdir -p "$build"
(
  flock 9
  {
    verilator "${options[@]}" --top-module "$top" -Mdir "$build/obj" -o "V$top" \
      --verilate-jobs "$jobs" --output-groups 0 \
      "${compile_args[@]}" \
      && { grep -l '^VlCoroutine .*{$' "$build"/obj/*.cpp | xargs -r -n1 basename \
        | sed 's/\.cpp$/.o/' | awk '{ print $0 ": override OPT_FAST = -O0";
          print $0 ": override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)"; print $0 ": $(VK_PCH_H).slow.gch" }' \
        > "$build/obj/opt.mk" || true; } \
      && make -C "$build/obj" -f "V$top.mk" -f opt.mk -j "$jobs" \
        OPT_FAST="${SIM_OPT:--O1}" OPT_SLOW=-O0 OPT_GLOBAL=-O1
  } > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 3; }
) 9> "$build/lock"
if [ "$compile_only" = 1 ]; then
  exit 0
fi
run_args+=(+verilator+rand+reset+2 "+verilator+seed+$seed")
if [ "$coverage" = 1 ]; then
  rm -f "$work/coverage.dat"
  run_args+=("+verilator+coverage+file+$work/coverage.dat")
fi
exec "$build/obj/V$top" "${run_args[@]}"
