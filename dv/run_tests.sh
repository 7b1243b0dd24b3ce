#!/usr/bin/env bash
# Regression runner for the tests of dv/tests.list
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build_dir=build
jobs=$(nproc)
run_timeout=1500
test_list=dv/tests.list
selected=()
while [ $# -gt 0 ]; do
  case "$1" in
    --build-dir) build_dir=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) run_timeout=$2; shift 2 ;;
    --list) test_list=$2; shift 2 ;;
    *) selected+=("$1"); shift ;;
  esac
done
case "$build_dir" in /*) ;; *) build_dir="$repo/$build_dir" ;; esac
command -v /usr/bin/time >/dev/null || { echo "missing tool: /usr/bin/time"; exit 1; }

trim() { local s="$1"; s="${s#"${s%%[![:space:]]*}"}"; printf '%s' "${s%"${s##*[![:space:]]}"}"; }

# Read the test list
names=(); builds=(); dirs=(); args=(); posts=()
while IFS= read -r line; do
  case "$line" in ''|'#'*) continue ;; esac
  IFS='|' read -r name build dir plus post <<<"$line"
  name=$(trim "$name"); build=$(trim "$build"); dir=$(trim "$dir")
  if [ ${#selected[@]} -gt 0 ]; then
    keep=0
    for s in "${selected[@]}"; do [ "$s" = "$name" ] && keep=1; done
    [ $keep = 1 ] || continue
  fi
  names+=("$name"); builds+=("$build"); dirs+=("$dir")
  args+=("$(trim "${plus:-}")"); posts+=("$(trim "${post:-}")")
done <"$repo/$test_list"

if [ ${#names[@]} = 0 ]; then
  echo "no test selected"
  exit 1
fi
for s in "${selected[@]}"; do
  found=0
  for n in "${names[@]}"; do [ "$n" = "$s" ] && found=1; done
  [ $found = 1 ] || { echo "unknown test: $s"; exit 1; }
done

known=" $(grep -v '^#' "$repo/dv/known_failures.list" | tr '\n' ' ') "


# Share object files between testbench builds of one run when ccache is there
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="${CCACHE_DIR:-$build_dir/ccache}" CCACHE_BASEDIR="${CCACHE_BASEDIR:-$build_dir}"
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Build one testbench, each unique module of hier.vlt compiled once.
# Initialisation code is compiled without optimisation. The cycle code of the
# top-level testbench is compiled at -O1, because its runs are long, and that of
# the unit testbenches at -O0, which halves their compile time.
# Verilator runs the per-block verilation on its own first and the C++ build
# follows as a second make. In one make with -j, Verilator's two-target hier
# rules can verilate a block twice at once and leave a partial block library.
verilate_and_make() {
  local top=$1 obj=$2 build=$3 dir=$4 mk
  verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      --hierarchical dv/verilator/hier.vlt \
      --top-module "$top" -Mdir "$obj" -o "V$top" \
      +incdir+dv/model +incdir+dv/channel +incdir+dv/top +incdir+"$dir" \
      -f "rtl/msl_$build.f" \
      $(ls dv/sva/*.sv 2>/dev/null) $(ls "$dir"/*.sv) \
      $(ls dv/model/*.c dv/channel/*.c "$dir"/*.c 2>/dev/null) \
      -CFLAGS "-I$repo/dv/model -I$repo/dv/channel -I$repo/sw/include" \
      -LDFLAGS "-lm" || return 1
  mk="V${top}.mk"
  [ -f "$obj/V${top}_hier.mk" ] && mk="V${top}_hier.mk hier_build"
  make -C "$obj" -j "$build_jobs" -f $mk OPT_FAST="$opt_fast" OPT_SLOW=-O0 OPT_GLOBAL=-O1
}

build_tb() {
  local build=$1 dir=$2 top obj log rc opt_fast=-O0 make_jobs=$build_jobs
  top=tb_$(basename "$dir")
  obj="$build_dir/$build/$top"
  log="$obj.build.log"

  # Give the top-level builds, the longest ones, twice the compile jobs
  if [ "$dir" = dv/top ]; then
    opt_fast=-O1
    make_jobs=$((build_jobs * 2))
  fi
  mkdir -p "$obj"
  echo "building $top for the $build build"
  (cd "$repo" && /usr/bin/time -f '%e %M %U %S' -o "$obj.build.time" \
      bash -c "$(declare -f verilate_and_make); repo='$repo' build_jobs=$make_jobs opt_fast=$opt_fast verilate_and_make '$top' '$obj' '$build' '$dir'") >"$log" 2>&1
  rc=$?
  if [ $rc = 0 ]; then
    echo "built $top for the $build build in $(tail -n1 "$obj.build.time" | cut -d' ' -f1) s"
  else
    echo "build of $top ($build) failed, see $log"; tail -30 "$log"
  fi
  return $rc
}

# Run one test and print its verdict
run_one() {
  local i=$1 name=${names[$1]} build=${builds[$1]} dir=${dirs[$1]} top run log rc verdict
  top=tb_$(basename "$dir")
  run="$build_dir/$build/run/$name"
  log="$run/sim.log"
  rm -rf "$run"; mkdir -p "$run"
  (cd "$run" && REPO="$repo" /usr/bin/time -f '%e %M %U %S' -o "$run/run.time" timeout "$run_timeout" \
      "$build_dir/$build/$top/V$top" +verilator+rand+reset+2 ${args[$i]} >sim.log 2>&1)
  rc=$?
  verdict=FAIL
  if [ $rc = 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    verdict=PASS
    if [ -n "${posts[$i]}" ]; then
      (cd "$run" && REPO="$repo" bash -c "${posts[$i]}" >post.log 2>&1) || verdict=FAIL
    fi
  fi
  [ $rc = 124 ] && echo "timeout after $run_timeout s" >>"$log"
  echo "$verdict $name ($(tail -n1 "$run/run.time" 2>/dev/null | cut -d' ' -f1) s)"
}

# Build a testbench, then run its tests side by side. A group may run more tests than it had
# compile jobs, because the top-level groups finish last and their runs are the longest.
run_group() {
  local key=$1 i active=0
  local build=${key%%:*} dir=${key#*:}
  if build_tb "$build" "$dir"; then
    for i in ${members[$key]}; do
      echo "running ${names[$i]}"
      (run_one "$i" >"$results.$i"; cat "$results.$i") &
      active=$((active + 1))
      if [ $active -ge "$test_jobs" ]; then wait -n; active=$((active - 1)); fi
    done
    wait
  else
    for i in ${members[$key]}; do echo "FAIL ${names[$i]} (build)" | tee "$results.$i"; done
  fi
}

# Group the tests by testbench build, the top level and the widest builds first
declare -A members
keys=()
for i in "${!names[@]}"; do
  key="${builds[$i]}:${dirs[$i]}"
  [ -z "${members[$key]:-}" ] && keys+=("$key")
  members[$key]="${members[$key]:-} $i"
done
weight() {
  local w=0
  case "$1" in large:*) w=4 ;; small:*) w=2 ;; esac
  case "$1" in *:dv/top) w=$((w + 8)) ;; *:dv/units/cdc*|*:dv/units/fft|*:dv/units/equalizer) w=$((w + 1)) ;; esac
  echo "$w $1"
}
mapfile -t keys < <(for k in "${keys[@]}"; do weight "$k"; done | sort -s -k1,1nr | cut -d' ' -f2-)

# Two compile jobs per testbench build and at least two builds side by side, or
# every job on one build when it is alone
slots=$(( jobs / 2 > 2 ? jobs / 2 : 2 ))
[ ${#keys[@]} -lt $slots ] && slots=${#keys[@]}
build_jobs=$(( jobs / slots > 1 ? jobs / slots : 1 ))
test_jobs=$(( jobs / 2 > build_jobs ? jobs / 2 : build_jobs ))

results=$(mktemp -d)/result
start=$(date +%s)
echo "${#names[@]} tests in ${#keys[@]} testbench builds, $slots at a time with $build_jobs compile jobs each"
running=0
for key in "${keys[@]}"; do
  run_group "$key" &
  running=$((running + 1))
  if [ $running -ge $slots ]; then wait -n; running=$((running - 1)); fi
done
wait

# Report build cost and verdicts
echo "== testbench builds (wall time s, peak memory MB, processor time s)"
for key in "${keys[@]}"; do
  build=${key%%:*}; top=tb_$(basename "${key#*:}")
  t="$build_dir/$build/$top.build.time"
  if [ -s "$t" ]; then
    read -r secs kb user sys < <(tail -n1 "$t")
    printf '%-8s %-16s %8s %8d %8s\n' "$build" "$top" "$secs" $((kb / 1024)) "$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }')"
  else
    printf '%-8s %-16s %8s\n' "$build" "$top" "no time"
  fi
done
pass=0; fail=0; xfail=0; xpass=0
echo "== verdicts"
for i in "${!names[@]}"; do
  line=$(cat "$results.$i" 2>/dev/null || echo "FAIL ${names[$i]} (no verdict)")
  echo "$line"
  verdict=${line%% *}
  if [[ "$known" == *" ${names[$i]} "* ]]; then
    if [ "$verdict" = PASS ]; then xpass=$((xpass + 1)); pass=$((pass + 1)); else xfail=$((xfail + 1)); fi
  elif [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done
rm -rf "$(dirname "$results")"

echo "known failures that failed: $xfail, known failures that passed: $xpass"
echo "$pass passed, $fail failed in $(( $(date +%s) - start )) s"
[ $fail = 0 ]
