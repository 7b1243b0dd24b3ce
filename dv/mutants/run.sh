#!/usr/bin/env bash
# Mutant runner
# Usage: dv/mutants/run.sh [ID ...]
# Environment: MUTANT_DIR (work folder), JOBS (compile jobs in all), MUTANT_PARALLEL (copies at
# a time), MUTANT_REV (copy this git revision instead of the working tree),
# MUTANT_TIMEOUT (processor seconds per simulation), MUTANT_BUILD_TIMEOUT (seconds per mutant),
# MUTANT_BASELINE (build folder of a finished make test whose verdicts stand in for the baselines)
set -u -o pipefail
repo=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
work=${MUTANT_DIR:-$repo/build/mutants}
case "$work" in /*) ;; *) work="$repo/$work" ;; esac
total_jobs=${JOBS:-2}
parallel=${MUTANT_PARALLEL:-2}
revision=${MUTANT_REV:-}
regression=${MUTANT_BASELINE:-}

# Split the job budget over the copies, so that JOBS is what the machine sees
jobs=$((total_jobs / parallel))
[ "$jobs" -ge 1 ] || jobs=1
sim_limit=${MUTANT_TIMEOUT:-600}
wall_limit=${MUTANT_BUILD_TIMEOUT:-2400}
results="$work/results.tsv"
command -v /usr/bin/time >/dev/null || { echo "missing tool: /usr/bin/time"; exit 1; }
mkdir -p "$work/logs"

# Share the object cache of make test with every copy. Each copy's runner takes its own root
# as the ccache base directory, so a file that the mutant leaves unchanged compiles to the same
# key as in the tree and in every other copy.
export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$work")/ccache}
unset CCACHE_BASEDIR
: >"$results"
start=$(date +%s)

trim() { local s="$1"; s="${s#"${s%%[![:space:]]*}"}"; printf '%s' "${s%"${s##*[![:space:]]}"}"; }

# Copy the tree without build output, or one committed revision of it
make_copy() {
  rm -rf "$1"; mkdir -p "$1"
  if [ -n "$revision" ]; then
    git -C "$repo" archive "$revision" | tar -xf - -C "$1"
    return
  fi
  (cd "$repo" && git ls-files -co --exclude-standard | grep -v '^build/' | while read -r f; do
    [ -e "$f" ] && echo "$f"; done | tar -cf - -T -) | tar -xf - -C "$1"
}

# Find the line by its old text, nearest to the recorded line when several match
find_line() {
  OLD="$2" awk -v want="$3" '
    BEGIN { old = ENVIRON["OLD"] }
    { t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) }
    t == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < dist) { best = NR; dist = d; tie = 0 } else if (d == dist) tie = 1 }
    END { if (best != "" && !tie) print best }' "$1"
}

# Collect the RTL files of the FFT cores, following module names from msl_fft_core
fft_files=" "
pending=(msl_fft_core)
while [ ${#pending[@]} -gt 0 ]; do
  module=${pending[0]}
  pending=("${pending[@]:1}")
  file=$(cd "$repo" && ls rtl/*/"$module".v 2>/dev/null | head -1)
  [ -n "$file" ] && [[ "$fft_files" != *" $file "* ]] || continue
  fft_files+="$file "
  pending+=($(grep -ohE '\bmsl_[a-z0-9_]+\b' "$repo/$file" | sort -u))
done

# Build and run one test on one copy, then print its verdict
run_test() {
  local copy=$1 test=$2 lib_opt=${3:-} out sim
  out=$(cd "$copy" && /usr/bin/time -f '%e %U %S' -o "$copy/time" timeout "$wall_limit" \
    env ${lib_opt:+FFT_LIB_OPT=$lib_opt} \
    dv/run_tests.sh --build-dir build --jobs "$jobs" --timeout "$sim_limit" "$test" 2>&1)
  local rc=$?
  echo "$out" >"$copy/run.log"
  sim=$(ls "$copy"/build/*/run/"$test"/sim.log 2>/dev/null | head -1)
  if [ $rc = 124 ]; then
    echo "error	wall-clock time-out of build and run"
  elif echo "$out" | grep -q "FAIL $test (build)"; then
    echo "error	does not build"
  elif [ -n "$sim" ] && grep -q '^timeout after' "$sim"; then
    echo "error	time-out after $sim_limit s"
  elif echo "$out" | grep -q "^FAIL $test"; then
    echo "fail	$(grep -m1 -E 'TEST FAILED|Assertion failed|%Error|%Fatal|Segmentation' "$sim" 2>/dev/null | cut -c1-120)"
  elif echo "$out" | grep -q "^PASS $test"; then
    echo "pass	"
  else
    echo "error	no verdict"
  fi
}

# Report wall and processor seconds of one copy, from the last line that time writes
cost_of() {
  if [ -s "$1/time" ]; then
    tail -n 1 "$1/time" | awk '{ printf "%d s wall, %d s cpu", $1, $2 + $3 }'
  else
    echo "no time"
  fi
}

# Run one row: copy, mutate, test
mutant_job() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 copy="$work/$1" at current indent verdict cost lib_opt
  make_copy "$copy"
  at=$(find_line "$copy/$file" "$old" "$line")
  if [ -z "$at" ]; then
    printf '%s\tgone\t%s\tno time\tline not found: %s\n' "$id" "$test" "$old" >>"$results"
    echo "$id: line gone"; rm -rf "$copy"; return
  fi
  current=$(sed -n "${at}p" "$copy/$file")
  indent=${current%%[![:space:]]*}
  NEW="$indent$new" LINE="$at" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/$file"
  echo "$id: $file:$at, $test"

  # Compile the FFT libraries at -O0 when the change is inside them
  lib_opt=""
  [[ "$fft_files" == *" $file "* ]] && lib_opt=-O0
  verdict=$(run_test "$copy" "$test" "$lib_opt")
  cost=$(cost_of "$copy")
  cp "$copy/run.log" "$work/logs/$id.run.log"
  cp "$copy"/build/*/run/"$test"/sim.log "$work/logs/$id.sim.log" 2>/dev/null
  cp "$copy"/build/*/*.build.log "$work/logs/" 2>/dev/null
  case "$verdict" in
    fail*) verdict="killed	${verdict#fail	}" ;;
    pass*) verdict="survived	" ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "${verdict%%	*}" "$test" "$cost" "${verdict#*	}" >>"$results"
  echo "$id: ${verdict%%	*} ${verdict#*	} ($cost)"
  rm -rf "$copy"
}

# Run one test on the unchanged tree, so that a kill means something
baseline_job() {
  local test=$1 copy="$work/base-$1" verdict cost
  make_copy "$copy"
  echo "baseline: $test"
  verdict=$(run_test "$copy" "$test")
  cost=$(cost_of "$copy")
  cp "$copy/run.log" "$work/logs/base-$test.run.log"
  printf 'base\t%s\t%s\t%s\t%s\n' "${verdict%%	*}" "$test" "$cost" "${verdict#*	}" >>"$results"
  echo "baseline $test: ${verdict%%	*} ($cost)"
  rm -rf "$copy"
}

# Take a baseline from a finished make test of the same tree when it passed there.
# A known failure, a missing or failed run, a source newer than the run or a failed post-check
# sends the test to a baseline copy instead.
regression_pass() {
  local test=$1 line build post run sim
  [ -n "$regression" ] && [ -z "$revision" ] || return 1
  grep -v '^#' "$repo/dv/known_failures.list" | grep -qx "$test" && return 1
  line=$(grep -E "^$test[[:space:]]*\|" "$repo/dv/tests.list" | head -1)
  [ -n "$line" ] || return 1
  IFS='|' read -r _ build _ _ post <<<"$line"
  build=$(trim "$build"); post=$(trim "${post:-}")
  run="$regression/$build/run/$test"
  sim="$run/sim.log"
  [ -f "$sim" ] && grep -q '^TEST PASSED' "$sim" || return 1
  grep -qE 'TEST FAILED|^timeout after|%Error|%Fatal|Assertion failed' "$sim" && return 1
  [ -z "$(cd "$repo" && find rtl dv sw -type f \( -name '*.v' -o -name '*.sv' -o -name '*.vh' \
    -o -name '*.c' -o -name '*.h' -o -name '*.f' -o -name '*.vlt' -o -name '*.py' -o -name '*.list' \) \
    -newer "$sim" -print -quit)" ] || return 1
  if [ -n "$post" ]; then
    (cd "$run" && REPO="$repo" bash -c "$post" >/dev/null 2>&1) || return 1
  fi
}

# Select rows
rows=()
waived=0; equivalent=0
while IFS=$'\t' read -r id unit file line class ci test old new note; do
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ $# -gt 0 ]; then
    [[ " $* " == *" $id "* ]] || continue
  elif [ "$ci" != yes ]; then
    continue
  fi
  case "$note" in
    waived*) echo "$id $note"; waived=$((waived + 1)); continue ;;
    equivalent*) echo "$id $note"; equivalent=$((equivalent + 1)); continue ;;
  esac
  rows+=("$id	$file	$line	$(trim "$old")	$(trim "$new")	$test")
done <"$table"
tests=$(printf '%s\n' "${rows[@]}" | cut -f6 | sort -u)
if [ -n "$revision" ]; then
  git -C "$repo" rev-parse --verify -q "$revision^{commit}" >/dev/null || { echo "unknown revision $revision"; exit 1; }
  echo "mutants: copies of revision $(git -C "$repo" rev-parse --short "$revision")"
fi
echo "mutants: ${#rows[@]} rows on $(echo "$tests" | wc -w) tests, $parallel copies at a time, $jobs compile jobs each"

# Run baselines first, then the rows, a few at a time
running=0
throttle() {
  running=$((running + 1))
  if [ $running -ge "$parallel" ]; then wait -n; running=$((running - 1)); fi
}
for test in $tests; do
  if regression_pass "$test"; then
    printf 'base\tpass\t%s\t0 s wall, 0 s cpu\tpassed in make test\n' "$test" >>"$results"
    echo "baseline $test: pass in make test ($regression)"
    continue
  fi
  baseline_job "$test" &
  throttle
done
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new test <<<"$row"
  mutant_job "$id" "$file" "$line" "$old" "$new" "$test" &
  throttle
done
wait

# Judge each row against its baseline
killed=0; survived=0; errors=0; gone=0
summary="$work/summary.tsv"
: >"$summary"
cpu=$(awk -F'\t' '{ split($4, part, " "); total += part[4] } END { print total + 0 }' "$results")
while IFS=$'\t' read -r id verdict test cost detail; do
  [ "$id" = base ] && continue
  base=$(awk -F'\t' -v t="$test" '$1 == "base" && $3 == t { print $2 }' "$results")
  if [ "$verdict" = killed ] && [ "$base" != pass ]; then
    verdict=error; detail="test does not pass without the mutant"
  fi
  case "$verdict" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    gone) gone=$((gone + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$test" "$cost" "$detail" >>"$summary"
done < <(sort "$results")
column -t -s $'\t' "$summary"
echo "mutants: $killed killed, $survived survived, $errors errors, $gone gone, $equivalent equivalent, $waived waived in $(($(date +%s) - start)) s wall, $cpu s cpu"
[ $survived = 0 ] && [ $errors = 0 ] && [ $gone = 0 ]
