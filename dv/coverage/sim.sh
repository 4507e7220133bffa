#!/usr/bin/env bash
# Usage: sim.sh COVERAGE_DIR TEST FILE_LIST TOP SEED [plusargs], or SEED build to only build
set -euo pipefail

cov_dir=$1
test=$2
file_list=$3
top=$4
seed=$5
shift 5

# One model per file list, because two lists can share a top (tb_top.f and tb_top_steer.f)
model=$(basename "$file_list" .f)
obj_dir=$cov_dir/obj/$model
mkdir -p "$obj_dir" "$cov_dir/dat"
echo "$test $model" >>"$cov_dir/models.txt"

# Source files of a file list, nested lists included
sources() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      -f\ *) sources "${line#-f }" ;;
      "" | //* | +*) ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# COVER POINTS
# A cover file joins the build when the module it binds to is in the list.
# The list is read once, because grep -q ending a pipe early fails it under pipefail.
cover_files=()
source_files=$(sources "$file_list")
for cover in dv/coverage/cover/*.sv; do
  target=$(sed -n 's/^bind \([a-z0-9_]*\) .*/\1/p' "$cover")
  if grep -q "/$target\.sv$" <<<"$source_files"; then
    cover_files+=("$cover")
  fi
done

# BUILD
# One build per file list, shared by its tests; the lock keeps parallel tests
# from building the same model twice. Verilator writes C++ on one thread, and
# the C++ is compiled by a make that takes its jobs from the calling make's
# pool when there is one, so a build never adds threads of its own. Large
# functions are split and the files grouped so that the compile of a chain
# testbench spreads over the pool instead of one long compiler run.
build_jobs=${COV_BUILD_JOBS:-2}
case " ${MAKEFLAGS:-} " in
  *jobserver*) compile_jobs=() ;;
  *) compile_jobs=(-j "$build_jobs") ;;
esac
compile_flags="${MAKEFLAGS:-}"
compile_flags="${compile_flags%% -- *}"

# A test that waits for another test's build lends its job slot to the pool
# meanwhile, and takes a slot back before it runs.
jobserver=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
take_lock() {
  if flock -n 9; then
    return
  fi
  if [ -n "$jobserver" ] && [ -p "$jobserver" ]; then
    exec 8<>"$jobserver"
    printf + >&8
    flock 9
    read -r -N 1 -u 8 _
    exec 8>&-
  else
    flock 9
  fi
}

# INITIAL PROCESSES
# Verilator cannot split a coroutine, and a testbench's initial process is one.
# The control-plane testbench's is a file of 13 MB, which took over 16 CPU
# minutes to optimize and 50 s without. That code runs once per statement, so
# a file that holds almost nothing else compiles without optimization, with
# the slow path's precompiled header.
initial_files() {
  local dir=$1 top=$2 source object share
  echo "include V$top.mk" >"$dir/build.mk"
  for source in "$dir"/*.cpp; do
    case "$source" in *__Slow.cpp) continue ;; esac
    share=$(awk '/^[A-Za-z].*\(.*\) *\{$/ { inside = ($0 ~ /_eval_initial__.*Vtiming/) }
      inside { count++ } END { print (NR > 20000 && count > 0.9 * NR) ? 1 : 0 }' "$source")
    if [ "$share" = 1 ]; then
      object=$(basename "${source%.cpp}").o
      {
        echo "$object: private OPT_FAST = \$(OPT_SLOW)"
        echo "$object: private VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
        echo "$object: \$(VK_PCH_H).slow.gch"
      } >>"$dir/build.mk"
    fi
  done
}

build_model() {
  verilator --cc --exe --main --timing --assert \
    --coverage-line --coverage-user \
    --timescale 1ns/1ps \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --verilate-jobs 1 --output-split 4000 --output-split-cfuncs 4000 --output-groups 24 \
    ${COV_VFLAGS:-} \
    dv/coverage/cup_coverage.vlt \
    -f "$file_list" "${cover_files[@]}" --top-module "$top" \
    -Mdir "$obj_dir" &&
    initial_files "$obj_dir" "$top" &&
    MAKEFLAGS="$compile_flags" make -C "$obj_dir" "${compile_jobs[@]}" -f build.mk "V$top"
}

# The CPU seconds of a build are kept beside the model with the test that
# ran it, because that test's own time includes them
(
  take_lock
  if [ -e "$obj_dir/failed" ]; then
    echo "model $model did not build (log: $obj_dir/build.log)"
    exit 1
  fi
  if [ ! -x "$obj_dir/V$top" ]; then
    TIMEFORMAT="$test %U %S"
    if ! { time build_model >"$obj_dir/build.log" 2>&1; } 2>"$obj_dir.cpu"; then
      touch "$obj_dir/failed"
      tail -40 "$obj_dir/build.log"
      exit 1
    fi
    # Only the executable is read after the link
    find "$obj_dir" -type f ! -name "V$top" ! -name build.log -delete
  fi
) 9>"$obj_dir.lock"

# RUN
if [ "$seed" = build ]; then
  exit 0
fi
exec "$obj_dir/V$top" +verilator+seed+"$seed" "$@" \
  +verilator+coverage+file+"$cov_dir/dat/$test.$$.dat"
