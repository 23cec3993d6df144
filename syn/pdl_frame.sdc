# Timing constraints of pdl_frame at 600 MHz (time unit ps)

set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk_i]

# The cores, the interconnect, the APB requester, the platform and the safety manager all
# run on the cluster clock, and their registers sit behind a tree like ours. Once a netlist
# exists we time every port from the clock pin of one of our own leaf registers (the warm
# reset request stage), so the neighbour's clock arrives as ours does at each corner (the
# routed tree takes about 250 ps at WC and 150 ps at BC). A virtual clock with one fixed
# latency can't follow both corners, and it cost 17,762 hold buffers. Until CTS the clock
# is ideal with 340 ps of latency, about the tree's insertion delay at WC after placement.
# Should the register lose its name, the ports fall back to a virtual clock at the same
# latency, and the layout results refuse the run.
set tree_latency 340
set_clock_latency $tree_latency [get_clocks clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
set reference [get_pins -quiet {plat_seq_reset_req_q[0]$_DFF_PN0_/CLK}]
if {[llength $reference] == 1} {
  set port_clock [list -clock clk -reference_pin $reference]
} else {
  create_clock -name cluster_clk -period $clock_period
  set_clock_latency -source $tree_latency [get_clocks cluster_clk]
  set_clock_uncertainty -setup 50 [get_clocks cluster_clk]
  set_clock_uncertainty -hold 20 [get_clocks cluster_clk]
  set port_clock [list -clock cluster_clk]
}

# Design rules for buffering, not timing exceptions. Without them synthesis left single small
# cells driving 20 to 40 loads (mode selects, error fan-outs), which cost up to 250 ps each in
# the static report. A limit of 16 still left 12 to 14 loads on sequencer nets; 8 meets setup.
set_max_fanout 8 [current_design]
set_max_transition 120 [current_design]

# Port budgets
#
# The specification gives the neighbour 30 percent of the period on its side of every
# same-cycle path, for the AXI pass-through paths and the APB answer alike, and we take the
# same share where it says nothing more. The earliest input comes from a neighbour's
# register at the fast corner's clock-to-q (33 ps for the smallest flop, with no wire). A
# neighbour's register needs its input held 10 ps past its clock edge at the fast corner.
set share [expr {0.30 * $clock_period}]
set clock_to_q 30
set hold_after -10

# Cores. AXI requests pass to the ports and the answers back in the same cycle, at 30
# percent on the core's side. Halt and WFI status go only to the pair checkers.
set core_inputs [get_ports {core_frame_req_i* core_frame_halted_i* core_frame_wfi_i*}]
set_input_delay {*}$port_clock -max $share $core_inputs
set_input_delay {*}$port_clock -min $clock_to_q $core_inputs
set core_outputs [get_ports frame_core_rsp_o*]
set_output_delay {*}$port_clock -max $share $core_outputs
set_output_delay {*}$port_clock -min $hold_after $core_outputs

# Core control lines. Warm reset and the interrupts leave registers, and the halt request
# passes the platform's through in the same cycle, so all keep the core's 30 percent.
set control_outputs [get_ports {frame_core_reset_o* frame_core_halt_req_o* frame_core_meip_o*
                                frame_core_mtip_o* frame_core_msip_o*}]
set_output_delay {*}$port_clock -max $share $control_outputs
set_output_delay {*}$port_clock -min $hold_after $control_outputs

# A core samples its reset vector and hart ID as it leaves warm reset. They are timed in
# full all the same, because their selects are group state that changes in normal running.
set start_outputs [get_ports {frame_core_reset_vector_o* frame_core_hart_id_o*}]
set_output_delay {*}$port_clock -max $share $start_outputs
set_output_delay {*}$port_clock -min $hold_after $start_outputs

# Interconnect, with 30 percent on its side of the pass-through paths
set port_inputs [get_ports port_frame_rsp_i*]
set_input_delay {*}$port_clock -max $share $port_inputs
set_input_delay {*}$port_clock -min $clock_to_q $port_inputs
set port_outputs [get_ports frame_port_req_o*]
set_output_delay {*}$port_clock -max $share $port_outputs
set_output_delay {*}$port_clock -min $hold_after $port_outputs

# APB. PREADY and PRDATA answer the request in the same cycle, with no wait state.
set apb_inputs [get_ports apb_frame_req_i*]
set_input_delay {*}$port_clock -max $share $apb_inputs
set_input_delay {*}$port_clock -min $clock_to_q $apb_inputs
set apb_outputs [get_ports frame_apb_rsp_o*]
set_output_delay {*}$port_clock -max $share $apb_outputs
set_output_delay {*}$port_clock -min $hold_after $apb_outputs

# Platform. The halt request passes to a free core in the same cycle, and the warm reset
# request is registered at the boundary.
set platform_inputs [get_ports {plat_frame_halt_req_i* plat_frame_reset_req_i*}]
set_input_delay {*}$port_clock -max $share $platform_inputs
set_input_delay {*}$port_clock -min $clock_to_q $platform_inputs

# Asynchronous platform lines reach only their two-flop synchronizers, so they are a false
# path. They still carry a budget so that every port has one.
set async_inputs [get_ports {plat_frame_meip_i* plat_frame_mtip_i* plat_frame_msip_i*
                             plat_frame_join_trigger_i}]
set_input_delay {*}$port_clock -max $share $async_inputs
set_input_delay {*}$port_clock -min $clock_to_q $async_inputs
set_false_path -from $async_inputs

# Reset vectors and hart IDs are quasi-static. They may change only while every core that
# uses them is held in warm reset, which lasts many cycles, so they are a false path.
set static_inputs [get_ports {plat_frame_reset_vector_i* plat_frame_hart_id_i*}]
set_input_delay {*}$port_clock -max $share $static_inputs
set_input_delay {*}$port_clock -min $clock_to_q $static_inputs
set_false_path -from $static_inputs

# Safety manager. The pins leave registers and are decoded against the phase pair of the
# same cycle.
set manager_outputs [get_ports {frame_sm_integrity_o* frame_sm_availability_o* frame_sm_lock_o*
                                frame_sm_phase_o*}]
set_output_delay {*}$port_clock -max $share $manager_outputs
set_output_delay {*}$port_clock -min $hold_after $manager_outputs

# The SoC's reset register releases the reset synchronously. The net reaches every register
# unbuffered until placement buffers it, so until then only data pins are timed from it.
# The flow lifts this exception before CTS.
set reset_input [get_ports rst_ni]
set_input_delay {*}$port_clock -max $share $reset_input
set_input_delay {*}$port_clock -min $clock_to_q $reset_input
set_false_path -from $reset_input -to [all_registers -async_pins]

set_load 2.0 [all_outputs]
