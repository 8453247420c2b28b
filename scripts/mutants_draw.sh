#!/usr/bin/env bash
# Append COUNT mutant rows drawn from FILES, each to be caught by TEST
# usage: scripts/mutants_draw.sh COUNT TEST FILE..
set -euo pipefail
table=dv/mutants/mutants.tsv
[ $# -ge 3 ] || { echo "usage: $0 COUNT TEST FILE.." >&2; exit 1; }
count=$1
test_name=$2
shift 2

# Candidates: one line per (file, line, operator) that applies to a statement
candidates=$(awk '
  BEGIN {
    n = split(" == @ != @ < @ > @ && @ || @ + @ - @1'"'"'b1@1'"'"'b0@if (@~", op, "@")
    split(" != @ == @ <= @ >= @ || @ && @ - @ + @1'"'"'b0@1'"'"'b1@if (!(@", to, "@")
  }
  FNR == 1 { in_comment = 0; in_sim = 0; in_block = 0; in_check = 0 }
  {
    code = $0
    if (in_comment) {
      if (index(code, "*/") == 0) next
      code = substr(code, index(code, "*/") + 2); in_comment = 0
    }
    if (index(code, "/*") > 0) {
      if (index(code, "*/") == 0) in_comment = 1
      next
    }
    sub(/\/\/.*/, "", code)
    if (code ~ /\t/ || code ~ /^[ ]*$/) next

    # Assertions and simulation-only code
    if (code ~ /^[ ]*`ifndef SYNTHESIS/) { in_sim = 1; next }
    if (in_sim) { if (code ~ /^[ ]*`endif/) in_sim = 0; next }
    if (code ~ /^[ ]*(property|sequence)[ ;]/) { in_block = 1; next }
    if (in_block) { if (code ~ /end(property|sequence)/) in_block = 0; next }
    if (code ~ /(^|[ :])(assert|assume|cover)[ (]/) in_check = 1
    if (in_check) { if (code ~ /;/) in_check = 0; next }

    # Declarations, port lists, connections and generate constructs
    if (code ~ /^[ ]*(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|parameter|localparam|typedef|import|module|endmodule|function|task|package|interface|modport|struct|enum|for|assert|assume|cover|property|sequence|`|\.|\(|\))/) next
    if (code ~ /\|->|\|=>|##|\$past|begin[ ]*:/) next
    if (code !~ /<=|[^=!<>]=[^=]|if \(|case \(|\?/) next

    for (i = 1; i <= n; i++) {
      if (index(code, op[i]) == 0) continue
      kind = (i <= 6 || i == 11 || code ~ /if \(|case \(|\?/) ? "control" : "data"
      old = code; sub(/^[ ]+/, "", old); sub(/[ ]+$/, "", old)
      new = old
      at = index(new, op[i])

      # Arithmetic on constants only changes widths, and a reset test is caught by any test
      before = substr(new, 1, at - 1)
      if ((op[i] == " + " || op[i] == " - ") && before ~ /(^|[^A-Za-z0-9_])[A-Z0-9_]+[)]*$/) continue
      if (op[i] == "if (" && substr(new, at) ~ /^if \(!rst/) continue

      if (op[i] == "if (") {
        depth = 0; close_at = 0
        for (c = at + 3; c <= length(new); c++) {
          ch = substr(new, c, 1)
          if (ch == "(") depth++
          if (ch == ")" && --depth == 0) { close_at = c; break }
        }
        if (!close_at) continue
        new = substr(new, 1, at - 1) "if (!(" substr(new, at + 4, close_at - at - 4) "))" substr(new, close_at + 1)
      } else {
        new = substr(new, 1, at - 1) to[i] substr(new, at + length(op[i]))
      }
      print FILENAME "\t" FNR "\t" old "\t" new "\t" kind
    }
  }' "$@")

# Leave out what the table already holds
fresh=$(printf '%s\n' "$candidates" | awk -F'\t' '
  NR == FNR { if ($0 !~ /^#/ && NF) seen[$2 "\t" $4 "\t" $5] = 1; next }
  NF && !(($1 "\t" $3 "\t" $4) in seen)' "$table" -)
[ -n "$fresh" ] || { echo "no candidate lines left in $*" >&2; exit 1; }

have=$(printf '%s\n' "$fresh" | wc -l)
[ "$have" -ge "$count" ] || echo "note: only $have candidates left, all are taken" >&2

# Fixed random source, so the same table and sources give the same draw
rows=$(grep -cv '^#' "$table" || true)
next_id=$(awk -F'\t' '!/^#/ && NF { v = substr($1, 2) + 0; if (v > m) m = v } END { print m + 1 }' "$table")
printf '%s\n' "$fresh" \
  | shuf -n "$count" --random-source=<(yes "wildebeest $rows") \
  | awk -F'\t' -v id="$next_id" -v t="$test_name" \
      '{ printf "m%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n", id++, $1, $2, $3, $4, $5, t }' \
  | tee -a "$table"
