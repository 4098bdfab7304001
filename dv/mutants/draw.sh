#!/bin/bash
# draw mutant lines once: dv/mutants/draw.sh <count> <seed> '<file glob>=<test>' ...
# appends rows to dv/mutants/mutants.tsv; earlier rows are never redrawn
set -euo pipefail
count=$1
seed=$2
shift 2
table=dv/mutants/mutants.tsv
[ -f "$table" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
next=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1) + 1 ))

# fixed operator list, tried in this order on the drawn line
operators=(' == / != ' ' != / == ' ' && / || ' ' || / && ' ' + / - ' ' - / + ' ' < / <= ' ' > / >= ' "1'b1/1'b0" "1'b0/1'b1" '(!/(' ' ~/ ')

candidates=$(mktemp)
for pair in "$@"; do
  pattern=${pair%%=*}
  test=${pair#*=}
  for file in $(ls $pattern | grep -v '_pkg.sv'); do
    # skip assertions, declarations and comments; keep statements
    awk -v f="$file" -v t="$test" '
      /^[[:space:]]*\/\// { next }
      /assert|assume|cover|\$fatal|\$error|localparam|parameter|import|typedef/ { next }
      /begin : g_[a-z_]*check/ { next }
      /^[[:space:]]*(input|output|logic|wire)/ { next }
      /(valid|ready|state|count|_nxt|if \(|case|pending|busy|full|empty)/ { kind = "control" }
      !/(valid|ready|state|count|_nxt|if \(|case|pending|busy|full|empty)/ { kind = "datapath" }
      / == | != | && | \|\| | \+ | - | < | > |1.b1|1.b0|\(!| ~/ { print f "\t" FNR "\t" kind "\t" t }
    ' "$file" >> "$candidates"
  done
done

half=$(( count / 2 ))
drawn=$(mktemp)
# KIND=control or KIND=datapath draws that kind only, to refill a half
for kind in ${KIND:-control datapath}; do
  want=$half
  [ -n "${KIND:-}" ] && want=$count
  [ "$kind" = datapath ] && [ -z "${KIND:-}" ] && want=$(( count - half ))
  awk -F'\t' -v k="$kind" '$3 == k' "$candidates" \
    | shuf -n "$want" --random-source=<(yes "$seed") >> "$drawn"
done

while IFS=$'\t' read -r file line kind test; do
  if grep -q -P "^[^\t]*\t$file\t$line\t" "$table"; then
    continue
  fi
  old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
  new=
  for op in "${operators[@]}"; do
    from=${op%%/*}
    to=${op#*/}
    case "$old" in
      *"$from"*)
        new=${old/"$from"/"$to"}
        break
        ;;
    esac
  done
  [ -n "$new" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$table"
  next=$((next + 1))
done < "$drawn"

rm -f "$candidates" "$drawn"
echo "table now has $(( $(tail -n +2 "$table" | wc -l) )) rows"
