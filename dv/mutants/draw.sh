#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw new mutant rows for the given units
# ============================================================================

set -euo pipefail

if (($# < 2)); then
  echo "usage: dv/mutants/draw.sh COUNT UNIT.. (UNIT names dv/unit/UNIT, or top)"
  echo "  DRAW_FILES='rtl/a.sv ..' draws only from those files, DRAW_TEST=NAME names the test"
  echo "  DRAW_SINCE=COMMIT draws only lines added or changed since that commit"
  echo "  DRAW_CONTROL=N draws N of the rows in control logic (half by default)"
  exit 1
fi
count=$1
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
cd "$root"

# ============================================================================
# Files covered by a test of each unit
# ============================================================================

expand_list() {
  local list=$1 line
  [[ -f $list ]] || { echo "draw.sh: $list is missing" >&2; return 1; }
  while read -r line; do
    line=${line%%//*}
    read -r line <<< "$line" || true
    case $line in
      '' | '#'*) ;;
      -f\ *) expand_list "${line#-f }" ;;
      -F\ *) expand_list "$(dirname "$list")/${line#-F }" ;;
      -* | +*) ;;
      *) echo "$line" ;;
    esac
  done < "$list"
}

# A file goes to the test named after its module where there is one, else to
# the first test in the list that compiles it.
known=$(grep -v '^#' dv/known_failures.list 2> /dev/null | awk '{ print $1 }' || true)
while read -r name file_list top seed extra; do
  [[ -z $name || $name == \#* ]] && continue
  grep -qx "$name" <<< "$known" && continue
  case $file_list in
    dv/unit/*) unit=${file_list#dv/unit/} && unit=${unit%%/*} ;;
    dv/top/*) unit=top ;;
    *) continue ;;
  esac
  [[ " $* " == *" $unit "* ]] || continue
  # A testbench without design files (a model loopback) adds nothing.
  { expand_list "$file_list" | grep '^rtl/' | grep -Ev '^rtl/(pkg|if|chk|lint)/' || true; } |
    while read -r file; do
      module=$(basename "$file" .sv)
      [[ $top == "tb_$module" ]] && rank=0 || rank=1
      printf '%s\t%s\t%s\t%s\n' "$file" "$unit" "$name" "$rank"
    done
done < dv/tests.list | sort -s -t $'\t' -k1,1 -k4,4n | awk -F '\t' '!seen[$1]++' > "$work/all"

# A draw may be narrowed to some files, for units that only the top-level tests
# reach, and then names the test that exercises them.
if [[ -n ${DRAW_FILES:-} ]]; then
  awk -F '\t' -v files=" $DRAW_FILES " 'index(files, " " $1 " ")' "$work/all" > "$work/files"
else
  cp "$work/all" "$work/files"
fi
if [[ -n ${DRAW_TEST:-} ]]; then
  grep -q "^$DRAW_TEST[[:space:]]" dv/tests.list || { echo "draw.sh: no test $DRAW_TEST"; exit 1; }
  awk -F '\t' -v OFS='\t' -v test="$DRAW_TEST" '{ $3 = test; print }' "$work/files" > "$work/named"
  mv "$work/named" "$work/files"
fi
[[ -s $work/files ]] || { echo "draw.sh: no RTL file is covered by a test of: $*"; exit 1; }

# ============================================================================
# Fixed operator list
# ============================================================================

# mutate(text) fills fault[1..n] with every mutation of the text and returns n.
operators='
  function try(pattern, replacement,   out) {
    out = source
    if (sub(pattern, replacement, out) && out != source) fault[++n] = out
  }
  function mutate(line,   start, end, level, c, value) {
    source = line
    n = 0
    try("==", "!=")
    try("!=", "==")
    try(" < ", " <= ")
    try(" > ", " >= ")
    try(" >= ", " > ")
    try(" && ", " || ")
    try(" \\|\\| ", " \\&\\& ")
    try(" & ", " | ")
    try(" \\| ", " \\& ")
    try(" \\^ ", " | ")
    try(" \\+ ", " - ")
    try(" - ", " + ")
    try(" (&&|\\|\\||&|\\|) !?[A-Za-z_][A-Za-z0-9_.]*(\\[[^]]*\\])?", "")
    try("1\047b0", "1\047b1")
    try("1\047b1", "1\047b0")
    try("\0470", "\0471")
    try("\0471", "\0470")
    if (start = index(source, "if (")) {
      for (end = start + 3; end <= length(source); end++) {
        c = substr(source, end, 1)
        level += (c == "(") - (c == ")")
        if (!level) break
      }
      fault[++n] = substr(source, 1, start + 3) "!(" substr(source, start + 4, end - start - 4) ")" \
                   substr(source, end)
    }
    if (match(source, /[^A-Za-z_0-9\047:[][0-9]+[^]A-Za-z_0-9\047:]/)) {
      value = substr(source, RSTART + 1, RLENGTH - 2) + 1
      fault[++n] = substr(source, 1, RSTART) value substr(source, RSTART + RLENGTH - 1)
    }
    return n
  }'

# ============================================================================
# Candidate lines, control and datapath
# ============================================================================

# Lines are drawn from always_ff and always_comb bodies and from continuous
# assignments.  A line is control when it sits in such a body and holds an if,
# a case item or a comparison.  Loops and checks are passed over, and a line
# needs at least one operator that applies to it.
while IFS=$'\t' read -r file unit name rank; do
  awk -v file="$file" -v unit="$unit" -v test="$name" "$operators"'
    {
      text = $0
      sub(/\/\/.*/, "", text)
      if (text ~ /always_(ff|comb)/) { body = 1; depth = 0 }
      words = " " text " "
      opens = gsub(/[^A-Za-z0-9_]begin[^A-Za-z0-9_]/, "&", words)
      closes = gsub(/[^A-Za-z0-9_]end[^A-Za-z0-9_]/, "&", words)
      skip = text ~ /^[ \t]*$|localparam|parameter|input |output |typedef|import |module|function|for \(|assert|\$|genvar|always_|case *\(|logic |wire /
      if (!skip && (body || text ~ /^[ \t]*assign /) && mutate(text)) {
        control = body && text ~ /if \(|==|!=| < | > | >= |^ *[A-Za-z0-9_'\'':]+ *:/
        gsub(/^[ \t]+|[ \t]+$/, "", text)
        printf "%s\t%d\t%s\t%s\t%s\t%s\n", file, FNR, control ? "control" : "datapath", text, unit, test
      }
      if (body) {
        depth += opens - closes
        if (depth <= 0 && (closes > 0 || opens == 0)) body = 0
      }
    }' "$file"
done < "$work/files" > "$work/lines"

# A later draw may keep to the lines added or changed since the last one, so
# that a unit's new logic is drawn rather than its old lines again.
if [[ -n ${DRAW_SINCE:-} ]]; then
  git rev-parse -q --verify "$DRAW_SINCE^{commit}" > /dev/null ||
    { echo "draw.sh: no commit $DRAW_SINCE"; exit 1; }
  cut -f 1 "$work/files" | xargs git diff -U0 "$DRAW_SINCE" -- | awk -v OFS='\t' '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ {
      split(substr($3, 2), range, ",")
      count = (range[2] == "") ? 1 : range[2]
      for (i = 0; i < count; i++) print file, range[1] + i
    }' > "$work/changed"
  awk -F '\t' 'FNR == NR { changed[$1 "\t" $2] = 1; next } ($1 "\t" $2) in changed' \
    "$work/changed" "$work/lines" > "$work/lines.changed"
  mv "$work/lines.changed" "$work/lines"
fi

# Lines already in the table are not drawn again
awk -F '\t' 'FNR == NR { if ($1 !~ /^#|^id$/) seen[$2 "\t" $3] = 1; next }
             !(($1 "\t" $2) in seen)' "$table" "$work/lines" > "$work/fresh"

control=${DRAW_CONTROL:-$((count / 2))}
awk -F '\t' '$3 == "control"' "$work/fresh" | shuf -n "$control" > "$work/drawn"
awk -F '\t' '$3 == "datapath"' "$work/fresh" | shuf -n $((count - control)) >> "$work/drawn"

# ============================================================================
# One fault per drawn line
# ============================================================================

next_id=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n }
                       END { print max + 1 }' "$table")
first_id=$next_id
while IFS=$'\t' read -r file line kind text unit name; do
  new=$(TEXT=$text awk -v seed="$RANDOM" "$operators"'
    BEGIN { srand(seed); if (mutate(ENVIRON["TEXT"])) print fault[int(rand() * n) + 1] }')
  [[ -n $new && $new != "$text" ]] || continue
  printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$text" "$new" "$unit" "$name" >> "$table"
  echo "added m$(printf %03d "$next_id") $kind $file:$line"
  next_id=$((next_id + 1))
done < "$work/drawn"

added=$((next_id - first_id))
((added == count)) || echo "draw.sh: only $added of $count rows could be drawn"
