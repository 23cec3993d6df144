`verilator_config
// Testbench lint waivers, each with its reason. The RTL keeps its own waivers in rtl/lint.vlt.

// The BFMs, the reference model and the cover module update testbench state in clocked
// processes with blocking assignments on purpose, so later statements of the same edge see it
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench arithmetic mixes int loop indices and counters with typed AXI and register fields,
// and the scoreboard compares the typed values at full width
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// Observation records, answers and BFM state hold whole AXI structs and per-test fields, of
// which each test and check reads a part
lint_off -rule UNUSEDSIGNAL -file "*dv/*"

// The register offsets and program constants are listed in full, whether or not a test uses
// them yet
lint_off -rule UNUSEDPARAM -file "*dv/*"

// Task and function locals reuse the names of fields and module signals they stand for
lint_off -rule VARHIDDEN -file "*dv/*"

// The packages hold several classes each
lint_off -rule DECLFILENAME -file "*dv/*"

// The interrupt source and the frame reset task compute their delays at run time
lint_off -rule ZERODLY -file "*dv/tb/pdl_irq_bfm.sv"
lint_off -rule ZERODLY -file "*dv/tb/pdl_frame_tb.sv"

// The scoreboard writes the model's copy of the platform reset requests through its handle,
// which Verilator does not follow
lint_off -rule UNDRIVEN -file "*dv/model/pdl_ref_model.svh" -match "*platform_request*"

// The RTL uses the frame reset asynchronously, and the scoreboard samples it on the clock to
// check what the frame does during and after it
lint_off -rule SYNCASYNCNET -file "*dv/tb/pdl_frame_tb.sv"

// The top-level fault tests force these registers from the testbench to raise firewall
// parity, firewall copy, port parity, sequencer copy and idle compare-entry errors, which
// lint sees as a second driver
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_firewall.sv" -match "*active_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_seq_copy.sv" -match "*stored_state_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_fw_stage.sv" -match "*decide_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_port_fw_decision.sv" -match "*fresh_stored_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_comparator.sv" -match "*group_pair_q*"

// The detector tests upset one register in front of the delay-line parity and rail checks and
// one in front of the voted AR buffer's index check
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_replicate.sv" -match "*tap2_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/pdl_vote_request_buffer.sv" -match "*head_q*"
