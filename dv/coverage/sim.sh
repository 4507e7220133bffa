#!/usr/bin/env bash
# Usage: sim.sh COVERAGE_DIR TEST FILE_LIST TOP SEED [plusargs], or SEED build to only build
set -euo pipefail

cov_dir=$1
test=$2
file_list=$3
top=$4
seed=$5
shift 5

obj_dir=$cov_dir/obj/$top
mkdir -p "$obj_dir" "$cov_dir/dat"

# Source files of a file list, nested lists included
sources() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) sources "${line#-f }" ;;
      "" | //* | +*) ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# COVER POINTS
# A cover file joins the build when the module it binds to is in the list.
cover_files=()
for cover in dv/coverage/cover/*.sv; do
  target=$(sed -n 's/^bind \([a-z0-9_]*\) .*/\1/p' "$cover")
  if sources "$file_list" | grep -q "/$target\.sv$"; then
    cover_files+=("$cover")
  fi
done

# BUILD
# One build per testbench top, shared by its tests; the lock keeps parallel
# tests from building the same model twice.
(
  flock 9
  if [ ! -x "$obj_dir/V$top" ]; then
    verilator --binary --timing --assert \
      --coverage-line --coverage-user \
      --timescale 1ns/1ps \
      --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style \
      -j 4 --build-jobs 4 \
      ${COV_VFLAGS:-} \
      dv/coverage/cup_coverage.vlt \
      -f "$file_list" "${cover_files[@]}" --top-module "$top" \
      -Mdir "$obj_dir" >"$obj_dir/build.log" 2>&1 ||
      { tail -40 "$obj_dir/build.log"; exit 1; }
  fi
) 9>"$obj_dir.lock"

# RUN
if [ "$seed" = build ]; then
  exit 0
fi
exec "$obj_dir/V$top" +verilator+seed+"$seed" "$@" \
  +verilator+coverage+file+"$cov_dir/dat/$test.$$.dat"
