rtl/pdl_pkg.sv
-f rtl/pdl_datapath.f
-f rtl/pdl_port.f
-f rtl/pdl_vote.f
-f rtl/pdl_sequencer.f
-f rtl/pdl_control.f
rtl/pdl_lock_pins.sv
rtl/pdl_frame.sv
