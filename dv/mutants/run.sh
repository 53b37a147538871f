#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh FOLDER...
#
# Each folder holds the table.tsv, units.txt and waivers.tsv of one block, and
# its runs go to the same path under build/ (dv/mutants to build/mutants).
# MUTANT_ELAB and MUTANT_SIM are command templates with {list}, {top}, {seed}
# and {args}; the Makefile fills them from the tool include.
set -uo pipefail
cd "$(dirname "$0")/../.."

jobs=${JOBS:-$(nproc)}
: "${MUTANT_ELAB:?}" "${MUTANT_SIM:?}"
[ $# -ge 1 ] || {
  echo "usage: $0 FOLDER..." >&2
  exit 2
}

# shellcheck source=dv/template.sh
. dv/template.sh
# shellcheck source=dv/mutants/row.sh
. dv/mutants/row.sh

# A block's work folder
work_of() {
  echo "build/${1#dv/}"
}

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
# Writes one line to its folder's result file: a verdict word and the message.
run_mutant() {
  local folder=$1 id=$2 unit=$3 kind=$4 file=$5 line=$6 old=$7 new=$8 test=$9
  local dir reason list top seed args status
  dir=$(work_of "$folder")/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  if reason=$(grep -P "^$id\t" "$folder/waivers.tsv" | cut -f2) && [ -n "$reason" ]; then
    echo "waived $id $unit $kind: waived, $reason" >"$dir.result"
    return
  fi

  # Copy and apply; a baseline row names no file and runs the clean design
  cp -r rtl dv Makefile tools lint "$dir"/
  if [ "$file" != - ]; then
    if ! holds_line "$dir/$file" "$line" "$old"; then
      echo "broken $id $unit: line $file:$line no longer holds the drawn text" >"$dir.result"
      return
    fi
    mutate_line "$file" "$line" "$new" >"$dir/$file"
  fi

  # Test: list:top:seed:args. A list under build/ is made in the copy, and
  # the list "top" names a scheduler top-level test.
  IFS=: read -r list top seed args <<<"$test"
  if [ "$list" = top ]; then
    args="+TEST=$top $args"
    list=build/make/sim.f
    top=tb_top
  fi
  if [[ "$list" == build/* ]]; then
    (cd "$dir" && make -s "$list" >/dev/null 2>&1)
  fi
  if ! (cd "$dir" && eval "$(expand "$MUTANT_ELAB" "$list" "$top" "$seed" "")") >"$dir/elab.log" 2>&1; then
    echo "broken $id $unit: does not build" >"$dir.result"
    return
  fi
  (cd "$dir" && timeout 900 bash -c "$(expand "$MUTANT_SIM" "$list" "$top" "$seed" "$args")") \
    >"$dir/sim.log" 2>&1
  status=$?
  # Only the logs are kept, so that sixty copies do not fill the disk
  rm -rf "${dir:?}"/rtl "${dir:?}"/dv "${dir:?}"/tools "${dir:?}"/lint "${dir:?}"/build \
    "${dir:?}"/Makefile
  if [ $status -eq 0 ] || [ $status -eq 124 ]; then
    # A wall-clock time-out is no kill; only the testbench watchdog counts.
    echo "survived $id $unit $kind: SURVIVED ($file:$line, $test, exit $status)" >"$dir.result"
  else
    echo "killed $id $unit $kind: killed" >"$dir.result"
  fi
}
export -f expand work_of holds_line mutate_line run_mutant

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
# The rows of the listed units of every block, each led by its folder. A
# missing table, units file or waiver file fails the run.
selected=build/mutants.selected.tsv
mkdir -p build
: >"$selected"
missing=0
for folder in "$@"; do
  folder=${folder%/}
  for name in table.tsv units.txt waivers.tsv; do
    [ -f "$folder/$name" ] || {
      echo "mutants: no $folder/$name"
      missing=1
    }
  done
  [ -f "$folder/table.tsv" ] && [ -f "$folder/units.txt" ] || continue
  units=${MUTANT_UNITS:-$(sed 's/#.*//' "$folder/units.txt")}
  mkdir -p "$(work_of "$folder")"
  while IFS=$'\t' read -r id unit kind file line old new test; do
    [ "$id" != id ] || continue
    case " $(echo $units) " in *" $unit "*) ;; *) continue ;; esac
    rm -f "$(work_of "$folder")/$id.result"
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$folder" "$id" "$unit" "$kind" "$file" "$line" \
      "$old" "$new" "$test" >>"$selected"
  done <"$folder/table.tsv"
done

# Every test named by a selected row also runs once on the clean design, so
# that a test which fails anyway kills no mutant.
baseline=build/mutants.baseline.tsv
cut -f9 "$selected" | sort -u |
  awk -v OFS='\t' -v folder="${1%/}" '{ print folder, "B" NR, "clean", "baseline", "-", 0, "-", "-", $0 }' \
    >"$baseline"
cat "$baseline" "$selected" | tr '\t' '\n' | xargs -d '\n' -n 9 -P "$jobs" bash -c 'run_mutant "$@"' run

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
declare -A clean=()
while IFS=$'\t' read -r folder id unit kind file line old new test; do
  clean[$test]=fail
  ! grep -q '^survived .*exit 0)$' "$(work_of "$folder")/$id.result" 2>/dev/null || clean[$test]=pass
  [ "${clean[$test]}" = pass ] || echo "baseline: the clean design fails $test ($(work_of "$folder")/$id)"
done <"$baseline"

status=$missing
for folder in "$@"; do
  folder=${folder%/}
  killed=0
  survived=0
  broken=0
  waived=0
  known=0
  while IFS=$'\t' read -r row_folder id unit kind file line old new test; do
    [ "$row_folder" = "$folder" ] || continue
    result=$(cat "$(work_of "$folder")/$id.result" 2>/dev/null || echo "broken $id: no result")
    case "$result" in
      killed*) [ "${clean[$test]}" = pass ] ||
        result="broken $id $unit: killed, but the clean design fails $test too" ;;
      survived*)
        # A survivor listed in known.tsv is reported as a known issue
        if [ -f "$folder/known.tsv" ] &&
          reason=$(grep -P "^$id\t" "$folder/known.tsv" | cut -f2) && [ -n "$reason" ]; then
          result="known $id $unit $kind: KNOWN ISSUE, survived, $reason"
        fi ;;
    esac
    echo "${result#* }"
    case "${result%% *}" in
      killed) killed=$((killed + 1)) ;;
      survived) survived=$((survived + 1)) ;;
      waived) waived=$((waived + 1)) ;;
      known) known=$((known + 1)) ;;
      *) broken=$((broken + 1)) ;;
    esac
  done <"$selected"
  echo "mutants of $folder: $killed killed, $survived survived, $waived waived," \
    "$known known issues, $broken not built, line gone or test failing on the clean design"
  [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] || status=1
done
exit $status
