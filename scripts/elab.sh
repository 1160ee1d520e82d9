#!/usr/bin/env bash
set -euo pipefail

top=$1
list=$2
out=$3
mkdir -p "$out"

# memories stay as memory cells, only processes are lowered
yosys -q -l "$out/elab.log" -p "
  read_slang --top $top -f $list
  hierarchy -top $top
  proc
  opt_clean
  tee -o $out/latches.txt select -list t:\$*latch*
  select -assert-none t:\$*latch* a:src=*/dfh_clk_gate.sv:* %d
  check -assert
  tee -q -o $out/stat.txt stat
  write_rtlil $out/$top.il
" || {
  echo "elab failed, see $out/elab.log"
  grep -E -A4 'ERROR|Warning: (found logic loop|multiple conflicting)' "$out/elab.log" | head -n 40
  exit 1
}

# read_slang ties an undriven net to x, so a connection to an x constant is an undriven net
grep -E "^  connect .*[0-9]+'[01xz]*x" "$out/$top.il" > "$out/undriven.txt" || true
undriven=$(wc -l < "$out/undriven.txt")
if [ "$undriven" -gt 0 ]; then
  echo "elab failed: $undriven undriven nets, listed in $out/undriven.txt"
  head -n 20 "$out/undriven.txt"
  exit 1
fi

latches=$(grep -c '\$' "$out/latches.txt" || true)
memories=$(grep -c '^  memory ' "$out/$top.il" || true)
cells=$(grep -c '^ *cell ' "$out/$top.il" || true)
echo "elab passed: $top, $cells cells, $memories memories kept whole"
echo "  latches: $latches, all inside dfh_clk_gate"
echo "  no combinational loop, no multiply driven net, no undriven net"
