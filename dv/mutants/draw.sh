#!/usr/bin/env bash
# Draws the mutant lines once and writes mutants.tsv. Later draws only add rows.
# Usage: draw.sh [COUNT [SEED]], with UNITS to draw from some units only
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
seed=${2:-ldw-mutants}
table=dv/mutants/mutants.tsv
units=${UNITS:-ingress dispatch oid level bucket walk stp update purge report cfg}

# Candidate lines: logic statements holding an operator from the fixed list
candidates=$(mktemp)
for unit in $units; do
  for file in rtl/$unit/ldw_*.sv; do
    case "$file" in *_checker.sv) continue ;; esac
    grep -nE "(==|!=|&&|\|\|| \+ | - | >= |1'b[01]|~|![a-z(])" "$file" |
      grep -vE '^\s*[0-9]+:\s*(//|import|parameter|localparam|input|output|logic|typedef|`)' |
      grep -vE 'assert|cover|\$display|\$error|for \(' |
      awk -v f="$file" -F: '{ line = $1; sub(/^[0-9]+:/, ""); print f "\t" line "\t" $0 }' || true
  done
done > "$candidates"

control=$(mktemp)
data=$(mktemp)
grep -E 'valid|ready|state|grant|busy|done|full|empty|if \(|case|hold|pending|stall' "$candidates" > "$control" || true
grep -vE 'valid|ready|state|grant|busy|done|full|empty|if \(|case|hold|pending|stall' "$candidates" > "$data" || true

random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }
half=$((count / 2))
picked=$(mktemp)
shuf -n "$half" --random-source=<(random_source) "$control" > "$picked"
shuf -n $((count - half)) --random-source=<(random_source) "$data" >> "$picked"

# Fixed operator list, first one that applies to the line
mutate() {
  local text=$1
  local rules=(
    's/==/!=/' 's/!=/==/' 's/&&/||/' 's/||/\&\&/'
    's/ + / - /' 's/ - / + /' 's/ >= / > /' 's/~//' 's/!\([a-z(]\)/\1/'
    "s/1'b1/1'b0/" "s/1'b0/1'b1/"
  )
  local rule out
  for rule in "${rules[@]}"; do
    out=$(printf '%s' "$text" | sed "$rule")
    if [ "$out" != "$text" ]; then
      printf '%s' "$out"
      return
    fi
  done
  printf '%s' "$text"
}

next_id=1
if [ -f "$table" ]; then
  next_id=$(( $(grep -o "^M[0-9]*" "$table" | tr -d M | sed 's/^0*//' | sort -n | tail -n 1) + 1 ))
else
  printf 'id\tfile\tline\tclass\told\tnew\ttest\twaiver\n' > "$table"
fi

while IFS=$'\t' read -r file line text; do
  class=data
  grep -qF -- "$text" "$control" && class=control
  new=$(mutate "$text")
  [ "$new" = "$text" ] && continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t-\t\n' "$next_id" "$file" "$line" "$class" "$text" "$new" >> "$table"
  next_id=$((next_id + 1))
done < "$picked"

rm -f "$candidates" "$control" "$data" "$picked"
echo "wrote $table"
