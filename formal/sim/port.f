rtl/pdl_pkg.sv
-f rtl/pdl_port.f
formal/pdl_port_harness.sv
formal/sva/pdl_port_sva.sv
formal/sim/tb_formal_pkg.sv
formal/sim/tb_formal_clock.sv
formal/sim/tb_port.sv
