#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : parallel test runner over dv/tests.list
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
test_list=${TEST_LIST:-$root/dv/tests.list}
known_list=${KNOWN_LIST:-$root/dv/known_failures.list}
out=${BUILD_DIR:-build}/${TEST_DIR:-tests}
[[ $out == /* ]] || out=$root/$out
rtl=${RTL_DIR:-$root/rtl}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-300}
cache=
[[ ${TEST_CACHE:-0} == 1 && -n ${SIM_CACHE_OPT:-} ]] && cache=$out/cache
: "${SIM:?run through make, which sets the simulator}"

# ============================================================================
# One test in its own folder
# ============================================================================

# The folder links the repository, so file lists resolve from the root while
# every output of the run stays in the folder.
run_one() {
  local name=$1 file_list=$2 top=$3 seed=$4 dir=$out/$1 entry arg text code result limit=$limit
  local -a extra=() words=()
  shift 4
  mkdir -p "$dir"
  for entry in "$root"/*; do
    [[ $(basename "$entry") == build ]] || ln -s "$entry" "$dir/"
  done
  ln -sfn "$rtl" "$dir/rtl"

  [[ -n $cache ]] && extra+=($SIM_CACHE_OPT "$cache")
  for arg in "$@"; do
    if [[ $arg == timeout=* ]]; then
      limit=${arg#*=}
    elif [[ $arg == random-init=* ]]; then
      text=${SIM_RANDOM_INIT//@SEED@/$seed}
      read -ra words <<< "${text//@MODULE@/${arg#*=}}"
      extra+=("${words[@]}")
    else
      extra+=("$arg")
    fi
  done

  # The CPU seconds (user and system) of the run go to the folder's cpu file.
  local TIMEFORMAT='%U %S'
  { time (cd "$dir" && timeout -k 10 "$limit" $SIM $SIM_FLAGS $SIM_LIST_OPT "$file_list" \
      $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" $SIM_STATUS_OPT status.txt "${extra[@]}" \
      > sim.log 2>&1 < /dev/null); } 2> "$dir/cpu.raw"
  code=$?
  awk '{ printf "%.1f\n", $1 + $2 }' "$dir/cpu.raw" > "$dir/cpu" && rm -f "$dir/cpu.raw"

  if ((code == 0)); then
    grep -qx 'TEST PASSED' "$dir/sim.log" && result=pass || result=no-pass-line
  elif ((code == 124 || code == 137)); then
    result=timeout
  elif ((code != 1)); then
    result=crash
  elif [[ -s $dir/status.txt && $(head -n 1 "$dir/status.txt") != "$SIM_REFUSED"* ]]; then
    result=fail
  else
    result=build-error
  fi
  echo "$result" > "$dir/result"
}

# ============================================================================
# Selection and launch
# ============================================================================

declare -A known=()
if [[ -f $known_list ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -n $reason ]] || { echo "$known_list: $name has no reason"; exit 1; }
    known[$name]=$reason
  done < "$known_list"
fi

names=() rows=()
while read -r row; do
  read -ra fields <<< "$row"
  name=${fields[0]:-}
  [[ -z $name || $name == \#* ]] && continue
  ((${#fields[@]} >= 4)) || { echo "$test_list: $name needs a file list, a top and a seed"; exit 1; }
  if [[ -n ${TESTS:-} ]]; then
    picked=0
    set -f
    for pattern in $TESTS; do [[ $name == $pattern ]] && picked=1; done
    set +f
    ((picked)) || continue
  fi
  [[ " ${names[*]} " == *" $name "* ]] && { echo "$test_list: $name is listed twice"; exit 1; }
  names+=("$name")
  rows+=("$row")
done < "$test_list"

# Rows that differ only in seed and plusargs share one compiled design in the
# cache. The first row of each such group runs alone, and the others start
# once it has ended, so no two runs write the same cache entry at once.
declare -A first_of=()
leader=()
for index in "${!rows[@]}"; do
  read -ra fields <<< "${rows[index]}"
  key="${fields[1]} ${fields[2]}"
  for arg in "${fields[@]:4}"; do
    [[ $arg == +* || $arg == timeout=* ]] || key+=" $arg"
  done
  [[ -z $cache || $key == *random-init=* ]] && key="row $index"
  [[ -n ${first_of[$key]:-} ]] || first_of[$key]=$index
  leader+=("${first_of[$key]}")
  rm -rf "${out:?}/${names[index]}"
done

pending=("${!rows[@]}")
while ((${#pending[@]})); do
  started=0
  for slot in "${!pending[@]}"; do
    index=${pending[slot]}
    lead=${leader[index]}
    ((lead == index)) || [[ -f $out/${names[lead]}/result ]] || [[ -z $(jobs -rp) ]] || continue
    while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
    read -ra fields <<< "${rows[index]}"
    run_one "${fields[@]}" &
    unset 'pending[slot]'
    started=1
    break
  done
  ((started)) || wait -n
done
wait
[[ -n $cache ]] && rm -rf "$cache"

# ============================================================================
# Summary
# ============================================================================

passed=0 failed=0 known_failed=0
for name in "${names[@]}"; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo crash)
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    if [[ -n ${known[$name]:-} ]]; then
      echo "PASS   $name (listed as a known failure, now passes)"
    else
      echo "PASS   $name"
    fi
  elif [[ -n ${known[$name]:-} ]]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN  $name ($result: ${known[$name]})"
  else
    failed=$((failed + 1))
    echo "FAIL   $name ($result, see ${out#"$root"/}/$name/sim.log)"
  fi
done

# CPU seconds of every test, longest first
for name in "${names[@]}"; do
  printf '%8s  %s\n' "$(cat "$out/$name/cpu" 2>/dev/null || echo -)" "$name"
done | sort -rn > "$out/cpu.txt"
awk '{ total += $1 } END { printf "CPU time: %.0f s in %d tests, listed in %s\n", total, NR, FILENAME }' \
  "$out/cpu.txt" | sed "s|$root/||"

((${#names[@]})) || echo "no test ran"
line="$passed passed, $failed failed"
((known_failed)) && line+=", $known_failed known"
echo "$line"
((${#names[@]} > 0 && failed == 0))
