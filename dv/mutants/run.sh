#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test; a mutant must fail it.
# usage: run.sh [UNIT..]   (default: every unit in the table)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
build_jobs=${MUTANT_JOBS:-2}
parallel=${MUTANT_PARALLEL:-$(( $(nproc) / build_jobs > 0 ? $(nproc) / build_jobs : 1 ))}
# Every copy compiles through one cache, so only the C++ of the changed module is built anew.
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}
mkdir -p "$work"
units=" $* "

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  if [[ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]]; then
    echo "$id gone: $file:$line no longer holds the drawn text"
    return 2
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/$file"
  timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory -j"$build_jobs" BUILD=build JOBS="$build_jobs" "$target" > "$copy/run.log" 2>&1
  local status=$?
  if [[ $status -eq 0 ]]; then
    echo "$id SURVIVED: $file:$line ($target)"
    return 1
  fi
  if [[ $status -eq 124 ]]; then
    echo "$id wall-clock time-out: $file:$line (not a kill)"
    return 2
  fi
  if grep -q -E '%Error: Exiting due to|\.(cpp|h):[0-9]+:[0-9]+: error:' "$copy/run.log"; then
    echo "$id build error: $file:$line (not a kill)"
    return 2
  fi
  echo "$id killed by $target"
  rm -rf "$copy"
  return 0
}
export -f run_one
export work build_jobs

rows=$(grep -v -e '^#' -e '^id' "$table" | while IFS=$'\t' read -r id unit file line kind old new target; do
  [[ "$units" == "  " || "$units" == *" $unit "* ]] || continue
  printf '%s\n' "$id"
done)
[[ -n "$rows" ]] || { echo "mutants: no rows selected"; exit 1; }

results=$work/results.txt
: > "$results"
for id in $rows; do
  IFS=$'\t' read -r _ unit file line kind old new target < <(grep -P "^$id\t" "$table")
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$target"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _ | tee "$results"

# A survivor listed in known_survivors.txt is a known issue: reported, but it does not fail the run.
known=dv/mutants/known_survivors.txt
killed=$(grep -c ' killed by ' "$results")
failed=0
listed=0
while read -r id rest; do
  if [[ "$rest" == *"killed by"* ]]; then continue; fi
  if [[ -f "$known" ]] && grep -q -E "^$id\b" "$known"; then
    listed=$((listed + 1))
    echo "$id is a listed known issue: $(grep -E "^$id\b" "$known")"
  else
    failed=$((failed + 1))
  fi
done < "$results"
echo "mutants listed as known issues: $listed"
echo "mutants: $killed passed, $failed failed"
[[ $failed -eq 0 ]]
