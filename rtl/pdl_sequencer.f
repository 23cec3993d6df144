rtl/pdl_seq_pkg.sv
rtl/pdl_seq_next.sv
rtl/pdl_seq_copy.sv
rtl/pdl_sequencer.sv
