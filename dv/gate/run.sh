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

# cell models, and the functional models of the regfile macros
stdcells=("$cells"/stdcell/asap7sc7p5t_*_RVT_*.v)
macros=(dv/gate/asap7_regfile.v)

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

# Smoke test of the top-level testbench on the netlist. The PDK's flop models take their data
# through the delayed nets of their timing checks, and under Verilator a flop behind a clock-gate
# cell then captures the data of its own clock edge. The netlist is therefore rewritten in plain
# logic by yosys from each cell's Liberty function, flattened, and simulated without cell models.
start=$SECONDS
defines=$(grep '^+define+' rtl/wb_reduced.f)
libs=()
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz; do
  libs+=("$out/$(basename "$lib" .gz)")
  zcat "$lib" >"${libs[-1]}"
done
libs+=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)
rm -f "$out/tb/Vtb_top" "$out/wb_top_flat.v"
# the bit-flip module names engine arrays that the netlist does not have, so its stub stands in
grep -v 'dv/tb/tb_flip.sv' dv/tb/tb.f >"$out/tb_gate.f"
echo dv/gate/tb_flip.sv >>"$out/tb_gate.f"
if ! TMPDIR=/tmp yosys -q -l "$out/flatten.log" -p "
    read_verilog dv/gate/asap7_icg.v ${macros[*]}
    proc
    read_liberty -ignore_miss_func -ignore_redef ${libs[*]}
    read_verilog $out/wb_top_netlist.v
    hierarchy -top wb_top_netlist
    proc
    flatten
    opt_clean
    write_verilog -noattr $out/wb_top_flat.v" >"$out/smoke.build.log" 2>&1; then
  echo "gate smoke: FAIL, yosys could not rewrite the netlist, see $out/flatten.log"
  status=1
elif ! verilator --binary --timing --assert -Wno-fatal --x-initial unique -j 2 \
    --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=" $defines +define+WB_GATE \
    rtl/wb_pkg.sv dv/gate/wb_top.sv "$out/wb_top_flat.v" \
    -f "$out/tb_gate.f" --top-module tb_top -Mdir "$out/tb" >>"$out/smoke.build.log" 2>&1; then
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
