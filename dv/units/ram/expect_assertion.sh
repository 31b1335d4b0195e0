#!/usr/bin/env bash
set -u
log=$1
scope=$2
shift 2

if "$@" > "$log" 2>&1; then
    echo "FAIL: $* passed, expected the assertion $scope (log $log)"
    exit 1
fi

time=$(sed -n 's/^collision: .* at time \([0-9]*\)$/\1/p' "$log")
if [ -z "$time" ]; then
    echo "FAIL: no collision reported before the run stopped (log $log)"
    exit 1
fi

fired=$(grep -c "^\[$time\] %Error: [^ ]*hbv_ram_1r1w.sv:[0-9]*: Assertion failed in $scope: " "$log")
others=$(grep '%Error' "$log" | grep -v "Assertion failed in $scope: " | grep -vc 'Verilog \$stop')
if [ "$fired" -ne 1 ] || [ "$others" -ne 0 ]; then
    echo "FAIL: expected one failure of $scope at time $time and no other error (log $log):"
    grep '%Error' "$log"
    exit 1
fi
echo "$scope fired at time $time, as intended"
