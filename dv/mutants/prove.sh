#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=$(realpath -m "${BUILD:-build}")/mutants/proofs
rm -rf "$work"
mkdir -p "$work"
failed=0
proved=0
chosen=" $* "

chosen_row() {
  [[ "$chosen" == "  " || "$chosen" == *" $1 "* ]]
}

ids=$(grep -v -e '^#' -e '^id' "$table" | cut -f1)
for id in "$@"; do
  grep -q -x -F -e "$id" <<< "$ids" || { echo "proofs: no row $id in $table"; exit 1; }
done

for tool in sby eqy; do
  command -v "$tool" >/dev/null || { echo "proofs: $tool not found"; exit 1; }
done

# SYMBIYOSYS
# The invariant that makes the mutant equivalent, proved by k-induction, and a cover trace that
# shows the properties reached.
for proof in m13 m32 m33; do
  chosen_row "${proof^^}" || continue
  if (cd dv/mutants/proofs && sby -f --prefix "$work/$proof" "$proof.sby" prove cover) > "$work/$proof.log" 2>&1; then
    echo "${proof^^} proved: $(grep -h -o 'successful proof by k-induction' "$work/${proof}_prove/logfile.txt")"
    proved=$((proved + 1))
  else
    echo "${proof^^} proof failed: $work/$proof.log"
    failed=$((failed + 1))
  fi
done

# EQY
# The original unit against a copy with the mutant applied.
mutant_copy() {
  local id=$1 folder=$2 unit file line old new
  IFS=$'\t' read -r _ unit file line _ old new _ < <(grep -P "^$id\t" "$table")
  mkdir -p "$folder"
  cp "$file" "$folder/"
  if [[ "$(sed -n "${line}p" "$file")" != "$old" ]]; then
    echo "$id: $file:$line no longer holds the drawn text"
    return 1
  fi
  NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' \
    "$folder/$(basename "$file")"
}

eqy_proof() {
  local id=$1 proof=${1,,} folder
  shift
  chosen_row "$id" || return 0
  folder=$work/$proof
  mkdir -p "$folder"
  cp "$@" "dv/mutants/proofs/$proof.eqy" "$folder/"
  if mutant_copy "$id" "$folder/mutant" &&
     (cd "$folder" && eqy -f -j "${PROOF_JOBS:-2}" "$proof.eqy" > "$work/$proof.log" 2>&1) &&
     grep -q 'Successfully proved designs equivalent' "$work/$proof.log"; then
    echo "$id proved: $(grep -c 'Proved equivalence of partition' "$work/$proof.log") partitions equivalent"
    proved=$((proved + 1))
  else
    echo "$id proof failed: $work/$proof.log"
    failed=$((failed + 1))
  fi
}

eqy_proof M22 rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/jobs/hbv_jobs_pkg.sv rtl/jobs/hbv_jobs_order.sv
eqy_proof M48 rtl/pkg/hbv_pkg.sv rtl/seq/hbv_seq_pkg.sv rtl/seq/hbv_exp_rom_pkg.sv \
  rtl/seq/hbv_seq_core.sv rtl/g2/hbv_g2_microcode_pkg.sv rtl/g2/hbv_g2.sv
eqy_proof M52 rtl/pkg/hbv_pkg.sv rtl/common/hbv_sha256_round.sv rtl/drbg/hbv_drbg_kat_pkg.sv \
  rtl/drbg/hbv_drbg.sv

# MITER
# The original unit and the mutant copy, its module renamed, side by side in one harness whose
# outputs SymbiYosys proves equal by k-induction.
miter_proof() {
  local id=$1 module=$2 proof=${1,,} folder
  shift 2
  chosen_row "$id" || return 0
  folder=$work/$proof
  mkdir -p "$folder"
  cp "$@" "dv/mutants/proofs/$proof.sby" "dv/mutants/proofs/${module}_${proof}_miter.sv" "$folder/"
  if mutant_copy "$id" "$folder/mutant" &&
     perl -i -pe "s/^module $module\$/module ${module}_$proof/" "$folder/mutant/$module.sv" &&
     (cd "$folder" && sby -f "$proof.sby" prove cover > "$work/$proof.log" 2>&1); then
    echo "$id proved: $(grep -h -o 'successful proof by k-induction' "$folder/${proof}_prove/logfile.txt")"
    proved=$((proved + 1))
  else
    echo "$id proof failed: $work/$proof.log"
    failed=$((failed + 1))
  fi
}

miter_proof M56 hbv_jobs_admit rtl/pkg/hbv_pkg.sv rtl/jobs/hbv_jobs_pkg.sv rtl/jobs/hbv_jobs_admit.sv

cd "$root"

# A row that says it is proved equivalent but has no proof above fails here.
claimed=0
for id in $(awk -F'\t' '$9 ~ /^proved equivalent/ { print $1 }' "$table"); do
  chosen_row "$id" && claimed=$((claimed + 1))
done
if [[ $((proved + failed)) -ne $claimed ]]; then
  echo "proofs: $claimed chosen rows are proved equivalent by their table entry, $((proved + failed)) proofs ran"
  failed=$((failed + 1))
fi
echo "mutant proofs: $proved proved, $failed failed"
[[ $failed -eq 0 ]]
