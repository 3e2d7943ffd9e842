#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
set -u
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
known=${MUTANT_KNOWN:-dv/mutants/known.tsv}
equiv=${MUTANT_EQUIV:-dv/mutants/equiv.tsv}
miter=${MUTANT_MITER:-dv/mutants/miter.tsv}
build=$root/${BUILD:-build}
work=$build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p "$work"

[ -f "$table" ] || { echo "FAIL mutants: no table $table"; exit 1; }

# Compiler cache
# A mutant changes one or two of the verilated C++ files, and the others are
# taken from the cache. The precompiled headers of the verilated makefile
# need the pch_defines and time_macros sloppiness to be cached at all.
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros}
fi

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
if grep -q 'rtl/lq_tic' "$table"; then
  make -C "$root" --no-print-directory -j"$jobs" BUILD="${BUILD:-build}" tic_tb_build \
    TIC_TB_CONFIGS="tic8 tic32" >>"$work/base.log" 2>&1 || true
fi

# Folder under build/, its configurations and the prefix of its harness objects
seed_folder() {
  local dir=$1 folder=$2 configs=$3 prefix=$4 base=$build/$2 config
  [ -d "$base/common" ] || return 0
  mkdir -p "$dir/build/$folder"
  cp -pr "$base/common" "$dir/build/$folder/"
  [ -d "$base/model" ] && cp -pr "$base/model" "$dir/build/$folder/"
  for config in $configs; do
    [ -f "$base/$config/${prefix}_main.o.ports" ] || continue
    mkdir -p "$dir/build/$folder/$config"
    cp -p "$base/$config/$prefix"_*.o "$base/$config/$prefix"_*.o.ports "$base/$config"/verilated*.o \
      "$base/$config"/verilated*.d "$base/$config"/libverilated.a "$dir/build/$folder/$config/" 2>/dev/null
  done
  return 0
}

seed_build() {
  seed_folder "$1" tb "ffe20 dfe20" lq
  seed_folder "$1" sd/tb "sd8 sd32 sd40" lq_sd
  seed_folder "$1" tic/tb "tic8 tic32" lq_tic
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

  # The top-level tests run one configuration at a time, smallest first, so
  # that a mutant killed by one never builds the next
  local stages=$test stage
  case $test in
    mut_top)     stages="mut_top_ffe mut_top_dfe" ;;
    mut_sd_top)  stages="mut_sd_top_sd8 mut_sd_top_sd32 mut_sd_top_sd40" ;;
    mut_sd_size) stages="mut_sd_sizes mut_sd_top_sd8 mut_sd_top_sd32 mut_sd_top_sd40" ;;
    mut_tic_top) stages="mut_tic_top_tic8 mut_tic_top_tic32" ;;
    mut_tic_size) stages="mut_tic_sizes mut_tic_top_tic8 mut_tic_top_tic32" ;;
  esac
  : >"$log"
  for stage in $stages; do
    if ! make -C "$dir" BUILD=build "${stage}_build" >>"$log" 2>&1; then
      echo "FAIL mutant $id: does not build (see $log)"
      return
    fi
    if ! make -C "$dir" BUILD=build "$stage" >"$dir/stage.log" 2>&1; then
      cat "$dir/stage.log" >>"$log"
      # Only a failed check kills; a test stopped by its wall-clock limit decides nothing
      if grep -E '^FAIL ' "$dir/stage.log" | grep -qvE ' \((time-out|signal 14)\)$' ||
        ! grep -qE '^FAIL .* \((time-out|signal 14)\)$' "$dir/stage.log"; then
        echo "PASS mutant $id killed by $test"
      else
        echo "FAIL mutant $id: a test of $test ran out of time, no verdict (see $log)"
      fi
      rm -rf "$dir"
      return
    fi
    cat "$dir/stage.log" >>"$log"
  done

  # A survivor listed as equivalent passes only when its proof passes now
  if grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "PASS mutant $id survived $test, waived"
  elif grep -q "^$id	" "$equiv" 2>/dev/null; then
    if make -C "$root" --no-print-directory BUILD="$build" MUT_EQUIV_IDS="$id" mut_equiv >"$work/$id.equiv.log" 2>&1; then
      echo "PASS mutant $id survived $test, proved equivalent (see $work/$id.equiv.log)"
    else
      echo "FAIL mutant $id survived $test, equivalence not proved (see $work/$id.equiv.log)"
    fi
  elif grep -q "^$id	" "$miter" 2>/dev/null; then
    if make -C "$root" --no-print-directory BUILD="$build" MUT_MITER_IDS="$id" mut_miter >"$work/$id.miter.log" 2>&1; then
      echo "PASS mutant $id survived $test, proved equal from reset (see $work/$id.miter.log)"
    else
      echo "FAIL mutant $id survived $test, equality from reset not proved (see $work/$id.miter.log)"
    fi
  elif grep -q "^$id	" "$known" 2>/dev/null; then
    echo "KNOWN mutant $id survived $test, listed in the known issues"
  else
    echo "FAIL mutant $id survived $test"
  fi
  rm -rf "$dir"
}
export -f run_one seed_build seed_folder
export root build work waivers known equiv miter

# ----------------------------------------------------------------------------
# All rows
# ----------------------------------------------------------------------------
grep -v '^#' "$table" | tail -n +2 |
  while IFS=$'\t' read -r id file line kind op old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done |
  xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/summary.txt"

! grep -q '^FAIL' "$work/summary.txt"
