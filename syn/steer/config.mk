# Steering unit alone in the OpenROAD flow, synthesis only

export PLATFORM = asap7
export DESIGN_NAME = fl_steer
export DESIGN_NICKNAME = fl_steer

export VERILOG_FILES = $(STEER_ROOT)/rtl/fl_pkg.sv \
                       $(STEER_ROOT)/rtl/fl_steer_bias.sv \
                       $(STEER_ROOT)/rtl/fl_steer.sv
export SDC_FILE = $(STEER_ROOT)/syn/steer/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
