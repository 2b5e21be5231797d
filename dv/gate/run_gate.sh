#!/usr/bin/env bash
# Gate-level checks of a synthesized netlist:
#   run_gate.sh reset TOP NETLIST OUTDIR                   reset from X in Icarus
#   run_gate.sh test NETLIST OUTDIR NAME [PLUSARGS...]     top-level test in Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cells=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell
sram=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram
macro=RM_IHPSG13_1P_1024x32_c2_bm_bist

fail() {
  echo "FAIL gate $*"
  exit 1
}

mode=${1:-}
case $mode in
  reset) [ "$#" -eq 4 ] || fail "usage: run_gate.sh reset TOP NETLIST OUTDIR" ;;
  test) [ "$#" -ge 4 ] || fail "usage: run_gate.sh test NETLIST OUTDIR NAME [PLUSARGS...]" ;;
  *) fail "usage: run_gate.sh reset|test ..." ;;
esac
[ -n "${PDK_ROOT:-}" ] && [ -d "$cells" ] || fail "PDK_ROOT does not hold the IHP SG13G2 cells"

# Reset from X: every flop of the netlist starts at X under Icarus, the cells are the PDK's own
# models, and the RAM macro is the PDK's functional model
if [ "$mode" = reset ]; then
  top=$2
  netlist=$3
  outdir=$4
  harness=tb_gate_${top#sw_}
  command -v iverilog >/dev/null || fail "$top: iverilog not found"
  [ -f "$netlist" ] || fail "$top: no netlist $netlist (run synthesis first)"
  [ -f "$root/dv/gate/$harness.sv" ] || fail "$top: no harness dv/gate/$harness.sv"
  mkdir -p "$outdir"
  outdir=$(cd "$outdir" && pwd)

  sources=("$cells/verilog/sg13g2_udp.v" "$cells/verilog/sg13g2_stdcell.v")
  if grep -q "$macro" "$netlist"; then
    sources+=("$sram/verilog/$macro.v" "$sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v")
  fi
  sources+=("$netlist" "$root/dv/gate/$harness.sv")

  iverilog -g2012 -gno-specify -Wportbind -DFUNCTIONAL -I"$root/dv/gate" -s "$harness" \
    -o "$outdir/$harness.vvp" "${sources[@]}" >"$outdir/build.log" 2>&1 || {
    tail -n 30 "$outdir/build.log"
    fail "$top: Icarus build failed, log $outdir/build.log"
  }

  # The harness widths are copied from sw_pkg, so a port that does not match fails here, and so
  # does a netlist input that the harness leaves open
  if grep -q 'expects .* bit(s), given' "$outdir/build.log"; then
    grep 'expects .* bit(s), given' "$outdir/build.log"
    fail "$top: harness port widths differ from the netlist"
  fi
  if grep -q "module $top with dangling input port" "$outdir/build.log"; then
    grep "module $top with dangling input port" "$outdir/build.log"
    fail "$top: the harness leaves a netlist input open"
  fi

  set +e
  vvp -n "$outdir/$harness.vvp" 2>&1 | tee "$outdir/run.log"
  rc=${PIPESTATUS[0]}
  set -e
  if [ "$rc" -ne 0 ] || ! grep -q "^PASS gate_reset $top\$" "$outdir/run.log" ||
    grep -q '^FAIL' "$outdir/run.log"; then
    grep -q '^FAIL' "$outdir/run.log" || echo "FAIL gate_reset $top simulation did not finish"
    exit 1
  fi

  # The same run without the first reset must see unknown control outputs, otherwise the
  # harness does not watch the state that the reset sets
  set +e
  vvp -n "$outdir/$harness.vvp" +no_reset >"$outdir/no_reset.log" 2>&1
  set -e
  if ! grep -q "^FAIL gate_reset " "$outdir/no_reset.log" ||
    ! grep -q 'control output unknown' "$outdir/no_reset.log"; then
    fail "$top: the run without the first reset shows no unknown control output, log $outdir/no_reset.log"
  fi
  grep '^INFO .* clocks checked' "$outdir/no_reset.log" | sed 's/^INFO /INFO without the first reset: /'
  exit 0
fi

# Top-level test: Yosys maps every cell to its Liberty function and flattens, so that the
# top-level testbench builds on the netlist in Verilator in place of the RTL
netlist=$2
outdir=$3
name=$4
shift 4
command -v yosys >/dev/null || fail "$name: yosys not found"
command -v verilator >/dev/null || fail "$name: verilator not found"
[ -f "$netlist" ] || fail "$name: no netlist $netlist (run make synth first)"
mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)

flat=$outdir/sw_prml_top_flat.v
if [ ! -f "$flat" ] || [ "$netlist" -nt "$flat" ]; then
  yosys -q -l "$outdir/flatten.log" -p "
    read_liberty -ignore_miss_func $cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib
    read_liberty -lib $sram/lib/${macro}_typ_1p20V_25C.lib
    read_verilog $netlist
    hierarchy -top sw_prml_top
    flatten -noscopeinfo
    opt_clean
    write_verilog -noattr $flat" || fail "$name: Yosys could not flatten $netlist, log $outdir/flatten.log"
fi

cat >"$outdir/gate.f" <<LIST
+incdir+$root/rtl/include
$root/rtl/pkg/sw_pkg.sv
$sram/verilog/$macro.v
$sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
$flat
LIST

# The build takes about 20 minutes on two cores, so it is redone only when the netlist or the
# testbench changes
cd "$root"
binary=$outdir/obj/Vtb_sw_prml_top
stale=0
[ -x "$binary" ] || stale=1
for source in "$flat" dv/tb/* sw/include/*.h; do
  if [ "$source" -nt "$binary" ]; then stale=1; fi
done
if [ "$stale" -eq 1 ]; then
  VSIM_FLAGS="-DFUNCTIONAL -CFLAGS -I$root/sw/include -CFLAGS -I$root/dv/tb" \
    dv/scripts/vsim.sh "$outdir" tb_sw_prml_top "$outdir/gate.f" \
    dv/tb/sw_tb_if.sv dv/tb/sw_tb_pkg.sv dv/tb/tb_sw_prml_top.sv dv/tb/sw_tb_dpi.c \
    dv/tb/sw_tb_regtests.c -- +build_only +name=gate_build >/dev/null || {
    tail -n 30 "$outdir/build.log"
    fail "$name: Verilator build failed, log $outdir/build.log"
  }
fi
dv/tb/run_top.sh "$outdir" "$name" "$@"
