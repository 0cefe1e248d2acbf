#!/usr/bin/env bash
# usage: dv/mutants/realign.sh [--raw] [--write] [--drop-gone] table [id]
# finds the line of every row of the mutant table in the current source, by its old text
# and the nearest occurrence to the recorded line, and prints one line per row:
#   id status file recorded-line found-line detail
# status is same, moved, gone (the text is no longer in the file, or the file is gone) or
# ambiguous (two occurrences are equally near, or rows with the same text cannot be told
# apart). --write rewrites the line numbers of moved rows in the table, --drop-gone also
# removes the gone rows. Ambiguous rows are never changed. The exit status is 1 if any row
# is gone or ambiguous. --raw prints the same fields separated by tabs and changes nothing.
set -u
write=0
drop=0
raw=0
while [ $# -gt 0 ]; do
  case $1 in
    --raw) raw=1 ;;
    --write) write=1 ;;
    --drop-gone) drop=1 ;;
    *) break ;;
  esac
  shift
done
table=${1:-}
only=${2:-}
[ -f "$table" ] || { echo "FAIL mutant table '$table' not found"; exit 1; }

located=$(mktemp)
trap 'rm -f "$located"' EXIT

# text is compared with its indentation removed and every run of blanks taken as one space
awk -F'\t' -v only="$only" '
  function norm(s) { gsub(/[ \t]+/, " ", s); sub(/^ /, "", s); sub(/ $/, "", s); return s }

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
    # every line of every named file that holds a wanted text
    for (f in files) {
      line = 0
      present[f] = (getline s < f) > 0
      if (!present[f]) continue
      do {
        line++
        key = f SUBSEP norm(s)
        if (key in want) { count[key]++; occ[key, count[key]] = line }
      } while ((getline s < f) > 0)
      close(f)
    }

    for (key in group) {
      k = split(substr(group[key], 2), rows, " ")
      # rows of one group in the order of their recorded lines
      for (i = 2; i <= k; i++)
        for (j = i; j > 1 && at[rows[j]] < at[rows[j - 1]]; j--) {
          t = rows[j]; rows[j] = rows[j - 1]; rows[j - 1] = t
        }
      m = count[key] + 0
      for (i = 1; i <= k; i++) {
        r = rows[i]
        found[r] = 0
        if (!present[file[r]]) { status[r] = "gone"; detail[r] = "file not found"; continue }
        if (m == 0) { status[r] = "gone"; detail[r] = "text not in file"; continue }
        if (m < k) {
          status[r] = "ambiguous"
          detail[r] = k " rows with this text, " m " lines"
          continue
        }
        if (m == k) { found[r] = occ[key, i]; continue }

        # more lines than rows: the nearest, which must be unique and keep the rows in order
        best = 0; tie = 0
        for (o = 1; o <= m; o++) {
          d = occ[key, o] - at[r]; if (d < 0) d = -d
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

      # rows that share a text must still be in order, or none of them is trusted
      for (i = 2; i <= k; i++)
        if (found[rows[i]] && found[rows[i - 1]] && found[rows[i]] <= found[rows[i - 1]])
          for (j = 1; j <= k; j++) {
            r = rows[j]
            if (found[r]) { found[r] = 0; status[r] = "ambiguous"; detail[r] = "rows with this text cross" }
          }
      for (i = 1; i <= k; i++) {
        r = rows[i]
        if (found[r]) { status[r] = found[r] == at[r] ? "same" : "moved"; detail[r] = "-" }
      }
    }

    for (r = 1; r <= n; r++)
      if (only == "" || id[r] == only)
        printf "%s\t%s\t%s\t%d\t%d\t%s\n", id[r], status[r], file[r], at[r], found[r], detail[r]
  }' "$table" > "$located" || { echo "FAIL mutant table '$table' could not be read"; exit 1; }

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
  new=$(mktemp)
  awk -F'\t' -v OFS='\t' -v drop="$drop" '
    NR == FNR { state[$1] = $2; line[$1] = $5; next }
    /^#/ || NF < 6 { print; next }
    state[$1] == "moved" { $3 = line[$1] }
    state[$1] == "gone" && drop { next }
    { print }' "$located" "$table" > "$new" && cat "$new" > "$table"
  rm -f "$new"
fi
exit $status
