#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a mutant equivalent to the design with eqy
# =============================================================================
# Usage: equiv.sh FOLDER ID
#
# Proves the module that holds the mutated line, with its default parameters,
# against the same module with the mutant applied, by SAT to depth 10 with
# memories mapped to flops. A partition that SAT has not decided in a minute
# goes to SymbiYosys, whose solver merges the terms that both sides share.
# The modules below the mutated one are unchanged and are kept as black
# boxes, so that RAM wrappers do not become flops. FOLDER/proofs/ID.eqy,
# where it exists, is added to the configuration, for a module that needs
# its own grouping of nets. Only a proof passes; a difference, an undecided
# partition or a tool failure exits non-zero. JOBS partitions are proved at
# a time (2 by default).
set -euo pipefail
cd "$(dirname "$0")/../.."

# shellcheck source=dv/mutants/row.sh
. dv/mutants/row.sh

[ $# -eq 2 ] || {
  echo "usage: $0 FOLDER ID" >&2
  exit 2
}
folder=${1%/}
id=$2
work=build/${folder#dv/}/equiv/$id

read_row "$folder" "$id" || {
  echo "equiv: no row $id in $folder/table.tsv" >&2
  exit 1
}
holds_line "$file" "$line" "$old" || {
  echo "equiv: $file:$line no longer holds the drawn text" >&2
  exit 1
}
module=$(sed -n -E 's/^module ([A-Za-z0-9_]+).*/\1/p' "$file" | head -n 1)

# File list of the design that holds the file
list=""
for candidate in rtl/oc_top.f rtl/demod/oc_demod_top.f; do
  if sed 's/#.*//' "$candidate" | grep -qx "$file"; then
    list=$candidate
  fi
done
[ -n "$list" ] || {
  echo "equiv: $file is in no design file list" >&2
  exit 1
}

# Gold and gate lists, the gate with a mutated copy of the file
rm -rf "$work"
mkdir -p "$work/gate"
mutate_line "$file" "$line" "$new" >"$work/gate/$(basename "$file")"
sed 's/#.*//' "$list" | grep -v '^\s*$' | sed "s|^|$PWD/|" >"$work/gold.f"
sed "s|^$PWD/$file\$|$PWD/$work/gate/$(basename "$file")|" "$work/gold.f" >"$work/gate.f"
if cmp -s "$work/gold.f" "$work/gate.f"; then
  echo "equiv: the gate list does not hold the mutated copy" >&2
  exit 1
fi

cat >"$work/mutant.eqy" <<EOF
[gold]
read_slang -f gold.f --top $module --allow-toplevel-iface-ports --best-effort-hierarchy
hierarchy -top $module
blackbox $module %n
prep -top $module
memory_map

[gate]
read_slang -f gate.f --top $module --allow-toplevel-iface-ports --best-effort-hierarchy
hierarchy -top $module
blackbox $module %n
prep -top $module
memory_map

[strategy sat]
use sat
depth 10
timeout 60

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
EOF
extra=$folder/proofs/$id.eqy
if [ -f "$extra" ]; then
  { echo; cat "$extra"; } >>"$work/mutant.eqy"
fi

start=$(date +%s)
if (cd "$work" && eqy -f -j "${JOBS:-2}" mutant.eqy) >"$work/eqy.log" 2>&1; then
  echo "equiv: $id ($module) proved equivalent in $(($(date +%s) - start)) s ($work/eqy.log)"
else
  tail -n 20 "$work/eqy.log"
  echo "equiv: $id ($module) not proved after $(($(date +%s) - start)) s ($work/eqy.log)"
  exit 1
fi
