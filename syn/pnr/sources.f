-f rtl/pdl_frame.f
syn/pnr/pdl_unit_replicate.sv
syn/pnr/pdl_unit_vote.sv
