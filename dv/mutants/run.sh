#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
# One row per core, each built on one job: a build spends much of its time in the single-threaded
# front end, so rows side by side use the cores better than jobs within a build. A top-level row
# compiles about 200 s of C++ where its objects are not in the cache, and the last of them sets the
# end of the run, so those rows build on half the slots.
build_jobs=${MUTANT_JOBS:-1}
parallel=${MUTANT_PARALLEL:-$(nproc)}
top_jobs=${MUTANT_TOP_JOBS:-$(( parallel > 3 ? parallel / 2 : 1 ))}
# Every copy compiles through one cache, so only the C++ of the changed module is built anew.
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}
mkdir -p "$work"

# A name is a row id or a unit; one that is neither stops the run before anything is built.
ids=$(grep -v -e '^#' -e '^id' "$table" | cut -f1)
table_units=$(grep -v -e '^#' -e '^id' "$table" | cut -f2 | sort -u)
for name in "$@"; do
  if ! grep -q -x -F -e "$name" <<< "$ids"$'\n'"$table_units"; then
    echo "mutants: $name is neither a row id nor a unit of $table"
    exit 1
  fi
done
chosen=" $* "

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local copy=$work/$id start=$SECONDS
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  if [[ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]]; then
    echo "$id gone: $file:$line no longer holds the drawn text"
    return 2
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/$file"
  local limit=${MUTANT_TIMEOUT:-900}
  [[ $target == test-top-* ]] && limit=${MUTANT_TOP_TIMEOUT:-3600}
  local jobs=$build_jobs
  [[ $target == test-top-* ]] && jobs=$top_jobs
  timeout "$limit" make -C "$copy" --no-print-directory -j"$jobs" BUILD=build JOBS="$jobs" \
    "$target" > "$copy/run.log" 2>&1
  local status=$? took="($((SECONDS - start)) s)"
  if [[ $status -eq 0 ]]; then
    echo "$id SURVIVED: $file:$line ($target) $took"
    return 1
  fi
  if [[ $status -eq 124 ]]; then
    echo "$id wall-clock time-out: $file:$line (not a kill) $took"
    return 2
  fi
  # Simulator builds send their output to logs of their own in the copy's build folder, so those
  # are read as well as the run's own output.
  local build_error='%Error: Exiting due to|%Error: Command Failed|\.(cpp|h):[0-9]+:[0-9]+: error:'
  if grep -q -E "$build_error" "$copy/run.log" ||
      grep -r -q -s -E "$build_error" --include='*.log' "$copy/build"; then
    echo "$id build error: $file:$line (not a kill) $took"
    return 2
  fi
  echo "$id killed by $target $took"
  rm -rf "$copy"
  return 0
}
export -f run_one
export work build_jobs top_jobs

# Rows start longest first, so that no slot is left with one long row at the end. Targets are
# ranked by the times of their rows on two cores. A top-level target not ranked here goes after the
# ranked top-level ones, and any other target not ranked goes last. Rows of one target keep the
# table's order, and the later ones find the first one's objects in the cache.
longest_first=" test-top-no-g1 test-top-no-pairing test-top-* test-sched test-orf test-g1 test-map \
  test-jobs test-pages test-dma test-csr test-xmd test-parse test-seq test-fmul "
rows=$(grep -v -e '^#' -e '^id' "$table" | while IFS=$'\t' read -r id unit file line kind old new target survives; do
  [[ "$chosen" == "  " || "$chosen" == *" $unit "* || "$chosen" == *" $id "* ]] || continue
  rank=$target
  [[ "$longest_first" != *" $target "* && $target == test-top-* ]] && rank='test-top-*'
  ahead=${longest_first%% "$rank" *}
  [[ "$ahead" == "$longest_first" ]] && ahead+=" last"
  printf '%d %s\n' "$(wc -w <<< "$ahead")" "$id"
done | sort -s -k1,1n | cut -d' ' -f2)
[[ -n "$rows" ]] || { echo "mutants: no rows selected"; exit 1; }

results=$work/results.txt
: > "$results"
for id in $rows; do
  IFS=$'\t' read -r _ unit file line kind old new target survives < <(grep -P "^$id\t" "$table")
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$target"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _ | tee "$results"

# A survivor passes only where its row says it is proved equivalent (the proofs run beside this
# script, and make mutants fails on theirs) or waived, and a waiver needs its reason in
# known_survivors.txt. A row proved equivalent that its test fails is a failure too.
known=dv/mutants/known_survivors.txt
killed=0
failed=0
equivalent=0
waived=0
while read -r id rest; do
  survives=$(grep -P "^$id\t" "$table" | cut -f9)
  if [[ "$rest" == *"killed by"* ]]; then
    if [[ "$survives" == "proved equivalent"* ]]; then
      echo "$id is proved equivalent, but its test fails"
      failed=$((failed + 1))
    else
      killed=$((killed + 1))
    fi
  elif [[ "$rest" == SURVIVED* && "$survives" == "proved equivalent"* ]]; then
    echo "$id survives, $survives"
    equivalent=$((equivalent + 1))
  elif [[ "$rest" == SURVIVED* && "$survives" == waived* ]] && grep -q -E "^$id\b" "$known"; then
    echo "$id survives, waived: $(grep -E "^$id\b" "$known")"
    waived=$((waived + 1))
  else
    failed=$((failed + 1))
  fi
done < "$results"
missing=$(( $(wc -w <<< "$rows") - $(wc -l < "$results") ))
if [[ $missing -ne 0 ]]; then
  echo "mutants: $missing rows gave no result"
  failed=$((failed + missing))
fi
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $failed failed"
[[ $failed -eq 0 && $waived -le 2 ]]
