// Internal nets that the fault-injection tests force, named once here so that a rename in the
// RTL breaks only this file

// Error outputs of the input replication, one bit per core
`define PDL_NET_DELAY_PARITY u_frame.u_replicate.repl_err_parity_o
`define PDL_NET_RAIL u_frame.u_replicate.repl_err_rail_o

// Slot-2 register of port 0's delay line, which feeds a pair checker and is checked where the
// checker takes it
`define PDL_NET_DELAY_TAP u_frame.u_replicate.tap2_q[0]

// Error outputs of the voted AR request buffer
`define PDL_NET_BUFFER_PARITY u_frame.u_vote_path.u_ar_buffer.parity_error_o
`define PDL_NET_BUFFER_INDEX u_frame.u_vote_path.u_ar_buffer.index_error_o

// Head register of the voted AR buffer, with the index its entry was written at
`define PDL_NET_BUFFER_HEAD u_frame.u_vote_path.u_ar_buffer.head_q
`define PDL_NET_BUFFER_HEAD_VALID u_frame.u_vote_path.u_ar_buffer.head_valid_o

// Parity pushed with each voted AR into its buffer
`define PDL_NET_BUFFER_PUSH_PARITY u_frame.u_vote_path.u_ar_buffer.push_parity_i

// Active firewall set, and the true copy of a port's firewall decision
`define PDL_NET_FW_ACTIVE u_frame.u_firewall.active_q
`define PDL_NET_FW_DECISION(PORT) u_frame.gen_port[PORT].u_port.u_fw_stage.u_decision_true.decision_o

// A field of the sequencer's second, complemented table copy, and its counterpart in the first
`define PDL_NET_SEQ_COPY_B u_frame.u_sequencer.u_copy_b.stored_state_q.trigger
`define PDL_NET_SEQ_COPY_A u_frame.u_sequencer.u_copy_a.stored_state_q.trigger

// The voter's complemented selection copy, and the true selection it must complement
`define PDL_NET_VOTER_SELECT_N u_frame.u_voter.u_select_n.select_n_o
`define PDL_NET_VOTER_SELECT u_frame.u_voter.u_select.select_o

// Expiry pulses of the observer timers to the sequencer, and the sequencer state they follow
`define PDL_NET_OBSERVER_EXPIRE u_frame.obs_seq
`define PDL_NET_SEQ_STAT u_frame.seq_stat

// Configuration from the register block, which carries the shadow set to the firewall, a
// stage's active set as its decision copies read it, the fresh flag of a stage's complement
// control copy, and a stage's decide slot
`define PDL_NET_REGS_CFG u_frame.regs_cfg
`define PDL_NET_FW_STAGE_SET(PORT) u_frame.gen_port[PORT].u_port.u_fw_stage.active_set
`define PDL_NET_FW_FRESH_C(PORT) u_frame.gen_port[PORT].u_port.u_fw_stage.u_decision_complement.fresh_stored_q
`define PDL_NET_FW_STAGE_OUT(PORT) u_frame.gen_port[PORT].u_port.u_fw_stage.decide_q
// Unregistered code pair of one compare entry, as the error unit checks it
`define PDL_NET_CMP_PAIR(ENTRY) u_frame.cmp_pair_comb[ENTRY]
// Stage-1 group registers of one compare entry's comparator
`define PDL_NET_CMP_GROUP(ENTRY) u_frame.u_compare_matrix.g_entry[ENTRY].u_comparator.group_pair_q
// The low data bit of a window answer and the call bit of a STATUS word, where they leave
// the sequencer. Both can change, so synthesis keeps their compare.
`define PDL_NET_SEQ_ANSWER_BIT u_frame.u_sequencer.seq_port_win_o[1].data[0]
`define PDL_NET_SEQ_STATUS_BIT u_frame.u_sequencer.seq_port_status_o[2].call

// The parity that port 1 sends with its window request to the sequencer
`define PDL_NET_SEQ_REQUEST_PARITY u_frame.port_ctrl_win_par[1]

// The two rails of a port's answer hold as the port reads them
`define PDL_NET_PORT_HOLD(PORT) u_frame.gen_port[PORT].u_port.err_port_hold_i
`define PDL_NET_PORT_HOLD_N(PORT) u_frame.gen_port[PORT].u_port.err_port_hold_n_i

// A port's controls and STATUS word as it reads them, past the sequencer's output compare
`define PDL_NET_PORT_CTRL(PORT) u_frame.gen_port[PORT].u_port.seq_port_ctrl_i
`define PDL_NET_PORT_STATUS(PORT) u_frame.gen_port[PORT].u_port.seq_port_status_i

// The voter's complement vote controls, the complement rails of its push and selection as the
// voted path reads them, and the complement flags as the error unit reads them
`define PDL_NET_VOTER_CTRL_N u_frame.u_voter.seq_vote_ctrl_n_i
`define PDL_NET_PATH_PUSH_N u_frame.u_vote_path.voter_path_push_n_i
`define PDL_NET_PATH_SELECT_N u_frame.u_vote_path.voter_path_select_n_i
`define PDL_NET_PATH_SELECT u_frame.u_vote_path.voter_path_select_i
`define PDL_NET_ERROR_VOTER_N u_frame.u_error.voter_err_n_i
