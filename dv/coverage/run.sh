#!/usr/bin/env bash
# ============================================================================
# run.sh : line, branch and cover point coverage in Verilator
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/coverage
run_list=${COVERAGE_LIST:-$here/runs.list}
out=${BUILD_DIR:-build}/coverage
[[ $out == /* ]] || out=$root/$out
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-300}
cd "$root"

command -v verilator > /dev/null || { echo "coverage: verilator not found"; exit 1; }
command -v python3 > /dev/null || { echo "coverage: python3 not found"; exit 1; }
# Builds are kept, so an unchanged build only verilates again
rm -rf "$out/runs" && mkdir -p "$out"

# ============================================================================
# Runs and builds
# ============================================================================

# A row is name, file list, top, seed, then parameters (-G NAME=VALUE),
# defines (-D NAME) and C sources, which select the build, and plusargs, which
# go to the run.  Every run starts from zero register values, and
# random-init= is passed over.  Verilator has two states, so a random start
# looks to the checkers' reset window like a reset already over, where the
# simulator starts it unknown; the random start is left to make test.
#
# Under Verilator the injection taps reach the macro models through exported
# functions that a C dispatcher calls in each tap's scope. The dispatcher is
# added here, and not in the file lists, because the simulator keeps no
# compiled design that holds DPI-C code. Without the dispatcher the bind is
# left out, and a run that injects then fails.
bind=dv/inject/mnd_macro_bind.sv
dispatcher=dv/inject/mnd_inject_dpi.c
names=() builds=() seeds=() plusargs=() build_order=()
declare -A build_args=()
mkdir -p "$out/lists"
while read -r row; do
  read -ra fields <<< "$row"
  name=${fields[0]:-}
  [[ -z $name || $name == \#* ]] && continue
  ((${#fields[@]} >= 4)) || { echo "$run_list: $name needs a file list, a top and a seed"; exit 1; }
  file_list=$out/lists/$(basename "${fields[1]}")
  [[ -f ${fields[1]} ]] || { echo "$run_list: $name: no ${fields[1]}"; exit 1; }
  args=(-f "$file_list" --top-module "${fields[2]}") run_args=()
  if [[ -f $dispatcher ]]; then
    cp "${fields[1]}" "$file_list"
    grep -qxF "$bind" "$file_list" && args+=("$dispatcher")
  else
    grep -vxF "$bind" "${fields[1]}" > "$file_list"
  fi
  for ((i = 4; i < ${#fields[@]}; i++)); do
    case ${fields[i]} in
      -G) args+=("-G${fields[i + 1]}"); i=$((i + 1)) ;;
      -D) args+=("+define+${fields[i + 1]}"); i=$((i + 1)) ;;
      *.c) args+=("${fields[i]}") ;;
      +*) run_args+=("${fields[i]}") ;;
      random-init=*) ;;
      *) echo "$run_list: $name: cannot place ${fields[i]}"; exit 1 ;;
    esac
  done
  key=$(echo "${args[*]}" | md5sum | cut -c1-12)
  [[ -n ${build_args[$key]:-} ]] || build_order+=("$key")
  build_args[$key]="${args[*]}"
  [[ " ${names[*]} " == *" $name "* ]] && { echo "$run_list: $name is listed twice"; exit 1; }
  names+=("$name") builds+=("$key") seeds+=("${fields[3]}") plusargs+=("${run_args[*]}")
done < "$run_list"
((${#names[@]})) || { echo "coverage: $run_list lists no run"; exit 1; }

# Code is compiled without optimization, because these runs are short and the
# compile of the generated code is the larger cost.  Xs and initial values are
# zero from the build, as the zero start above needs, which keeps the code
# smaller than a choice made at run time.  A build is kept while no
# source is newer than its binary.  The dispatcher's references to the taps'
# exports are weak, and the linker takes no archive member for a weak
# reference, so the exports are named as undefined to pull them in.
link_flags=-Wl,-u,mnd_macro_access_1rw,-u,mnd_macro_access_1r1w
build_one() {
  local key=$1 dir=$out/build/$1 code
  local TIMEFORMAT='%U %S'
  mkdir -p "$dir"
  rm -f "$dir/done"
  if [[ -x $dir/sim && -z $(find rtl dv/bfm dv/inject dv/model dv/models dv/top dv/unit \
      "$here/coverage.vlt" -newer "$dir/sim" -type f -print -quit) ]]; then
    echo 0 > "$dir/cpu"
    touch "$dir/done"
    return
  fi
  # shellcheck disable=SC2086
  { time (verilator --binary --timing --assert --coverage-line --coverage-user \
      --x-assign 0 --x-initial fast -Wno-fatal -Wno-lint -Wno-style \
      -y dv/models "$here/coverage.vlt" ${build_args[$key]} --Mdir "$dir" -o sim -j 1 \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 USER_LDFLAGS=$link_flags" \
      > "$dir/build.log" 2>&1); } 2> "$dir/cpu.raw"
  code=$?
  awk '{ printf "%.1f\n", $1 + $2 }' "$dir/cpu.raw" > "$dir/cpu" && rm -f "$dir/cpu.raw"
  ((code == 0)) || echo "coverage: build $key failed, see ${out#"$root"/}/build/$key/build.log"
  touch "$dir/done"
}

# ============================================================================
# One run in its own folder
# ============================================================================

run_one() {
  local name=$1 key=$2 seed=$3 dir=$out/runs/$1 code result
  shift 3
  mkdir -p "$dir"
  if [[ ! -x $out/build/$key/sim ]]; then
    echo build-error > "$dir/result"
    return
  fi
  local TIMEFORMAT='%U %S'
  # shellcheck disable=SC2068
  { time (cd "$root" && timeout -k 10 "$limit" "$out/build/$key/sim" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$dir/coverage.dat" $@ \
      > "$dir/sim.log" 2>&1 < /dev/null); } 2> "$dir/cpu.raw"
  code=$?
  awk '{ printf "%.1f\n", $1 + $2 }' "$dir/cpu.raw" > "$dir/cpu" && rm -f "$dir/cpu.raw"
  if ((code == 124 || code == 137)); then
    result=timeout
  elif ((code != 0)); then
    result=fail
  elif ! grep -qx 'TEST PASSED' "$dir/sim.log"; then
    result=no-pass-line
  elif [[ ! -s $dir/coverage.dat ]]; then
    result=no-coverage-file
  else
    result=pass
  fi
  echo "$result" > "$dir/result"
}

# ============================================================================
# Launch
# ============================================================================

# Builds start first, in the order of their first row, so the list puts the
# longest build first. Each run starts once its build is done, while other
# builds go on, and every job keeps to one core.
for key in "${build_order[@]}"; do rm -f "$out/build/$key/done"; done
waiting_builds=("${build_order[@]}")
waiting_runs=("${!names[@]}")
while ((${#waiting_builds[@]} + ${#waiting_runs[@]})); do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  if ((${#waiting_builds[@]})); then
    echo "build ${waiting_builds[0]}: ${build_args[${waiting_builds[0]}]}"
    build_one "${waiting_builds[0]}" &
    waiting_builds=("${waiting_builds[@]:1}")
    continue
  fi
  started=0
  for slot in "${!waiting_runs[@]}"; do
    i=${waiting_runs[slot]}
    [[ -f $out/build/${builds[i]}/done ]] || continue
    # shellcheck disable=SC2086
    run_one "${names[i]}" "${builds[i]}" "${seeds[i]}" ${plusargs[i]} &
    unset 'waiting_runs[slot]'
    started=1
    break
  done
  ((started)) || wait -n || sleep 5
done
wait

# ============================================================================
# Summary
# ============================================================================

# Only the files of passed runs are merged, and any other run fails the target
passed=() failed=0
for name in "${names[@]}"; do
  result=$(cat "$out/runs/$name/result" 2> /dev/null || echo crash)
  if [[ $result == pass ]]; then
    passed+=("$out/runs/$name/coverage.dat")
    echo "PASS   $name"
  else
    failed=$((failed + 1))
    echo "FAIL   $name ($result, see ${out#"$root"/}/runs/$name/sim.log)"
  fi
done
# CPU seconds of every build and run, longest first
{
  for key in "${build_order[@]}"; do
    printf '%8s  build %s %s\n' "$(cat "$out/build/$key/cpu" 2> /dev/null || echo -)" "$key" \
      "${build_args[$key]}"
  done
  for name in "${names[@]}"; do
    printf '%8s  run %s\n' "$(cat "$out/runs/$name/cpu" 2> /dev/null || echo -)" "$name"
  done
} | sort -rn > "$out/cpu.txt"
awk '$2 == "build" { builds += $1 } $2 == "run" { runs += $1 }
  END { printf "CPU time: %.0f s, %.0f s in builds and %.0f s in runs, listed in %s\n",
        builds + runs, builds, runs, FILENAME }' "$out/cpu.txt" | sed "s|$root/||"

echo "coverage runs: ${#passed[@]} passed, $failed failed"
python3 "$here/report.py" "$root" "$here/exclusions.list" "$here/known.list" "$out" "${passed[@]}"
status=$?
((failed == 0 && status == 0))
