#!/usr/bin/env bash
# Planted faults for mutation testing. These are deliberate test bugs, each
# applied to a copy of the repository, never to the product.
#   draw N UNIT...  add N rows drawn with shuf from the units' RTL lines,
#                   CONTROL=<n> of them control rows (half by default)
#   run [DIR [ID...]]  apply each row of an enabled unit (or only the listed
#                   rows) to a copy and run its test
#   rows, one DIR ID, summary DIR  the same run split up, for a shared job queue
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
source "$root/scripts/verilator_env.sh"
table=$root/dv/mutants/table.tsv
enabled=$root/dv/mutants/enabled.txt

# fixed operator list
from_ops=('&&' '||' '==' '!=' ' + 1' ' - 1' '>=' ' < ' "1'b1" "1'b0" ' & ' ' | ' '(!' '~')
to_ops=('||' '&&' '!=' '==' ' - 1' ' + 1' '>' ' <= ' "1'b0" "1'b1" ' | ' ' & ' '(' '')

default_test() {
  case $1 in
    rat) echo "unit_rat full all 1" ;;
    freelist) echo "unit_freelist full all 1" ;;
    ras) echo "unit_ras full all 1" ;;
    iq | iq_int) echo "unit_iq_int full all 1" ;;
    iq_mem | replay) echo "unit_iq_mem full all 1" ;;
    iq_fp) echo "unit_iq_fp full all 1" ;;
    *) echo "tb full smoke 1" ;;
  esac
}

# rtl files of a unit; the integer queue leaves the memory and FP schedulers to
# their own units, and the retry sequencer is not part of the replay unit
unit_files() {
  local unit=$1 f
  for f in "$root"/rtl/wb_"$unit".sv "$root"/rtl/wb_"$unit"_*.sv; do
    [[ -f $f ]] || continue
    case $unit:${f##*/} in
      iq:wb_iq_mem*.sv | iq:wb_iq_fp*.sv | replay:wb_replay_retry.sv) continue ;;
    esac
    echo "$f"
  done
}

draw() {
  local count=$1
  shift
  local candidates shuffled
  candidates=$(mktemp)
  shuffled=$(mktemp)
  for unit in "$@"; do
    for f in $(unit_files "$unit"); do
      awk -v file="${f#"$root"/}" -v unit="$unit" '
        /`ifndef SYNTHESIS/ { skip = 1 }
        /`endif/ { skip = 0 }
        !skip && !/^[[:space:]]*\/\// && !/assert|assume|cover|\$/ {
          kind = ($0 ~ /if \(|\? |&&|\|\||!/) ? "control" : "data"
          print kind "\t" unit "\t" file "\t" $0
        }' "$f"
    done
  done >"$candidates"
  shuf --random-source=<(yes wabash) "$candidates" >"$shuffled"

  local id
  id=$(cut -f1 "$table" 2>/dev/null | grep '^m' | tr -d m | sort -n | tail -1)
  id=$((10#${id:-0}))
  # CONTROL sets how many of the N rows are control rows, to keep the table at half
  local want_control=${CONTROL:-$(((count + 1) / 2))}
  local want_data=$((count - want_control))
  while IFS=$'\t' read -r kind unit file text; do
    if [[ $kind == control ]]; then
      ((want_control > 0)) || continue
    else
      ((want_data > 0)) || continue
    fi
    cut -f5 "$table" "${table%/*}/removed.tsv" 2>/dev/null | grep -qxF -- "$text" && continue
    [[ $(grep -cxF -- "$text" "$root/$file") == 1 ]] || continue
    for i in "${!from_ops[@]}"; do
      local from=${from_ops[$i]} to=${to_ops[$i]}
      if [[ $text == *"$from"* ]]; then
        id=$((id + 1))
        printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" \
          "$text" "${text/"$from"/"$to"}" "$(default_test "$unit")" >>"$table"
        if [[ $kind == control ]]; then
          want_control=$((want_control - 1))
        else
          want_data=$((want_data - 1))
        fi
        break
      fi
    done
  done <"$shuffled"
  rm -f "$candidates" "$shuffled"
}

one() {
  local out=$1 id=$2 unit kind file old new test
  IFS=$'\t' read -r _ unit kind file old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  if [[ $(grep -cxF -- "$old" "$copy/$file") != 1 ]]; then
    echo "$id: line gone from $file" >"$out/$id.result"
    return
  fi
  OLD="$old" NEW="$new" perl -pi -e '$_ = "$ENV{NEW}\n" if $_ eq "$ENV{OLD}\n"' "$copy/$file"
  local tkind tlist tname tseed top tbf
  read -r tkind tlist tname tseed <<<"$test"
  if [[ $tkind == unit_* ]]; then
    top=tb_${tkind#unit_} tbf=dv/unit/${tkind#unit_}/tb.f
  else
    top=tb_top tbf=dv/tb/tb.f
  fi
  # a mutant must elaborate in the project's own flow before it is run
  if ! (cd "$copy" && slang -q -f "rtl/wb_$tlist.f" --top wb_top >build.log 2>&1); then
    echo "$id: does not build" >"$out/$id.result"
    return
  fi
  # built like the test image, so the compiler cache supplies every object but the mutated ones
  if ! (cd "$copy" && verilate "$tkind" -f "rtl/wb_$tlist.f" -f "$tbf" --top-module "$top" \
      -Mdir obj >build.log 2>&1); then
    echo "$id: does not build" >"$out/$id.result"
    return
  fi
  # an rv_* test reads its program and spike log from the copy's build/rv
  if [[ $tname == rv_* ]] && ! (cd "$copy" && SPIKE="$root/build/spike_venv/bin/spike" \
      scripts/rv_progs.sh build/rv >rv.log 2>&1); then
    echo "$id: does not build" >"$out/$id.result"
    return
  fi
  local status=0
  (cd "$copy" && limited obj/V"$top" +TEST="$tname" \
    +verilator+rand+reset+2 +verilator+seed+"$tseed" >run.log 2>&1) || status=$?
  if ((status == 124 || status == 137 || status == 152)); then
    echo "$id: time-out, not a kill" >"$out/$id.result"
  elif ((status == 0)) && grep -qE ': [1-9][0-9]* passed, 0 failed$' "$copy/run.log"; then
    echo "$id: survived ($unit, $file)" >"$out/$id.result"
  else
    echo "$id: killed by $test" >"$out/$id.result"
  fi
  rm -rf "$copy"
}

# enabled rows with the image each one modifies and its test, top-level rows first
# because they build longest
rows() {
  awk -F'\t' 'NR == FNR { on[$1] = 1; next }
    $1 ~ /^m/ && on[$2] { split($7, test, " "); print ($7 ~ /^tb / ? 0 : 1), $1, test[1] "." test[2], $7 }' \
    "$enabled" "$table" | sort -s -k1,1n | cut -d' ' -f2-
}

run() {
  local out=$1
  shift
  mkdir -p "$out"
  # a run of listed rows keeps the other rows' results, so the summary covers the table
  if (($# == 0)); then
    rm -f "$out"/*.result
    set -- $(rows | cut -d' ' -f1)
  else
    for id in "$@"; do rm -f "$out/$id.result"; done
  fi
  for id in "$@"; do
    one "$out" "$id" &
    while (($(jobs -rp | wc -l) >= ${JOBS:-$((($(nproc) + 1) / 2))})); do wait -n; done
  done
  wait
  summary "$out"
}

summary() {
  local out=$1
  local skipped
  skipped=$(awk -F'\t' 'NR == FNR { on[$1] = 1; next } $1 ~ /^m/ && !on[$2]' "$enabled" "$table" | wc -l)
  cat "$out"/*.result 2>/dev/null
  local killed survived timedout nobuild
  killed=$(cat "$out"/*.result 2>/dev/null | grep -c 'killed by')
  survived=$(cat "$out"/*.result 2>/dev/null | grep -c 'survived')
  timedout=$(cat "$out"/*.result 2>/dev/null | grep -c 'time-out')
  nobuild=$(cat "$out"/*.result 2>/dev/null | grep -c 'does not build\|line gone')
  # waivers.txt holds at most two equivalent survivors, open.txt the survivors
  # still waiting for a test, each listed with its reason in the README
  local waived=0 open=0 unlisted=0 missing=0
  for id in $(cat "$out"/*.result 2>/dev/null | grep 'survived' | cut -d: -f1); do
    if grep -q "^$id	" "$root/dv/mutants/waivers.txt" 2>/dev/null; then
      waived=$((waived + 1))
    elif grep -q "^$id	" "$root/dv/mutants/open.txt" 2>/dev/null; then
      open=$((open + 1))
    else
      unlisted=$((unlisted + 1))
      echo "$id: survivor not listed in waivers.txt or open.txt"
    fi
  done
  # a row that left no result was not run, which fails like a time-out
  for id in $(rows | cut -d' ' -f1); do
    [[ -f $out/$id.result ]] && continue
    missing=$((missing + 1))
    echo "$id: no result"
  done
  # a time-out decides nothing, so it fails the run like a mutant that does not build
  echo "mutants: $killed killed, $survived survived ($waived waived, $open open), $timedout timed out, $nobuild not built, $missing not run, $skipped not enabled"
  ((unlisted == 0 && waived <= 2 && nobuild == 0 && timedout == 0 && missing == 0))
}

case ${1:-} in
  draw) shift; draw "$@" ;;
  run)
    shift
    run "${1:-$root/build/mutants}" "${@:2}"
    ;;
  rows) rows ;;
  one) one "$2" "$3" ;;
  summary) summary "$2" ;;
  *) echo "usage: $0 draw N UNIT... | run [DIR [ID...]] | rows | one DIR ID | summary DIR" >&2; exit 2 ;;
esac
