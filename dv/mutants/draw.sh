#!/usr/bin/env bash
# Usage: draw.sh UNIT TEST COUNT SEED FILE...
set -euo pipefail
unit=$1
test_name=$2
count=$3
seed=$4
shift 4

# FIXED OPERATOR LIST: pattern, then replacement (first match on the line wins)
operators=(
  '==' '!='
  '!=' '=='
  '&&' '||'
  '||' '&&'
  "+ 1'b1" "- 1'b1"
  "1'b1" "1'b0"
  "1'b0" "1'b1"
  "'0" "'1"
  ' & ' ' | '
  ' | ' ' & '
  '(!' '('
  '~' ''
)
control_words='valid|ready|state|park|hazard|credit|grant|done|pending|wake|replay|free|alloc|busy|full|empty|count|last|lock'

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "$@"; do
  awk -v file="$file" '
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(input|output|module|import|localparam|parameter|typedef)/ { next }
    /rst_n/ { next }
    /(assign|<=|=|if|case|\?)/ { printf "%s\t%d\t%s\n", file, NR, $0 }
  ' "$file" >> "$candidates"
done

pick() {
  local kind=$1 want=$2 taken=0
  while IFS=$'\t' read -r file line text; do
    [ "$taken" -lt "$want" ] || break
    if [ "$kind" = control ]; then
      grep -qE "$control_words" <<< "$text" || continue
    else
      grep -qE "$control_words" <<< "$text" && continue
    fi
    for ((i = 0; i < ${#operators[@]}; i += 2)); do
      op=${operators[i]}
      if [[ "$text" == *"$op"* ]]; then
        new=${text/"$op"/"${operators[i+1]}"}
        printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$kind" "$file" "$line" "$op" "$text" "$new"
        taken=$((taken + 1))
        break
      fi
    done
  done < <(shuf --random-source=<(yes "$seed") "$candidates")
}

half=$((count / 2))
{
  pick control $((count - half))
  pick data "$half"
} | awk -v unit="$unit" -v test="$test_name" -F '\t' '
  { printf "%s-%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", unit, NR, unit, $2, $3, $4, $5, $6, test }'
