#!/usr/bin/env bash
# usage: dv/gls/run.sh icarus|verilator base|sig
set -eu -o pipefail

simulator=$1
build=$2
flow_home=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow_home/platforms/asap7
jobs=${NPROC:-2}
timeout=${GLS_TIMEOUT:-3600}
out=build/gls/$build
mkdir -p $out

case $build in
  base) sig=0; defines= ;;
  sig) sig=1; defines=+define+ADL_SIG_BUILD ;;
  *) echo "gls: unknown build $build"; exit 1 ;;
esac

# netlist of make synth
netlist=
for name in 1_synth.v 1_2_yosys.v; do
  candidate=build/syn/$build/results/asap7/adl_l1_$build/$build/$name
  if [ -f $candidate ]; then netlist=$candidate; break; fi
done
if [ -z "$netlist" ]; then
  echo "gls: no netlist of the $build build under build/syn/$build (run make synth first)"
  exit 1
fi

cells=()
for group in SIMPLE AO OA INVBUF SEQ; do
  file=$(ls $platform/verilog/stdcell/asap7sc7p5t_${group}_RVT_*.v 2> /dev/null | head -1)
  [ -n "$file" ] || { echo "gls: no $group cell models in $platform/verilog/stdcell"; exit 1; }
  cells+=($file)
done
cells+=($platform/verilog/stdcell/empty.v)

if [ $simulator = icarus ]; then
  command -v iverilog > /dev/null || { echo "gls: iverilog not found on PATH"; exit 1; }
  python3 dv/gls/state.py $netlist $out/gls_state.svh
  echo "gls: icarus, $build build, compiling $netlist"
  # the cell models carry specify blocks that icarus reports as unsupported and skips
  iverilog -g2012 -o $out/gls.vvp -s gls_tb -P gls_tb.SigBuild=$sig -I $out \
    dv/gls/gls_tb.sv dv/gls/gls_macros.v $netlist "${cells[@]}" > $out/icarus_build.log 2>&1 \
    || { grep -v "sorry: ifnone" $out/icarus_build.log | tail -20; echo "gls: icarus build of $build FAILED"; exit 1; }
  rm -f $out/unknown_*.txt
  rc=0
  timeout $timeout vvp -n $out/gls.vvp +state_prefix=$out/unknown_ > $out/icarus.log 2>&1 || rc=$?
  grep '^gls:' $out/icarus.log || true
  for file in $out/unknown_*.txt; do
    [ -f $file ] && [ $file != $out/unknown_before_reset.txt ] || continue
    echo "gls: $(basename $file .txt), unknown flops by register:"
    awk '{ print "  " $1 " " $2 }' $file | sort | uniq -c | sort -k2,2 -k1,1nr | head -60
  done
  [ $rc -eq 124 ] && echo "gls: icarus run of $build timed out after $timeout s"
  if [ $rc -eq 0 ] && grep -q "^gls: PASSED, $build build" $out/icarus.log; then
    echo "gls: icarus $build passed"
  else
    echo "gls: icarus $build FAILED (exit $rc, log $out/icarus.log)"
    exit 1
  fi
  exit 0
fi

[ $simulator = verilator ] || { echo "gls: unknown simulator $simulator"; exit 1; }
command -v verilator > /dev/null || { echo "gls: verilator not found on PATH"; exit 1; }
command -v yosys > /dev/null || { echo "gls: yosys not found on PATH"; exit 1; }

# cell functions from the Liberty files, and the netlist renamed so that the
# wrapper can take the name adl_l1
sed -e "s|{{LIB_DIR}}|$platform/lib/NLDM|; s|{{OUT}}|$out/cells.v|" dv/gls/cells.ys > $out/cells.ys
TMPDIR=/tmp yosys -q -l $out/cells.log -s $out/cells.ys > /dev/null
sed -e 's/^module adl_l1(/module adl_l1_netlist(/' $netlist > $out/adl_l1_netlist.v
[ $(grep -c '^module adl_l1_netlist(' $out/adl_l1_netlist.v) -eq 1 ] \
  || { echo "gls: no module adl_l1 in $netlist"; exit 1; }

# The testbench build takes long, so it is kept while none of the sources it
# reads is newer. A change of the command line below needs rm -r build/gls.
binary=$out/verilator/Vtb_top
sources="$netlist dv/tb dv/tests dv/gls/cells.ys dv/gls/gls_icg.sv dv/gls/adl_l1_netlist.sv rtl/adl_pkg.sv
  rtl/adl_sig_h3_pkg.sv rtl/sim"
if [ -x $binary ] && [ -z "$(find $sources -newer $binary -type f)" ]; then
  echo "gls: verilator, $build build, testbench unchanged since $(date -r $binary '+%F %T')"
else
  echo "gls: verilator, $build build, compiling the testbench around $netlist"
  rm -f $binary
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $jobs \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module tb_top $defines +define+ADL_GLS \
    rtl/adl_pkg.sv rtl/adl_sig_h3_pkg.sv $out/cells.v dv/gls/gls_icg.sv rtl/sim/fakeram_256x128.sv \
    rtl/sim/fakeram7_64x256.sv $out/adl_l1_netlist.v dv/gls/adl_l1_netlist.sv -f dv/tb/tb.f \
    -GSigBuild=$sig -Mdir $out/verilator > $out/verilator_build.log 2>&1 \
    || { tail -30 $out/verilator_build.log; echo "gls: verilator build of $build FAILED"; exit 1; }
fi

status=0
for test in ${GLS_TESTS:-smoke tx_commit_latency tx_conflict_latency reset_mid_traffic}; do
  start=$(date +%s)
  rc=0
  timeout $timeout $out/verilator/Vtb_top +test=$test +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
    > $out/$test.log 2>&1 || rc=$?
  seconds=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -Eq "^[[:space:]]*TEST PASSED: $test[[:space:]]*$" $out/$test.log; then
    echo "gls: verilator $build $test passed (${seconds} s)"
  else
    tail -15 $out/$test.log
    echo "gls: verilator $build $test FAILED (exit $rc, ${seconds} s, log $out/$test.log)"
    status=1
  fi
done
exit $status
