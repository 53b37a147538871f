#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines and faults into a table
# =============================================================================
# Usage: draw.sh [--refill] TABLE UNIT...
#
# Draws the share of the units named on the command line into TABLE, from the
# share list shares.txt beside it. A unit is drawn once; later draws append
# rows and never rewrite existing ones. With --refill, a unit that has lost
# rows because their lines are gone gets new rows up to its share, on lines
# that the table does not hold yet.
set -euo pipefail
cd "$(dirname "$0")/../.."

refill=0
if [ "${1:-}" = --refill ]; then
  refill=1
  shift
fi
[ $# -ge 2 ] || {
  echo "usage: $0 [--refill] TABLE UNIT..." >&2
  exit 2
}
table=$1
shift
share_list=$(dirname "$table")/shares.txt
seed_text=oystercatcher
wanted=" $* "

[ -f "$share_list" ] || {
  echo "draw: no share list $share_list" >&2
  exit 1
}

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

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed_text" -nosalt </dev/zero 2>/dev/null
}

# Lines of the unit's files that hold an operator, with the first one found.
# The files are the patterns of the share list, sorted by ls. A refill leaves
# loop headers out, because a bound one past the end of an array is
# equivalent, and the first draws of both tables did not.
candidates() {
  local files skip=""
  [ $refill -eq 0 ] || skip="|for"
  # shellcheck disable=SC2086
  files=$(ls $1 2>/dev/null || true)
  for file in $files; do
    grep -n -v -E "^\\s*(//|\$)|^\\s*(input|output|logic|localparam|parameter|typedef|import|module|endmodule$skip)\\b" "$file" |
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
last=$(tail -n 1 "$table" | cut -f1)
if [[ "$last" == M* ]]; then next=$((10#${last#M} + 1)); else next=1; fi

# Share list: unit, share, control share, test, then the file patterns
while read -r unit share control test patterns; do
  case "$unit" in "" | \#*) continue ;; esac
  [[ "$wanted" == *" $unit "* ]] || continue
  taken_control=0
  taken_data=0
  if cut -f2 "$table" | grep -qx "$unit"; then
    if [ $refill -eq 0 ]; then
      echo "draw: $unit already drawn" >&2
      exit 1
    fi
    taken_control=$(awk -F'\t' -v unit="$unit" '$2 == unit && $3 == "control"' "$table" | wc -l)
    taken_data=$(awk -F'\t' -v unit="$unit" '$2 == unit && $3 == "data"' "$table" | wc -l)
  fi
  [ $((taken_control + taken_data)) -lt "$share" ] || continue
  pool=$(candidates "$patterns" | shuf --random-source=<(random_source))
  while IFS=$'\t' read -r file number operator; do
    [ -n "$file" ] || continue
    ! awk -F'\t' -v file="$file" -v number="$number" '$4 == file && $5 == number { found = 1 }
      END { exit !found }' "$table" || continue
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
      "$old_text" "$new_text" "$test" >>"$table"
    next=$((next + 1))
    [ $((taken_control + taken_data)) -lt "$share" ] || break
  done <<<"$pool"
done <"$share_list"
