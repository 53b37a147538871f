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
work=build/mutants
: "${MUTANT_ELAB:?}" "${MUTANT_SIM:?}"

expand() {
  local template=$1 list=$2 top=$3 seed=$4 args=$5
  template=${template//\{list\}/$list}
  template=${template//\{top\}/$top}
  template=${template//\{seed\}/$seed}
  printf '%s' "${template//\{args\}/$args}"
}

killed=0
survived=0
broken=0
waived=0
mkdir -p "$work"

while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" != id ] || continue
  case " $(echo $units) " in *" $unit "*) ;; *) continue ;; esac
  if reason=$(grep -P "^$id\t" dv/mutants/waivers.tsv | cut -f2) && [ -n "$reason" ]; then
    echo "$id $unit $kind: waived, $reason"
    waived=$((waived + 1))
    continue
  fi

  # Copy and apply
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv Makefile tools lint "$dir"/
  actual=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//')
  if [ "$actual" != "$old" ]; then
    echo "$id $unit: line $file:$line no longer holds the drawn text"
    broken=$((broken + 1))
    continue
  fi
  awk -v number="$line" -v text="$new" \
    'NR == number { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) text; next } { print }' \
    "$file" >"$dir/$file"

  # Test: list:top:seed:args
  IFS=: read -r list top seed args <<<"$test"
  if [ "$list" = top ]; then
    (cd "$dir" && make -s build/make/sim.f >/dev/null 2>&1)
    args="+TEST=$top $args"
    list=build/make/sim.f
    top=tb_top
  fi
  if ! (cd "$dir" && eval "$(expand "$MUTANT_ELAB" "$list" "$top" "$seed" "")") >"$dir/elab.log" 2>&1; then
    echo "$id $unit: does not build"
    broken=$((broken + 1))
    continue
  fi
  (cd "$dir" && timeout 900 bash -c "$(expand "$MUTANT_SIM" "$list" "$top" "$seed" "$args")") \
    >"$dir/sim.log" 2>&1
  status=$?
  if [ $status -eq 0 ] || [ $status -eq 124 ]; then
    # A wall-clock time-out is no kill; only the testbench watchdog counts.
    echo "$id $unit $kind: SURVIVED ($file:$line, $test, exit $status)"
    survived=$((survived + 1))
  else
    echo "$id $unit $kind: killed"
    killed=$((killed + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $broken not built or line gone"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
