// Output replay of the fault-simulated units
bind pdl_frame_tb pdl_fs_replay u_fs_replay ();
