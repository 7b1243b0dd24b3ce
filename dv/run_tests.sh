#!/usr/bin/env bash
# Regression runner
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build_dir=build
jobs=$(nproc)
run_timeout=1500
lists=()
selected=()
# TEST_COVERAGE=1 stands for --coverage, for the mutant copies that make mutants starts
coverage=${TEST_COVERAGE:-0}
while [ $# -gt 0 ]; do
  case "$1" in
    --build-dir) build_dir=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) run_timeout=$2; shift 2 ;;
    --list) lists+=("$2"); shift 2 ;;
    --coverage) coverage=1; shift ;;
    *) selected+=("$1"); shift ;;
  esac
done
case "$build_dir" in /*) ;; *) build_dir="$repo/$build_dir" ;; esac
command -v /usr/bin/time >/dev/null || { echo "missing tool: /usr/bin/time"; exit 1; }

trim() { local s="$1"; s="${s#"${s%%[![:space:]]*}"}"; printf '%s' "${s%"${s##*[![:space:]]}"}"; }

# Read the test lists
[ ${#lists[@]} -gt 0 ] || lists=(dv/tests.list)
for list in "${lists[@]}"; do
  [ -f "$repo/$list" ] || { echo "missing test list: $list"; exit 1; }
done
names=(); builds=(); dirs=(); args=(); posts=()
declare -A top_tests
while IFS= read -r line; do
  case "$line" in ''|'#'*) continue ;; esac
  IFS='|' read -r name build dir plus post <<<"$line"
  name=$(trim "$name"); build=$(trim "$build"); dir=$(trim "$dir")
  if [ "$dir" = dv/top ]; then
    test=""
    [[ "$plus" == *+test=* ]] && { test=${plus#*+test=}; test=${test%% *}; }
    phases=${test//[^,]/}
    top_tests[$build]=$(( ${top_tests[$build]:-0} + 1 + ${#phases} ))
  fi
  if [ ${#selected[@]} -gt 0 ]; then
    keep=0
    for s in "${selected[@]}"; do [ "$s" = "$name" ] && keep=1; done
    [ $keep = 1 ] || continue
  fi
  names+=("$name"); builds+=("$build"); dirs+=("$dir")
  args+=("$(trim "${plus:-}")"); posts+=("$(trim "${post:-}")")
done < <(for list in "${lists[@]}"; do cat "$repo/$list"; done)

if [ ${#names[@]} = 0 ]; then
  echo "no test selected"
  exit 1
fi
duplicate=$(printf '%s\n' "${names[@]}" | sort | uniq -d | head -1)
[ -z "$duplicate" ] || { echo "test listed twice: $duplicate"; exit 1; }
for s in "${selected[@]}"; do
  found=0
  for n in "${names[@]}"; do [ "$n" = "$s" ] && found=1; done
  [ $found = 1 ] || { echo "unknown test: $s"; exit 1; }
done

# Collect line, branch and cover point counts, with the covergroups bound in the testbenches
export COVERAGE_ARGS="" COVERAGE_FILES=""
if [ $coverage = 1 ]; then
  COVERAGE_ARGS="--coverage-line --coverage-user"
  COVERAGE_FILES=$(cd "$repo" && ls dv/coverage/*.sv)
fi

known=" $(grep -v '^#' "$repo/dv/known_failures.list" | tr '\n' ' ') "


# Share object files between testbench builds of one run when ccache is there
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="${CCACHE_DIR:-$build_dir/ccache}" CCACHE_BASEDIR="${CCACHE_BASEDIR:-$repo}"
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Build one testbench, each unique module of hier.vlt compiled once.
# Initialisation code is compiled without optimisation. The cycle code of the
# unit testbenches is compiled at -O0, which halves their compile time, and that
# of the top-level testbench as top_opt picks.
# Verilator runs the per-block verilation on its own first and the C++ build
# follows as a second make. In one make with -j, Verilator's two-target hier
# rules can verilate a block twice at once and leave a partial block library.
verilate_and_make() {
  local top=$1 obj=$2 build=$3 dir=$4 lib=$5 mk sources kind main=(--main)
  sources=(-f "rtl/msl_$build.f")

  # Take the coverage main, which writes the counts before the hierarchical blocks free them
  if [ -n "$COVERAGE_ARGS" ]; then
    sed "s/Vtb_top/V$top/g" dv/coverage/msl_cov_main.cpp >"$obj/V${top}__cov_main.cpp" || return 1
    main=(--cc "$obj/V${top}__cov_main.cpp")
  fi

  # Link the FFT cores from the libraries in place of rtl/cdc/msl_fft_core.v
  if [ -n "$lib" ]; then
    flatten_list "rtl/msl_$build.f" | grep -v '/msl_fft_core\.v$' >"$obj/rtl.f"
    sources=(-f "$obj/rtl.f" dv/verilator/msl_fft_core_stub.sv)
    for kind in forward inverse; do
      sources+=("$lib/$kind/msl_fft_lib_$kind.sv" "$lib/$kind/libmsl_fft_lib_$kind.a")
    done
  fi

  verilator "${main[@]}" --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      --hierarchical dv/verilator/hier.vlt $COVERAGE_ARGS \
      --top-module "$top" -Mdir "$obj" -o "V$top" \
      +incdir+dv/model +incdir+dv/channel +incdir+dv/top +incdir+"$dir" \
      "${sources[@]}" \
      $(ls dv/sva/*.sv 2>/dev/null) $COVERAGE_FILES $(ls "$dir"/*.sv) \
      $(ls dv/model/*.c dv/channel/*.c "$dir"/*.c 2>/dev/null) \
      -CFLAGS "-I$repo/dv/model -I$repo/dv/channel -I$repo/sw/include" \
      -LDFLAGS "-lm" || return 1
  mk="V${top}.mk"
  [ -f "$obj/V${top}_hier.mk" ] && mk="V${top}_hier.mk hier_build"
  make -C "$obj" -j "$build_jobs" -f $mk OPT_FAST="$opt_fast" OPT_SLOW=-O0 OPT_GLOBAL=-O1
}

# Print the files of a Verilator file list, nested lists expanded
flatten_list() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    case "$line" in
      -f\ *) flatten_list "${line#-f }" ;;
      *) printf '%s\n' "$line" ;;
    esac
  done <"$1"
}

# Compile the forward and inverse FFT cores of one build as two libraries, with
# their bound checkers inside. Verilator 5.052 does not match the parameters of a
# hierarchical FFT block to its instances and compiles every core flat into each
# testbench that holds it, which made the FFT most of the build time.
make_fft_lib() {
  local build=$1 lib=$2 opt_fast=$3 kind inverse pids=() rc=0
  for kind in forward inverse; do
    inverse=0
    [ $kind = inverse ] && inverse=1
    ( verilator --cc --lib-create "msl_fft_lib_$kind" --prefix "Vmsl_fft_lib_$kind" \
          --top-module msl_fft_lib -GINVERSE=$inverse \
          --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
          -Mdir "$lib/$kind" -f "rtl/msl_$build.f" $(ls dv/sva/*.sv) dv/verilator/msl_fft_lib.sv &&
        make -C "$lib/$kind" -j "$build_jobs" -f "Vmsl_fft_lib_$kind.mk" \
          OPT_FAST="$opt_fast" OPT_SLOW=-O0 OPT_GLOBAL=-O1 ) &
    pids+=($!)
  done
  for kind in "${pids[@]}"; do wait "$kind" || rc=1; done
  return $rc
}

# Pick the cycle-code optimization of a build's top-level testbench. At -O0 a compile
# takes about 60% less processor time and a run about three times as long, so -O1 is used
# only where the lists read hold at least three top-level runs of the build. A test that
# lists several phases (+test=reset_bus,backpressure) counts once per phase. The
# choice follows the lists and not the selected tests, so that a mutant copy running
# one test of dv/tests.list compiles as make test did and finds its objects in ccache.
top_opt() {
  if [ "${top_tests[$1]:-0}" -ge 3 ]; then echo -O1; else echo -O0; fi
}

# Build the FFT libraries of a build once per run, whichever testbench asks first.
# They take the optimization of the build's top-level testbench unless FFT_LIB_OPT names
# one. A mutant copy that changes the FFT cores sets -O0, because its libraries miss
# ccache anyway and its unit test runs for seconds.
build_fft_lib() {
  local build=$1 lib="$build_dir/$1/fft_lib" opt_fast
  opt_fast=${FFT_LIB_OPT:-$(top_opt "$build")}
  mkdir -p "$build_dir/$build"
  (
    flock 9
    [ "$(cat "$lib/built" 2>/dev/null)" = "$run_token" ] && exit 0
    rm -rf "$lib"; mkdir -p "$lib"
    echo "building the FFT libraries for the $build build"
    (cd "$repo" && /usr/bin/time -f '%e %M %U %S' -o "$lib.build.time" \
        bash -c "$(declare -f make_fft_lib); build_jobs=$build_jobs make_fft_lib '$build' '$lib' '$opt_fast'") >"$lib.build.log" 2>&1
    rc=$?
    if [ $rc != 0 ]; then
      echo "build of the FFT libraries ($build) failed, see $lib.build.log"; tail -30 "$lib.build.log"
      exit 1
    fi
    echo "built the FFT libraries for the $build build in $(tail -n1 "$lib.build.time" | cut -d' ' -f1) s"
    echo "$run_token" >"$lib/built"
  ) 9>"$lib.lock"
}

build_tb() {
  local build=$1 dir=$2 top obj log rc opt_fast=-O0 make_jobs=$build_jobs lib=""
  top=tb_$(basename "$dir")
  obj="$build_dir/$build/$top"
  log="$obj.build.log"

  # Give the top-level builds, the longest ones, twice the compile jobs
  if [ "$dir" = dv/top ]; then
    opt_fast=$(top_opt "$build")
    make_jobs=$((build_jobs * 2))
  fi

  # Take the FFT cores from the build's libraries where the testbench holds them.
  # The libraries carry no coverage, because Verilator 5.052 writes the counts of a
  # --lib-create model after freeing them, so the P = 32 FFT testbench of a coverage
  # run compiles its cores flat to measure them.
  if [ "$coverage:$build:$dir" != 1:p32:dv/units/fft ] && grep -qwE 'msl_(top|cdc|fft_core)' "$repo/$dir"/*.sv; then
    build_fft_lib "$build" || return 1
    lib="$build_dir/$build/fft_lib"
  fi

  mkdir -p "$obj"
  echo "building $top for the $build build"
  (cd "$repo" && /usr/bin/time -f '%e %M %U %S' -o "$obj.build.time" \
      bash -c "$(declare -f verilate_and_make flatten_list); repo='$repo' build_jobs=$make_jobs opt_fast=$opt_fast verilate_and_make '$top' '$obj' '$build' '$dir' '$lib'") >"$log" 2>&1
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

  # Limit the run by processor time, so that a loaded machine does not stop a slow but
  # sound run. The wall-clock limit, four times as long, catches a run that stops computing.
  (cd "$run" && ulimit -S -t "$run_timeout" && REPO="$repo" /usr/bin/time -f '%e %M %U %S' -o "$run/run.time" \
      timeout "$((4 * run_timeout))" \
      "$build_dir/$build/$top/V$top" +verilator+rand+reset+2 ${args[$i]} >sim.log 2>&1)
  rc=$?
  verdict=FAIL
  if [ $rc = 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    verdict=PASS
    if [ -n "${posts[$i]}" ]; then
      (cd "$run" && REPO="$repo" bash -c "${posts[$i]}" >post.log 2>&1) || verdict=FAIL
    fi
  fi
  case $rc in
    124) echo "timeout after $((4 * run_timeout)) s of wall time" >>"$log" ;;
    152) echo "timeout after $run_timeout s of processor time" >>"$log" ;;
  esac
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
run_token="$$.$(date +%s%N)"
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
# Print the processor seconds of a time file and add them to a total
processor_time() {
  local secs kb user sys
  read -r secs kb user sys < <(tail -n1 "$1")
  awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }'
}

echo "== testbench builds (wall time s, peak memory MB, processor time s)"
build_total=0
for key in "${keys[@]}"; do
  build=${key%%:*}; top=tb_$(basename "${key#*:}")
  t="$build_dir/$build/$top.build.time"
  if [ -s "$t" ]; then
    read -r secs kb user sys < <(tail -n1 "$t")
    cpu=$(processor_time "$t")
    build_total=$((build_total + cpu))
    printf '%-8s %-16s %8s %8d %8s\n' "$build" "$top" "$secs" $((kb / 1024)) "$cpu"
  else
    printf '%-8s %-16s %8s\n' "$build" "$top" "no time"
  fi
done
for build in $(printf '%s\n' "${keys[@]}" | cut -d: -f1 | sort -u); do
  t="$build_dir/$build/fft_lib.build.time"
  if [ -s "$t" ]; then
    read -r secs kb user sys < <(tail -n1 "$t")
    cpu=$(processor_time "$t")
    build_total=$((build_total + cpu))
    printf '%-8s %-16s %8s %8d %8s\n' "$build" "FFT libraries" "$secs" $((kb / 1024)) "$cpu"
  fi
done

# Sum the processor time of the runs
run_total=0
for i in "${!names[@]}"; do
  t="$build_dir/${builds[$i]}/run/${names[$i]}/run.time"
  [ -s "$t" ] && run_total=$((run_total + $(processor_time "$t")))
done
echo "processor time: $build_total s in testbench builds, $run_total s in runs"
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
