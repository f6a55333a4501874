#!/bin/sh
# ============================================================================
# equiv.sh : block netlist against its RTL, registers matched by name
# ============================================================================
# usage: syn/equiv.sh <module> <RTLIL of the flow's first step> <netlist> <folder> <seconds> ["black boxes"]
set -u
name=$1
rtlil=$2
netlist=$3
out=$4
limit=$5
boxes=${6:-}
top=bxm_$name
flow=${FLOW_HOME:-/opt/orfs/flow}
libs=$flow/platforms/asap7/lib/NLDM
seq=$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
mkdir -p "$out"
rm -f "$out/rtl.aig" "$out/netlist.aig" "$out/netlist.v" "$out/boxes.v" "$out/cells.txt" "$out/cec.log" "$out/result.txt"

verdict() {
  echo "$1 equiv $name $2" | tee "$out/result.txt"
  test "$1" = PASS
}

test -f "$netlist" || { verdict FAIL "no netlist $netlist"; exit 1; }
test -f "$rtlil" || { verdict FAIL "no RTLIL $rtlil"; exit 1; }

# RAM macros and the blocks that the module places stay black boxes
macros=$(ls "$libs"/fakeram*.lib "$libs"/fakeregfile*.lib)
read_macros=$(for lib in $macros; do echo "read_liberty -lib $lib"; done)
box_cells=$(for box in $boxes; do echo "$top/t:$box"; done)
write_boxes=
read_boxes=
if [ -n "$boxes" ]; then
  write_boxes="select $(for box in $boxes; do echo "=$box"; done)
  write_verilog -blackboxes -selected -noattr $out/boxes.v
  select -clear"
  read_boxes="read_verilog -lib $out/boxes.v"
fi

# The netlist lists every parameter of a placed block, local ones too, which
# the port-only black box does not declare, so the lists are dropped.
drop_params() {
  awk -v boxes="$boxes" '
    BEGIN { count = split(boxes, name, " "); for (i = 1; i <= count; i++) box[name[i]] = 1 }
    ($1 in box) && $2 == "#(" { type = $1; skip = 1; next }
    skip && /^ *\) / { sub(/^ *\) /, "  " type " "); skip = 0; print; next }
    skip { next }
    { print }' "$1"
}

# ----------------------------------------------------------------------------
# Flip-flops and black boxes as cut points
# ----------------------------------------------------------------------------
# Both sides keep their flip-flops, RAM macros and placed blocks as
# black-box cells, and expose turns each port of one into an input or an
# output named <cell>.<port>. The flow names every flip-flop after the
# register bit it drives (rename -wire), and the RTL side repeats that
# step, so the cut points pair up by name. A register or instance that one
# side lacks leaves an unmatched name, which fails.
cut="read_liberty -overwrite -lib $seq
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
# The RTL is read by the flow's own first step, and a new Yosys process
# takes it through the flow's synthesis script up to the cell mapping, as
# the flow's second step does. Both sides then carry the same multiplier and
# adder structure, so the SAT sweep can match their internal nodes. A
# process that had read the RTL itself would hold its names in another
# order, and the choice of one name for two merged registers and the name
# that rename -wire gives a register both follow that order.
yosys -q -l "$out/rtl.log" -p "
  read_rtlil $rtlil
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
drop_params "$netlist" > "$out/netlist.v"
yosys -q -l "$out/netlist.log" -p "
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $read_macros
  $read_boxes
  read_verilog $out/netlist.v
  delete t:TAPCELL* t:FILLER* t:DECAP*
  tee -q -o $out/cells.txt select -count $top/t:* $top/t:bxm_* %d $top/t:fake* %d
  tee -q -a $out/cells.txt select -count $top/t:DFF*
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
