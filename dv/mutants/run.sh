#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy of rtl/ and run its test
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.list
out=${BUILD_DIR:-build}/mutants
[[ $out == /* ]] || out=$root/$out
jobs=${JOBS:-$(nproc)}
: "${SIM:?run through make, which sets the simulator}"
cd "$root"

# ============================================================================
# One mutant
# ============================================================================

# A row whose line has moved is applied where its text now stands, if that
# text is found exactly once.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$out/$1 found result proof
  rm -rf "$dir" && mkdir -p "$dir" && cp -r rtl "$dir/rtl"
  if grep -qx "$test" <<< "$known"; then
    echo known-failure > "$dir/result"
    return
  fi
  found=$(OLD=$old awk '{ gsub(/^[ \t]+|[ \t]+$/, "") } $0 == ENVIRON["OLD"] { print FNR }' "$file" 2> /dev/null)
  if ! grep -qx "$line" <<< "$found"; then
    [[ -n $found && $(wc -l <<< "$found") -eq 1 ]] || { echo gone > "$dir/result"; return; }
    line=$found
  fi
  NEW=$new awk -v line="$line" 'FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
                                { print }' "$file" > "$dir/$file"

  RTL_DIR=$dir/rtl BUILD_DIR=$dir TEST_DIR=run TESTS=$test KNOWN_LIST=/dev/null JOBS=1 \
    "$root/dv/run_tests.sh" > "$dir/runner.log" 2>&1
  result=$(cat "$dir/run/$test/result" 2> /dev/null || echo "no-test")

  # A row proved equal to the RTL passes its test, and its proofs decide
  if [[ -n ${proved[$id]:-} && $result == pass ]]; then
    result=proved
    for proof in ${proved[$id]//,/ }; do
      make -s -C "$root" BUILD_DIR="$dir" "formal-$proof" >> "$dir/proof.log" 2>&1 || result=proof-failed
    done
  fi
  echo "$result" > "$dir/result"
}

# ============================================================================
# All rows
# ============================================================================

known=$(grep -v '^#' dv/known_failures.list 2> /dev/null | awk '{ print $1 }')
declare -A waived=()
if [[ -f $waivers ]]; then
  while read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n $reason ]] || { echo "$waivers: $id has no reason"; exit 1; }
    waived[$id]=$reason
  done < "$waivers"
fi
# Survivors that no test catches yet and that are not shown equivalent are
# listed as open, each with its reason, like a known test failure: they are
# reported on every run and do not fail it.
opens=$root/dv/mutants/open.list
declare -A open=()
if [[ -f $opens ]]; then
  while read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n $reason ]] || { echo "$opens: $id has no reason"; exit 1; }
    open[$id]=$reason
  done < "$opens"
fi

# Survivors proved equal to the RTL, each with its proofs (formal/ targets)
# and its reason
provens=$root/dv/mutants/proved.list
declare -A proved=() proved_reason=()
if [[ -f $provens ]]; then
  while read -r id proofs reason; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n $proofs && -n $reason ]] || { echo "$provens: $id has no proof or no reason"; exit 1; }
    proved[$id]=$proofs
    proved_reason[$id]=$reason
  done < "$provens"
fi

if ((${#waived[@]} > 2)); then
  echo "$waivers: ${#waived[@]} waivers, at most 2 are allowed"
  exit 1
fi

ids=()
declare -A where=()
# MUTANTS='m001 m002' runs only those rows
while IFS=$'\t' read -r id file line old new unit test; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ -z ${MUTANTS:-} || " $MUTANTS " == *" $id "* ]] || continue
  ids+=("$id")
  where[$id]="$file:$line $unit ($test)"
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
done < "$table"
wait

# ============================================================================
# Summary
# ============================================================================

killed=0 survived=0 stale=0 opened=0 equal=0 waived_count=0 stale_ids=" "
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result")
  case $result in
    fail)
      killed=$((killed + 1))
      if [[ -n ${open[$id]:-} ]]; then
        echo "KILLED    $id ${where[$id]} (listed as open, now killed)"
      else
        echo "KILLED    $id ${where[$id]}"
      fi ;;
    proved)
      equal=$((equal + 1))
      echo "PROVED    $id ${where[$id]}: equal to the RTL by formal ${proved[$id]//,/ and }, ${proved_reason[$id]}" ;;
    gone | build-error)
      stale=$((stale + 1))
      stale_ids+="$id "
      echo "STALE     $id ${where[$id]}: $result, so the row leaves the table (PRUNE=1)" ;;
    *)
      if [[ -n ${waived[$id]:-} ]]; then
        waived_count=$((waived_count + 1))
        echo "WAIVED    $id ${where[$id]}: $result, ${waived[$id]}"
      elif [[ -n ${open[$id]:-} && $result == pass ]]; then
        opened=$((opened + 1))
        echo "OPEN      $id ${where[$id]}: $result, ${open[$id]}"
      elif [[ $result == proof-failed ]]; then
        survived=$((survived + 1))
        echo "SURVIVED  $id ${where[$id]}: listed as proved, a proof failed, see ${out#"$root"/}/$id/proof.log"
      else
        survived=$((survived + 1))
        echo "SURVIVED  $id ${where[$id]}: $result, see ${out#"$root"/}/$id"
      fi ;;
  esac
done

if [[ ${PRUNE:-0} == 1 && -n $stale_ids ]]; then
  awk -F '\t' -v ids="$stale_ids" 'index(ids, " " $1 " ") == 0' "$table" > "$table.new" && mv "$table.new" "$table"
  echo "mutants: removed stale rows$stale_ids"
fi
for id in "${ids[@]}"; do cat "$out/$id"/run/*/cpu 2> /dev/null; done |
  awk '{ total += $1 } END { printf "CPU time of the mutant runs: %.0f s\n", total }'
((${#ids[@]})) || echo "mutants: the table has no rows yet"
echo "mutants: ${#ids[@]} rows, $killed killed, $equal proved, $waived_count waived, $opened open, $survived survived, $stale stale"
((survived == 0 && stale == 0))
