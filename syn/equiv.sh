#!/bin/sh
# ============================================================================
# equiv.sh : block netlist against its RTL, registers matched by name
# ============================================================================
# usage: syn/equiv.sh <module> <netlist> <folder> <seconds> ["KEY VALUE ..."] ["black boxes"]
set -u
name=$1
netlist=$2
out=$3
limit=$4
params=${5:-}
boxes=${6:-}
top=bxm_$name
flow=${FLOW_HOME:-/opt/orfs/flow}
libs=$flow/platforms/asap7/lib/NLDM
seq=$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
mkdir -p "$out"
rm -f "$out/rtl.aig" "$out/netlist.aig" "$out/boxes.v" "$out/cells.txt" "$out/cec.log" "$out/result.txt"

verdict() {
  echo "$1 equiv $name $2" | tee "$out/result.txt"
  test "$1" = PASS
}

test -f "$netlist" || { verdict FAIL "no netlist $netlist"; exit 1; }

# RAM macros and the blocks that the module places stay black boxes, as in
# the flow
macros=$(ls "$libs"/fakeram*.lib "$libs"/fakeregfile*.lib)
read_macros=$(for lib in $macros; do echo "read_liberty -lib $lib"; done)
slang_boxes=$(for cell in $(sed -n 's/^ *cell *( *\([A-Za-z0-9_]*\).*/\1/p' $macros) $boxes; do
  echo "--blackboxed-module $cell"; done)
slang_params=$(set -- $params; while [ $# -ge 2 ]; do echo "-G $1=$2"; shift 2; done)
box_cells=$(for box in $boxes; do echo "$top/t:$box"; done)
write_boxes=
read_boxes=
if [ -n "$boxes" ]; then
  write_boxes="select -none $(for box in $boxes; do echo "=$box"; done)
  write_verilog -blackboxes -selected -noattr $out/boxes.v
  select -clear"
  read_boxes="read_verilog -lib $out/boxes.v"
fi

# ----------------------------------------------------------------------------
# Flip-flops and black boxes as cut points
# ----------------------------------------------------------------------------
# Both sides keep their flip-flops, RAM macros and placed blocks as
# black-box cells, and expose turns each port of one into an input or an
# output named <cell>.<port>. The flow names every flip-flop after the
# register bit it drives (rename -wire), and the RTL side repeats that
# step, so the cut points pair up by name. A register or instance that one
# side lacks leaves an unmatched name, which fails.
cut="read_liberty -lib $seq
  hierarchy -check -top $top
  flatten
  expose -evert $top/t:DFF* $top/t:fake* $box_cells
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
  $read_macros
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -Irtl/include --top $top \
    $(echo $slang_params $slang_boxes) $files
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
  $write_boxes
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
  $read_macros
  $read_boxes
  read_verilog $netlist
  delete t:TAPCELL* t:FILLER* t:DECAP*
  tee -q -o $out/cells.txt select -count t:* t:bxm_* %d t:fake* %d
  tee -q -a $out/cells.txt select -count t:DFF*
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
size=$(grep -o '[0-9]* objects' "$out/cells.txt" | awk '{ n[NR] = $1 } END { print n[1] " cells, " n[2] " flip-flops" }')
if [ $rc -eq 0 ] && grep -q "^Networks are equivalent" "$out/cec.log"; then
  verdict PASS "in $(grep -o 'Time = .*' "$out/cec.log" | tail -1 | tr -s ' ' | cut -d' ' -f3-), $size"
elif grep -q "NOT EQUIVALENT" "$out/cec.log"; then
  verdict FAIL "not equivalent, see $out/cec.log"
else
  verdict FAIL "undecided or stopped (exit $rc), see $out/cec.log"
fi
