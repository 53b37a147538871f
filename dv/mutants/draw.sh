#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines and faults into table.tsv
# =============================================================================
# Draws the share of the units named on the command line. A unit is drawn
# once; later draws append rows and never rewrite existing ones.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
seed_text=oystercatcher
wanted=" $* "

# unit share  control share
shares="cmd 5 3
term 4 2
mcs 4 2
alloc 5 3
place 5 2
seq 3 2
out 4 1"

# Fault operators, tried in this order on a drawn line
operators=(
  ' == @ != '
  ' != @ == '
  ' >= @ > '
  ' > @ >= '
  ' < @ <= '
  ' && @ || '
  ' || @ && '
  ' + @ - '
  ' - @ + '
  "1'b1@1'b0"
  "1'b0@1'b1"
  'if (@if (!'
)

# Test of a unit: file list, top, seed, plusargs
unit_test() {
  grep -E "^oc_$1\s" dv/tests/unit.txt | head -n 1 | awk '{ print $2 ":" $3 ":" $4 ":" }'
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed_text" -nosalt </dev/zero 2>/dev/null
}

candidates() {
  local unit=$1
  local files
  files=$(ls rtl/oc_"$unit".sv rtl/oc_"$unit"_*.sv 2>/dev/null || true)
  [ "$unit" = cmd ] && files="$files rtl/oc_recip_div.sv"
  for file in $files; do
    grep -n -v -E '^\s*(//|$)|^\s*(input|output|logic|localparam|parameter|typedef|import|module|endmodule)\b' "$file" |
      while IFS= read -r hit; do
        local number=${hit%%:*}
        local text=${hit#*:}
        for operator in "${operators[@]}"; do
          local old=${operator%%@*}
          if [[ "$text" == *"$old"* ]]; then
            printf '%s\t%s\t%s\n' "$file" "$number" "$operator"
            break
          fi
        done
      done
  done
}

is_control() {
  local file=$1 number=$2
  sed -n "${number}p" "$file" | grep -q -E 'if \(|case|state|valid|ready|done|start|hold|abort|busy|full|empty|pending|_en\b'
}

[ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' >"$table"
next=$(($(wc -l <"$table")))

while read -r unit share control; do
  [[ "$wanted" == *" $unit "* ]] || continue
  if cut -f2 "$table" | grep -qx "$unit"; then
    echo "draw: $unit already drawn" >&2
    exit 1
  fi
  pool=$(candidates "$unit" | shuf --random-source=<(random_source))
  taken_control=0
  taken_data=0
  while IFS=$'\t' read -r file number operator; do
    [ -n "$file" ] || continue
    if is_control "$file" "$number"; then
      kind=control
      [ $taken_control -lt "$control" ] || continue
      taken_control=$((taken_control + 1))
    else
      kind=data
      [ $taken_data -lt $((share - control)) ] || continue
      taken_data=$((taken_data + 1))
    fi
    old_text=$(sed -n "${number}p" "$file" | sed 's/^\s*//')
    new_text=${old_text/"${operator%%@*}"/"${operator#*@}"}
    [ "$new_text" != "$old_text" ] || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$number" \
      "$old_text" "$new_text" "$(unit_test "$unit")" >>"$table"
    next=$((next + 1))
    [ $((taken_control + taken_data)) -lt "$share" ] || break
  done <<<"$pool"
done <<<"$shares"
