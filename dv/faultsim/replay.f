+incdir+dv/faultsim
dv/faultsim/pdl_fs_probe.sv
dv/faultsim/pdl_fs_bind.sv
dv/faultsim/pdl_fs_port_bind.sv
dv/faultsim/pdl_fs_replay.sv
dv/faultsim/pdl_fs_replay_bind.sv
