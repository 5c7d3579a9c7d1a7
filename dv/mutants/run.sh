#!/usr/bin/env bash
# usage: run.sh [id or unit ...]; no argument runs every row of mutants.tsv
set -uo pipefail
self=$(readlink -f "$0")
cd "$(dirname "$self")/../.."

table=dv/mutants/mutants.tsv
out=build/mutants
cpus=${NPROC:-$(nproc)}
jobs=${MUTANT_JOBS:-$(( cpus / 2 > 0 ? cpus / 2 : 1 ))}
build_jobs=$(( cpus / jobs > 0 ? cpus / jobs : 1 ))
timeout=${MUTANT_TIMEOUT:-900}

# every copy compiles into the cache of this tree, so that a mutant recompiles
# only the generated files that its fault changes
if [ -n "$(command -v ccache)" ]; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

[ -f "$table" ] || { echo "mutants: $table is missing"; exit 1; }

# one mutant: copy the tree, change the line, run the named test there
if [ "${1:-}" = "--one" ]; then
  IFS=$'\t' read -r id file line old new operator test waiver <<< "$2"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -
  # the drawn line may have moved since the draw: follow its text when it is unique
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    matches=$(OLD_TEXT="$old" awk '$0 == ENVIRON["OLD_TEXT"] { print NR }' "$dir/$file")
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -eq 1 ]; then
      line=$matches
    else
      line=0
    fi
  fi
  start=$(date +%s)
  if [ "$line" -eq 0 ]; then
    status=line-gone
  else
    NEW_TEXT="$new" awk -v target="$line" 'NR == target { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$file" > "$dir/$file"
    # a unit test builds its unit testbench only, and a top-level test is
    # compiled alone into the top-level testbench
    make -C "$dir" --no-print-directory test TESTS="$test" TB_ONLY=1 NPROC="$build_jobs" \
      TEST_TIMEOUT="$timeout" > "$dir.log" 2>&1
    results=$dir/build/test/results
    # a failing run kills, a missing binary or a wall-clock time-out does not
    if [ ! -s "$results" ]; then
      status=no-test
    elif awk '$1 == "fail" && $3 != 124 && $3 != 127 { found = 1 } END { exit !found }' "$results"; then
      status=killed
    elif awk '$3 == 127 { found = 1 } END { exit !found }' "$results"; then
      status=build-error
    elif awk '$3 == 124 { found = 1 } END { exit !found }' "$results"; then
      status=time-out
    else
      status=survived
    fi
  fi
  seconds=$(( $(date +%s) - start ))
  printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$status" "$file" "$line" "$operator" "$test" "$waiver" \
    > "$dir.result"
  printf '%-12s %s %s:%s %s (%s, %s s)\n' "$status" "$id" "$file" "$line" "$operator" "$test" "$seconds"
  # a killed mutant keeps its verdict and log, not its copy
  [ "$status" = killed ] && rm -rf "$dir"
  exit 0
fi

# rows to run: every row, or those whose id or unit is named
mkdir -p "$out"
rm -rf "$out"/m*
grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$table" | while IFS=$'\t' read -r id file rest; do
  unit=$(basename "$file" .sv)
  unit=${unit#adl_}
  unit=${unit%%_*}
  if [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx -e "$id" -e "$unit"; then
    printf '%s\t%s\t%s\n' "$id" "$file" "$rest"
  fi
done > "$out/rows"
[ -s "$out/rows" ] || { echo "mutants: no rows selected"; exit 1; }

# longest builds first, so that no long build starts last: top-level tests,
# then the unit testbenches by the size of their sources
awk -F'\t' '{
    test = $7; unit = test; sub(/^tb_/, "", unit)
    if (test !~ /^tb_/) weight = 1e9
    else {
      weight = 0; list = "dv/unit/" unit "/files.f"
      while ((getline entry < list) > 0) {
        sub(/\/\/.*/, "", entry); if (entry == "") continue
        while ((getline text < entry) > 0) weight++
        close(entry)
      }
      close(list)
      bench = "dv/unit/" unit "/tb_" unit ".sv"
      while ((getline text < bench) > 0) weight++
      close(bench)
    }
    printf "%d\t%s\n", weight, $0
  }' "$out/rows" | sort -s -t$'\t' -k1,1nr | cut -f2- > "$out/order"

counters() { ccache --print-stats 2>/dev/null | awk '$1 ~ /^(direct|preprocessed)_cache_hit$/ { hit += $2 } $1 == "cache_miss" { miss = $2 } END { print hit + 0, miss + 0 }'; }
[ -n "${CCACHE_DIR:-}" ] && read -r hits_before misses_before <<< "$(counters)"

echo "mutants: running $(wc -l < "$out/rows") mutant(s), $jobs at a time with $build_jobs build jobs each"
xargs -d '\n' -P "$jobs" -n 1 bash "$self" --one < "$out/order"

if [ -n "${CCACHE_DIR:-}" ]; then
  read -r hits_after misses_after <<< "$(counters)"
  echo "mutants: compiler cache $(( hits_after - hits_before )) hits, $(( misses_after - misses_before )) misses"
fi

# summary
cat "$out"/*.result > "$out/results.tsv"
count() { cut -f2 "$out/results.tsv" | grep -cx "$1"; }
killed=$(count killed)
waived=$(awk -F'\t' '$2 == "survived" && $6 != ""' "$out/results.tsv" | wc -l)
open_survivors=$(awk -F'\t' '$2 == "survived" && $6 == ""' "$out/results.tsv" | wc -l)
other=$(awk -F'\t' '$2 != "survived" && $2 != "killed"' "$out/results.tsv" | wc -l)
echo "mutants: $killed killed, $open_survivors survived, $waived waived," \
  "$other not run to a verdict (build error, time-out, line gone or no test)"
status=0
[ "$open_survivors" -eq 0 ] || status=1
[ "$other" -eq 0 ] || status=1
[ "$(wc -l < "$out/results.tsv")" -eq "$(wc -l < "$out/rows")" ] \
  || { echo "mutants: $(wc -l < "$out/rows") rows selected, $(wc -l < "$out/results.tsv") verdicts"; status=1; }
total_waived=$(awk -F'\t' '!/^#/ && $1 != "id" && $8 != ""' "$table" | wc -l)
if [ "$total_waived" -gt 2 ]; then
  echo "mutants: $total_waived waivers in $table, at most 2 are allowed"
  status=1
fi
exit $status
