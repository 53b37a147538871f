# =============================================================================
# row.sh : mutant table rows and the mutated line
# =============================================================================
# Sourced by run.sh, equiv.sh and prove.sh from the top of the repository.

# Sets file, line, old and new from row ID of FOLDER's table
read_row() {
  local row
  row=$(grep -P "^$2\t" "$1/table.tsv") || return 1
  IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
}

# Succeeds when line LINE of FILE holds TEXT after its indent
holds_line() {
  [ "$(sed -n "${2}p" "$1" | sed 's/^[[:space:]]*//')" = "$3" ]
}

# Prints FILE with line LINE replaced by TEXT under the same indent
mutate_line() {
  awk -v number="$2" -v text="$3" \
    'NR == number { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) text; next } { print }' \
    "$1"
}
