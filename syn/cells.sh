#!/usr/bin/env bash
# Prints the cell count of a Yosys stat report and, given a limit, fails at or above it.
set -eu
report=$1
limit=${2:-}
# the total of a hierarchical report follows its hierarchy header, a flat report has one count
cells=$(awk '/=== design hierarchy ===/ { top = 1; n = "" }
  (top || !seen) && /cells$|Number of cells/ { n = $NF ~ /^[0-9]+$/ ? $NF : $1; seen = !top }
  END { print n }' "$report")
if [ -z "$cells" ]; then
  echo "cells: no count in $report" >&2
  exit 1
fi
echo "cells: $cells"
if [ -n "$limit" ] && [ "$cells" -ge "$limit" ]; then
  echo "cells: at or over the limit of $limit"
  exit 1
fi
