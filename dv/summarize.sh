#!/bin/sh
# Counts test results; a test without a PASS file fails, a known issue is reported but not fatal.
dir=$1
known=$2
shift 2
pass=0
fail=0
fatal=0
for t in "$@"; do
  if [ -f "$dir/$t.result" ] && [ "$(cat "$dir/$t.result")" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    if grep -qx "$t" "$known" 2>/dev/null; then
      echo "known issue: $t failed"
    else
      echo "FAILED: $t"
      fatal=1
    fi
  fi
done
echo "$pass passed, $fail failed"
exit $fatal
