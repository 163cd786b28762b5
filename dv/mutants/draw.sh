#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines with shuf and append table rows
# =============================================================================
# usage: draw.sh <unit> <count> <seed>
# Appends rows for <unit> to mutants.tsv, half from control lines and half from
# datapath lines. Existing rows are never changed; a line already in the table is
# skipped. The fault is the first operator of the fixed list that applies.
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1 count=$2 seed=$3
table=dv/mutants/mutants.tsv
if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n' >"$table"
  printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\tsuite\n' >>"$table"
fi

# fixed operator list: pattern, replacement, name
operators=(
  '==|!=|eq-to-ne'
  '!=|==|ne-to-eq'
  '&&|\|\||and-to-or'
  '\|\||\&\&|or-to-and'
  " + 1| - 1|plus-to-minus"
  "1'b1|1'b0|one-to-zero"
  "1'b0|1'b1|zero-to-one"
  ' >= | > |ge-to-gt'
  ' > | >= |gt-to-ge'
  ' < | <= |lt-to-le'
  '!|~~|drop-not'
)

control_re='state|valid|ready|busy|grant|kill|idle|done|last|credit|count|full|empty|req|ack|pending|hazard|stall|flush|clear|release|live'

candidates() {
  # logic lines of the unit: no comments, no assertions, no declarations
  grep -n -E '(<=|=|\?|if \(|case)' rtl/"$unit"/*.sv /dev/null \
    | grep -v -E '^\S+:[0-9]+:\s*//' \
    | grep -v -E 'assert|assume|cover|\|->|\|=>|\$error|\$fatal|localparam|parameter|input|output|typedef' \
    | grep -v -E '^\S+:[0-9]+:\s*(logic|wire|int|genvar)\b'
}

# the unit suite whose file list names the file, else the unit's own
suite_of() {
  local list
  for list in dv/unit/*/files.f; do
    if grep -qx -- "$1" "$list"; then echo "unit-$(basename "$(dirname "$list")")"; return; fi
  done
  echo "unit-$unit"
}

pick() {
  local class=$1 want=$2 taken=0
  while IFS= read -r hit; do
    [ "$taken" -lt "$want" ] || break
    file=${hit%%:*}; rest=${hit#*:}; line=${rest%%:*}; text=${rest#*:}
    if grep -qP "\t$file\t$line\t" "$table"; then continue; fi
    for op in "${operators[@]}"; do
      pattern=${op%%|*}; tail=${op#*|}; repl=${tail%|*}; name=${tail##*|}
      [ "$name" = drop-not ] && { pattern='!'; repl=''; }
      [ "$name" = and-to-or ] && { pattern='&&'; repl='||'; }
      [ "$name" = or-to-and ] && { pattern='||'; repl='&&'; }
      if [[ "$text" == *"$pattern"* ]]; then
        [ "$name" = drop-not ] && [[ "$text" == *"!="* ]] && continue
        new=${text/"$pattern"/"$repl"}
        id=$(( $(grep -o '^M[0-9]*' "$table" | tr -d M | sort -n | tail -n 1 | sed 's/^0*//') + 1 ))
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line" \
          "$class" "$name" "$text" "$new" "$(suite_of "$file")" >>"$table"
        taken=$((taken + 1))
        break
      fi
    done
  done
}

random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

half=$(( (count + 1) / 2 ))
candidates | grep -E "$control_re" | shuf --random-source=<(random_source) | pick control "$half"
candidates | grep -v -E "$control_re" | shuf --random-source=<(random_source) | pick data $((count - half))
