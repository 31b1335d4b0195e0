#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1
count=$2
test_target=$3
seed=${4:-$unit}
base=${5:-}
table=dv/mutants/mutants.tsv

# Operators, tried in this order on a drawn line; the first that applies is the fault.
operators=(
  '==@@!='
  '!=@@=='
  '&&@@||'
  '||@@&&'
  '>=@@>'
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  ' + 1@@ - 1'
  ' - 1@@ + 1'
  '(!@@('
  ' & @@ | '
  ' | @@ & '
  ' ^ @@ & '
  ' + @@ - '
  ' < @@ <= '
)

if [[ ! -f "$table" ]]; then
  printf '# Deliberate test bugs: each row is one planted fault, applied only to a copy of the tree by run.sh.\n' > "$table"
  printf 'id\tunit\tfile\tline\tkind\told text\tnew text\ttest\tif it survives\n' >> "$table"
fi

# Lines outside the simulation-only assertion sections.
logic_lines() {
  awk '/`ifndef SYNTHESIS/ { skip = 1 } !skip { print FILENAME ":" FNR ":" $0 } /`endif/ { skip = 0 }' "$@"
}

# With a base revision, only lines whose text the unit did not hold at that revision are drawn,
# so that code moved between files does not count as new.
# A unit that did not exist at the base revision is new in every line.
changed_lines() {
  local path
  { echo '// base revision'; for path in $(git ls-tree -r --name-only "$base" rtl/"$unit"/); do
    git show "$base:$path"
  done; } | awk 'NR == FNR { old[$0] = 1; next } !($0 in old) { print FILENAME ":" FNR ":" }' - rtl/"$unit"/*.sv
}

candidates=$(logic_lines rtl/"$unit"/*.sv | if [[ -n "$base" ]]; then
  grep -F -f <(changed_lines) || true
else
  cat
fi |
  grep -v -E '^[^:]*:[0-9]+:\s*(//|$)|assert|\$error|\$display|:\s*(input|output|parameter|localparam|typedef|module|import)\b' | grep -F -e '==' -e '!=' -e '&&' -e '||' -e '>=' -e "1'b" -e ' + ' -e ' - ' \
  -e '(!' -e ' & ' -e ' | ' -e ' ^ ' -e ' < ' || true)

# Half of the draws come from control lines, half from the rest.
control_pattern='if \(|case|state|valid|ready|busy|count|pending|grant'
control=$(grep -E "$control_pattern" <<< "$candidates" || true)
datapath=$(grep -v -E "$control_pattern" <<< "$candidates" || true)
control_count=$(((count + 1) / 2))
datapath_count=$((count - control_count))

draw() {
  local lines=$1 n=$2 kind=$3
  [[ -n "$lines" && $n -gt 0 ]] || return 0
  printf '%s\n' "$lines" | shuf --random-source=<(yes "$seed") -n "$n" | while IFS= read -r hit; do
    file=${hit%%:*}
    rest=${hit#*:}
    line=${rest%%:*}
    text=${rest#*:}
    for operator in "${operators[@]}"; do
      old=${operator%%@@*}
      new=${operator#*@@}
      if [[ "$text" == *"$old"* ]]; then
        last=$(grep -o -E '^M[0-9]+' "$table" | tr -d M | sort -n | tail -1)
        id=$(printf 'M%02d' "$((10#${last:-0} + 1))")
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$id" "$unit" "$file" "$line" "$kind" \
          "$text" "${text/"$old"/"$new"}" "$test_target" >> "$table"
        break
      fi
    done
  done
}

draw "$control" "$control_count" control
draw "$datapath" "$datapath_count" datapath
