#!/bin/bash
# Equivalence of one unit's RTL across two revisions
# Usage: tools/rtl_equiv.sh OLD_REV NEW_REV UNIT [THREADS]
set -euo pipefail
trap 'echo "rtl_equiv: stopped at line $LINENO, exit $?"' ERR

if [ $# -lt 3 ] || [ $# -gt 4 ]; then
    echo "usage: tools/rtl_equiv.sh OLD_REV NEW_REV UNIT [THREADS]" >&2
    exit 4
fi
old_rev=$1
new_rev=$2
unit=$3
threads=${4:-3}

# Resolve paths without symbolic links, which eqcheck refuses
repo=$(cd "$(dirname "$0")/.." && pwd -P)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
cd "$repo"
old_hash=$(git rev-parse --verify "$old_rev^{commit}")
new_hash=$(git rev-parse --verify "$new_rev^{commit}")
work=$repo/build/rtl_equiv/${unit}_${old_hash:0:7}_${new_hash:0:7}

# List the slow-corner cells of tools.mk
cell_libs=(
    "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
    "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
    "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for lib in "${cell_libs[@]}"; do
    test -f "$lib" || { echo "rtl_equiv: missing library $lib"; exit 5; }
done

# Export both revisions
echo "rtl_equiv: $unit, old $old_hash, new $new_hash"
rm -rf "$work"
mkdir -p "$work/old" "$work/new" "$work/syn" "$work/eq/in"
for side in old new; do
    hash=${side}_hash
    git archive "${!hash}" rtl syn | tar -x -C "$work/$side"
    test -f "$work/$side/rtl/$unit.f" || { echo "rtl_equiv: no rtl/$unit.f in $side revision"; exit 4; }
done

# Find the macros that each side instantiates
macro_libs() {
    local files
    files=$(sed -e 's://.*$::' -e 's:#.*$::' "rtl/$unit.f" | tr -s ' \t' '\n\n' | grep -v '^[-+]' | grep . || true)
    { grep -ohE '\bfake(ram7|regfile)_[0-9]+x[0-9]+\b' $files /dev/null || true; } | sort -u | sed "s:^:$lib_dir/:; s:$:.lib:"
}
old_macros=$(cd "$work/old" && macro_libs)
new_macros=$(cd "$work/new" && macro_libs)
if [ "$old_macros" != "$new_macros" ]; then
    echo "rtl_equiv: the two revisions instantiate different macros"
    diff <(echo "$old_macros") <(echo "$new_macros") || true
    exit 4
fi
mapfile -t macro_list < <(echo "$new_macros" | grep . || true)
macro_args=()
for lib in "${macro_list[@]}"; do
    macro_args+=(--lib "$lib")
done
echo "rtl_equiv: ${#macro_list[@]} macro types"

# Synthesize the new RTL
start=$(date +%s)
echo "rtl_equiv: synthesis of the new RTL, log $work/syn/synth.log"
(cd "$work/new" && gatesyn "$repo/tools/synth.tcl" "$unit" "rtl/$unit.f" syn/constraints.sdc \
    "$work/syn" "$threads" "${cell_libs[@]}" "${macro_list[@]}" \
    > "$work/syn/$unit.timing.rpt" 2> "$work/syn/synth.log") \
    || { tail -20 "$work/syn/synth.log"; echo "rtl_equiv: synthesis failed"; exit 5; }
synth_done=$(date +%s)
echo "rtl_equiv: synthesis took $((synth_done - start)) s"

# Write the old RTL as the reference
echo "rtl_equiv: reference of the old RTL"
(cd "$work/old" && gatesyn ref --top "$unit" --threads "$threads" \
    "${macro_args[@]}" \
    -o "$work/eq/in/ref.v" --findings "$work/eq/in/ref.found" -f "rtl/$unit.f" \
    > "$work/eq/ref.log" 2>&1) \
    || { cat "$work/eq/ref.log"; echo "rtl_equiv: reference refused"; exit 5; }
kinds=$(awk '$1 !~ /^(wire|memory|module|file|box)$/ {print $1}' "$work/eq/in/ref.found" | sort | uniq -c | xargs || true)
echo "rtl_equiv: reference findings beyond names in use: ${kinds:-none}"

# Prove the new netlist against the old reference
# Only exit 0 counts as proved. A time-out or an undecided search ends as 2.
cp "$work/syn/$unit.v" "$work/eq/in/net.v"
cp -r "$work/syn/stages" "$work/eq/in/stages"
{
    "$repo/tools/eqcheck_job.sh" "$unit" "${cell_libs[@]}" "${macro_list[@]}"
    echo "threads: $threads"
} > "$work/eq/job.yaml"
echo "rtl_equiv: eqcheck, log $work/eq/eqcheck.log"
status=0
(cd "$work/eq" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
end=$(date +%s)
verdict=$(grep -h 'Verdict' "$work/eq/eqcheck.log" | sed 's/^.*Verdict/Verdict/' | tail -1 || true)

# Report
{
    echo "unit $unit"
    echo "old $old_hash"
    echo "new $new_hash"
    if [ $status -eq 0 ]; then echo "proved"; else echo "not proved, eqcheck exit $status"; fi
    echo "${verdict:-no verdict line in eqcheck.log}"
    grep -h 'Found difference' "$work/eq/eqcheck.log" | sed 's/^.*Found difference/Found difference/' || true
    echo "synthesis $((synth_done - start)) s, reference and proof $((end - synth_done)) s"
} | tee "$work/verdict.txt"
exit $status
