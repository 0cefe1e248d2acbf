#!/usr/bin/env bash
# usage: dv/mutants/draw.sh table count seed rtl-file...
# adds count rows to the table, half on control lines and half on datapath lines, drawn with
# shuf from a fixed random source; lines already in the table are never drawn again
set -eu
table=$1
count=$2
seed=$3
shift 3
random() { yes "lhn mutants $seed"; }

if [ ! -f "$table" ]; then
  cat > "$table" << EOF
# deliberate test bugs: each row is planted alone in a copy of the source by
# dv/mutants/run.sh and never in the product; rows are drawn by dv/mutants/draw.sh
# id	file	line	old text	new text	test	waiver reason
EOF
fi

# candidates: statements in processes and continuous assignments, split into control
# lines (conditions and control signals) and datapath lines
control='if \(|valid|ready|state|count|credit|enable|_en\b|busy|full|empty|grant|lock|pend|ack|stall|hit|sel|ptr|head|tail|retry|quota|free|alloc|wait|done|last|claim|issue|match'
operators=' == | != | && | \|\| | \+ | - | < | > | >= |1.b[01]|if \(| & | \| |![^=]|~'
candidates=$(mktemp)
awk -v ops="$operators" -v ctl="$control" '
  FNR == 1 { depth = -1 }
  { text = $0; sub(/^ */, "", text); indent = length($0) - length(text) }
  /^ *always_(ff|comb|latch)/ { depth = indent; next }
  depth >= 0 && indent == depth && text ~ /^end/ { depth = -1; next }
  text ~ /^(\/\/|for |case|unique|default|end|begin|logic|assert|cover|\$)/ { next }
  (depth >= 0 || text ~ /^assign /) && text ~ ops && text !~ /\t/ {
    print (text ~ ctl ? "control" : "datapath") "\t" FILENAME "\t" FNR "\t" text
  }' "$@" | awk -F'\t' 'NR == FNR { if ($0 !~ /^#/) seen[$2 ":" $3] = 1; next }
  !(($2 ":" $3) in seen)' "$table" - > "$candidates"

# one fault per line, picked from a fixed list of operators among those the line allows
operator() {
  TEXT=$1 PICK=${2:-0} awk 'BEGIN {
    n = split(" == , != , && , || , + , - , < , > , >= ,1\047b0,1\047b1,if (, & , | ,!,~", from, ",")
    split(" != , == , || , && , - , + , <= , >= , > ,1\047b1,1\047b0,if (!, | , & ,,", to, ",")
    text = ENVIRON["TEXT"]
    for (k = 1; k <= n; k++) {
      at = k == 15 ? match(text, /![^=]/) : index(text, from[k])
      if (!at) continue
      if (ENVIRON["PICK"] == 0) print k
      else if (ENVIRON["PICK"] == k) print substr(text, 1, at - 1) to[k] substr(text, at + length(from[k]))
    }
  }'
}

mutate() {
  local pick
  pick=$(operator "$1" | shuf -n 1 --random-source=<(random))
  [ -n "$pick" ] && operator "$1" "$pick"
}

test_of() {
  make -s --no-print-directory test-files | awk -v f="$1" '
    { for (i = 2; i <= NF; i++) if ($i == f) { if ($1 !~ /^top_/) { print $1; exit } top = top ? top : $1 } }
    END { if (top) print "top_random_1" }' | head -1
}

# numbers continue after the highest one drawn, because a row that left keeps its number
next_id=$(awk -F'\t' '!/^#/ && NF { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
{
  grep '^control' "$candidates" | shuf --random-source=<(random) | head -n $(((count + 1) / 2))
  grep '^datapath' "$candidates" | shuf --random-source=<(random) | head -n $((count / 2))
} | while IFS=$'\t' read -r kind file line text; do
  new=$(mutate "$text") || continue
  [ "$new" != "$text" ] || continue
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$file" "$line" "$text" "$new" \
    "$(test_of "$file")" >> "$table"
  next_id=$((next_id + 1))
done
rm -f "$candidates"
