#!/usr/bin/env bash
# Builds every testbench once per file list and runs the test list.
# Usage: scripts/run_tests.sh [build-dir]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/test}
jobs=${JOBS:-4}
mkdir -p "$out"
cd "$root"

vflags=(--binary --timing --assert -Wno-fatal --x-initial unique -j 2)
known="dv/tests/known_failures.txt"

build() {
  local top=$1 list=$2 extra=$3 dir=$out/$4
  if ! verilator "${vflags[@]}" -f "rtl/wb_${list}.f" -f "$extra" \
      --top-module "$top" -Mdir "$dir" >"$dir.build.log" 2>&1; then
    echo "BUILD FAILED $4 (see $dir.build.log)"
    return 1
  fi
}

# RV64IM programs and their spike logs, which the rv_* tests read from build/rv
if ! scripts/rv_progs.sh "$root/build/rv" >"$out/rv_progs.log" 2>&1; then
  echo "RV PROGRAMS FAILED (see $out/rv_progs.log), every rv_* test will fail"
fi

# unit and top-level runs: "<kind> <filelist> <test> <seed>"
runs=()
for list in full one_thread no_fp reduced; do
  runs+=("unit_rat $list all 1" "unit_freelist $list all 1" "unit_ras $list all 1")
done
for list in full one_thread reduced; do
  runs+=("unit_iq_mem $list all 1")
done
for list in full one_thread; do
  runs+=("unit_iq_fp $list all 1")
done
if [[ -f dv/tb/tests.txt ]]; then
  while read -r list test seed; do
    [[ -z "${list:-}" || "$list" == \#* ]] && continue
    runs+=("tb $list $test $seed")
  done <dv/tb/tests.txt
fi

# build each needed image once
declare -A images
for r in "${runs[@]}"; do
  read -r kind list _ _ <<<"$r"
  images["$kind.$list"]=1
done
pids=()
for image in "${!images[@]}"; do
  kind=${image%%.*}
  list=${image#*.}
  case $kind in
    unit_rat) build tb_rat "$list" dv/unit/rat/tb.f "$image" & ;;
    unit_freelist) build tb_freelist "$list" dv/unit/freelist/tb.f "$image" & ;;
    unit_ras) build tb_ras "$list" dv/unit/ras/tb.f "$image" & ;;
    unit_iq_mem) build tb_iq_mem "$list" dv/unit/iq_mem/tb.f "$image" & ;;
    unit_iq_fp) build tb_iq_fp "$list" dv/unit/iq_fp/tb.f "$image" & ;;

    tb) build tb_top "$list" dv/tb/tb.f "$image" & ;;
  esac
  pids+=($!)
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
done
wait

passed=0
failed=0
expected=0
for r in "${runs[@]}"; do
  read -r kind list test seed <<<"$r"
  image="$kind.$list"
  case $kind in
    unit_rat) bin=$out/$image/Vtb_rat ;;
    unit_freelist) bin=$out/$image/Vtb_freelist ;;
    unit_ras) bin=$out/$image/Vtb_ras ;;
    unit_iq_mem) bin=$out/$image/Vtb_iq_mem ;;
    unit_iq_fp) bin=$out/$image/Vtb_iq_fp ;;

    tb) bin=$out/$image/Vtb_top ;;
  esac
  name="$kind/$list/$test/$seed"
  log=$out/${name//\//_}.log
  if [[ ! -x $bin ]]; then
    status=1
    echo "no image for $name" >"$log"
  else
    timeout 600 "$bin" +TEST="$test" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" >"$log" 2>&1
    status=$?
    grep -qE '[0-9]+ passed, 0 failed' "$log" || status=1
  fi
  if ((status == 0)); then
    passed=$((passed + 1))
    echo "PASS $name"
    grep -h -E '^(T1|T2|MEASURE)' "$log" || true
  elif [[ -f $known ]] && grep -q "^$kind $list $test " "$known"; then
    expected=$((expected + 1))
    echo "XFAIL $name (known issue, see $known)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $log)"
    tail -5 "$log"
  fi
done

echo "known failures: $expected"
echo "$passed passed, $failed failed"
((failed == 0))
