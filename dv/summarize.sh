#!/bin/sh
# A test without a PASS result fails the count unless a line of the known-issues file starts with
# its name.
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
    if awk -v name="$t" '$1 == name { found = 1 } END { exit !found }' "$known" 2>/dev/null; then
      echo "known issue: $t failed"
    else
      echo "FAILED: $t"
      fatal=1
    fi
  fi
done
echo "$pass passed, $fail failed"
exit $fatal
