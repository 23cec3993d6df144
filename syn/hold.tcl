# Hold timing of the synthesized frame at the slow corner, with ideal clocks and no hold repair
# The synthesis tool times setup only, so make synth reads hold from OpenSTA.
set netlist $::env(HOLD_NETLIST)
set summary $::env(HOLD_SUMMARY)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach library {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$library
}
read_verilog $netlist
link_design pdl_frame
read_sdc [file join [file dirname [info script]] pdl_frame.sdc]

# The ports count from a register's clock pin, which static timing takes at zero ideal
# latency, so the registers drop the clock's pre-CTS latency here to match.
set_clock_latency 0 [get_clocks clk]

report_checks -path_delay min -group_path_count 10

set handle [open $summary w]
puts $handle "hold_worst_slack_ps [format %.1f [worst_slack -min]]"
puts $handle "hold_total_negative_slack_ps [format %.1f [total_negative_slack -min]]"
puts $handle "setup_worst_slack_ps_opensta [format %.1f [worst_slack -max]]"
close $handle
