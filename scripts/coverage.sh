#!/usr/bin/env bash
set -uo pipefail

out=${1:-build/coverage}
known_list=dv/known_failures.txt
# a known failure stops at its first error, before its coverage data and cover counts are written
if [ -z "${COVERAGE_TESTS+set}" ]; then
  known=""
  [ -f "$known_list" ] && known=$(awk '!/^[[:space:]]*(#|$)/ {print $1}' "$known_list")
  tests=$(awk -v known="$known" 'BEGIN { n = split(known, list, "\n"); for (i = 1; i <= n; i++) skip[list[i]] = 1 }
    !/^[[:space:]]*(#|$)/ && !($1 in skip) {print $1}' dv/top/tests.txt)
  for name in $known; do
    grep -q "^$name\b" dv/top/tests.txt && echo "note: $name is a known failure and left out of coverage"
  done
else
  tests=$COVERAGE_TESTS
fi
runs=${COVERAGE_RUNS-}
units=${COVERAGE_UNITS-rx lkp hdr seq gap out dma csr buf rcv pmu}
build=${BUILD:-build}
top_list=${TOP_LIST:-rtl/dfh_top.f}
top_sim=${TOP_SIM:-$build/top/obj/Vdfh_top}
top_logs=${TOP_LOGS:-$build/top/logs}
exclusions=dv/coverage/exclusions.txt
plan=doc/verification.rst
target=90

failed=""
fail() {
  echo "error: $*"
  failed="$failed
$*"
}

command -v verilator_coverage > /dev/null || { echo "error: verilator_coverage not found on PATH"; exit 1; }
mkdir -p "$out"
rm -f "$out"/merged.dat "$out"/merged.info "$out"/summary.txt "$out"/cover_points.txt "$out"/uncovered.txt

# data files of this run
files=()
check_data() {
  local data=$1 sim=$2
  if [ ! -s "$data" ]; then
    fail "no coverage data $data"
  elif [ ! "$data" -nt "$sim" ]; then
    fail "coverage data $data is older than its simulator $sim"
  else
    files+=("$data")
  fi
}
for test in $tests; do
  check_data "$out/top/$test.dat" "$top_sim"
done
for run in $runs; do
  check_data "$out/units/$run.dat" "$build/${run%%.*}/sim"
done
[ -n "$tests$runs" ] || fail "no runs given"

# exclusions, each group of entries under the comment that gives its reason
awk '
  /^[ \t]*$/ { reason = ""; last = "blank"; next }
  /^#/ { text = $0; sub(/^#[ \t]*/, "", text)
         reason = (last == "comment") ? reason " " text : text; last = "comment"; next }
  ($1 == "file" || $1 == "top-file") && NF == 2 {
    if (reason == "") { print "error: exclusions line " NR " has no reason: " $0; bad = 1 }
    printf "%s\t%s\t\t%s\n", $1, $2, reason; last = "entry"; next }
  ($1 == "line" || $1 == "region") && NF >= 3 {
    if (reason == "") { print "error: exclusions line " NR " has no reason: " $0; bad = 1 }
    kind = $1; path = $2; sub(/^[^ \t]+[ \t]+[^ \t]+[ \t]+/, "")
    printf "%s\t%s\t%s\t%s\n", kind, path, $0, reason; last = "entry"; next }
  { print "error: exclusions line " NR " does not parse: " $0; bad = 1 }
  END { exit bad }' "$exclusions" > "$out/exclusions.tsv" || fail "$exclusions is not valid"

# merge
if [ ${#files[@]} -gt 0 ]; then
  verilator_coverage --write "$out/merged.dat" "${files[@]}" &&
    verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" ||
    fail "verilator_coverage could not merge the data"
fi
[ -s "$out/merged.dat" ] || : > "$out/merged.dat"
[ -s "$out/merged.info" ] || : > "$out/merged.info"

# Lines and branches per unit, read from merged.dat. merged.info is not counted, because it repeats
# an arm on every line of its statement once two hierarchies hold it, and it leaves out an arm that
# is alone on its line. A branch is a point other than a statement block, named by file, line, column
# and kind, and a line is the first line or a ranged line of any point. Each counts once however
# many instances, parameter sets or runs contain it. The rtl folders other than common are units,
# rtl/common is a row of its own, and the files directly under rtl/ are the top. A top-file entry is
# counted in its unit and again in a row of its own below the total.
grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*//' "$top_list" | sed 's|^\./||' > "$out/sources.txt"
: > "$out/uncovered.txt"
awk -v target=$target -v units="$units" -v uncovered="$out/uncovered.txt" -v sources="$out/sources.txt" '
  function unit_of(path) {
    if (path ~ /^rtl\/common\//) return "common"
    if (match(path, /^rtl\/[a-z]+\//)) return substr(path, 5, RLENGTH - 5)
    if (path ~ /^rtl\/[^\/]+$/) return "top"
    return ""
  }
  function applies(rule, path) {
    return rule_path[rule] == path || (rule_path[rule] ~ /\/$/ && index(path, rule_path[rule]) == 1)
  }
  function load(path,    text, n, depth, rule) {
    n = 0; depth = 0
    while ((getline text < path) > 0) {
      n++
      source[path, n] = text
      if (depth == 1 && text ~ /^[ \t]*`(else|elsif)/) depth = 0
      if (depth > 0) {
        skip[path, n] = depth_rule
        if (text ~ /^[ \t]*`if/) depth++
        else if (text ~ /^[ \t]*`endif/) depth--
        continue
      }
      for (rule = 1; rule <= rules; rule++) {
        if (rule_kind[rule] == "top-file") continue
        if (!applies(rule, path) || text !~ rule_text[rule]) continue
        skip[path, n] = rule; used[rule]++
        if (rule_kind[rule] == "region") { depth = 1; depth_rule = rule }
        break
      }
    }
    close(path)
    if (n == 0) { print "error: cannot read " path; bad = 1 }
  }
  FILENAME == ARGV[1] { split($0, f, "\t"); rules++
                        rule_kind[rules] = f[1]; rule_path[rules] = f[2]; rule_text[rules] = f[3]
                        if (f[1] == "top-file") {
                          name = f[2]; sub(/.*\//, "", name); sub(/\.sv$/, "", name)
                          apart[f[2]] = name; used[rules] = 1
                        }
                        next }
  FILENAME == sources { if (unit_of($0) != "") expect[unit_of($0)] = 1; next }
  function cover_line(file, number, unit, count,    key) {
    key = file SUBSEP number
    if (!(key in line_seen)) {
      line_seen[key] = unit
      if ((file, number) in skip) { line_out[key] = 1; excluded_lines[unit]++ }
    }
    if (count ~ /[1-9]/) line_hit[key] = 1
  }
  /^#/ { next }
  !/^C \047.*\047 [0-9]+$/ { print "error: merged.dat line " FNR " does not parse: " $0; bad = 1; next }
  { count = $NF
    name = substr($0, 4, length($0) - length(count) - 5)
    split("", point)
    n = split(name, fields, "\001")
    for (i = 2; i <= n; i++) { split(fields[i], pair, "\002"); point[pair[1]] = pair[2] }
    if (point["page"] ~ /^v_user/) next
    file = point["f"]; sub(/^\.\//, "", file); unit = unit_of(file)
    if (unit == "") next
    if ((point["t"] != "line" && point["t"] != "branch") || point["l"] !~ /^[0-9]+$/ ||
        point["n"] !~ /^[0-9]+$/ || point["o"] == "") {
      print "error: merged.dat line " FNR " is not a line or branch point: " $0; bad = 1; next
    }
    if (!(file in loaded)) { loaded[file] = 1; load(file) }

    cover_line(file, point["l"], unit, count)
    m = split(point["S"], ranges, ",")
    for (i = 1; i <= m; i++) {
      if (ranges[i] !~ /^[0-9]+(-[0-9]+)?$/) {
        print "error: merged.dat line " FNR " has an unparsed line range: " ranges[i]; bad = 1; continue
      }
      last = split(ranges[i], ends, "-")
      for (number = ends[1]; number <= ends[last]; number++) cover_line(file, number, unit, count)
    }
    if (point["o"] == "block") next

    key = file SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"]
    if (!(key in branch_seen)) {
      branch_seen[key] = unit
      if ((file, point["l"]) in skip) { branch_out[key] = 1; excluded_branches[unit]++ }
    }
    if (count ~ /[1-9]/) branch_hit[key] = 1
  }
  function pct(a, b) { return b ? 100 * a / b : 0 }
  function row(u, note) {
    printf "%-12s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%% %5d/%-4d%s\n", u, hit[u], lines[u],
      pct(hit[u], lines[u]), taken[u], branches[u], pct(taken[u], branches[u]),
      excluded_lines[u], excluded_branches[u], note
  }
  function check(u) {
    if (!lines[u]) { bad = 1; return "  no data" }
    if (pct(hit[u], lines[u]) < target || pct(taken[u], branches[u]) < target) {
      bad = 1; return "  below " target "%"
    }
    return ""
  }
  END {
    for (key in line_seen) {
      if (key in line_out) continue
      split(key, k, SUBSEP)
      u = line_seen[key]; lines[u]++
      if (k[1] in apart) lines[apart[k[1]]]++
      if (key in line_hit) { hit[u]++; if (k[1] in apart) hit[apart[k[1]]]++ }
      else print k[1] ":" k[2] ": " source[k[1], k[2]] > uncovered
    }
    for (key in branch_seen) {
      if (key in branch_out) continue
      split(key, k, SUBSEP)
      u = branch_seen[key]; branches[u]++
      if (k[1] in apart) branches[apart[k[1]]]++
      if (key in branch_hit) { taken[u]++; if (k[1] in apart) taken[apart[k[1]]]++ }
      else print k[1] ":" k[2] ": " k[4] " at column " k[3] " not taken" > uncovered
    }
    close(uncovered)

    n = split(units " common top", names, " ")
    for (i = 1; i <= n; i++) named[names[i]] = 1
    for (path in apart) named[apart[path]] = 1
    for (u in expect) if (!(u in named)) { names[++n] = u; named[u] = 1 }
    for (u in lines) if (!(u in named)) { names[++n] = u; named[u] = 1 }
    printf "%-12s %16s %16s %10s\n", "unit", "lines", "branches", "excluded"
    for (i = 1; i <= n; i++) {
      u = names[i]
      row(u, check(u))
      hit["all"] += hit[u]; lines["all"] += lines[u]; taken["all"] += taken[u]; branches["all"] += branches[u]
      excluded_lines["all"] += excluded_lines[u]; excluded_branches["all"] += excluded_branches[u]
    }
    row("all", "")
    for (path in apart) row(apart[path], check(apart[path]))
    for (rule = 1; rule <= rules; rule++)
      if (!used[rule] && rule_path[rule] !~ /\/$/ && !(rule_path[rule] in loaded)) {
        loaded[rule_path[rule]] = 1
        load(rule_path[rule])
      }
    for (rule = 1; rule <= rules; rule++)
      if (!used[rule]) {
        print "error: exclusion " rule_kind[rule] " " rule_path[rule] " " rule_text[rule] " matches no line"
        bad = 1
      }
    exit bad
  }' "$out/exclusions.tsv" "$out/sources.txt" "$out/merged.dat" > "$out/summary.txt" ||
  fail "line or branch coverage below $target%, a unit or top-file without data or a stale exclusion"
sort -o "$out/uncovered.txt" "$out/uncovered.txt"
cat "$out/summary.txt"

# user cover points from the SystemVerilog, which must all be reached
if [ -s "$out/merged.dat" ]; then
  awk '/^C / { point = $0; sub(/^C \047/, "", point); count = point; sub(/\047 [0-9]+$/, "", point)
               sub(/.* /, "", count)
               n = split(point, fields, "\001"); page = ""; where = ""; name = ""
               for (i = 1; i <= n; i++) {
                 split(fields[i], pair, "\002")
                 if (pair[1] == "page") page = pair[2]
                 if (pair[1] == "f") where = pair[2] where
                 if (pair[1] == "l") where = where ":" pair[2]
                 if (pair[1] == "o") name = pair[2]
               }
               if (page !~ /^v_user/) next
               total[where " " name] += count }
       END { for (p in total) print (total[p] > 0 ? "hit " : "missed ") p, total[p] }' \
    "$out/merged.dat" | sort > "$out/user_points.txt"
  user_missed=$(grep -c '^missed' "$out/user_points.txt")
  echo "SystemVerilog cover points: $(wc -l < "$out/user_points.txt"), missed $user_missed"
  grep '^missed' "$out/user_points.txt"
  [ "$user_missed" -eq 0 ] || fail "$user_missed SystemVerilog cover points not reached"
fi

# The cover points of the test plan, summed over the top-level logs. A name counted by the model or
# the testbench that the plan does not list is only noted.
plan_points=$(awk '
  /^\.\. list-table::/ { table = 0; next }
  /^[ \t]+:name: cover-points$/ { table = 1; next }
  table && /^[^ \t]/ { table = 0 }
  table && /^   \* - / { row++; if (row > 1) { name = $0; sub(/^   \* - /, "", name); print name } }' "$plan")
for name in $plan_points; do
  [[ $name =~ ^\`\`[a-z0-9_^]+\`\`$ ]] || fail "cover point table in $plan has an unparsed name: $name"
done
plan_points=$(echo "$plan_points" | tr -d '`')
[ -n "$plan_points" ] || fail "no cover point table (:name: cover-points) in $plan"
logs=()
for test in $tests; do
  log=$top_logs/$test.log
  if grep -q '^cover:' "$log" 2> /dev/null; then logs+=("$log"); else fail "no cover line in $log"; fi
done
if [ ${#logs[@]} -gt 0 ]; then
  grep -h '^cover:' "${logs[@]}" | sed 's/^cover://' | tr ' ' '\n' | grep '=' |
    awk -F= '{ count[$1] += $2; if ($2 > 0) tests[$1]++ }
      END { for (n in count) print n, count[n], tests[n] + 0 }' | sort > "$out/cover_counts.txt"
else
  : > "$out/cover_counts.txt"
fi
{
  printf '%-24s %10s %6s\n' "cover point" "count" "tests"
  missed=0
  for name in $plan_points; do
    read -r count hits < <(awk -v n="$name" '$1 == n { print $2, $3; f = 1 } END { if (!f) print 0, 0 }' \
      "$out/cover_counts.txt")
    if [ "$count" -gt 0 ]; then status=""; else status="  missed"; missed=$((missed + 1)); fi
    printf '%-24s %10d %6d%s\n' "$name" "$count" "$hits" "$status"
  done
  echo "$(echo $plan_points | wc -w) cover points in the test plan, $missed missed"
  for name in $(awk '{ print $1 }' "$out/cover_counts.txt"); do
    grep -qxF "$name" <<< "$plan_points" || echo "note: $name is counted but not in the test plan"
  done
} > "$out/cover_points.txt"
cat "$out/cover_points.txt"
grep -q '  missed$' "$out/cover_points.txt" && fail "cover points of the test plan not reached"

if [ -n "$failed" ]; then
  echo "coverage failed:$failed"
  exit 1
fi
echo "coverage passed"
