#!/usr/bin/env bash
set -euo pipefail

top=$1
list=$2
out=$3
slices=$(dirname "$0")/elab_slices.v
mkdir -p "$out"
rm -f "$out/latches.txt" "$out/stray_latches.txt" "$out/$top.il"

# Memories stay as memory cells, only processes are lowered. Wide bitwise cells are cut into
# 64-bit slices after the netlist is written, because the loop search of check takes time in the
# square of a cell's width. Every output bit keeps the inputs that it had.
rc=0
yosys -q -l "$out/elab.log" -p "
  read_slang --top $top -f $list
  hierarchy -top $top
  proc
  opt_clean
  tee -o $out/latches.txt select -list t:\$*latch*
  tee -q -o $out/stray_latches.txt select -list t:\$*latch* a:src=*/dfh_clk_gate.sv:* %d
  tee -q -o $out/stat.txt stat
  write_rtlil $out/$top.il
  techmap -map $slices r:WIDTH>64 r:Y_WIDTH>64 %u
  check -assert
" > /dev/null 2>&1 || rc=$?

failed=0
if [ ! -f "$out/$top.il" ] || [ ! -f "$out/stray_latches.txt" ]; then
  echo "elab failed before the netlist was written, see $out/elab.log"
  grep -E -A4 'ERROR' "$out/elab.log" | head -n 40
  exit 1
fi

stray=$(grep -c '\$' "$out/stray_latches.txt" || true)
if [ "$stray" -gt 0 ]; then
  echo "elab failed: $stray latches outside dfh_clk_gate, listed in $out/stray_latches.txt"
  head -n 20 "$out/stray_latches.txt"
  failed=1
fi

# read_slang ties an undriven net to x, so a connection to an x constant is an undriven net
grep -E "^  connect .*[0-9]+'[01xz]*x" "$out/$top.il" > "$out/undriven.txt" || true
undriven=$(wc -l < "$out/undriven.txt")
if [ "$undriven" -gt 0 ]; then
  echo "elab failed: $undriven undriven nets, listed in $out/undriven.txt"
  head -n 20 "$out/undriven.txt"
  failed=1
fi

if [ $rc -ne 0 ] && ! grep -q '^ERROR' "$out/elab.log"; then
  echo "elab failed: yosys stopped with exit status $rc and no error message, see $out/elab.log"
  failed=1
elif [ $rc -ne 0 ]; then
  echo "elab failed: check found problems, see $out/elab.log"
  for problem in 'found logic loop' 'multiple conflicting drivers' 'is used but has no driver' \
    'Drivers conflicting with a constant'; do
    count=$(grep -c "^Warning: .*$problem" "$out/elab.log" || true)
    if [ "$count" -gt 0 ]; then
      echo "  $problem: $count, the first:"
      grep -m1 -A4 "^Warning: .*$problem" "$out/elab.log"
    fi
  done
  failed=1
fi
[ $failed -eq 0 ] || exit 1

latches=$(grep -c '\$' "$out/latches.txt" || true)
memories=$(grep -c '^  memory ' "$out/$top.il" || true)
cells=$(grep -c '^ *cell ' "$out/$top.il" || true)
echo "elab passed: $top, $cells cells, $memories memories kept whole"
echo "  latches: $latches, all inside dfh_clk_gate"
echo "  no combinational loop, no multiply driven net, no undriven net"
