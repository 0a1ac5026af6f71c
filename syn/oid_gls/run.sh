#!/bin/sh
# Start-up clear check of a synthesized order-ID partition
#   syn/oid_gls/run.sh NETLIST BUILD_DIR
set -eu

netlist=$1
build=$2
cells=/opt/orfs/flow/platforms/asap7/verilog/stdcell
rams=$(sed -e 's,//.*,,' -e 's,#.*,,' rtl/common/fakeram/fakeram_models.f)

mkdir -p "$build"
ulimit -v 4000000
rm -f "$build/oid_gls"
nice -n 10 iverilog -g2012 -o "$build/oid_gls" -s oid_gls_tb \
  syn/oid_gls/oid_gls_tb.sv "$netlist" $cells/*RVT*.v $cells/empty.v $rams \
  2>&1 | grep -v 'sorry: ifnone with an edge-sensitive path' || true
test -f "$build/oid_gls"

# The last case forces an unknown into the decide stage and must fail
status=0
for case in idle x_data x_mask short_reset x_decide_valid; do
  case $case in
    idle) args= expect='PASS oid_gls' ;;
    x_data) args=+x_data expect='PASS oid_gls' ;;
    x_mask) args="+x_data +x_mask" expect='PASS oid_gls' ;;
    short_reset) args="+x_data +x_mask +reset_cycles=1" expect='PASS oid_gls' ;;
    x_decide_valid) args=+x_decide_valid expect='FAIL oid_gls' ;;
  esac
  (cd "$build" && nice -n 10 vvp -n oid_gls $args) > "$build/$case.log"
  if grep -q "^$expect" "$build/$case.log"; then
    echo "$case: $expect as expected"
  else
    echo "$case: expected $expect"
    status=1
  fi
done
exit $status
