#!/usr/bin/env bash
# Builds the RV64IM programs of dv/tests/cases and records each one's spike commit log.
# Usage: scripts/rv_progs.sh [out-dir]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/rv}
spike=${SPIKE:-$root/build/spike_venv/bin/spike}
cases=$root/dv/tests/cases
cross=riscv64-unknown-elf
mkdir -p "$out"

# no test may read the files of an earlier run
rm -f "$out"/*.img "$out"/*.trace

for tool in "$cross-gcc" "$cross-objcopy" "$cross-nm" dtc python3 "$spike"; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool" >&2
    exit 1
  fi
done

for src in "$cases"/*.c; do
  prog=$(basename "$src" .c)
  elf=$out/$prog.elf
  "$cross-gcc" -O2 -march=rv64im -mabi=lp64 -mcmodel=medany -nostdlib -static \
    -fno-builtin -ffreestanding -Wl,--no-warn-rwx-segments -T "$cases/link.ld" "$cases/crt0.S" "$src" -o "$elf"
  start=$("$cross-nm" "$elf" | awk '$3 == "__text_start" { print $1 }')
  end=$("$cross-nm" "$elf" | awk '$3 == "__text_end" { print $1 }')

  # bss is dumped as zeros, because the testbench memory has no zero fill
  "$cross-objcopy" --set-section-flags .bss=alloc,load,contents -O verilog "$elf" "$out/$prog.vh"
  python3 "$root/scripts/rv_convert.py" image "$out/$prog.vh" "$start" "$end" "$out/$prog.img"

  timeout 120 "$spike" --isa=rv64im -l --log-commits "$elf" 2>"$out/$prog.spike.log"
  python3 "$root/scripts/rv_convert.py" trace "$out/$prog.spike.log" "$start" "$end" \
    "$out/$prog.trace"
  echo "rv program $prog: $(wc -l <"$out/$prog.trace") instructions in the spike log"
done
