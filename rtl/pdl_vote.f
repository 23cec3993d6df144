rtl/pdl_vote_rail.sv
rtl/pdl_vote_select.sv
rtl/pdl_vote_select_n.sv
rtl/pdl_voter.sv
rtl/pdl_vote_credit.sv
rtl/pdl_vote_request_buffer.sv
rtl/pdl_vote_response_buffer.sv
rtl/pdl_vote_path.sv
