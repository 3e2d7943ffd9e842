#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
set -u
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
work=$root/${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p "$work"

[ -f "$table" ] || { echo "FAIL mutants: no table $table"; exit 1; }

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

  if ! make -C "$dir" BUILD=build "${test}_build" >"$log" 2>&1; then
    echo "FAIL mutant $id: does not build (see $log)"
    return
  fi
  if make -C "$dir" BUILD=build "$test" >>"$log" 2>&1; then
    if grep -q "^$id	" "$waivers" 2>/dev/null; then
      echo "PASS mutant $id survived $test, waived"
    else
      echo "FAIL mutant $id survived $test"
    fi
  else
    echo "PASS mutant $id killed by $test"
  fi
  rm -rf "$dir"
}
export -f run_one
export root work waivers

# ----------------------------------------------------------------------------
# All rows
# ----------------------------------------------------------------------------
grep -v '^#' "$table" | tail -n +2 |
  while IFS=$'\t' read -r id file line kind op old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done |
  xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/summary.txt"

! grep -q '^FAIL' "$work/summary.txt"
