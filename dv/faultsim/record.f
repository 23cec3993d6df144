dv/faultsim/pdl_fs_probe.sv
dv/faultsim/pdl_fs_bind.sv
