#!/usr/bin/env bash
# applies each mutant in the table to its own copy of the tree and runs the test named for it
# usage: dv/mutants/run.sh [TABLE]
set -u
table=${1:-dv/mutants/mutants.tsv}
root=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
results=$root/results.txt
[ "$table" = dv/mutants/mutants.tsv ] || results=$root/$(basename "$table" .tsv).txt
mkdir -p "$root"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 source=$7
  local dir=$root/$id

  # an equivalent mutant reruns its proof in place of a test
  if [[ $test == "equivalent, proved by "* ]]; then
    mkdir -p "$root/equiv"
    if bash "${test#equivalent, proved by }" "$id" >"$root/equiv/$id.log" 2>&1; then
      echo "$id EQUIVALENT ${test#equivalent, proved by }"
    else
      echo "$id NO-RESULT proof failed ($root/equiv/$id.log)"
    fi
    return
  fi

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv tools Makefile "$dir/"

  # the drawn line is found by its text, since edits above it move its number; a moved line
  # whose text stands more than once in the file gives no result, because the nearest copy may
  # not be the drawn one: the table's number is then brought up to date by hand
  if [ "$(sed -n "${line}p" "$dir/$file" | sed 's/^ *//')" != "$source" ]; then
    line=$(grep -n -F -x -- "$source" <(sed 's/^ *//' "$dir/$file") | cut -d: -f1)
    if [ "$(printf '%s\n' "$line" | grep -c .)" -gt 1 ]; then
      echo "$id NO-RESULT line moved and its text is not unique ($file)"
      return
    fi
  fi
  if [ -z "$line" ] || ! sed -n "${line}p" "$dir/$file" | grep -q -F -- "$old"; then
    echo "$id NO-RESULT line gone ($file)"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" awk '
    NR == ENVIRON["LINE"] && !done {
      i = index($0, ENVIRON["OLD"])
      if (i > 0) {
        $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
        done = 1
      }
    }
    { print }' "$dir/$file" >"$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"

  make -C "$dir" --no-print-directory "run-$test" TEST_DIR=build/test >"$dir/make.log" 2>&1
  local log=$dir/build/test/$test.log
  local rc
  rc=$(cat "$dir/build/test/$test.rc" 2>/dev/null || echo missing)

  # a build error or crash is no result, never a kill
  if [ -f "$log" ] && [ "$rc" != 0 ] && grep -q -E '^(FAIL |ERROR: )' "$log"; then
    echo "$id KILLED by $test: $(grep -m1 -E '^(FAIL |ERROR: )' "$log" | cut -c1-100)"
  elif [ -f "$log" ] && [ "$rc" = 0 ] && grep -q '^PASS ' "$log"; then
    echo "$id SURVIVED $test"
  else
    echo "$id NO-RESULT $test (exit $rc)"
  fi
}
export -f run_one
export root

grep -v -E '^(#|id\b)' "$table" | awk -F '\t' 'NF >= 8 { print }' |
  while IFS=$'\t' read -r id file line class old new test source; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$source"
  done |
  xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ >"$results"

sort -n "$results"

# a survivor passes only when waived in the table or listed as a known issue; no result never passes
known=dv/tests/known_issues.txt
killed=0
equivalent=0
excused=0
failed=0
while read -r id verdict _; do
  if [ "$verdict" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$verdict" = EQUIVALENT ]; then
    equivalent=$((equivalent + 1))
  elif [ "$verdict" = SURVIVED ] && { grep -q "^# waived $id:" "$table" || grep -q "^mutant-$id[[:space:]]" "$known"; }; then
    excused=$((excused + 1))
  else
    failed=$((failed + 1))
  fi
done <"$results"
echo "$killed killed, $equivalent proved equivalent, $excused survived as waived or known issues, $failed failed"
[ "$failed" -eq 0 ]
