# Timing constraints of pdl_frame at 600 MHz (time unit ps)

set clock_period 1667
set io_max [expr {0.30 * $clock_period}]
set io_min 0

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Design rules for buffering, not timing exceptions. Without them synthesis left single small
# cells driving 20 to 40 loads (mode selects, error fan-outs), which cost up to 250 ps each in
# the static report. A limit of 16 still left 12 to 14 loads on sequencer nets; 8 meets setup.
set_max_fanout 8 [current_design]
set_max_transition 120 [current_design]

# Synchronous data ports: 30 percent of the period outside the frame at each side
set sync_inputs [list core_frame_req_i* core_frame_halted_i* core_frame_wfi_i* \
    port_frame_rsp_i* plat_frame_halt_req_i* plat_frame_reset_req_i* apb_frame_req_i*]
foreach pattern $sync_inputs {
  set_input_delay -clock clk -max $io_max [get_ports $pattern]
  set_input_delay -clock clk -min $io_min [get_ports $pattern]
}
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Asynchronous platform lines reach only their two-flop synchronizers
set async_inputs [list plat_frame_meip_i* plat_frame_mtip_i* plat_frame_msip_i* \
    plat_frame_join_trigger_i]
foreach pattern $async_inputs {
  set_input_delay -clock clk -max 0 [get_ports $pattern]
  set_input_delay -clock clk -min 0 [get_ports $pattern]
  set_false_path -from [get_ports $pattern]
}

# Quasi-static platform values change only while the cores that use them are held in reset
foreach pattern [list plat_frame_reset_vector_i* plat_frame_hart_id_i*] {
  set_input_delay -clock clk -max $io_max [get_ports $pattern]
  set_input_delay -clock clk -min $io_min [get_ports $pattern]
  set_false_path -from [get_ports $pattern]
}

# The reset is released synchronously by the SoC and is not buffered before placement
set_input_delay -clock clk -max 0 [get_ports rst_ni]
set_input_delay -clock clk -min 0 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# Every port but clk_i carries both a -max and a -min delay above
set_load 2.0 [all_outputs]
