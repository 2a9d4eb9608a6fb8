#!/usr/bin/env bash
# draws mutant lines once with shuf and picks each fault from a fixed operator list
# usage: dv/mutants/draw.sh CONTROL_COUNT DATA_COUNT [FILES...] >> dv/mutants/mutants.tsv
# lines already in the table are not drawn again
set -eu
control_count=$1
data_count=$2
shift 2
table=dv/mutants/mutants.tsv
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
yes velankanni | head -c 65536 >"$seed_file"

# operators in order of preference: old, new
operators=(
  '==' '!='
  '!=' '=='
  '&&' '||'
  '||' '&&'
  ' & ' ' | '
  ' | ' ' & '
  "+ 1'b1" "- 1'b1"
  ' < ' ' <= '
  ' >= ' ' > '
  "1'b1;" "1'b0;"
  "1'b0;" "1'b1;"
  '(!' '('
)

candidates() {
  grep -n -H -E "==|!=|&&|\|\||[^<]< |>=| & | \| |1'b[01];|\(!" "$@" |
    grep -v -E ':[0-9]+:\s*(//|input|output|wire|reg|localparam|parameter|integer|`)' |
    grep -v -E '\$(display|error|fatal)' |
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      if ! awk -F '\t' -v f="$file" -v l="${rest%%:*}" '$2 == f && $3 == l { found = 1 } END { exit !found }' "$table" 2>/dev/null; then
        printf '%s\n' "$hit"
      fi
    done
}

pick() {
  local class=$1
  shift
  local pattern='valid|ready|state|grant|busy|credit|pend|hold|stall|empty|full|_en'
  if [ "$class" = control ]; then
    candidates "$@" | grep -E "$pattern"
  else
    candidates "$@" | grep -v -E "$pattern"
  fi
}

for class in control data; do
  count=$control_count
  [ "$class" = data ] && count=$data_count
  pick "$class" "$@" | shuf -n "$count" --random-source="$seed_file" |
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      line=${rest%%:*}
      text=${rest#*:}
      for ((i = 0; i < ${#operators[@]}; i += 2)); do
        old=${operators[i]}
        new=${operators[i + 1]}
        if [[ "$text" == *"$old"* ]]; then
          printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$class" "$old" "$new" "-"
          break
        fi
      done
    done
done
