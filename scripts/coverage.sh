#!/usr/bin/env bash
set -uo pipefail

out=${1:-build/coverage}
units=${COVERAGE_UNITS-rx lkp hdr seq gap out dma csr buf rcv pmu}
verilator=${VERILATOR:-verilator}
flags=${COVERAGE_FLAGS:---coverage-line --coverage-user}
jobs=${COVERAGE_JOBS:-2}
target=90
exclusions=dv/coverage/exclusions.txt

mkdir -p "$out/top/coverage" "$out/units"
failed=""

# top-level suite, with one file of counts per test from the bound dumper. The builds take the
# source lists of the tests, which already bind the formal properties.
{
  cat rtl/dfh_top.f
  echo dv/coverage/dfh_cov_dump.sv
  echo "$(pwd)/dv/coverage/dfh_cov_dump.cpp"
} > "$out/top.f"
# COVERAGE_TOP=0 keeps the top-level results of the previous run
if [ "${COVERAGE_TOP:-1}" = 1 ]; then
  rm -f "$out"/top/coverage/*.dat
  DFH_COVERAGE_DIR=$(cd "$out/top/coverage" && pwd) make --no-print-directory -f dv/top/top.mk test-top \
    TOP_BUILD="$out/top" TOP_LIST="$out/top.f" TOP_JOBS="$jobs" VERILATOR="$verilator $flags" \
    > "$out/top.txt" 2>&1 || failed="$failed top"
fi
tail -n 1 "$out/top.txt"

# unit testbenches, seed 1 each
for unit in $units; do
  dir=$out/units/$unit
  mkdir -p "$dir"
  rm -f "$dir/coverage.dat"
  grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*//' "dv/$unit/tb.f" > "$dir/tb.f"
  if ! "$verilator" --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" $flags \
      --top-module "tb_dfh_$unit" -f "$dir/tb.f" -Mdir "$dir" -o sim > "$dir/build.log" 2>&1; then
    echo "unit $unit: build failed, see $dir/build.log"
    failed="$failed $unit"
    continue
  fi
  if timeout 600 "$dir/sim" +seed=1 +verilator+rand+reset+2 \
      "+verilator+coverage+file+$dir/coverage.dat" > "$dir/run.log" 2>&1 &&
      grep -q '^PASS' "$dir/run.log"; then
    echo "unit $unit: PASS"
  else
    echo "unit $unit: FAIL, see $dir/run.log"
    failed="$failed $unit"
  fi
done

# merge, then line and branch figures per rtl folder. A line's instances count once, a statement
# block is not a branch, and assertion-only code under `ifndef SYNTHESIS and the lines listed in
# the exclusions are left out.
rm -f "$out/uncovered.txt"
verilator_coverage --write "$out/merged.dat" "$out"/top/coverage/*.dat "$out"/units/*/coverage.dat ||
  exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
awk -v target=$target -v uncovered="$out/uncovered.txt" '
  function load(path,    text, n, depth) {
    n = 0; depth = 0
    while ((getline text < path) > 0) {
      source[path, ++n] = text
      if (depth == 0 && text ~ /^[ \t]*`ifndef[ \t]+SYNTHESIS/) depth = 1
      else if (depth > 0 && text ~ /^[ \t]*`if/) depth++
      if (depth > 0) skip[path, n] = 1
      if (depth > 0 && text ~ /^[ \t]*`endif/) depth--
      for (rule = 1; rule <= rules; rule++)
        if (rule_file[rule] == path && text ~ rule_text[rule]) skip[path, n] = 1
    }
    close(path)
  }
  FNR == NR { if ($0 !~ /^[ \t]*(#|$)/) { rules++; rule_file[rules] = $1
              sub(/^[^ \t]+[ \t]+/, ""); rule_text[rules] = $0 }
              next }
  /^SF:/ { file = substr($0, 4); unit = ""
           if (match(file, /rtl\/[a-z]+\//)) unit = substr(file, RSTART + 4, RLENGTH - 5)
           else if (match(file, /rtl\/dfh_[a-z]+\.sv$/)) unit = "top"
           if (unit != "") load(file) }
  unit == "" { next }
  /^DA:/ { split(substr($0, 4), f, ",")
           if ((file, f[1]) in skip) next
           lines[unit]++
           if (f[2] > 0) hit[unit]++
           else print file ":" f[1] ": " source[file, f[1]] > uncovered }
  /^BRDA:/ { split(substr($0, 6), f, ",")
             if (f[3] == "block" || (file, f[1]) in skip) next
             key = file SUBSEP f[1] SUBSEP f[3]
             if (!(key in seen)) { seen[key] = 1; branches[unit]++; missed[key] = unit }
             if (f[4] != "-" && f[4] > 0 && (key in missed)) { delete missed[key]; taken[unit]++ } }
  function pct(a, b) { return b ? 100 * a / b : 100 }
  END {
    for (key in missed) { split(key, k, SUBSEP); print k[1] ":" k[2] ": " k[3] " not taken" > uncovered }
    bad = 0
    printf "%-8s %14s %8s %14s %8s\n", "unit", "lines", "%", "branches", "%"
    for (u in lines) {
      low = pct(hit[u], lines[u]) < target || pct(taken[u], branches[u]) < target
      printf "%-8s %6d/%-7d %8.1f %6d/%-7d %8.1f%s\n", u, hit[u], lines[u], pct(hit[u], lines[u]),
        taken[u], branches[u], pct(taken[u], branches[u]), low ? "  below target" : "" | "sort"
      all_lines += lines[u]; all_hit += hit[u]; all_branches += branches[u]; all_taken += taken[u]
      if (low) bad = 1
    }
    close("sort")
    printf "%-8s %6d/%-7d %8.1f %6d/%-7d %8.1f\n", "all", all_hit, all_lines, pct(all_hit, all_lines),
      all_taken, all_branches, pct(all_taken, all_branches)
    exit bad
  }' "$exclusions" "$out/merged.info" | tee "$out/summary.txt"
below=$?

# the model and testbench cover points, summed over the top-level logs
names=$(grep -ho 'cover_\?\[[^]]*\]' dv/top/model.cpp dv/top/harness.cpp | grep -o '"[^"]*"' | tr -d '"' | sort -u)
cat "$out"/top/logs/*.log 2> /dev/null | grep '^cover:' | tr ' ' '\n' | grep '=' |
  awk -F= '{ count[$1] += $2; if ($2 > 0) tests[$1]++ }
    END { for (n in count) print n, count[n], tests[n] + 0 }' | sort > "$out/cover_hits.txt"
missed=""
for name in $names; do
  awk -v n="$name" '$1 == n && $2 > 0 { f = 1 } END { exit !f }' "$out/cover_hits.txt" ||
    missed="$missed $name"
done
echo "cover points: $(echo $names | wc -w) named, missed:${missed:- none}"

[ -z "$failed" ] || echo "coverage runs failed:$failed"
[ $below -eq 0 ] || echo "coverage below $target% of lines or branches"
[ -z "$failed" ] && [ $below -eq 0 ]
