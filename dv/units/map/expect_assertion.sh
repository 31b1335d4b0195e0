#!/usr/bin/env bash
set -u
log=$1
scope=$2
shift 2

finish() {
    echo "$1"
    if [ "$2" -eq 0 ]; then echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; fi
    exit "$2"
}

if "$@" > "$log" 2>&1; then
    finish "FAIL: $* passed, expected the assertion $scope (log $log)" 1
fi

fired=$(grep -c "%Error: [^ ]*: Assertion failed in $scope: " "$log")
others=$(grep '%Error' "$log" | grep -v "Assertion failed in $scope: " | grep -vc 'Verilog \$stop')
if [ "$fired" -ne 1 ] || [ "$others" -ne 0 ]; then
    grep -e '%Error' -e '^FAIL' "$log"
    finish "FAIL: expected one failure of $scope and no other error (log $log)" 1
fi
finish "$scope fired, as intended" 0
