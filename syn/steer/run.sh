#!/bin/sh
# Synthesize the steering unit with the OpenROAD flow and time it with OpenSTA
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${STEER_WORK:-$root/build/steer/orfs}
echo "steer synth: OpenROAD flow synthesis into $work"
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/steer/config.mk" STEER_ROOT="$root" \
  WORK_HOME="$work" synth
echo "steer synth: OpenSTA at the slow corner"
STEER_ROOT="$root" STEER_NETLIST="$work/results/asap7/fl_steer/base/1_2_yosys.v" \
  sta -no_splash -exit "$root/syn/steer/timing.tcl"
