#!/bin/sh
# ==============================================================================
# run_model.sh
# Run one model checker binary and judge its result
# ==============================================================================
#
# usage: run_model.sh VERIFIER LOG TIMEOUT pass
#        run_model.sh VERIFIER LOG TIMEOUT violates "PROPERTY"
#        run_model.sh VERIFIER LOG TIMEOUT asserts "MESSAGE"
#
# "violates" and "asserts" run a model with a rule changed that must still
# fail the named liveness property or assertion, so that the counterexample
# stays reproducible.

set -u

verifier=$1
log=$2
limit=$3
expect=$4
property=${5:-}

name=$(basename "$verifier" .verifier)

if [ ! -x "$verifier" ]; then
  echo "$name: FAIL, no verifier at $verifier"
  exit 1
fi

start=$(date +%s)
timeout "$limit" "$verifier" > "$log" 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))

# summary line printed by the verifier
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]* states, [0-9][0-9]* rules fired in [0-9][0-9]*s\)\.$/\1/p' "$log" | tail -n 1)
if [ "$status" -eq 124 ]; then
  echo "$name: FAIL, stopped after $limit s"
  exit 1
fi

if [ -z "$states" ]; then
  echo "$name: FAIL, exit $status and no state count in $log"
  exit 1
fi

case "$expect" in
  pass)
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "$name: pass, $states, $elapsed s wall"
      exit 0
    fi
    echo "$name: FAIL, exit $status ($states), see $log"
    grep -m 3 -E "failed|violated|not hit|error" "$log"
    exit 1
    ;;
  violates)
    if [ "$status" -eq 1 ] \
       && grep -q "liveness property \"$property\" violated" "$log"; then
      echo "$name: counterexample reproduced ($property), $states, $elapsed s wall"
      exit 0
    fi
    echo "$name: FAIL, expected \"$property\" to be violated, exit $status, see $log"
    exit 1
    ;;
  asserts)
    if [ "$status" -eq 1 ] \
       && grep -q "Assertion failed: .*: $property\$" "$log"; then
      echo "$name: counterexample reproduced ($property), $states, $elapsed s wall"
      exit 0
    fi
    echo "$name: FAIL, expected assertion \"$property\", exit $status, see $log"
    exit 1
    ;;
  *)
    echo "$name: FAIL, unknown expectation $expect"
    exit 1
    ;;
esac
