#!/usr/bin/env bash
# usage: dv/mutants/realign.sh [--raw] [--write] [--drop-gone] [--from commit] table [id]
# finds the line of every row of the mutant table in the current source and prints one line
# per row: id, status, file, recorded line, found line, detail. A row's recorded line is
# carried through the changes of its file since the commit that last wrote the table (or
# --from), and taken if it still holds the old text. Otherwise the occurrence of the old text
# nearest to that place is taken. status is same, moved, gone (the text or the file is gone)
# or ambiguous (two occurrences are equally near, or rows with the same text cross).
# --write rewrites the line numbers of moved rows, --drop-gone also removes the gone rows,
# and ambiguous rows are never changed. --raw prints tab-separated fields and changes nothing.
# The exit status is 1 if any row is gone or ambiguous.
set -u
write=0
drop=0
raw=0
from=""
while [ $# -gt 0 ]; do
  case $1 in
    --raw) raw=1 ;;
    --write) write=1 ;;
    --drop-gone) drop=1 ;;
    --from)
      from=$2
      shift
      ;;
    *) break ;;
  esac
  shift
done
table=${1:-}
only=${2:-}
[ -f "$table" ] || { echo "FAIL mutant table '$table' not found"; exit 1; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# the changes of every named file since the base, as hunks, and the base text of the file
if [ -z "$from" ] && git rev-parse --git-dir > /dev/null 2>&1; then
  from=$(git log -1 --format=%H -- "$table" 2> /dev/null)
fi
: > "$work/hunks"
mkdir -p "$work/base"
if [ -n "$from" ]; then
  for file in $(awk -F'\t' '!/^#/ && NF >= 6 { print $2 }' "$table" | sort -u); do
    mkdir -p "$work/base/$(dirname "$file")"
    git show "$from:./$file" > "$work/base/$file" 2> /dev/null || rm -f "$work/base/$file"
    git diff -U0 --no-color "$from" -- "$file" 2> /dev/null |
      sed -n 's/^@@ -\([0-9]*\)\(,\([0-9]*\)\)\{0,1\} +\([0-9]*\)\(,\([0-9]*\)\)\{0,1\} @@.*/\1:\3:\4:\6/p' |
      awk -F: -v f="$file" '{ printf "%s\t%d\t%d\t%d\t%d\n", f, $1, $2 == "" ? 1 : $2, $3, $4 == "" ? 1 : $4 }' \
        >> "$work/hunks"
  done
fi

# text is compared with its indentation removed and every run of blanks taken as one space
awk -F'\t' -v only="$only" -v base="$work/base" '
  function norm(s) { gsub(/[ \t]+/, " ", s); sub(/^ /, "", s); sub(/ $/, "", s); return s }
  function distance(a, b) { return a > b ? a - b : b - a }

  FILENAME ~ /hunks$/ {
    hunks[$1]++
    h = hunks[$1]; old_at[$1, h] = $2; old_len[$1, h] = $3; new_at[$1, h] = $4; new_len[$1, h] = $5
    next
  }
  /^#/ || NF < 6 { next }
  {
    n++
    id[n] = $1; file[n] = $2; at[n] = $3 + 0; text[n] = norm($4)
    key = $2 SUBSEP text[n]
    group[key] = group[key] " " n
    want[key] = 1
    files[$2] = 1
  }

  END {
    # every line of every named file that holds a wanted text, now and at the base
    for (f in files) {
      present[f] = 0
      line = 0
      while ((getline s < f) > 0) {
        present[f] = 1
        line++
        now[f, line] = norm(s)
        key = f SUBSEP now[f, line]
        if (key in want) { count[key]++; occ[key, count[key]] = line }
      }
      close(f)
      line = 0
      while ((getline s < (base "/" f)) > 0) { line++; then[f, line] = norm(s) }
      close(base "/" f)
    }

    # the recorded line carried through the hunks, exact unless a hunk changed it
    for (r = 1; r <= n; r++) {
      f = file[r]; place[r] = at[r]; exact[r] = 0
      if (!((f, at[r]) in then) || then[f, at[r]] != text[r]) continue
      shift = 0; hit = 0
      for (h = 1; h <= hunks[f]; h++) {
        a = old_at[f, h]; b = old_len[f, h]
        if (b > 0 && at[r] >= a && at[r] < a + b) { hit = 1; place[r] = new_at[f, h]; break }
        if ((b > 0 && a + b <= at[r]) || (b == 0 && a < at[r])) shift += new_len[f, h] - b
        else break
      }
      if (!hit) place[r] = at[r] + shift
      exact[r] = !hit && now[f, place[r]] == text[r]
    }

    for (key in group) {
      k = split(substr(group[key], 2), rows, " ")
      for (i = 2; i <= k; i++)
        for (j = i; j > 1 && at[rows[j]] < at[rows[j - 1]]; j--) {
          t = rows[j]; rows[j] = rows[j - 1]; rows[j - 1] = t
        }
      m = count[key] + 0
      exacts = 0
      for (i = 1; i <= k; i++) exacts += exact[rows[i]]

      for (i = 1; i <= k; i++) {
        r = rows[i]
        found[r] = 0
        if (!present[file[r]]) { status[r] = "gone"; detail[r] = "file not found"; continue }
        if (m == 0) { status[r] = "gone"; detail[r] = "text not in file"; continue }
        if (exact[r]) { found[r] = place[r]; continue }

        # without a history, as many lines as rows are taken in order
        if (m == k && !exacts) { found[r] = occ[key, i]; continue }

        best = 0; tie = 0
        for (o = 1; o <= m; o++) {
          d = distance(occ[key, o], place[r])
          if (!best || d < bestd) { best = o; bestd = d; tie = 0 }
          else if (d == bestd) tie = o
        }
        if (tie) {
          status[r] = "ambiguous"
          detail[r] = "lines " occ[key, best] " and " occ[key, tie] " equally near"
          continue
        }
        found[r] = occ[key, best]
      }

      # rows that share a text must keep their order, or those found by text are not trusted
      for (i = 2; i <= k; i++)
        if (found[rows[i]] && found[rows[i - 1]] && found[rows[i]] <= found[rows[i - 1]])
          for (j = 1; j <= k; j++) {
            r = rows[j]
            if (found[r] && !exact[r]) {
              found[r] = 0; status[r] = "ambiguous"; detail[r] = "rows with this text cross"
            }
          }
      for (i = 1; i <= k; i++) {
        r = rows[i]
        if (found[r]) { status[r] = found[r] == at[r] ? "same" : "moved"; detail[r] = "-" }
      }
    }

    for (r = 1; r <= n; r++)
      if (only == "" || id[r] == only)
        printf "%s\t%s\t%s\t%d\t%d\t%s\n", id[r], status[r], file[r], at[r], found[r], detail[r]
  }
  ' "$work/hunks" "$table" > "$work/located" || { echo "FAIL mutant table '$table' could not be read"; exit 1; }

located=$work/located
[ -s "$located" ] || { echo "FAIL no row${only:+ $only} in $table"; exit 1; }
if [ "$raw" = 1 ]; then
  cat "$located"
  ! grep -q -P '^[^\t]*\t(gone|ambiguous)\t' "$located"
  exit
fi

status=0
while IFS=$'\t' read -r id state file at found detail; do
  case $state in
    same) echo "$id same $file $at" ;;
    moved) echo "$id moved $file $at -> $found" ;;
    gone)
      status=1
      text=$(awk -F'\t' -v id="$id" '$1 == id { print $4; exit }' "$table")
      # where the text stands now, as a hint that is never applied
      where=$(grep -n -F -- "$text" rtl/*.sv 2> /dev/null | head -3 | cut -d: -f1,2 | tr '\n' ' ')
      echo "$id gone $file $at: $detail${where:+ (the text stands in $where)}"
      ;;
    *)
      status=1
      echo "$id $state $file $at: $detail"
      ;;
  esac
done < "$located"

if [ "$write" = 1 ]; then
  awk -F'\t' -v OFS='\t' -v drop="$drop" '
    NR == FNR { state[$1] = $2; line[$1] = $5; next }
    /^#/ || NF < 6 { print; next }
    state[$1] == "moved" { $3 = line[$1] }
    state[$1] == "gone" && drop { next }
    { print }' "$located" "$table" > "$work/table" && cat "$work/table" > "$table"
fi
exit $status
