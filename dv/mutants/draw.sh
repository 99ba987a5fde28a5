#!/usr/bin/env bash
# Draw mutant lines from one unit
#
# Usage: dv/mutants/draw.sh UNIT COUNT [PATTERN] [BASE]
# Draws COUNT lines of rtl/UNIT/PATTERN.sv (PATTERN defaults to *, for a folder shared by units)
# that no row holds yet, and with a git revision BASE only lines added or changed since it,
# picks one fault on each from
# the operator list below, and appends the rows to dv/mutants/mutants.tsv with no test named.
# Operators: == and != swapped, && and || swapped, & and | swapped, + and - swapped, < to <=,
# > to >=, >= to >, 1'b0 and 1'b1 swapped, ! or ~ dropped, and the arms of a ternary swapped.
set -euo pipefail

unit=$1
count=$2
table=dv/mutants/mutants.tsv
pattern=${3:-*}
base=${4:-}
files=$(ls rtl/"$unit"/$pattern.sv)

# List the lines of a file added or changed since BASE, or every line without one
changed_lines() {
  if [ -z "$base" ]; then
    awk '{ print NR }' "$1"
  else
    git diff -U0 "$base" -- "$1" | awk '/^@@/ { split($3, span, ","); start = substr(span[1], 2)
      count = (span[2] == "") ? 1 : span[2]; for (k = 0; k < count; k++) print start + k }'
  fi
}

# Stream of bytes fixed by a seed, so that draws repeat
random_source() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass "pass:$1" </dev/zero 2>/dev/null
}

# List every fault of a line as old text, new text and 1-based position, split by \037
faults() {
  awk -v text="$1" '
    function emit(old, new, at) { if (substr(code, at, length(old)) == old) print old "\037" new "\037" at }
    BEGIN {
      code = text
      sub(/\/\/.*/, "", code)
      n = length(code)
      depth = 0
      for (i = 1; i <= n; i++) {
        c = substr(code, i, 1); prev = substr(code, i - 1, 1); next1 = substr(code, i + 1, 1)
        two = substr(code, i, 2)
        if (c == "[") depth++
        if (c == "]") depth--
        if (two == "==" && prev !~ /[=!<>]/ && substr(code, i + 2, 1) != "=") { emit("==", "!=", i); i++; continue }
        if (two == "!=" && substr(code, i + 2, 1) != "=") { emit("!=", "==", i); i++; continue }
        if (two == "&&") { emit("&&", "||", i); i++; continue }
        if (two == "||") { emit("||", "&&", i); i++; continue }
        if (two == ">=" && prev !~ /[>=-]/) { emit(">=", ">", i); i++; continue }
        if (two == "<=" || two == "<<" || two == ">>" || two == "->" || two == "=>") { i++; continue }
        if (substr(code, i, 4) == "1'\''b1") { emit("1'\''b1", "1'\''b0", i); i += 3; continue }
        if (substr(code, i, 4) == "1'\''b0") { emit("1'\''b0", "1'\''b1", i); i += 3; continue }
        if (c == "<" && next1 != "=" && prev != "<") emit("<", "<=", i)
        if (c == ">" && next1 != "=" && prev !~ /[>=-]/) emit(">", ">=", i)
        if (c == "!" && next1 != "=") emit("!", "", i)
        if (c == "~" && next1 !~ /[&|^]/) emit("~", "", i)
        if (c == "&" && next1 != "&" && next1 != "=" && prev != "&") emit("&", "|", i)
        if (c == "|" && next1 !~ /[|=-]/ && prev != "|") emit("|", "&", i)
        if (depth == 0 && c == "+" && next1 !~ /[+:=]/ && prev != "+") emit("+", "-", i)
        if (depth == 0 && c == "-" && next1 !~ /[-:>=]/ && prev != "-") emit("-", "+", i)
        if (c == "?") {
          # Swap the arms of a ternary that fits on the line
          level = 0; colon = 0
          for (j = i + 1; j <= n; j++) {
            d = substr(code, j, 1)
            if (d ~ /[([{]/) level++
            else if (d ~ /[)\]}]/) { if (level == 0) break; level-- }
            else if (level == 0 && d == ":" && !colon) colon = j
            else if (level == 0 && (d == "," || d == ";" || d == "?")) break
          }
          if (colon) {
            first = substr(code, i + 1, colon - i - 1); second = substr(code, colon + 1, j - colon - 1)
            gsub(/^ +| +$/, "", first); gsub(/^ +| +$/, "", second)
            if (first != second) emit(first " : " second, second " : " first, index(code, "? " first) + 2)
          }
        }
      }
    }'
}

# Collect lines that are code and hold a fault
candidates() {
  for file in $files; do
    awk -v file="$file" '
      NR == FNR { wanted[$1] = 1; next }
      !(FNR in wanted) { next }
      /\/\*/ { comment = 1 }
      comment { if (/\*\//) comment = 0; next }
      /^[ \t]*(\/\/|$)/ { next }
      /^[ \t]*(input|output|inout|logic|wire|reg|bit|int|integer|parameter|localparam|typedef|import|module|endmodule|interface|endinterface|package|endpackage|genvar|function|endfunction|task|endtask|modport|struct|enum|`)/ { next }
      /^[ \t]*(end|begin|else|endcase|endgenerate|end else|end else begin|else begin)([ \t]*:[ \t]*[A-Za-z_0-9]+)?[ \t]*$/ { next }
      { print file "\t" FNR }' <(changed_lines "$file") "$file"
  done | while IFS=$'\t' read -r file line; do
    if ! awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l { found = 1 } END { exit !found }' "$table" &&
      [ -n "$(faults "$(sed -n "${line}p" "$file")")" ]; then
      printf '%s\t%s\n' "$file" "$line"
    fi
  done
}

# Take the shortest span around the change that is unique on the line and ends on whole words
fragment() {
  awk -v text="$1" -v at="$2" -v old="$3" -v new="$4" '
    function word(c) { return c ~ /[A-Za-z0-9_]/ }
    function times(s,   count, rest, k) {
      count = 0; rest = text
      while ((k = index(rest, s)) > 0) { count++; rest = substr(rest, k + 1) }
      return count
    }
    function fits(left, right,   span) {
      span = substr(text, left, right - left)
      return left >= 1 && right <= n + 1 && times(span) == 1 &&
        !(left > 1 && word(substr(text, left - 1, 1)) && word(substr(text, left, 1))) &&
        !(right <= n && word(substr(text, right, 1)) && word(substr(text, right - 1, 1))) &&
        substr(text, left, 1) != " " && substr(text, right - 1, 1) != " "
    }
    BEGIN {
      indent = match(text, /[^ ]/) - 1
      text = substr(text, indent + 1); at -= indent
      sub(/ +$/, "", text)
      n = length(text)
      for (extra = 0; extra <= n; extra++)
        for (before = 0; before <= extra; before++) {
          left = at - before; right = at + length(old) + extra - before
          if (fits(left, right)) {
            printf "%s\t%s%s%s\n", substr(text, left, right - left), substr(text, left, before), new,
              substr(text, at + length(old), right - at - length(old))
            exit
          }
        }
    }'
}

last=$(awk -F'\t' 'NR > 1 { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")
drawn=$(candidates | shuf -n "$count" --random-source=<(random_source "ldn-mutants-$unit"))
[ -n "$drawn" ] || { echo "no lines left to draw in rtl/$unit"; exit 1; }

while IFS=$'\t' read -r file line; do
  text=$(sed -n "${line}p" "$file")
  pick=$(faults "$text" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  IFS=$'\037' read -r old new at <<<"$pick"
  last=$((last + 1))
  id=$(printf 'M%03d' "$last")
  printf '%s\t%s\t%s\t%s\t\n' "$id" "$file" "$line" "$(fragment "$text" "$at" "$old" "$new")" >>"$table"
  echo "drew $id: $file:$line"
done <<<"$drawn"
