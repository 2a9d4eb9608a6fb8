#!/bin/sh
# usage: covers.sh MERGED_DAT
# lists every cover property of the bound checkers as hit or missed, with its instance and count,
# and fails when one is missed
dat=$1
[ -f "$dat" ] || { echo "covers: no coverage data"; exit 1; }
awk '
  /^C / && index($0, "v_user/") {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, field, "\001")
    name = ""
    for (i = 2; i <= n; i++) if (substr(field[i], 1, 2) == "h\002") name = substr(field[i], 3)
    if (name == "" || count !~ /^[0-9]+$/) { print "covers: unparsed point " key; bad = 1; next }
    total++
    if (count > 0) { hit++; print "hit  " name " " count } else print "MISS " name
  }
  END {
    if (bad || total == 0) { print "covers: no cover points read"; exit 1 }
    printf "cover points: %d of %d hit\n", hit, total
    if (hit < total) exit 1
  }' "$dat"
