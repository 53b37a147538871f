#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# MUTANT_ELAB and MUTANT_SIM are command templates with {list}, {top}, {seed}
# and {args}; the Makefile fills them from the tool include.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
units=${MUTANT_UNITS:-$(sed 's/#.*//' dv/mutants/units.txt)}
jobs=${JOBS:-$(nproc)}
work=build/mutants
: "${MUTANT_ELAB:?}" "${MUTANT_SIM:?}"
export units work

# shellcheck source=dv/template.sh
. dv/template.sh

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
# Writes one line to its folder's result file: a verdict word and the message.
run_mutant() {
  local id=$1 unit=$2 kind=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local dir=$work/$id reason actual list top seed args status
  rm -rf "$dir"
  mkdir -p "$dir"
  if reason=$(grep -P "^$id\t" dv/mutants/waivers.tsv | cut -f2) && [ -n "$reason" ]; then
    echo "waived $id $unit $kind: waived, $reason" >"$dir.result"
    return
  fi

  # Copy and apply; a baseline row names no file and runs the clean design
  cp -r rtl dv Makefile tools lint "$dir"/
  if [ "$file" != - ]; then
    actual=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//')
    if [ "$actual" != "$old" ]; then
      echo "broken $id $unit: line $file:$line no longer holds the drawn text" >"$dir.result"
      return
    fi
    awk -v number="$line" -v text="$new" \
      'NR == number { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) text; next } { print }' \
      "$file" >"$dir/$file"
  fi

  # Test: list:top:seed:args
  IFS=: read -r list top seed args <<<"$test"
  if [ "$list" = top ]; then
    (cd "$dir" && make -s build/make/sim.f >/dev/null 2>&1)
    args="+TEST=$top $args"
    list=build/make/sim.f
    top=tb_top
  fi
  if ! (cd "$dir" && eval "$(expand "$MUTANT_ELAB" "$list" "$top" "$seed" "")") >"$dir/elab.log" 2>&1; then
    echo "broken $id $unit: does not build" >"$dir.result"
    return
  fi
  (cd "$dir" && timeout 900 bash -c "$(expand "$MUTANT_SIM" "$list" "$top" "$seed" "$args")") \
    >"$dir/sim.log" 2>&1
  status=$?
  if [ $status -eq 0 ] || [ $status -eq 124 ]; then
    # A wall-clock time-out is no kill; only the testbench watchdog counts.
    echo "survived $id $unit $kind: SURVIVED ($file:$line, $test, exit $status)" >"$dir.result"
  else
    echo "killed $id $unit $kind: killed" >"$dir.result"
  fi
}
export -f expand run_mutant

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
mkdir -p "$work"
selected=$work/selected.tsv
: >"$selected"
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" != id ] || continue
  case " $(echo $units) " in *" $unit "*) ;; *) continue ;; esac
  rm -f "$work/$id.result"
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" \
    "$test" >>"$selected"
done <"$table"

# Every test named by a selected row also runs once on the clean design, so
# that a test which fails anyway kills no mutant.
baseline=$work/baseline.tsv
cut -f8 "$selected" | sort -u | awk -v OFS='\t' '{ print "B" NR, "clean", "baseline", "-", 0, "-", "-", $0 }' \
  >"$baseline"
cat "$baseline" "$selected" | tr '\t' '\n' | xargs -d '\n' -n 8 -P "$jobs" bash -c 'run_mutant "$@"' run

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
killed=0
survived=0
broken=0
waived=0
declare -A clean=()
while IFS=$'\t' read -r id unit kind file line old new test; do
  clean[$test]=fail
  ! grep -q '^survived .*exit 0)$' "$work/$id.result" 2>/dev/null || clean[$test]=pass
  [ "${clean[$test]}" = pass ] || echo "baseline: the clean design fails $test ($work/$id)"
done <"$baseline"

while IFS=$'\t' read -r id unit kind file line old new test; do
  result=$(cat "$work/$id.result" 2>/dev/null || echo "broken $id: no result")
  case "$result" in
    killed*) [ "${clean[$test]}" = pass ] ||
      result="broken $id $unit: killed, but the clean design fails $test too" ;;
  esac
  echo "${result#* }"
  case "${result%% *}" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) broken=$((broken + 1)) ;;
  esac
done <"$selected"

echo "mutants: $killed killed, $survived survived, $waived waived, $broken not built, line gone or test failing on the clean design"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
