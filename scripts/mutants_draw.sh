#!/usr/bin/env bash
# Draw one-line RTL faults for a unit and append them to the mutant table
#
# Usage: scripts/mutants_draw.sh UNIT COUNT TEST FILE[:FIRST-LAST]...
# A line range after a file limits its draw to those lines, so a draw can
# aim at one function of a unit.
# Half of the lines (rounded up) are drawn from control logic, the rest
# from data logic. Lines and operators are drawn with shuf from a fixed
# random source, so a draw is repeatable. Rows are only ever appended.
set -euo pipefail

unit=$1
count=$2
test=$3
shift 3
table=dv/mutants/mutants.tsv
seed_source() { yes "elmshorn-$unit-$1" 2> /dev/null | head -c 65536; }

# Fixed operator list: pattern@replacement, applied to the first match
operators=(
  '==@!='
  '!=@=='
  ' >= @ > '
  ' > @ >= '
  ' < @ <= '
  '&&@||'
  '||@&&'
  ' + @ - '
  ' - @ + '
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' & @ | '
  ' | @ & '
  '~@'
  '!@'
)

# Candidate lines: code with an operator, outside comments, declarations,
# loop headers and reset conditions
candidates() {
  local file range first last
  for file in "$@"; do
    range=${file#*:}
    [[ "$range" == "$file" ]] && range=1-999999
    file=${file%%:*}
    first=${range%-*}
    last=${range#*-}
    awk -v file="$file" -v first="$first" -v last="$last" '
      NR < first || NR > last { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(localparam|parameter|input|output|logic|typedef|import|module|endmodule|function|assert|assume|cover|for|`)/ { next }
      /rst_n/ { next }
      /(==|!=| >= | > | < |&&|\|\|| \+ | - |1.b[01]| & | \| |~|!)/ {
        control = ($0 ~ /(^|[^a-z_])(if|case|else)([^a-z_]|$)|state|valid|ready|pop|push|take|grant|gnt|req|full|empty|busy|done|enable/)
        print file ":" NR ":" (control ? "control" : "data")
      }' "$file"
  done
}

# Skip lines that already have a row, so a later draw over the same files adds new lines only
drawn_lines() {
  [ -f "$table" ] && grep -v '^#' "$table" | awk -F '\t' '{ print $3 ":" $4 ":" }'
}
fresh() { grep -v -F -f <(drawn_lines; echo '#none#'); }

mapfile -t control < <(candidates "$@" | grep ':control$' | fresh | shuf --random-source=<(seed_source control))
mapfile -t data < <(candidates "$@" | grep ':data$' | fresh | shuf --random-source=<(seed_source data))
want_control=$(((count + 1) / 2))
want_data=$((count - want_control))

[ -f "$table" ] || printf '# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.\n# id\tunit\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
# Number new rows above the highest id, since a row whose line is gone leaves a gap
next_id=$(grep -v '^#' "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1)
next_id=${next_id:-0}

pick() {
  local entry=$1 file line class text masked op pattern replacement new
  IFS=: read -r file line class <<< "$entry"
  text=$(sed -n "${line}p" "$file")
  for op in $(printf '%s\n' "${!operators[@]}" | shuf --random-source=<(seed_source "$file:$line")); do
    pattern=${operators[$op]%%@*}
    replacement=${operators[$op]#*@}
    # Hide != from the negation operator, whose removal would leave an assignment
    masked=${text//!=/$'\x01'}
    [[ "$pattern" == "!" ]] || masked=$text
    if [[ "$masked" == *"$pattern"* ]]; then
      new=${masked/"$pattern"/"$replacement"}
      new=${new//$'\x01'/!=}
      next_id=$((next_id + 1))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" "$text" "$new" "$test" >> "$table"
      echo "drew M$(printf %02d $next_id) $file:$line ($class)"
      return 0
    fi
  done
  return 1
}

drawn=0
for entry in "${control[@]}"; do
  [ "$drawn" -lt "$want_control" ] || break
  pick "$entry" && drawn=$((drawn + 1))
done
drawn=0
for entry in "${data[@]}"; do
  [ "$drawn" -lt "$want_data" ] || break
  pick "$entry" && drawn=$((drawn + 1))
done
