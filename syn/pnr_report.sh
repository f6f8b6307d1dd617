#!/usr/bin/env bash
# Prints the sign-off figures of each laid-out design from its pnr_check.log and
# fails unless every one was run and is clean.
# Usage: syn/pnr_report.sh <pnr folder> <design>...
set -u
out=$1
shift
status=0
printf '%-16s %7s %9s %6s %5s %9s %9s %9s %9s  %s\n' design cells "area um2" routed drc \
  "WC setup" "WC hold" "BC setup" "BC hold" result
for design in "$@"; do
  log=$out/$design/logs/asap7/${design}_reduced/base/pnr_check.log
  if [ ! -f "$log" ]; then
    printf '%-16s %s\n' "$design" "not run"
    status=1
    continue
  fi
  awk -v design="$design" '
    /^cells: [0-9]+$/ { cells = $2 }
    /^area: [0-9.]+$/ { area = $2 }
    /^routed: (yes|no)$/ { routed = $2 }
    /^drc: [0-9]+$/ { drc = $2 }
    /^corner (WC|BC): setup -?[0-9.]+ ps, hold -?[0-9.]+ ps$/ {
      corner = substr($2, 1, 2); setup[corner] = $4; hold[corner] = $7
    }
    /^pnr: / { result = substr($0, 6) }
    END {
      if (result == "") result = "no result in " FILENAME
      if (result == "clean" && (cells == "" || area == "" || routed == "" || drc == "" ||
          !("WC" in setup) || !("BC" in setup))) result = "unparsed " FILENAME
      printf "%-16s %7s %9s %6s %5s %9s %9s %9s %9s  %s\n", design, cells, area, routed, drc,
        setup["WC"], hold["WC"], setup["BC"], hold["BC"], result
      exit result != "clean"
    }' "$log" || status=1
done
exit $status
