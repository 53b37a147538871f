#!/usr/bin/env bash
# =============================================================================
# prove.sh : prove a mutant equivalent with its SymbiYosys miter
# =============================================================================
# Usage: prove.sh FOLDER ID [TASK...]
#
# FOLDER/proofs/ID.sby holds the miter. Its [files] are named from the top of
# the repository, and the mutated copy of the file, with its module renamed
# by the suffix _mutant, is added to them. The tasks run one after another,
# all of them unless some are named. Each must end as its file expects; a
# failed, undecided or crashed task exits non-zero.
set -euo pipefail
cd "$(dirname "$0")/../.."

# shellcheck source=dv/mutants/row.sh
. dv/mutants/row.sh

[ $# -ge 2 ] || {
  echo "usage: $0 FOLDER ID [TASK...]" >&2
  exit 2
}
folder=${1%/}
id=$2
shift 2
config=$folder/proofs/$id.sby
work=build/${folder#dv/}/prove/$id

[ -f "$config" ] || {
  echo "prove: no $config" >&2
  exit 1
}
read_row "$folder" "$id" || {
  echo "prove: no row $id in $folder/table.tsv" >&2
  exit 1
}
holds_line "$file" "$line" "$old" || {
  echo "prove: $file:$line no longer holds the drawn text" >&2
  exit 1
}
module=$(sed -n -E 's/^module ([A-Za-z0-9_]+).*/\1/p' "$file" | head -n 1)

# Mutated and renamed copy
rm -rf "$work"
mkdir -p "$work"
copy=$PWD/$work/${module}_mutant.sv
mutate_line "$file" "$line" "$new" | sed -E "s/^module $module\b/module ${module}_mutant/" >"$copy"
if ! grep -q "^module ${module}_mutant\b" "$copy" || cmp -s "$file" "$copy"; then
  echo "prove: the mutated copy of $file was not made" >&2
  exit 1
fi

# Configuration with the sources named in full
awk -v root="$PWD" -v copy="$copy" '
  /^\[/ { files = ($0 == "[files]"); print; if (files) print copy; next }
  files && NF && $0 !~ /^#/ && $0 !~ /^\// { print root "/" $0; next }
  { print }
' "$config" >"$work/$id.sby"

if [ $# -eq 0 ]; then
  set -- $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^$/d;p}' "$config")
fi
[ $# -ge 1 ] || set -- ""

status=0
for task in "$@"; do
  start=$(date +%s)
  if (cd "$work" && sby -f "$id.sby" $task) >"$work/${task:-proof}.log" 2>&1; then
    verdict=passed
  else
    verdict=FAILED
    status=1
  fi
  result=$(grep -o 'DONE ([A-Z]*' "$work/${task:-proof}.log" | tail -n 1 | cut -c7-)
  echo "prove: $id ${task:-proof} $verdict (${result:-no result}, $(($(date +%s) - start)) s," \
    "$work/${task:-proof}.log)"
done
exit $status
