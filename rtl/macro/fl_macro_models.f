# Simulation models of the ASAP7 RAM macros, read by lint, elaboration and tests only
rtl/macro/fl_fakeregfile_model.sv
rtl/macro/fakeregfile_32x46.sv
rtl/macro/fakeregfile_64x64.sv
rtl/macro/fakeregfile_128x64.sv
