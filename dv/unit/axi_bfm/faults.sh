#!/bin/sh
# ============================================================================
# faults.sh : expected-fail runs of the protocol checkers
# ============================================================================
# Usage: dv/unit/axi_bfm/faults.sh <bench build folder holding sim>
set -u
dir=$(cd "$1" && pwd)
status=0

for pair in aw_hold:u_axi4_checker.a_aw_hold \
            ar_stable:u_axi4_checker.a_ar_stable \
            wlast:u_axi4_checker.a_wlast \
            rlast:u_axi4_checker.a_rlast \
            bid:u_axi4_checker.a_b_requested \
            read_limit:u_axi4_checker.a_read_limit \
            cross4k:u_axi4_checker.a_ar_4k \
            valid_in_reset:u_axi4_checker.a_reset_quiet \
            lite_b:u_axil_checker.a_b_hold; do
  fault=${pair%%:*}
  label=${pair#*:}
  log=$dir/fault-$fault.log

  # The run must stop, and on the named assertion
  if (cd "$dir" && ./sim +fault="$fault" +outdir="$dir" > "$log" 2>&1); then
    echo "FAIL fault $fault: run passed"
    status=1
  elif grep -q "Assertion failed in .*\.$label:" "$log"; then
    echo "PASS fault $fault: $label fired"
  else
    echo "FAIL fault $fault: $label did not fire"
    status=1
  fi
done

exit $status
