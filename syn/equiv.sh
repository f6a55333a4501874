#!/bin/sh
# ============================================================================
# equiv.sh : sequential equivalence of a leaf netlist and its RTL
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
mkdir -p "$out"
rm -f "$out/rtl.aig" "$out/netlist.aig" "$out/dsec.log"

verdict() {
  echo "$1 equiv $leaf $2" | tee "$out/result.txt"
  test "$1" = PASS
}

test -f "$netlist" || { verdict FAIL "no netlist $netlist"; exit 1; }

# ----------------------------------------------------------------------------
# RTL side
# ----------------------------------------------------------------------------
# The RTL goes through the flow's own synthesis script up to the cell
# mapping, so both sides carry the same multiplier and adder structure and
# the SAT sweep of dsec can match their internal nodes.
files=$(grep '\.v$' rtl/bxm.f | tr '\n' ' ')
yosys -q -l "$out/rtl.log" -p "
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -Irtl/include --top $top $files
  setattr -unset init
  hierarchy -check -top $top
  synth -flatten -run :fine -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
  synth -top $top -run fine: -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
  chformal -remove
  delete t:\$print
  opt -purge
  dffunmap
  setundef -zero -undriven -init
  aigmap
  opt_clean -purge
  write_aiger -symbols $out/rtl.aig" || { verdict FAIL "RTL not read, see $out/rtl.log"; exit 1; }

# ----------------------------------------------------------------------------
# Netlist side
# ----------------------------------------------------------------------------
# Combinational cells take their functions from the Liberty files. The
# flip-flops come from dv/gl/bxm_gl_cells.v instead, because the Liberty
# DFFHQN cells store the inverted bit and a zero start would then differ
# from the RTL register. Fill, tap and decap cells of a placed netlist
# have no function and are deleted.
yosys -q -l "$out/netlist.log" -p "
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  read_verilog dv/gl/bxm_gl_cells.v
  read_verilog $netlist
  delete $top/t:TAPCELL* $top/t:FILLER* $top/t:DECAP*
  hierarchy -check -top $top
  proc
  flatten
  opt_clean -purge
  dffunmap
  setundef -zero -undriven -init
  techmap
  aigmap
  opt_clean -purge
  write_aiger -symbols $out/netlist.aig" || { verdict FAIL "netlist not read, see $out/netlist.log"; exit 1; }

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Retiming is turned off (-r -m). Synthesis moves no register, and the
# min-register retiming of dsec aborted on bxm_ntt_bfly while it computed
# the retimed initial state.
timeout $((limit + 60)) yosys-abc -c "dsec -v -r -m -T $limit $out/rtl.aig $out/netlist.aig" > "$out/dsec.log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "Networks are equivalent" "$out/dsec.log"; then
  verdict PASS "in $(grep -o 'Time = .*' "$out/dsec.log" | tail -1 | tr -s ' ' | cut -d' ' -f3-)"
elif grep -q "NOT EQUIVALENT" "$out/dsec.log"; then
  verdict FAIL "not equivalent, see $out/dsec.log"
else
  verdict FAIL "undecided or stopped (exit $rc), see $out/dsec.log"
fi
