# =============================================================================
# template.sh : fill a tool command template
# =============================================================================
# Sourced by the regression and mutant runners. A template holds {list},
# {top}, {seed} and {args}, which the Makefile takes from the tool include.

expand() {
  local template=$1 list=$2 top=$3 seed=$4 args=$5
  template=${template//\{list\}/$list}
  template=${template//\{top\}/$top}
  template=${template//\{seed\}/$seed}
  printf '%s' "${template//\{args\}/$args}"
}
