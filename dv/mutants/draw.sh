#!/usr/bin/env bash
# Draw mutant lines for one unit and append rows to mutants.tsv.
# usage: draw.sh UNIT COUNT TEST FILE...
# Half of each draw (rounded up) comes from control lines, the rest from the others.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table="$here/mutants.tsv"
unit=$1
count=$2
test=$3
shift 3

# Fixed operator list, tried in this order on each drawn line (from@@to)
operators=(
  '==@@!='
  '!=@@=='
  '>=@@<'
  ' < @@ >= '
  ' > @@ <= '
  '&&@@||'
  '||@@&&'
  ' + @@ - '
  ' - @@ + '
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  '~@@'
  '!@@'
  ' & @@ | '
  ' | @@ & '
  ' ^ @@ ~^ '
)

control_re='(if \(|else|case|state|valid|ready|_q <=|_d =|_q\b.*<=|enable|pending|busy|full|empty)'
candidates() {
  # Statement lines with something to mutate, outside comments, assertions and declarations
  local file=$1
  awk -v f="$file" '
    /^`ifndef SYNTHESIS/ { checks = 1 }
    /^`endif/ { checks = 0; next }
    checks { next }
    /^[[:space:]]*\/\// { next }
    /assert property|assume property|cover property|\$error|\$fatal|\$display/ { next }
    /^[[:space:]]*(logic|input|output|localparam|parameter|typedef|module|import|endmodule|function|endfunction)/ { next }
    /begin : gen_.*check/ { next }
    /(==|!=|>=| < | > |&&|\|\|| \+ | - |1.b[01]|~|!| & | \| | \^ )/ { printf "%s\t%d\t%s\n", f, NR, $0 }
  ' "$root/$file"
}

[ -f "$table" ] || printf 'id\tunit\tfile\tline\told\tnew\ttest\tclass\twaiver\n' > "$table"
next_id=$(( $(tail -n +2 "$table" | cut -f1 | sort -n | tail -n 1) + 1 ))

all=$(mktemp)
# A line already in the table is not drawn again, so a later draw with the
# same seed does not repeat an earlier one
for f in "$@"; do candidates "$f"; done | awk -F'\t' -v table="$table" '
  BEGIN {
    while ((getline row < table) > 0) {
      split(row, field, "\t")
      drawn[field[3] "\t" field[5]] = 1
    }
  }
  {
    text = $3
    sub(/^[[:space:]]+/, "", text)
    if (!((($1 "\t" text)) in drawn)) print
  }
' > "$all"
ctrl=$(mktemp)
data=$(mktemp)
grep -E "$control_re" "$all" > "$ctrl" || true
grep -vE "$control_re" "$all" > "$data" || true

n_ctrl=$(( (count + 1) / 2 ))
n_data=$(( count - n_ctrl ))
seed_file=$(mktemp)
yes "mgb-mutant-seed-$unit" | head -c 65536 > "$seed_file" || true

emit() {
  local class=$1 src=$2 n=$3
  shuf --random-source="$seed_file" -n "$n" "$src" | while IFS=$'\t' read -r file line text; do
    for op in "${operators[@]}"; do
      from=${op%%@@*}
      to=${op#*@@}
      if [[ "$text" == *"$from"* ]]; then
        new=${text/"$from"/"$to"}
        old_t=$(printf '%s' "$text" | sed 's/^[[:space:]]*//')
        new_t=$(printf '%s' "$new" | sed 's/^[[:space:]]*//')
        printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$file" "$line" "$old_t" "$new_t" "$test" "$class" >> "$table"
        next_id=$((next_id + 1))
        break
      fi
    done
  done
}
emit control "$ctrl" "$n_ctrl"
next_id=$(( $(tail -n +2 "$table" | cut -f1 | sort -n | tail -n 1) + 1 ))
emit data "$data" "$n_data"
rm -f "$all" "$ctrl" "$data" "$seed_file"
