# Timing constraints of one layout unit of pdl_frame at 600 MHz (time unit ps)

set unit $::env(DESIGN_NAME)
set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against a virtual copy of the clock that carries the insertion delay of
# the clock tree, since the register at the other end, in another unit, a core or the
# interconnect, sits behind that tree too. The latency is a source latency because a plain
# one is dropped after CTS.
create_clock -name frame_clk -period $clock_period
set_clock_latency -source 80 [get_clocks frame_clk]
set_clock_uncertainty -setup 50 [get_clocks {clk frame_clk}]
set_clock_uncertainty -hold 20 [get_clocks {clk frame_clk}]

# Budget figures
#
# A port that meets a frame port keeps the frame's own budget of 30 percent of the period
# outside. Between two units the frame wiring is taken off first. A value that a unit
# drives from a register, through at most two gates and a port buffer, is due 300 ps after
# the clock at the slow corner, and the receiver gets the rest. A value made by logic on both sides is
# split evenly. A long output (one whose own logic takes most of the period) is budgeted
# like a frame output, and its receiver sees it late, as it sees a value that already
# crossed a frame port and another unit. The fastest value at a unit input is a fast-corner
# clock-to-q, the frame ports' fastest is at the clock edge.
set frame_share [expr {0.30 * $clock_period}]
set frame_wire 90
set register_out 300
set clock_to_q_min 15
set unit_share [expr {($clock_period - $frame_wire) / 2.0}]
set unit_arrival [expr {$clock_period - $unit_share}]
set register_arrival [expr {$register_out + $frame_wire}]
set late_arrival [expr {$clock_period - $frame_share + $frame_wire}]
set feed_share [expr {0.25 * $clock_period}]
set feed_due [expr {$frame_share + $feed_share}]

# Ports of each unit that meet a frame port
set frame_inputs {
  pdl_port            {core_port_req_i noc_port_rsp_i}
  pdl_unit_replicate  {plat_repl_sig_i core_desk_out_i}
  pdl_unit_vote       {core_vote_req_i}
  pdl_sequencer       {plat_seq_reset_req_i}
  pdl_regs            {apb_regs_req_i}
}
set frame_outputs {
  pdl_port            {port_noc_req_o}
  pdl_unit_replicate  {repl_core_rsp_o repl_core_sig_o repl_core_vector_o repl_core_hart_id_o}
  pdl_error           {err_sm_integrity_o err_sm_availability_o err_sm_phase_o}
  pdl_regs            {regs_apb_rsp_o}
}

# Unit-to-unit values driven from a register stage, at both ends. The hold bit of each
# port control (bit 2 of its five) is left out, because the sequencer makes it from the
# port's own window request and busy state in the same cycle.
set registered_outputs {
  pdl_port            {port_err_parity_o port_err_fw_copy_o port_err_fw_parity_o}
  pdl_compare_matrix  {cmp_pair_q_o cmp_enable_q_o cmp_expect_q_o cmp_enable_comb_o
                       cmp_expect_comb_o}
  pdl_unit_vote       {vote_port_req_o vote_port_par_o}
  pdl_sequencer       {seq_port_ctrl_o[0] seq_port_ctrl_o[1] seq_port_ctrl_o[3] seq_port_ctrl_o[4]
                       seq_port_ctrl_o[5] seq_port_ctrl_o[6] seq_port_ctrl_o[8] seq_port_ctrl_o[9]
                       seq_port_ctrl_o[10] seq_port_ctrl_o[11] seq_port_ctrl_o[13]
                       seq_port_ctrl_o[14] seq_port_ctrl_o[15] seq_port_ctrl_o[16]
                       seq_port_ctrl_o[18] seq_port_ctrl_o[19] seq_core_ctrl_o seq_vote_ctrl_o
                       seq_cmp_enable_o seq_port_lock_o seq_port_status_o seq_stat_o seq_err_o}
  pdl_firewall        {fw_active_o fw_refuse_all_o fw_stat_o fw_err_o}
  pdl_observer        {obs_err_o}
  pdl_error           {err_port_win_o err_phase_o err_cmp_test_active_o err_cmp_test_entry_o
                       err_stat_o}
  pdl_regs            {regs_cfg_o regs_cmd_o}
}
set registered_inputs {
  pdl_port            {seq_port_ctrl_i[0] seq_port_ctrl_i[1] seq_port_ctrl_i[3] seq_port_ctrl_i[4]
                       seq_port_lock_i regs_port_win_base_i fw_port_active_i
                       fw_port_refuse_all_i seq_port_status_i vote_port_req_i vote_port_par_i
                       err_port_win_i}
  pdl_unit_replicate  {seq_repl_ctrl_i regs_repl_restore_i seq_desk_ctrl_i}
  pdl_compare_matrix  {seq_cmp_enable_i err_cmp_test_active_i err_cmp_test_entry_i}
  pdl_unit_vote       {seq_vote_ctrl_i cmp_vote_pair_i cmp_vote_enable_i cmp_vote_expect_i}
  pdl_sequencer       {regs_seq_cfg_i regs_seq_cmd_i sync_seq_trigger_i}
  pdl_firewall        {regs_fw_cfg_i regs_fw_commit_i seq_fw_boundary_i seq_fw_group_exists_i}
  pdl_observer        {regs_obs_cfg_i seq_obs_stat_i}
  pdl_error           {cmp_err_pair_q_i cmp_err_enable_q_i cmp_err_enable_i cmp_err_expect_i
                       seq_err_i obs_err_i fw_err_i seq_err_stat_i regs_err_cfg_i
                       regs_err_cmd_i cmp_err_expect_q_i}
  pdl_regs            {seq_regs_stat_i err_regs_stat_i fw_regs_stat_i}
}

# Long outputs and the inputs that receive them late. The replication's window ready is
# not long, but it reaches the sequencer through the frame's exit count, which the
# sequencer sees late, so it is due when that input expects it.
set late_outputs {
  pdl_sequencer       {seq_port_win_o}
  pdl_unit_vote       {vote_err_o voter_err_o voter_err_live_o}
  pdl_unit_replicate  {repl_err_parity_o repl_err_rail_o repl_win_ready_o}
}
set late_inputs {
  pdl_port            {seq_port_win_i}
  pdl_sequencer       {core_seq_exit_i core_seq_rfire_i}
  pdl_error           {vote_err_i voter_err_i voter_err_live_i repl_err_i}
}

# Values that a unit makes from a frame input in the same cycle and hands to other units.
# The driving unit gets a quarter of the period after the frame's 30 percent, and its
# receivers see the value at that time plus the wiring.
set feed_outputs {
  pdl_unit_replicate  {desk_cmp_o desk_port_par_o}
}
set feed_inputs {
  pdl_port            {desk_port_par_i}
  pdl_compare_matrix  {desk_cmp_i}
  pdl_unit_vote       {desk_vote_cmp_i}
}

# Quasi-static platform values, held while the cores that use them are in reset
set static_inputs {
  pdl_unit_replicate  {plat_repl_vector_i plat_repl_hart_id_i}
}

proc unit_ports {table unit} {
  if {[dict exists $table $unit]} {
    return [dict get $table $unit]
  }
  return {}
}

proc port_bits {names} {
  set bits {}
  foreach name $names {
    if {[string index $name end] eq "\]"} {
      set found [get_ports -quiet $name]
    } else {
      set found [get_ports -quiet "${name}*"]
    }
    if {[llength $found] == 0} {
      error "pdl_unit.sdc: no port $name"
    }
    lappend bits {*}$found
  }
  return $bits
}

set data_inputs [all_inputs -no_clocks]

# Unit-to-unit ports by default
set_input_delay -clock frame_clk -max $unit_arrival $data_inputs
set_input_delay -clock frame_clk -min $clock_to_q_min $data_inputs
set_output_delay -clock frame_clk -max $unit_arrival [all_outputs]
set_output_delay -clock frame_clk -min 0 [all_outputs]

set names [unit_ports $registered_inputs $unit]
if {[llength $names]} {
  set_input_delay -clock frame_clk -max $register_arrival [port_bits $names]
}

set names [unit_ports $registered_outputs $unit]
if {[llength $names]} {
  set_output_delay -clock frame_clk -max [expr {$clock_period - $register_out}] [port_bits $names]
}

set names [unit_ports $late_inputs $unit]
if {[llength $names]} {
  set_input_delay -clock frame_clk -max $late_arrival [port_bits $names]
}

set names [unit_ports $late_outputs $unit]
if {[llength $names]} {
  set_output_delay -clock frame_clk -max $frame_share [port_bits $names]
}

set names [unit_ports $feed_outputs $unit]
if {[llength $names]} {
  set_output_delay -clock frame_clk -max [expr {$clock_period - $feed_due}] [port_bits $names]
}

set names [unit_ports $feed_inputs $unit]
if {[llength $names]} {
  set_input_delay -clock frame_clk -max [expr {$feed_due + $frame_wire}] [port_bits $names]
}

set names [unit_ports $frame_inputs $unit]
if {[llength $names]} {
  set_input_delay -clock frame_clk -max $frame_share [port_bits $names]
  set_input_delay -clock frame_clk -min 0 [port_bits $names]
}

set names [unit_ports $frame_outputs $unit]
if {[llength $names]} {
  set_output_delay -clock frame_clk -max $frame_share [port_bits $names]
  set_output_delay -clock frame_clk -min 0 [port_bits $names]
}

set names [unit_ports $static_inputs $unit]
if {[llength $names]} {
  set_false_path -from [port_bits $names]
}

# Resets are not buffered before placement, so only data pins are timed
set_input_delay -clock clk 0 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]
