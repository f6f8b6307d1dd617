#!/usr/bin/env bash
# Usage: dv/gate/run.sh <netlist> <build-dir>
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=$(realpath "$1")
out=$(realpath -m "$2")
cells=$FLOW_HOME/platforms/asap7/verilog
seed=1
cd "$root"
mkdir -p "$out"

fail() {
  echo "gate: $*"
  exit 1
}

[[ -f $netlist ]] || fail "no netlist at $netlist"
for f in $(find rtl syn -newer "$netlist" -type f); do
  echo "gate: warning, $f is newer than the netlist"
done

# cell models, and the regfile models if the netlist holds macros
stdcells=("$cells"/stdcell/asap7sc7p5t_*_RVT_*.v)
macros=()
for m in $(grep -ohE '\bfakeregfile_[0-9]+x[0-9]+\b' "$netlist" | sort -u); do
  macros+=("$cells/$m.v")
done

# the testbench instantiates wb_top, so the netlist top moves behind the wrapper in dv/gate
[[ $(grep -c '^module wb_top(' "$netlist") == 1 ]] || fail "no single module wb_top in $netlist"
sed 's/^module wb_top(/module wb_top_netlist(/' "$netlist" >"$out/wb_top_netlist.v"
echo "gate: $netlist, $(grep -cE '^\s+[A-Za-z0-9_]+_ASAP7_75t_R\s' "$netlist") cell instances in the file"

status=0

# start from X in Icarus
start=$SECONDS
if ! iverilog -g2005 -o "$out/reset.vvp" dv/gate/tb_gate_reset.v "$netlist" "${stdcells[@]}" "${macros[@]}" \
    >"$out/reset.build.log" 2>&1; then
  echo "gate reset: FAIL, Icarus did not compile, see $out/reset.build.log"
  status=1
elif grep -q 'warning: Port' "$out/reset.build.log"; then
  grep 'warning: Port' "$out/reset.build.log"
  echo "gate reset: FAIL, port widths of the testbench and the netlist differ"
  status=1
else
  timeout 3600 vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
  grep -E '^(before the reset edge: [0-9]|gate reset:)' "$out/reset.log"
  if grep -q '^PASS gate_reset' "$out/reset.log"; then
    echo "gate reset: PASS in $((SECONDS - start)) s, $out/reset.log"
  else
    grep -E '^cycle [0-9]+:' "$out/reset.log" | head -40
    echo "gate reset: FAIL in $((SECONDS - start)) s, $out/reset.log"
    status=1
  fi
fi

# Smoke test of the top-level testbench on the netlist. Every generated file includes the
# netlist's class header of about 20 MB, so the image keeps Verilator's precompiled header and
# goes without the compiler cache, and it is compiled at -O0 to shorten the build.
start=$SECONDS
defines=$(grep '^+define+' rtl/wb_reduced.f)
rm -f "$out/tb/Vtb_top"
if ! python3 dv/gate/split_cells.py "$out/wb_top_netlist.v" "$out/wb_top_split.v" "$out/cells_split.v" \
    1000 "${stdcells[@]}" >"$out/smoke.build.log" 2>&1; then
  echo "gate smoke: FAIL, the cell models could not be split, see $out/smoke.build.log"
  status=1
elif ! verilator --binary --timing --assert -Wno-fatal -Wno-SPECIFYIGN --x-initial unique -j 2 \
    --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=" $defines \
    rtl/wb_pkg.sv dv/gate/wb_top.sv "$out/wb_top_split.v" "$out/cells_split.v" "${macros[@]}" \
    -f dv/tb/tb.f --top-module tb_top -Mdir "$out/tb" >>"$out/smoke.build.log" 2>&1; then
  echo "gate smoke: FAIL, the image did not build, see $out/smoke.build.log"
  status=1
else
  built=$((SECONDS - start))
  timeout 3600 "$out/tb/Vtb_top" +TEST=smoke +verilator+rand+reset+2 +verilator+seed+$seed \
    >"$out/smoke.log" 2>&1
  run_status=$?
  grep -E '^smoke: [0-9]+ passed' "$out/smoke.log"
  if ((run_status == 0)) && grep -qE '^smoke: [0-9]+ passed, 0 failed' "$out/smoke.log"; then
    echo "gate smoke: PASS, seed $seed, built in $built s, run in $((SECONDS - start - built)) s, $out/smoke.log"
  else
    tail -5 "$out/smoke.log"
    echo "gate smoke: FAIL, seed $seed, $out/smoke.log"
    status=1
  fi
fi

exit $status
