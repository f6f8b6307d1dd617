#!/usr/bin/env bash
# Prints the cell count of a Yosys stat report and, given a limit, fails at or above it.
set -eu
report=$1
limit=${2:-}
cells=$(awk '/=== design hierarchy ===/ { top = 1 } top && /cells$|Number of cells/ { n = $NF ~ /^[0-9]+$/ ? $NF : $1 } END { print n }' "$report")
echo "cells: $cells"
if [ -n "$limit" ] && [ "$cells" -ge "$limit" ]; then
  echo "cells: at or over the limit of $limit"
  exit 1
fi
