#!/usr/bin/env bash
# Usage: scripts/coverage.sh [test-build-dir]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/test}
cd "$root"
status=0

shopt -s nullglob
data=("$out"/cov/*.dat)
if ((${#data[@]} == 0)); then
  echo "coverage: no data in $out/cov, so the check cannot run (make test writes it)"
  exit 1
fi
verilator_coverage --write "$out/coverage.dat" "${data[@]}" || exit 1
verilator_coverage --annotate "$out/annotate" "$out/coverage.dat" >/dev/null || exit 1

# A point is one line block or one branch arm of a source file. The instances and builds of
# a module share its points, and a point is covered when any of them reached it.
awk -v target=90 -v annotate="$out/annotate" '
  # an exclusion covers the lines from the first one holding its start text to the next one
  # holding its end text
  FILENAME == ARGV[1] {
    if (split($0, rule, "\t") < 4) next
    rules++
    rule_file[rules] = rule[1]
    rule_first[rules] = 0
    rule_last[rules] = -1
    number = 0
    while ((getline text < rule[1]) > 0) {
      number++
      if (!rule_first[rules] && index(text, rule[2])) rule_first[rules] = number
      if (rule_first[rules] && rule_last[rules] < 0 && index(text, rule[3])) rule_last[rules] = number
    }
    close(rule[1])
    if (!rule_first[rules] || rule_last[rules] < 0) {
      printf "coverage: exclusion %s \"%s\" matches no lines\n", rule[1], rule[2]
      broken = 1
    }
    next
  }

  /^C / {
    count = $NF
    text = $0
    sub(/^C \047/, "", text)
    sub(/\047 [0-9]+$/, "", text)
    n = split(text, field, "\001")
    delete value
    for (i = 1; i <= n; i++) {
      split(field[i], pair, "\002")
      value[pair[1]] = pair[2]
    }
    file = value["f"]
    if (file !~ /^rtl\//) next
    key = file SUBSEP value["l"] SUBSEP value["n"] SUBSEP value["t"] SUBSEP value["o"]
    if (!(key in point)) {
      point[key] = 0
      type[key] = value["t"]
      unit[key] = file
      line[key] = value["l"]
    }
    if (count > 0) point[key] = 1
  }

  function excluded(key,    r) {
    for (r = 1; r <= rules; r++)
      if (unit[key] == rule_file[r] && line[key] >= rule_first[r] && line[key] <= rule_last[r])
        return 1
    return 0
  }

  function pct(hit, all) { return all ? 100 * hit / all : 100 }

  END {
    for (key in point) {
      if (excluded(key)) { skipped[type[key]]++; continue }
      name = unit[key]
      files[name] = 1
      total[name, type[key]]++
      hit[name, type[key]] += point[key]
    }
    printf "%-30s %16s %16s\n", "module", "lines", "branches"
    n = asorted(files)
    for (i = 1; i <= n; i++) {
      name = order[i]
      printf "%-30s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d\n", name,
        pct(hit[name, "line"], total[name, "line"]), hit[name, "line"], total[name, "line"],
        pct(hit[name, "branch"], total[name, "branch"]), hit[name, "branch"], total[name, "branch"]
      lines += total[name, "line"]; lines_hit += hit[name, "line"]
      branches += total[name, "branch"]; branches_hit += hit[name, "branch"]
    }
    printf "%-30s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d\n", "total", pct(lines_hit, lines), lines_hit,
      lines, pct(branches_hit, branches), branches_hit, branches
    printf "excluded: %d line and %d branch points\n", skipped["line"], skipped["branch"]
    if (lines == 0 || branches == 0) {
      print "coverage: no RTL points in the data, so the check cannot run"
      exit 1
    }
    printf "MEASURE coverage: lines %.1f%% (%+.1f against %d%%), branches %.1f%% (%+.1f against %d%%)\n",
      pct(lines_hit, lines), pct(lines_hit, lines) - target, target,
      pct(branches_hit, branches), pct(branches_hit, branches) - target, target
    if (pct(lines_hit, lines) < target || pct(branches_hit, branches) < target) {
      printf "coverage below the %d%% target, uncovered points in %s\n", target, annotate
      broken = 1
    }
    exit broken
  }

  function asorted(set,    count, name, i, j, swap) {
    count = 0
    for (name in set) order[++count] = name
    for (i = 1; i <= count; i++)
      for (j = i + 1; j <= count; j++)
        if (order[j] < order[i]) { swap = order[i]; order[i] = order[j]; order[j] = swap }
    return count
  }
' dv/tests/coverage_exclusions.txt "$out/coverage.dat" || status=1

# cover statements of dv/tb/tb_cover.sv, each with its count over all runs and builds
awk '
  /^C / && index($0, "\001t\002user\001") && index($0, "\001f\002dv/tb/tb_cover.sv\001") {
    count = $NF
    name = $0
    sub(/.*\001h\002/, "", name)
    sub(/\047 [0-9]+$/, "", name)
    sub(/\001.*/, "", name)
    sub(/^tb_top\.u_cover\./, "", name)
    gsub(/__DOT__/, ".", name)
    hits[name] += count
  }
  END {
    for (name in hits) {
      printf "cover %-40s %d\n", name, hits[name]
      points++
      if (hits[name] == 0) missed++
    }
    if (points == 0) {
      print "cover points: none in the data, so the check cannot run"
      exit 1
    }
    printf "cover points: %d of %d reached\n", points - missed, points
    exit missed > 0
  }
' "$out/coverage.dat" | sort || status=1
exit $status
