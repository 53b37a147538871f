#!/usr/bin/env bash
# =============================================================================
# run.sh : run the regression lists side by side
# =============================================================================
# TEST_SIM and TEST_RANDOM_INIT are command templates with {list}, {top},
# {seed} and {args}; the Makefile fills them from the tool include.
set -uo pipefail
cd "$(dirname "$0")/../.."

: "${TEST_SIM:?}" "${TEST_RANDOM_INIT:?}" "${SIM_NAME:?}" "${VERILATOR_BUILD:?}"
build=${BUILD:-build/make}
jobs=${JOBS:-$(nproc)}
test_list=${TEST_LIST:-dv/tests/list.txt}
unit_list=${UNIT_LIST:-dv/tests/unit.txt}
top=${TB_TOP:-tb_top}
logs=$build/log
runs=$build/runs.tsv

# shellcheck source=dv/template.sh
. dv/template.sh

mkdir -p "$logs" "$build/verilator"
: >"$runs"

# -----------------------------------------------------------------------------
# Top-level runs
# -----------------------------------------------------------------------------
# Each line of the test list holds a name, a simulator (sim or verilator), a
# seed and further words: +plusargs for the run, -D and -G for the build,
# --random-init to start the design from random values (which Verilator always
# does), --known-issue for a listed failure that does not fail the run and
# --no-coverage for a line that the coverage runs leave out.
declare -A verilator_dirs=()
if [ ! -f "$test_list" ]; then
  echo "test: no $test_list"
  test_list=/dev/null
fi
while read -r name simulator seed words; do
  case "$name" in "" | \#*) continue ;; esac
  plusargs=""
  options=""
  random_init=0
  known=0
  bad=""
  for word in $words; do
    case "$word" in
      +*) plusargs="$plusargs $word" ;;
      -D* | -G*) options="$options $word" ;;
      --random-init) random_init=1 ;;
      --known-issue) known=1 ;;
      --no-coverage) ;;
      *) bad="unknown word $word" ;;
    esac
  done
  label="$name $simulator $seed"
  order=1
  log=$logs/test_${name}_${simulator}_$seed.log
  if [ -n "$bad" ]; then
    command="echo '$bad'; false"
  elif [ "$simulator" = sim ] || [ "$simulator" = "$SIM_NAME" ]; then
    [ $random_init -eq 0 ] || options="$options $(expand "$TEST_RANDOM_INIT" "" "" "$seed" "")"
    command=$(expand "$TEST_SIM" "$build/sim.f" "$top" "$seed" "$options +TEST=$name $plusargs")
  elif [ "$simulator" = verilator ]; then
    dir=$build/verilator/$(echo "$options" | cksum | cut -d' ' -f1)
    verilator_dirs[$dir]=$options
    command="until [ -e $dir.done ]; do sleep 1; done; \
$dir/V$top +TEST=$name +verilator+seed+$seed +verilator+rand+reset+2 $plusargs"
    order=2
  else
    command="echo 'unknown simulator $simulator'; false"
  fi
  # Full-size runs are the longest, so they start first, and Verilator runs
  # come last so that their build overlaps the simulator's runs.
  case "$simulator:$options" in
    verilator:*) ;;
    *TERMINALS=8192*) order=0 ;;
    *) order=1 ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$order" "$label" "$known" "$log" "$command" >>"$runs"
done <"$test_list"

# -----------------------------------------------------------------------------
# Unit runs
# -----------------------------------------------------------------------------
while read -r name filelist unit_top seed plusargs; do
  case "$name" in "" | \#*) continue ;; esac
  command=$(expand "$TEST_SIM" "$filelist" "$unit_top" "$seed" "$plusargs")
  printf '%s\t%s\t%s\t%s\t%s\n' 1 "$name unit $seed" 0 "$logs/unit_${name}_$seed.log" \
    "$command" >>"$runs"
done <"$unit_list"

# -----------------------------------------------------------------------------
# Verilator builds
# -----------------------------------------------------------------------------
# The builds run beside the simulator's runs, and each Verilator run waits for
# the done mark of its build.
for dir in "${!verilator_dirs[@]}"; do
  rm -rf "$dir" "$dir.done"
done
(
  for dir in "${!verilator_dirs[@]}"; do
    # shellcheck disable=SC2086
    $VERILATOR_BUILD -f "$build/sim.f" ${verilator_dirs[$dir]} -Mdir "$dir" \
      </dev/null >"$dir.log" 2>&1 || echo "verilator build failed, see $dir.log"
    touch "$dir.done"
  done
) &
builder=$!

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
run_one() {
  local log=$1 command=$2
  bash -c "$command" </dev/null >"$log" 2>&1
  echo $? >"$log.status"
}
export -f run_one

cut -f4 "$runs" | while read -r log; do rm -f "$log.status"; done
sort -s -t$'\t' -k1,1n "$runs" | cut -f4,5 | tr '\t' '\n' |
  xargs -d '\n' -n 2 -P "$jobs" bash -c 'run_one "$1" "$2"' run
wait "$builder"

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
pass=0
fail=0
while IFS=$'\t' read -r order label known log command; do
  status=$(cat "$log.status" 2>/dev/null || echo missing)
  if [ "$status" = 0 ]; then
    pass=$((pass + 1))
    echo "PASS $label"
  elif [ "$known" = 1 ]; then
    echo "KNOWN ISSUE $label ($log)"
  else
    fail=$((fail + 1))
    echo "FAIL $label ($log)"
  fi
done <"$runs"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
