#!/usr/bin/env bash
# Reads one build with Yosys and fails on a latch, a combinational loop,
# an undriven or a multiply driven net. The latch of the clock-gate
# wrapper (instance u_gate) is the only one intended.
set -eu
list=$1
out=$2
mkdir -p "$out"
log=$out/elab_$list.log
export TMPDIR=/tmp
yosys -q -l "$log" -p "
  read_slang -DSYNTHESIS -f rtl/wb_$list.f --top wb_top
  hierarchy -check -top wb_top
  proc
  select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u w:*u_gate.en_latch %ci1 %d
  flatten
  opt_clean
  check -assert
"
echo "elab $list: clean"
