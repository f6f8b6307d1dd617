#!/usr/bin/env bash
# Synthesizes one unit alone with the generic Yosys library and prints its cell count.
# Flops are legalized to plain D flops first, because ASAP7 has neither enable nor
# reset flops, so a hold or reset mux costs the same gates it costs in the flow.
# Modules named after the build are kept as black boxes and not counted.
# Usage: syn/unit.sh <module> <build> [black-box module...]; OUT sets the folder.
set -eu
top=$1
list=$2
shift 2
out=${OUT:-build/unit}
name=${top}_$list${1:+_no_$1}
boxes=""
for m in "$@"; do
  boxes="$boxes --blackboxed-module $m"
done
mkdir -p "$out"
export TMPDIR=/tmp
yosys -q -l "$out/$name.log" -p "
  read_slang -DSYNTHESIS -f rtl/wb_$list.f --top $top$boxes
  synth -flatten -top $top
  dfflegalize -cell \$_DFF_P_ 01 -cell \$_DLATCH_N_ 01
  opt_clean
  tee -o $out/$name.stat stat
"
cells=$(grep -E '^ +[0-9]+ cells$' "$out/$name.stat" | tail -1 | awk '{ print $1 }')
echo "$top $list${1:+ without $*} cells: $cells"
