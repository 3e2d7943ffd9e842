#!/usr/bin/env bash
# ============================================================================
# lq_equiv.sh : sequential equivalence of RTL and netlists
# ============================================================================
set -u -o pipefail

usage() {
    echo "usage: $0 TOP GOLD REVISED" >&2
    echo "  GOLD and REVISED are either 'rtl' or the path of a netlist" >&2
    exit 2
}

[ $# -eq 3 ] || usage
top=$1
gold=$2
revised=$3

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
rtl_root=${EQUIV_RTL_ROOT:-$root}
lanes=${EQUIV_LANES:-20}
work_base=${EQUIV_WORK:-${BUILD:-$root/build}/equiv}
time_limit=${EQUIV_TIME_LIMIT:-3600}
sim_limit=${EQUIV_SIM_LIMIT:-120}
memory_limit_gib=${EQUIV_MEMORY_GIB:-8}
liberty_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM

liberty=""
for group in AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
    INVBUF_RVT_SS_nldm_220122.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
    SEQ_RVT_SS_nldm_220123.lib; do
    liberty="$liberty $liberty_dir/asap7sc7p5t_$group"
done

fail() {
    echo "EQUIV $top $gold_name $revised_name: FAIL ($1)"
    exit 1
}

side_name() {
    if [ "$1" = rtl ]; then
        echo rtl
    else
        basename "$1" .v
    fi
}

gold_name=$(side_name "$gold")
revised_name=$(side_name "$revised")
[ "$gold_name" != "$revised_name" ] || revised_name=${revised_name}_revised
work=$work_base/$top/${gold_name}_$revised_name

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
for tool in yosys yosys-abc; do
    command -v $tool >/dev/null || fail "$tool not found"
done
for file in $liberty; do
    [ -f "$file" ] || fail "missing $file"
done
[ -f "$rtl_root/rtl/$top.f" ] || fail "missing $rtl_root/rtl/$top.f"
for side in "$gold" "$revised"; do
    [ "$side" = rtl ] || [ -f "$side" ] || fail "missing $side"
done

mkdir -p "$work"
ulimit -v $((memory_limit_gib * 1024 * 1024))

# ----------------------------------------------------------------------------
# AIGER of each side
# ----------------------------------------------------------------------------
to_aiger() {
    local source=$1 name=$2
    local source_path=$source
    [ "$source" = rtl ] || source_path=$(cd "$(dirname "$source")" && pwd)/$(basename "$source")
    rm -f "$work/$name.aig"
    EQUIV_TOP=$top EQUIV_SOURCE=$source_path EQUIV_RTL_ROOT=$rtl_root \
        EQUIV_LANES=$lanes EQUIV_AIGER=$work/$name.aig EQUIV_LIBERTY="${liberty# }" \
        /usr/bin/time -f "%e s %M KiB" -o "$work/$name.usage" \
        timeout "$time_limit" yosys -q -l "$work/$name.log" -c "$here/lq_equiv.tcl" \
        >"$work/$name.out" 2>&1
}

to_aiger "$gold" "$gold_name" &
gold_job=$!
to_aiger "$revised" "$revised_name" &
revised_job=$!
wait $gold_job || fail "AIGER of $gold_name, see $work/$gold_name.log"
wait $revised_job || fail "AIGER of $revised_name, see $work/$revised_name.log"
echo "usage: $gold_name $(cat "$work/$gold_name.usage"), $revised_name $(cat "$work/$revised_name.usage")"

# ----------------------------------------------------------------------------
# Random simulation
# ----------------------------------------------------------------------------
pair=$work/${gold_name}_${revised_name}
miter="miter $work/$gold_name.aig $work/$revised_name.aig; zero; print_stats"

/usr/bin/time -f "%e s %M KiB" -o "$pair.sim.usage" \
    timeout "$time_limit" stdbuf -oL yosys-abc -c "$miter; sim3 -F 64 -T $sim_limit -v" \
    >"$pair.sim.log" 2>&1
status=$?
[ $status -eq 0 ] || fail "ABC exit status $status in simulation, see $pair.sim.log"
echo "usage: simulation $(cat "$pair.sim.usage")"
if grep -q 'was asserted in frame' "$pair.sim.log"; then
    grep 'was asserted in frame' "$pair.sim.log"
    fail "counterexample, see $pair.sim.log"
fi

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Signal correspondence shrinks the miter first, because dprove alone makes
# little progress on a design of this size.
/usr/bin/time -f "%e s %M KiB" -o "$pair.proof.usage" \
    timeout "$time_limit" stdbuf -oL yosys-abc \
    -c "$miter; &get -n; &scorr -C 10000 -v; &put; print_stats; dprove -v" \
    >"$pair.proof.log" 2>&1
status=$?

echo "usage: proof $(cat "$pair.proof.usage")"
[ $status -ne 124 ] || fail "time limit of $time_limit s, see $pair.proof.log"
[ $status -eq 0 ] || fail "ABC exit status $status in the proof, see $pair.proof.log"

grep -E 'was asserted in frame|^Networks are' "$pair.proof.log"
verdict=$(grep -E '^Networks are' "$pair.proof.log" | tail -n 1)
if grep -qE 'was asserted in frame|NOT EQUIVALENT|UNDECIDED|undecided' "$pair.proof.log"; then
    fail "no proof, see $pair.proof.log"
fi
case "$verdict" in
    "Networks are equivalent."* | "Networks are equivalent after structural hashing."*)
        echo "EQUIV $top $gold_name $revised_name: PASS"
        ;;
    *)
        fail "no proof, see $pair.proof.log"
        ;;
esac
