#!/usr/bin/env bash
# Mutant draw
# Usage: dv/mutants/draw.sh COUNT SEED_NAME "UNITS WHOSE TESTS PASS"
# MUTANT_FILES limits the draw to some files, each one optionally to a line range
# (rtl/cpr/msl_cpr_window.v:90-118)
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:-30}
seed=${2:-marsala-first-draw}
passing=" ${3:-} "
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
half=$((count / 2))

# Pick the test that should catch a fault in each file, the fastest of its unit
test_for() {
  case "$1" in
    rtl/common/msl_reset_sync.v) echo reset_sync ;;
    rtl/common/msl_ram_*) echo eq_snap_p32 ;;
    rtl/ingest/*) echo ingest_p32 ;;
    rtl/timing/*) echo timing_p32 ;;
    rtl/cdc/msl_fft_*) echo fft_p32 ;;
    rtl/cdc/*) echo cdc_p32 ;;
    rtl/equalizer/*) echo eq_random_p32 ;;
    rtl/freq/*) echo freq_random_p32 ;;
    rtl/cpr/*) echo cpr_random_p32 ;;
    rtl/frame/*) echo frame_p32 ;;
    rtl/demap/*) echo demap_p32 ;;
    rtl/ctrl/msl_mon*) echo ctrl_monitor ;;
    rtl/ctrl/*) echo ctrl_random_p32 ;;
    *) echo none ;;
  esac
}

# List lines of instantiated modules that hold an operator of the fixed list, are unique in
# their file and are not yet drawn
candidates() {
  local entry file first last
  for entry in ${MUTANT_FILES:-$(ls rtl/*/msl_*.v | grep -v '^rtl/top/')}; do
    file=${entry%%:*}; first=1; last=0
    if [ "$file" != "$entry" ]; then
      first=${entry#*:}; first=${first%-*}; last=${entry##*-}
    fi
    [ -f "$file" ] || { echo "no file $file" >&2; return 1; }
    grep -qw "$(basename "$file" .v)" $(ls rtl/*/*.v | grep -vx "$file") || continue
    awk -v file="$file" -v first="$first" -v last="$last" '
      { code = $0; sub(/\/\/.*/, "", code); gsub(/^[ \t]+|[ \t]+$/, "", code)
        text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text)
        seen[text]++; line[NR] = code; full[NR] = text }
      END {
        if (last == 0 || last > NR) last = NR
        for (n = first; n <= last; n++) {
          code = line[n]
          if (code == "" || seen[full[n]] > 1) continue
          if (code ~ /^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|`|for *\()/ || code ~ /begin *: *g/) continue
          if (code ~ /==|!=|&&|\|\||[^{]1'\''b[01]| [-+&|<>] | >= |~[A-Za-z_(]|![A-Za-z_(]/)
            printf "%s\t%d\t%s\n", file, n, full[n]
        }
      }' "$file"
  done | if [ -f "$table" ]; then
    awk -F'\t' 'NR == FNR { if ($1 !~ /^#/) drawn[$3 "\t" $8] = 1; next } !(($1 "\t" $3) in drawn)' "$table" -
  else
    cat
  fi
}

control='^rtl/(ctrl|common)/|_ctrl\.v|state|valid|\btag|_tag|commit|apply|mode|\block|_lock|count|cnt|_en\b|_sel|bank|epoch|snap|search|load|done|start|busy|\barm|_arm|pend|lost|found|slip|ready|\breq|wait|irq|first|last'

# Apply the first operator of the fixed list that the line holds, outside its comment
mutate() {
  awk -F'\t' '
  function drop(s, re) { if (match(s, re)) return substr(s, 1, RSTART - 1) substr(s, RSTART + 1); return s }
  {
    text = $3; comment = ""
    if (match(text, /\/\/.*/)) { comment = substr(text, RSTART); text = substr(text, 1, RSTART - 1) }
    new = text
    if (sub(/==/, "!=", new)) {}
    else if (sub(/!=/, "==", new)) {}
    else if (sub(/&&/, "||", new)) {}
    else if (sub(/\|\|/, "\\&\\&", new)) {}
    else if (sub(/ < /, " <= ", new)) {}
    else if (sub(/ > /, " >= ", new)) {}
    else if (sub(/ >= /, " > ", new)) {}
    else if (sub(/ \+ /, " - ", new)) {}
    else if (sub(/ - /, " + ", new)) {}
    else if (sub(/ & /, " | ", new)) {}
    else if (sub(/ \| /, " \\& ", new)) {}
    else if (new ~ /~[A-Za-z_(]/) new = drop(new, "~[A-Za-z_(]")
    else if (new ~ /![A-Za-z_(]/) new = drop(new, "![A-Za-z_(]")
    else if (match(new, /[^{]1'\''b1/)) new = substr(new, 1, RSTART) "1'\''b0" substr(new, RSTART + 5)
    else if (match(new, /[^{]1'\''b0/)) new = substr(new, 1, RSTART) "1'\''b1" substr(new, RSTART + 5)
    printf "%s\t%s\t%s\t%s\n", $1, $2, $3, new comment
  }'
}

# Seed shuf with a readable name so the draw can be repeated
random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

# Write the header once
if [ ! -s "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of the tree by dv/mutants/run.sh, never to the product."
    echo "# Rows are drawn by dv/mutants/draw.sh and only ever appended. A row is removed only if it does not build or its line is gone."
    printf "id\tunit\tfile\tline\tclass\tci\ttest\told\tnew\tnote\n"
  } >"$table"
fi
next=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

# Draw half from control logic and half from the datapath
pool=$(candidates)
{
  echo "$pool" | grep -E "$control" | shuf -n "$half" --random-source=<(random_source) | mutate | sed 's/^/control\t/'
  echo "$pool" | grep -vE "$control" | shuf -n "$((count - half))" --random-source=<(random_source) | mutate | sed 's/^/datapath\t/'
} | while IFS=$'\t' read -r class file line old new; do
  unit=$(echo "$file" | cut -d/ -f2)
  ci=no
  [[ "$passing" == *" $unit "* ]] && ci=yes
  printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n" "$next" "$unit" "$file" "$line" "$class" "$ci" "$(test_for "$file")" "$old" "$new"
  echo "drew m$(printf %02d "$next") $file:$line ($class)" >&2
  next=$((next + 1))
done >>"$table"
