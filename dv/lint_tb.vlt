`verilator_config
// Lint waivers of the top-level and unit testbenches, each for the files or names that need it
// and with its reason. The RTL keeps its own waivers in rtl/lint.vlt.

// Clocked BFM, monitor and reference-model processes update their state with blocking
// assignments, so later statements of the same edge see the new value
lint_off -rule BLKSEQ -file "*dv/tb/pdl_axi_mem_bfm.sv"
lint_off -rule BLKSEQ -file "*dv/tb/pdl_core_bfm.sv"
lint_off -rule BLKSEQ -file "*dv/tb/pdl_sm_monitor.sv"
lint_off -rule BLKSEQ -file "*dv/unit/error/tb_pdl_error.sv"
lint_off -rule BLKSEQ -file "*dv/unit/error/tb_pdl_observer.sv"
lint_off -rule BLKSEQ -file "*dv/unit/port/tb_port.sv"
lint_off -rule BLKSEQ -file "*dv/unit/regs/tb_pdl_firewall.sv"
lint_off -rule BLKSEQ -file "*dv/unit/regs/tb_pdl_regs.sv"
lint_off -rule BLKSEQ -file "*dv/unit/vote_path/tb.sv"

// Sampling processes keep last-cycle copies that the next statements of the same edge compare
// against
lint_off -rule BLKSEQ -file "*dv/tb/pdl_cover.sv"
lint_off -rule BLKSEQ -file "*dv/tb/pdl_frame_tb.sv"
lint_off -rule BLKSEQ -file "*dv/tb/pdl_pin_events.svh"
lint_off -rule BLKSEQ -file "*dv/tests/top_exit_race.svh"

// Loop indices, core numbers, counters and random draws are int, and they are assigned to and
// compared with typed AXI, register and model fields
lint_off -rule WIDTHEXPAND -file "*dv/model/pdl_ref_model.svh"
lint_off -rule WIDTHEXPAND -file "*dv/model/pdl_scoreboard.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/pdl_axi_mem_bfm.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tb/pdl_frame_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tb/pdl_irq_bfm.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tb/pdl_tb_pkg.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_cmp_idle.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_errors.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_exit_race.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_exit_tail.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_faults.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_firewall.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_free.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_group_cases.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_pair.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tests/top_random.svh"
lint_off -rule WIDTHEXPAND -file "*dv/unit/error/tb_pdl_error.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/error/tb_pdl_observer.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/regs/tb_pdl_firewall.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/regs/tb_pdl_regs.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/sequencer/tb_pdl_sequencer.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/sequencer/tb_pdl_sequencer_cases.sv"
lint_off -rule WIDTHTRUNC -file "*dv/model/pdl_ref_model.svh"
lint_off -rule WIDTHTRUNC -file "*dv/model/pdl_scoreboard.svh"
lint_off -rule WIDTHTRUNC -file "*dv/tb/pdl_irq_bfm.sv"
lint_off -rule WIDTHTRUNC -file "*dv/tb/pdl_tb_pkg.sv"
lint_off -rule WIDTHTRUNC -file "*dv/tests/top_faults.svh"
lint_off -rule WIDTHTRUNC -file "*dv/tests/top_group_cases.svh"
lint_off -rule WIDTHTRUNC -file "*dv/tests/top_random.svh"
lint_off -rule WIDTHTRUNC -file "*dv/unit/error/tb_pdl_error.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/error/tb_pdl_observer.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/regs/tb_pdl_firewall.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/regs/tb_pdl_regs.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/sequencer/tb_pdl_sequencer_cases.sv"

// Functions and monitors take whole AXI beats, register words, structs and int indices and
// read the part that their check needs
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/pdl_port_checker.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_axi_mem_bfm.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_cover.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_frame_tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_irq_bfm.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_pin_events.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_errors.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_exit_race.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_exit_tail.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_faults.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_firewall.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_free.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_group_cases.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/top_random.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/common/pdl_sequencer_harness.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/common/pdl_regs_harness.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/error/tb_pdl_error.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/port/tb_port.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/regs/tb_pdl_firewall.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sequencer/tb_pdl_sequencer.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sequencer/tb_pdl_sequencer_cases.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/vote_path/tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/vote_path/vote_member.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/vote_path/vote_port_model.sv"

// Class members are written and read through handles, which Verilator does not follow, and the
// model keeps per-event stamps for the log that no check reads
lint_off -rule UNUSEDSIGNAL -file "*dv/model/pdl_expect.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/pdl_ref_model.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/pdl_scoreboard.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/port/pdl_port_tb_pkg.sv"

// The APB requester takes a reset and a generator it does not need, so that every BFM has the
// same ports and seeding
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_apb_bfm.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_apb_bfm.sv" -match "*'rng'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/pdl_apb_bfm.sv" -match "*'last_access'*"

// The register file's reads are checked inside the access task, so the unit testbench's
// module-level copies of the read data and error are not read
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/regs/tb_pdl_regs.sv" -match "*'read_data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/regs/tb_pdl_regs.sv" -match "*'slverr'*"

// Offsets and program constants are listed in full, as the specification gives them
lint_off -rule UNUSEDPARAM -file "*dv/tb/pdl_frame_tb.sv" -match "*'REG_*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/pdl_tb_pkg.sv" -match "*'SET_*"

// Task and function locals take the name of the module signal or field they stand for
lint_off -rule VARHIDDEN -file "*dv/model/pdl_expect.svh"
lint_off -rule VARHIDDEN -file "*dv/model/pdl_ref_model.svh"
lint_off -rule VARHIDDEN -file "*dv/model/pdl_scoreboard.svh"
lint_off -rule VARHIDDEN -file "*dv/tb/pdl_cover.sv"
lint_off -rule VARHIDDEN -file "*dv/tb/pdl_frame_tb.sv"
lint_off -rule VARHIDDEN -file "*dv/tb/pdl_irq_bfm.sv"
lint_off -rule VARHIDDEN -file "*dv/tb/pdl_tb_pkg.sv"
lint_off -rule VARHIDDEN -file "*dv/tests/top_cmp_idle.svh"
lint_off -rule VARHIDDEN -file "*dv/tests/top_exit_race.svh"
lint_off -rule VARHIDDEN -file "*dv/tests/top_exit_tail.svh"
lint_off -rule VARHIDDEN -file "*dv/tests/top_faults.svh"
lint_off -rule VARHIDDEN -file "*dv/tests/top_random.svh"
lint_off -rule VARHIDDEN -file "*dv/tests/top_triple.svh"

// These packages and test files hold several classes each, and the port's unit testbench is
// module tb like the other unit testbenches
lint_off -rule DECLFILENAME -file "*dv/model/pdl_scoreboard.svh" -match "*CLASS name*"
lint_off -rule DECLFILENAME -file "*dv/tb/pdl_tb_pkg.sv" -match "*CLASS name*"
lint_off -rule DECLFILENAME -file "*dv/tests/top_random.svh" -match "*CLASS name*"
lint_off -rule DECLFILENAME -file "*dv/unit/port/pdl_port_tb_pkg.sv" -match "*CLASS name*"
lint_off -rule DECLFILENAME -file "*dv/unit/port/tb_port.sv" -match "*MODULE name: 'tb'*"

// The clock, cycle counter and model state of the unit testbenches start from a declared value
// and are then driven by one process
lint_off -rule PROCASSINIT -file "*dv/unit/common/pdl_unit_harness.svh"
lint_off -rule PROCASSINIT -file "*dv/unit/common/pdl_sequencer_harness.svh"
lint_off -rule PROCASSINIT -file "*dv/unit/error/tb_pdl_error.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/error/tb_pdl_observer.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/port/tb_port.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/regs/tb_pdl_firewall.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/vote_path/tb.sv"

// The unit testbenches sample their reset on the clock to check what the unit does during and
// after it, while the unit uses it asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/unit/common/pdl_unit_harness.svh" -match "*'*.rst_n'*"
lint_off -rule SYNCASYNCNET -file "*dv/unit/port/tb_port.sv" -match "*'tb.rst_n'*"
lint_off -rule SYNCASYNCNET -file "*dv/unit/vote_path/tb.sv" -match "*'tb.rst_n'*"

// Outputs that a unit testbench does not check, because another unit's testbench or the
// top-level tests check them
lint_off -rule PINMISSING -file "*dv/unit/port/tb_port.sv" -match "*'port_ctrl_win_par_o'*"
lint_off -rule PINMISSING -file "*dv/unit/port/tb_port.sv" -match "*'port_win_ready_o'*"
lint_off -rule PINMISSING -file "*dv/unit/vote_path/tb.sv" -match "*'voter_err_live_o'*"

// The interrupt source and the frame reset task compute their delays at run time
lint_off -rule ZERODLY -file "*dv/tb/pdl_irq_bfm.sv"
lint_off -rule ZERODLY -file "*dv/tb/pdl_frame_tb.sv"

// The scoreboard writes the model's copy of the platform reset requests through its handle,
// which Verilator does not follow
lint_off -rule UNDRIVEN -file "*dv/model/pdl_ref_model.svh" -match "*platform_request*"

// The RTL uses the frame reset asynchronously, and the scoreboard samples it on the clock to
// check what the frame does during and after it
lint_off -rule SYNCASYNCNET -file "*dv/tb/pdl_frame_tb.sv"

// The fault tests force these registers and outputs from the testbench, which lint sees as a
// second driver: firewall parity and copy, port parity, sequencer copy and outputs, idle and
// planted compare entries, the delay line, the voted buffer's head and the voted credit copy
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_firewall.sv" -match "*'active_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_seq_copy.sv" -match "*'stored_state_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_fw_stage.sv" -match "*'decide_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_port_fw_decision.sv" -match "*'fresh_stored_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_comparator.sv" -match "*'group_pair_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_comparator.sv" -match "*'pair_q_o'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_replicate.sv" -match "*'tap2_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_vote_request_buffer.sv" -match "*'head_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_vote_credit.sv" -match "*'stage_n_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_sequencer.sv" -match "*'seq_*_ctrl_o'*"

// The firewall's unit testbench sticks a shadow bit at the unit's input port
lint_off -rule ASSIGNIN -file "*dv/unit/regs/tb_pdl_firewall.sv" -match "*'regs_fw_cfg_i'*"
