# Worst setup paths of the synthesized steering unit at the slow corner

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [list \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] {
  read_liberty $platform/$lib
}

read_verilog $::env(STEER_NETLIST)
link_design fl_steer
read_sdc $::env(STEER_ROOT)/syn/steer/constraint.sdc

# Report register-to-register and port paths
puts "steer timing: worst paths"
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1
report_checks -path_delay max -to [get_ports o_pop_count*] -digits 1
report_tns
report_wns
exit
