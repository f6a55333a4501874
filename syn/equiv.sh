#!/bin/sh
# ============================================================================
# equiv.sh : leaf netlist against its RTL, registers matched by name
# ============================================================================
# usage: syn/equiv.sh <leaf> <netlist> <folder> <seconds>
set -u
leaf=$1
netlist=$2
out=$3
limit=$4
top=bxm_$leaf
flow=${FLOW_HOME:-/opt/orfs/flow}
libs=$flow/platforms/asap7/lib/NLDM
seq=$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
mkdir -p "$out"
rm -f "$out/rtl.aig" "$out/netlist.aig" "$out/cec.log" "$out/result.txt"

verdict() {
  echo "$1 equiv $leaf $2" | tee "$out/result.txt"
  test "$1" = PASS
}

test -f "$netlist" || { verdict FAIL "no netlist $netlist"; exit 1; }

# ----------------------------------------------------------------------------
# Flip-flops as cut points
# ----------------------------------------------------------------------------
# Both sides keep their flip-flops as black-box cells, and expose turns
# each one into an input <cell>.Q and an output <cell>.D. The flow names
# every flip-flop after the register bit it drives (rename -wire), and the
# RTL side repeats that step, so the cut points pair up by name. A
# register that one side lacks leaves an unmatched name, which fails.
cut="read_liberty -lib $seq
  hierarchy -check -top $top
  flatten
  expose -evert $top/t:DFF*
  hierarchy -top $top
  flatten
  techmap
  setundef -zero -undriven
  aigmap
  opt_clean -purge"

# ----------------------------------------------------------------------------
# RTL side
# ----------------------------------------------------------------------------
# The RTL goes through the flow's own synthesis script up to the cell
# mapping, so both sides carry the same multiplier and adder structure and
# the SAT sweep can match their internal nodes. The design is written and
# read back as the flow does between its two steps, because the order of
# the wires decides which name rename -wire gives a register.
files=$(grep '\.v$' rtl/bxm.f | tr '\n' ' ')
yosys -q -l "$out/rtl.log" -p "
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -Irtl/include --top $top $files
  setattr -unset init
  hierarchy -check -top $top
  opt_clean -purge
  write_rtlil $out/rtl.il
  design -reset
  read_rtlil $out/rtl.il
  hierarchy -check -top $top
  synth -flatten -run :fine -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
  synth -top $top -run fine: -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
  chformal -remove
  delete t:\$print
  rename -wire
  opt -purge
  dfflibmap -liberty $seq $dont_use
  opt
  $cut
  write_aiger -symbols $out/rtl.aig" || { verdict FAIL "RTL not read, see $out/rtl.log"; exit 1; }

# ----------------------------------------------------------------------------
# Netlist side
# ----------------------------------------------------------------------------
# Combinational cells take their functions from the Liberty files. Fill,
# tap and decap cells of a placed netlist have no function and are deleted.
yosys -q -l "$out/netlist.log" -p "
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  read_verilog $netlist
  delete t:TAPCELL* t:FILLER* t:DECAP*
  $cut
  write_aiger -symbols $out/netlist.aig" || { verdict FAIL "netlist not read, see $out/netlist.log"; exit 1; }

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# cec pairs inputs and outputs by name and fails on any name without a
# partner. dsec, which has to find the register pairs itself, did not
# decide bxm_ntt_bfly within 900 s.
timeout $((limit + 60)) yosys-abc -c "cec -v -T $limit -C 1000000 $out/rtl.aig $out/netlist.aig" \
  > "$out/cec.log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^Networks are equivalent" "$out/cec.log"; then
  verdict PASS "in $(grep -o 'Time = .*' "$out/cec.log" | tail -1 | tr -s ' ' | cut -d' ' -f3-)"
elif grep -q "NOT EQUIVALENT" "$out/cec.log"; then
  verdict FAIL "not equivalent, see $out/cec.log"
else
  verdict FAIL "undecided or stopped (exit $rc), see $out/cec.log"
fi
