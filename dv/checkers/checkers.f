dv/checkers/pdl_compare_checker.sv
dv/checkers/pdl_error_checker.sv
dv/checkers/pdl_frame_checker.sv
dv/checkers/pdl_port_checker.sv
dv/checkers/pdl_regs_checker.sv
dv/checkers/pdl_replicate_checker.sv
dv/checkers/pdl_sequencer_checker.sv
dv/checkers/pdl_vote_checker.sv
dv/checkers/pdl_voter_checker.sv
