#!/usr/bin/env bash
# usage: dv/mutants/draw.sh COUNT [SEED [FILE_PATTERN...]]
# draws COUNT new rows for dv/mutants/table, half of them on control lines;
# file patterns limit the draw to those files, such as 'rtl/ldb_fft*.v'
set -euo pipefail
count=$1 seed=${2:-1}
shift $(($# < 2 ? $# : 2))
patterns=("$@")
here=dv/mutants
table=$here/table
operators="add_to_sub sub_to_add eq_to_ne ne_to_eq lt_to_le ge_to_gt gt_to_ge and_to_or or_to_and
bitand_to_bitor not_dropped invert_dropped one_to_zero zero_to_one shift_less"
control='valid|token|state|commit|busy|count|_cnt|enable|_en\b|ready|init|start|done|_sel|mode|bypass|_wr|_rd|addr|ptr|flag|freeze|hold|lock|drop|full|empty|reset|rst'

random() { yes "$seed" 2>/dev/null; }

in_patterns() {
  local file=$1 pattern
  ((${#patterns[@]})) || return 0
  for pattern in "${patterns[@]}"; do
    # shellcheck disable=SC2053
    [[ $file == $pattern ]] && return 0
  done
  return 1
}

unit_of() {
  local file=$1 pattern test share
  while read -r pattern test share; do
    [[ -z $pattern || $pattern == \#* ]] && continue
    # shellcheck disable=SC2053
    if [[ $file == $pattern ]]; then
      echo "$test $share"
      return
    fi
  done < "$here/units.map"
}

# lines that hold an operator, are no declaration and are unique in their file
candidates=$(mktemp)
for file in rtl/ldb_*.v; do
  in_patterns "$file" || continue
  grep -nE "(\+|-|==|!=| < | >= | > |&&|\|\||&|!|~|1'b[01]|>>)" "$file" \
    | grep -vE "^[0-9]+:\s*(//|input|output|wire|reg|localparam|parameter|genvar|integer|module|for \(|\.\w+\s*\()" \
    | while IFS=: read -r number text; do
        [[ $(grep -cxF -- "$text" "$file") -eq 1 ]] || continue
        [[ -n $(unit_of "$file") ]] || continue
        printf '%s\t%s\t%s\n' "$file" "$number" "$text"
      done || true
done > "$candidates"

drawn_control=0 drawn_data=0 half=$((count / 2))
declare -A per_file
# ids follow the highest one, so a row that left never lends its id to a new one
last=$(grep -oE '^m[0-9]+' "$table" 2>/dev/null | tr -d m | sort -n | tail -n 1)
next=$((10#${last:-0} + 1))
while IFS=$'\t' read -r file number text; do
  old=$(sed -E 's/^\s+//; s/\s+$//' <<< "$text")
  grep -qF -- "$(printf '\t%s\t' "$old")" "$table" 2>/dev/null && continue
  [[ ${per_file[$file]:-0} -ge 2 ]] && continue
  if grep -qE "$control" <<< "$old"; then
    kind=control
    ((drawn_control < half)) || continue
  else
    kind=data
    ((drawn_data < count - half)) || continue
  fi
  order=$(tr ' ' '\n' <<< "$operators" | grep . | shuf --random-source=<(random))
  # shellcheck disable=SC2086
  result=$(python3 "$here/mutate.py" "$old" $order) || continue
  operator=$(head -n 1 <<< "$result")
  new=$(tail -n 1 <<< "$result")
  read -r test share <<< "$(unit_of "$file")"
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$share" "$kind" "$file" "$test" "$operator" "$old" "$new" >> "$table"
  next=$((next + 1))
  per_file[$file]=$((${per_file[$file]:-0} + 1))
  if [[ $kind == control ]]; then drawn_control=$((drawn_control + 1)); else drawn_data=$((drawn_data + 1)); fi
  ((drawn_control + drawn_data < count)) || break
done < <(shuf --random-source=<(random) "$candidates")
rm -f "$candidates"
echo "drew $drawn_control control and $drawn_data data rows into $table"
