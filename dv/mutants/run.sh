#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
set -u
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
build=$root/${BUILD:-build}
work=$build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p "$work"

[ -f "$table" ] || { echo "FAIL mutants: no table $table"; exit 1; }

# ----------------------------------------------------------------------------
# Unmutated top-level build
# ----------------------------------------------------------------------------
# Every mutant copies the objects that no RTL line can change from here: the
# models and the equalizer's self-check, the channel, the harnesses and the
# Verilator runtime. A failed build only means that each mutant builds them itself.
make -C "$root" --no-print-directory -j"$jobs" BUILD="${BUILD:-build}" tb_build \
  "${BUILD:-build}/tb/model/lq_model_test" TB_CONFIGS="ffe20 dfe20" >"$work/base.log" 2>&1 || true
if grep -q 'rtl/lq_sd' "$table"; then
  make -C "$root" --no-print-directory -j"$jobs" BUILD="${BUILD:-build}" sd_tb_build \
    SD_TB_CONFIGS="sd8 sd32 sd40" >>"$work/base.log" 2>&1 || true
fi

seed_build() {
  local dir=$1 base=$build/tb config
  [ -d "$base/common" ] || return 0
  mkdir -p "$dir/build/tb"
  cp -pr "$base/common" "$dir/build/tb/"
  [ -d "$base/model" ] && cp -pr "$base/model" "$dir/build/tb/"
  for config in ffe20 dfe20; do
    [ -f "$base/$config/lq_main.o.ports" ] || continue
    mkdir -p "$dir/build/tb/$config"
    cp -p "$base/$config"/lq_*.o "$base/$config"/lq_*.o.ports "$base/$config"/verilated*.o \
      "$base/$config"/verilated*.d "$base/$config"/libverilated.a "$dir/build/tb/$config/" 2>/dev/null
  done
  base=$build/sd/tb
  [ -d "$base/common" ] || return 0
  mkdir -p "$dir/build/sd/tb"
  cp -pr "$base/common" "$dir/build/sd/tb/"
  for config in sd8 sd32 sd40; do
    [ -f "$base/$config/lq_sd_main.o.ports" ] || continue
    mkdir -p "$dir/build/sd/tb/$config"
    cp -p "$base/$config"/lq_sd_*.o "$base/$config"/lq_sd_*.o.ports "$base/$config"/verilated*.o \
      "$base/$config"/verilated*.d "$base/$config"/libverilated.a "$dir/build/sd/tb/$config/" 2>/dev/null
  done
  return 0
}

# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id log=$work/$id.log
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -

  if ! python3 "$root/dv/mutants/apply.py" "$dir/$file" "$line" "$old" "$new"; then
    echo "FAIL mutant $id: line $file:$line no longer holds the drawn text"
    return
  fi
  seed_build "$dir"

  # The top-level test runs one variant at a time, so that a mutant killed by
  # the first never builds the second
  local stages=$test stage
  [ "$test" = mut_top ] && stages="mut_top_ffe mut_top_dfe"
  : >"$log"
  for stage in $stages; do
    if ! make -C "$dir" BUILD=build "${stage}_build" >>"$log" 2>&1; then
      echo "FAIL mutant $id: does not build (see $log)"
      return
    fi
    if ! make -C "$dir" BUILD=build "$stage" >>"$log" 2>&1; then
      echo "PASS mutant $id killed by $test"
      rm -rf "$dir"
      return
    fi
  done

  if grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "PASS mutant $id survived $test, waived"
  else
    echo "FAIL mutant $id survived $test"
  fi
  rm -rf "$dir"
}
export -f run_one seed_build
export root build work waivers

# ----------------------------------------------------------------------------
# All rows
# ----------------------------------------------------------------------------
grep -v '^#' "$table" | tail -n +2 |
  while IFS=$'\t' read -r id file line kind op old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done |
  xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/summary.txt"

! grep -q '^FAIL' "$work/summary.txt"
