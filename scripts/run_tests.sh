#!/usr/bin/env bash
# Builds every testbench once per file list and runs the test list.
# Usage: scripts/run_tests.sh [build-dir]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/test}
cores=$(nproc)
# each build runs two compiler jobs, each test one
jobs=${JOBS:-$(((cores + 1) / 2))}
run_jobs=${RUN_JOBS:-$cores}
mkdir -p "$out"
cd "$root"

vflags=(--binary --timing --assert -Wno-fatal --x-initial unique -j 2)
known="dv/tests/known_failures.txt"

build() {
  local top=$1 list=$2 extra=$3 dir=$out/$4
  rm -f "$dir/V$top"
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
  runs+=("unit_iq_mem $list all 1" "unit_iq_int $list all 1")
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
# the top-level builds take longest, so they start first
order=$(printf '%s\n' "${!images[@]}" | grep '^tb\.' | sort; printf '%s\n' "${!images[@]}" | grep -v '^tb\.' | sort)
pids=()
for image in $order; do
  kind=${image%%.*}
  list=${image#*.}
  case $kind in
    unit_rat) build tb_rat "$list" dv/unit/rat/tb.f "$image" & ;;
    unit_freelist) build tb_freelist "$list" dv/unit/freelist/tb.f "$image" & ;;
    unit_ras) build tb_ras "$list" dv/unit/ras/tb.f "$image" & ;;
    unit_iq_mem) build tb_iq_mem "$list" dv/unit/iq_mem/tb.f "$image" & ;;
    unit_iq_fp) build tb_iq_fp "$list" dv/unit/iq_fp/tb.f "$image" & ;;
    unit_iq_int) build tb_iq_int "$list" dv/unit/iq_int/tb.f "$image" & ;;
    tb) build tb_top "$list" dv/tb/tb.f "$image" & ;;
  esac
  pids+=($!)
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
done
wait

# one run, its status in a file beside its log
run_one() {
  local kind=$1 list=$2 test=$3 seed=$4 bin=$5 log=$6
  local status
  if [[ ! -x $bin ]]; then
    echo "no image for $kind/$list/$test/$seed" >"$log"
    status=1
  else
    timeout 600 "$bin" +TEST="$test" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" >"$log" 2>&1
    status=$?
    grep -qE '[0-9]+ passed, 0 failed' "$log" || status=1
  fi
  echo "$status" >"$log.status"
}

logs=()
for r in "${runs[@]}"; do
  read -r kind list test seed <<<"$r"
  image="$kind.$list"
  case $kind in
    unit_rat) bin=$out/$image/Vtb_rat ;;
    unit_freelist) bin=$out/$image/Vtb_freelist ;;
    unit_ras) bin=$out/$image/Vtb_ras ;;
    unit_iq_mem) bin=$out/$image/Vtb_iq_mem ;;
    unit_iq_fp) bin=$out/$image/Vtb_iq_fp ;;
    unit_iq_int) bin=$out/$image/Vtb_iq_int ;;
    tb) bin=$out/$image/Vtb_top ;;
  esac
  name="$kind/$list/$test/$seed"
  log=$out/${name//\//_}.log
  rm -f "$log.status"
  logs+=("$log")
  run_one "$kind" "$list" "$test" "$seed" "$bin" "$log" &
  while (($(jobs -rp | wc -l) >= run_jobs)); do wait -n; done
done
wait

# results in list order; a run that left no status crashed the shell and fails
passed=0
failed=0
expected=0
for i in "${!runs[@]}"; do
  read -r kind list test seed <<<"${runs[$i]}"
  name="$kind/$list/$test/$seed"
  log=${logs[$i]}
  status=$(cat "$log.status" 2>/dev/null || echo 1)
  if [[ $status == 0 ]]; then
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
