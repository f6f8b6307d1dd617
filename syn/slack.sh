#!/usr/bin/env bash
# Prints the worst setup slack of a report of syn/sta.tcl and fails when it is negative or
# when the report or its figure is missing.
set -u
report=$1
line=$(grep -a -m 1 "^worst slack max " "$report" 2>/dev/null)
if [ -z "$line" ]; then
  echo "worst slack: none in $report"
  exit 1
fi
echo "$line"
slack=${line#worst slack max }
if ! [[ $slack =~ ^-?[0-9]+$ ]]; then
  echo "worst slack: not a figure in $report"
  exit 1
fi
if [ "$slack" -lt 0 ]; then
  echo "worst slack: negative"
  exit 1
fi
