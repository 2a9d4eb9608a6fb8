#!/bin/sh
# usage: summary.sh LOG_DIR KNOWN_ISSUES TEST...
# a test passes when its log ends with its own PASS line and the simulator exited 0
dir=$1
known=$2
shift 2
passed=0
failed=0
unexpected=0
for t in "$@"; do
  log=$dir/$t.log
  rc=$(cat "$dir/$t.rc" 2>/dev/null || echo missing)
  listed=0
  if [ -f "$known" ] && grep -q "^$t[[:space:]]" "$known"; then listed=1; fi
  if [ -f "$log" ] && [ "$rc" = 0 ] && grep -q "^PASS " "$log" && ! grep -q "^FAIL " "$log"; then
    passed=$((passed + 1))
    if [ $listed = 1 ]; then
      echo "PASS  $t (listed as a known issue: remove it from the list)"
    else
      echo "PASS  $t"
    fi
  else
    failed=$((failed + 1))
    why=$(grep -m1 -E "^FAIL |ERROR" "$log" 2>/dev/null | cut -c1-150)
    [ -f "$log" ] || why="no log"
    [ -z "$why" ] && why="simulator exit code $rc, no PASS line"
    if [ $listed = 1 ]; then
      echo "KNOWN $t: $why"
    else
      echo "FAIL  $t: $why"
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]
