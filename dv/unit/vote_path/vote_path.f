rtl/pdl_pkg.sv
-f rtl/pdl_vote.f
dv/checkers/pdl_vote_checker.sv
dv/checkers/pdl_voter_checker.sv
dv/unit/vote_path/vote_tb_pkg.sv
dv/unit/vote_path/vote_member.sv
dv/unit/vote_path/vote_port_model.sv
dv/unit/vote_path/tb.sv
