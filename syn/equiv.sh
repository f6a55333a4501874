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
rm -f "$out"/*.aig "$out"/*flops.txt "$out/netlist.v" "$out/boxes.v" "$out/cells.txt" "$out/cec.log" "$out/result.txt"

verdict() {
  echo "$1 equiv $name $2" | tee "$out/result.txt"
  test "$1" = PASS
}

test -f "$netlist" || { verdict FAIL "no netlist $netlist"; exit 1; }
test -f "$rtlil" || { verdict FAIL "no RTLIL $rtlil"; exit 1; }

# RAM macros and the blocks that the module places stay black boxes
macros=$(ls "$libs"/fakeram*.lib "$libs"/fakeregfile*.lib)
read_macros=$(for lib in $macros; do echo "read_liberty -lib $lib"; done)
box_cells=$(for box in $boxes; do printf "%s " "$top/t:$box"; done)
write_boxes=
read_boxes=
if [ -n "$boxes" ]; then
  write_boxes="select $(for box in $boxes; do printf '=%s ' $box; done)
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
# step, so the cut points pair up by name. A RAM macro or placed block that
# one side lacks leaves an unmatched name, which fails.
#
# Only the flip-flops whose name both sides hold are cut (the other side's
# list is read as @paired). Every other flip-flop stays a register with a
# zero start on both sides, and the proof becomes sequential (below). This
# covers a flip-flop that drives no named wire, such as the read register
# of a memory kept in flops, whose internal name the netlist writer
# renumbers. It also covers two registers that hold equal bits, which
# synthesis merges into one flip-flop named after either of them.
cut_points() {
  echo "select -set paired -read $1
  read_liberty -overwrite -lib $seq
  hierarchy -check -top $top
  flatten
  expose -evert $top/t:DFF* @paired %i $top/t:fake* $box_cells
  read_liberty -overwrite -ignore_miss_func $seq
  hierarchy -top $top
  flatten
  techmap
  setundef -zero -undriven
  aigmap
  opt_clean -purge"
}

# ----------------------------------------------------------------------------
# Netlist flip-flops
# ----------------------------------------------------------------------------
# Combinational cells take their functions from the Liberty files. Fill,
# tap and decap cells of a placed netlist have no function and are deleted.
# The netlist is read once for its list of flip-flops, before the RTL side,
# and again for the proof.
drop_params "$netlist" > "$out/netlist.v"
read_netlist="read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $read_macros
  read_verilog $out/netlist.v
  delete t:TAPCELL* t:FILLER* t:DECAP*"
yosys -q -l "$out/flops.log" -p "
  $read_netlist
  tee -q -o $out/cells.txt select -count $top/t:* $top/t:bxm_* %d $top/t:fake* %d
  tee -q -a $out/cells.txt select -count $top/t:DFF*
  select -write $out/netlist_flops.txt $top/t:DFF*" || { verdict FAIL "netlist not read, see $out/flops.log"; exit 1; }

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
  select -write $out/rtl_flops.txt $top/t:DFF*
  $(cut_points $out/netlist_flops.txt)
  write_aiger -symbols $out/rtl.aig" || { verdict FAIL "RTL not read, see $out/rtl.log"; exit 1; }

# ----------------------------------------------------------------------------
# Netlist side
# ----------------------------------------------------------------------------
yosys -q -l "$out/netlist.log" -p "
  $read_boxes
  $read_netlist
  $(cut_points $out/rtl_flops.txt)
  write_aiger -symbols $out/netlist.aig" || { verdict FAIL "netlist not read, see $out/netlist.log"; exit 1; }
sort "$out/rtl_flops.txt" "$out/netlist_flops.txt" | uniq -u > "$out/unpaired_flops.txt"

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# cec pairs inputs and outputs by name and fails on any name without a
# partner. dsec, which has to find the register pairs itself, did not
# decide bxm_ntt_bfly within 900 s, so it runs only where registers are
# left, and pairs the inputs and outputs by name as well.
latches() {
  head -1 "$1" | awk '$1 == "aig" { print $4 }'
}
kept="$(latches "$out/rtl.aig") $(latches "$out/netlist.aig")"

# A register named after an output port clashes with it in ABC's check, and
# registers are not paired by name anyway, so their names are dropped.
drop_latch_names() {
  python3 - "$1" << 'EOF'
import sys
data = open(sys.argv[1], "rb").read()
start = data.index(b"\n") + 1
_, _, _, latches, outputs, ands = data[:start].split()[:6]
pos = start
for _ in range(int(latches) + int(outputs)):
    pos = data.index(b"\n", pos) + 1
for _ in range(2 * int(ands)):
    while data[pos] & 0x80:
        pos += 1
    pos += 1
symbols = [line for line in data[pos:].split(b"\n") if not line.startswith(b"l")]
open(sys.argv[1], "wb").write(data[:pos] + b"\n".join(symbols))
EOF
}
case "$kept" in
  "0 0") check="cec -v -T $limit -C 1000000" ;;
  [0-9]*" "[0-9]*) check="dsec -v -r -m -T $limit"
    drop_latch_names "$out/rtl.aig" && drop_latch_names "$out/netlist.aig" ||
      { verdict FAIL "register names not dropped"; exit 1; } ;;
  *) verdict FAIL "AIGER files not read"; exit 1 ;;
esac
(cd "$out" && rm -f sm*.aig && timeout $((limit + 60)) yosys-abc -c "$check rtl.aig netlist.aig") > "$out/cec.log" 2>&1
rc=$?
took=$(grep -o 'Time = .*' "$out/cec.log" | tail -1 | tr -s ' ' | cut -d' ' -f3-)

# dsec writes out the part of the miter that it left undecided. Where no
# register is left in it, that part is combinational and is collapsed into
# BDDs. The XOR trees of the CRC-32C steps in bxm_dma are decided this way
# in under a second, while SAT sweeping did not decide them in 400 s.
rest=$(sed -n 's/^The unsolved reduced miter is written into file "\(.*\)"\./\1/p' "$out/cec.log")
if [ $rc -eq 0 ] && [ -n "$rest" ] && [ "$(latches "$out/$rest")" = 0 ]; then
  (cd "$out" && timeout $((limit + 60)) yosys-abc -c "read $rest; collapse; strash; iprove; time") >> "$out/cec.log" 2>&1
  rc=$?
  took="$took, BDDs in $(sed -n 's/^elapse: \([0-9.]*\) seconds.*/\1 sec/p' "$out/cec.log")"
fi

size=$(grep -o '[0-9]* objects' "$out/cells.txt" | awk '{ n[NR] = $1 } END { print n[1] " cells, " n[2] " flip-flops" }')
test "$kept" = "0 0" || size="$size, registers kept $(echo $kept | tr ' ' /)"
if [ $rc -eq 0 ] && grep -q "^Networks are equivalent\|^UNSATISFIABLE" "$out/cec.log"; then
  verdict PASS "in $took, $size"
elif grep -q "NOT EQUIVALENT\|^SATISFIABLE" "$out/cec.log"; then
  differs=$(sed -n 's/^Verification failed for at least [0-9]* outputs*: *//p' "$out/cec.log" | head -1)
  verdict FAIL "not equivalent${differs:+ at $differs}, see $out/cec.log"
else
  verdict FAIL "undecided or stopped (exit $rc), see $out/cec.log"
fi
