#!/usr/bin/env bash
# Mutant equivalence proof
# Usage: dv/mutants/equiv.sh ID BUILD [YOSYS_SETUP]
# Proves with eqy that the module of row ID is unchanged by its mutant in one build
# configuration. YOSYS_SETUP is run in both designs before prep (chparam, defines by blackbox).
# MUTANT_NOMATCH lists gold signals that must not become cut points between partitions.
# MUTANT_BLACKBOX lists unchanged submodules whose outputs are left free in both designs.
# MUTANT_ENGINE replaces the sby engine (smtbmc yices), and MUTANT_TABLE the table.
set -euo pipefail
repo=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
build=$2
setup=${3:-}
work=${MUTANT_DIR:-$repo/build/mutants}
case "$work" in /*) ;; *) work="$repo/$work" ;; esac
work="$work/equiv/$id-$build"
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no row $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ _ _ old new _ <<<"$row"
module=$(basename "$file" .v)
defines=${MUTANT_DEFINES:-}
read -ra nomatch <<<"${MUTANT_NOMATCH:-}"
read -ra boxes <<<"${MUTANT_BLACKBOX:-}"

# Write the gold and the mutated file
rm -rf "$work"; mkdir -p "$work"
cp "$repo/$file" "$work/gold.v"
at=$(OLD="$old" awk -v want="$line" 'BEGIN { old = ENVIRON["OLD"] }
  { t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) }
  t == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < dist) { best = NR; dist = d } }
  END { print best }' "$work/gold.v")
[ -n "$at" ] || { echo "$id: line gone"; exit 1; }
NEW="$new" LINE="$at" perl -pe 'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' "$work/gold.v" >"$work/gate.v"
diff "$work/gold.v" "$work/gate.v" || true

# Collect the files of the submodules, which are read unchanged into both designs
declare -A seen
queue=("$repo/$file")
depends=()
while [ ${#queue[@]} -gt 0 ]; do
  current=${queue[0]}; queue=("${queue[@]:1}")
  for sub in $(grep -oE '^\s*msl_[a-z0-9_]+\s*(#|[a-z_]+\s*\()' "$current" | grep -oE 'msl_[a-z0-9_]+' | sort -u); do
    [ -n "${seen[$sub]:-}" ] && continue
    seen[$sub]=1
    path=$(ls "$repo"/rtl/*/"$sub.v" 2>/dev/null | head -1)
    [ -n "$path" ] || { echo "$id: no file for submodule $sub"; exit 1; }
    depends+=("$path"); queue+=("$path")
  done
done
[ ${#depends[@]} = 0 ] || echo "$id: submodules read from ${depends[*]#$repo/}"

# Box the unchanged submodules
# eqy drops the backslash of a derived $paramod name and then fails to match the module, so each
# derived copy is renamed to a plain name before it is boxed. Both designs read the same file for
# it, so leaving its outputs free proves the module for any implementation of the submodule.
read="read_verilog -sv $defines -I$repo/rtl/include -I$repo/rtl/include/$build"
boxing=""
if [ ${#boxes[@]} -gt 0 ]; then
  TMPDIR=${TMPDIR:-/tmp} yosys -q -p "$read $work/gold.v ${depends[*]}; ${setup//$'\n'/; }; hierarchy -top $module; tee -q -o $work/modules.txt ls" >/dev/null
  count=0
  for box in "${boxes[@]}"; do
    for derived in $(grep -oE "[^ ]*\\\\$box\$|^ *$box\$" "$work/modules.txt" | tr -d ' '); do
      count=$((count + 1))
      boxing+="rename $derived ${box}_box$count"$'\n'"chtype -map $derived ${box}_box$count"$'\n'"blackbox ${box}_box$count"$'\n'
    done
  done
  [ "$count" -gt 0 ] || { echo "$id: no instance of ${boxes[*]} to box"; exit 1; }
  echo "$id: $count parameter sets of ${boxes[*]} boxed"
fi

# Compare the two in eqy
# The sat strategy passed a mutant that a miter shows to differ, so every partition goes to sby.
# Unmatched gold signals keep their logic inside one partition. A difference that needs an
# unreachable value there (a squared radius that is no sum of two squares) is then proved away.
cat >"$work/$id.eqy" <<EOF
[gold]
$read $work/gold.v ${depends[*]}
$setup
${boxing:+hierarchy -top $module
$boxing}prep -top $module
memory_map

[gate]
$read $work/gate.v ${depends[*]}
$setup
${boxing:+hierarchy -top $module
$boxing}prep -top $module
memory_map

$([ ${#nomatch[@]} -gt 0 ] && echo "[match $module]" && printf 'gold-nomatch %s\n' "${nomatch[@]}")

[strategy sby]
use sby
depth 8
engine ${MUTANT_ENGINE:-smtbmc yices}
EOF
echo "$id: proving $module ($build build) with eqy"
cd "$work"
if eqy -j "${EQY_JOBS:-1}" -f "$id.eqy" >eqy.log 2>&1 && grep -q 'Successfully proved' eqy.log; then
  echo "$id: equivalent in the $build build"
else
  tail -20 eqy.log
  echo "$id: NOT proved equivalent in the $build build"
  exit 1
fi
