#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."

build="${1:-build/corr}"
tests="bpsk start commit slew blank tic boc overrun limits miss mixed"
failed=0

for engines in 1 2 16; do
  dir="$build/e$engines"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0 \
      --top-module svr_corr_tb -GEngines="$engines" -f dv/unit/corr/svr_corr_tb.f \
      -Mdir "$dir" -o svr_corr_tb >"$dir/build.log" 2>&1; then
    echo "FAIL build engines=$engines (see $dir/build.log)"
    failed=1
    continue
  fi
  for test in $tests; do
    log="$dir/$test.log"
    "$dir/svr_corr_tb" +test="$test" +seed=1 +verilator+error+limit+1000000 >"$log" 2>&1
    status=$?
    verdict=PASS
    grep -q "^RESULT PASS" "$log" || verdict=FAIL
    [ "$status" -eq 0 ] || verdict=FAIL

    # The overrun and missing-word assertions must fire exactly as often as the
    # model predicts, and no other assertion may fire.
    for name in a_no_overrun a_window_word_present; do
      expected=$(sed -n "s/^EXPECT $name \([0-9]*\)$/\1/p" "$log")
      seen=$(grep -c "Assertion failed in .*\.$name:" "$log")
      if [ -z "$expected" ] || [ "$seen" -ne "$expected" ]; then
        verdict=FAIL
        echo "  $name fired $seen times, expected ${expected:-unknown}"
      fi
    done
    others=$(grep "Assertion failed" "$log" | grep -cv "\.a_no_overrun:\|\.a_window_word_present:")
    if [ "$others" -ne 0 ]; then
      verdict=FAIL
      echo "  $others other assertion failures"
    fi

    echo "$verdict engines=$engines test=$test"
    [ "$verdict" = PASS ] || failed=1
  done
done
exit $failed
