#!/usr/bin/env bash
# Usage: [MUTANTS=dir] [ONLY=regex] [JOBS=n] [TOP_BUILDS=n] scripts/run_tests.sh [build-dir]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/test}
mutants=${MUTANTS:-}
jobs=${JOBS:-$(nproc)}
# a top-level image takes up to 6 GB to compile, so the memory free at the start caps how many
# build at once
mem_gb=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
top_builds=$((mem_gb / 6))
((top_builds < 1)) && top_builds=1
((top_builds > jobs)) && top_builds=$jobs
top_builds=${TOP_BUILDS:-$top_builds}
mkdir -p "$out/cov" "$out/done" "$out/building"
cd "$root"

source scripts/verilator_env.sh
known=dv/tests/known_failures.txt

bench() {
  case $1 in
    unit_*) echo "tb_${1#unit_} dv/unit/${1#unit_}/tb.f" ;;
    *) echo "tb_top dv/tb/tb.f" ;;
  esac
}

build() {
  local image=$1 kind=${1%%.*} list=${1#*.} top tbf
  read -r top tbf <<<"$(bench "$kind")"
  rm -f "$out/$image/V$top"
  if ! verilate "$kind" -f "rtl/wb_${list}.f" -f "$tbf" --top-module "$top" -Mdir "$out/$image" \
      >"$out/$image.build.log" 2>&1; then
    echo "BUILD FAILED $image (see $out/$image.build.log)"
  fi
  touch "$out/done/$image"
  rm -f "$out/building/$image"
}

# one run, its status in a file beside its log
run_one() {
  local kind=$1 list=$2 test=$3 seed=$4 log=$5 top status
  read -r top _ <<<"$(bench "$kind")"
  local bin=$out/$kind.$list/V$top
  if [[ ! -x $bin ]]; then
    echo "no image for $kind/$list/$test/$seed" >"$log"
    status=1
  else
    limited "$bin" +TEST="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/cov/$(basename "$log" .log).dat" >"$log" 2>&1
    status=$?
    ((status == 124 || status == 137 || status == 152)) && echo "stopped at the time limit" >>"$log"
    grep -qE ': [1-9][0-9]* passed, 0 failed$' "$log" || status=1
  fi
  echo "$status" >"$log.status"
}

# RV64IM programs and their spike logs, which the rv_* tests read from build/rv
if ! scripts/rv_progs.sh "$root/build/rv" >"$out/rv_progs.log" 2>&1; then
  echo "RV PROGRAMS FAILED (see $out/rv_progs.log), every rv_* test will fail"
fi

# unit and top-level runs: "<kind> <filelist> <test> <seed>"
runs=()
for list in full one_thread no_fp reduced; do
  runs+=("unit_rat $list all 1" "unit_freelist $list all 1" "unit_rob $list all 1")
done

# The FP and reduced builds change only the build word and the reset caps of wb_ras, which
# apb_regs reads back on the top-level images of both, so tb_ras runs on the builds that
# change its thread count.
for list in full one_thread; do
  runs+=("unit_ras $list all 1")
done
for list in full one_thread reduced; do
  runs+=("unit_iq_mem $list all 1" "unit_iq_int $list all 1")
done
for list in full one_thread; do
  runs+=("unit_iq_fp $list all 1")
done
while read -r list test seed; do
  [[ -z "${list:-}" || "$list" == \#* ]] && continue
  runs+=("tb $list $test $seed")
done <dv/tb/tests.txt
if [[ -n ${ONLY:-} ]]; then
  for i in "${!runs[@]}"; do [[ ${runs[$i]} =~ $ONLY ]] || unset "runs[$i]"; done
  runs=("${runs[@]}")
fi

# One queue for builds, runs and planted faults. The top-level builds and the planted faults
# that build their own top-level image take longest, so they start first, and a run waits
# only for its own image.
declare -A seen
queue=()
units=()
for r in "${runs[@]}"; do
  read -r kind list _ _ <<<"$r"
  [[ -n ${seen[$kind.$list]:-} ]] && continue
  seen[$kind.$list]=1
  [[ $kind == tb ]] && queue+=("build $kind.$list") || units+=("build $kind.$list")
done
queue+=("${units[@]}")
# A planted fault runs only against a test of this list, whose run shows that the
# unmodified image passes it. Any other row is left without a result, which fails.
if [[ -n $mutants ]]; then
  mkdir -p "$mutants"
  rm -f "$mutants"/*.result
  declare -A listed
  for r in "${runs[@]}"; do listed[$r]=1; done
  while read -r id image test; do
    [[ -n ${seen[$image]:-} ]] || continue
    if [[ -z ${listed[$test]:-} ]]; then
      echo "$id: $test is not a run of this list"
      continue
    fi
    queue+=("mutant $id $image")
  done < <(scripts/mutants.sh rows)
fi
for i in "${!runs[@]}"; do queue+=("run $i"); done
rm -f "$out"/done/* "$out"/building/* "$out"/cov/*.dat

logs=()
for i in "${!runs[@]}"; do
  read -r kind list test seed <<<"${runs[$i]}"
  name="$kind/$list/$test/$seed"
  logs+=("$out/${name//\//_}.log")
  rm -f "${logs[$i]}.status"
done

# wall and CPU seconds of one job, which runs in its own subshell
timed() {
  local label=$1 start=$SECONDS cpu file=$out/building/times.$BASHPID
  shift
  "$@"
  # times must run in this shell, not in a command substitution, to see the job's children
  times >"$file"
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); cpu += part[1] * 60 + part[2] } }
    END { printf "%d", cpu }' "$file")
  rm -f "$file"
  printf '%s\t%s\t%s\n' "$((SECONDS - start))" "$cpu" "$label" >>"$out/times.txt"
}

: >"$out/times.txt"
while ((${#queue[@]} > 0)); do
  started=0
  for q in "${!queue[@]}"; do
    read -r what arg image <<<"${queue[$q]}"
    # a planted fault waits for the unmodified image, whose objects the compiler cache holds
    [[ $what == mutant && ! -f $out/done/$image ]] && continue
    if [[ $what == run ]]; then
      read -r kind list test seed <<<"${runs[$arg]}"
      [[ -f $out/done/$kind.$list ]] || continue
      timed "run $kind.$list $test $seed" run_one "$kind" "$list" "$test" "$seed" "${logs[$arg]}" &
    elif [[ $what == build ]]; then
      # top-level images take most memory and time, so at most TOP_BUILDS of them build at once
      if [[ $arg == tb.* ]]; then
        shopt -s nullglob
        building=("$out"/building/tb.*)
        shopt -u nullglob
        ((${#building[@]} >= top_builds)) && continue
        touch "$out/building/$arg"
      fi
      timed "build $arg" build "$arg" &
    else
      timed "mutant $arg" scripts/mutants.sh one "$mutants" "$arg" &
    fi
    unset "queue[$q]"
    queue=("${queue[@]}")
    started=1
    break
  done
  running=$(jobs -rp | wc -l)
  ((started == 0 && running == 0)) && break
  ((started == 0 || running >= jobs)) && wait -n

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
  elif [[ -f $known ]] && grep -q "^$kind $list $test $seed " "$known"; then
    expected=$((expected + 1))
    echo "XFAIL $name (known issue, see $known)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $log)"
    tail -5 "$log"
  fi
done

# job seconds by kind, for the CI time
awk -F'\t' '{ split($3, word, " "); kind = word[1];
  if (kind != "mutant") kind = kind (word[2] ~ /^tb\./ ? " top" : " unit");
  wall[kind] += $1; cpu[kind] += $2; count[kind]++; if ($2 > most[kind]) { most[kind] = $2; name[kind] = $3 } }
  END { for (k in wall) printf "time %s: %d jobs, %d s wall, %d s cpu, longest %s (%d s cpu)\n",
    k, count[k], wall[k], cpu[k], name[k], most[k] }' "$out/times.txt" | sort

echo "known failures: $expected"
echo "$passed passed, $failed failed"
status=0
((failed == 0)) || status=1
if [[ -n $mutants ]]; then
  scripts/mutants.sh summary "$mutants" || status=1
fi
exit $status
