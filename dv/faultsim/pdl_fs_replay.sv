// Replay of a faulty unit's outputs into the frame, for fault simulation
//
// With +FS_REPLAY=FILE +FS_UNIT=NAME the outputs of the named unit instance are forced to the
// values in FILE from its first cycle on. FILE holds that cycle in decimal and then one hex
// value per cycle, all output ports concatenated in the recorder's order. Cycles count rising
// clock edges as the recorder does: the value of cycle k holds between edges k-1 and k. The
// force is never released, so the unit's own RTL plays no further part. The run ends after
// the last cycle of FILE, since a faulty frame can wait far longer than the good one.
module pdl_fs_replay;

  localparam int unsigned MAX_W = 1024;

  string unit;
  string path;
  int file;
  int first;
  int count;
  int unsigned edge_index;
  logic [MAX_W-1:0] values[$];
  logic [MAX_W-1:0] value;
  logic [MAX_W-1:0] word;
  bit active;

  initial begin
    active = 0;
    edge_index = 0;
    value = '0;
    if ($value$plusargs("FS_REPLAY=%s", path)) begin
      if (!$value$plusargs("FS_UNIT=%s", unit)) $fatal(1, "FS_REPLAY needs FS_UNIT");
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open the replay file %s", path);
      if ($fscanf(file, "%d", first) != 1) $fatal(1, "no first cycle in %s", path);
      while ($fscanf(file, "%h", word) == 1) values.push_back(word);
      $fclose(file);
      count = values.size();
      $display("FS_REPLAY %s from cycle %0d, %0d cycles", unit, first, count);
    end
  end

  always @(posedge pdl_frame_tb.clk) edge_index <= edge_index + 1;

  always @(edge_index) begin
    if (count > 0 && edge_index >= first + count) $finish;
    if (count > 0 && edge_index >= first && edge_index < first + count) begin
      value = values[edge_index-first];
      if (!active) begin
        active = 1;
        apply();
      end
    end
  end

  task automatic apply();
    case (unit)
      "compare_matrix": begin
        force pdl_frame_tb.u_frame.u_compare_matrix.cmp_pair_comb_o = value[37:26];
        force pdl_frame_tb.u_frame.u_compare_matrix.cmp_enable_comb_o = value[25:20];
        force pdl_frame_tb.u_frame.u_compare_matrix.cmp_expect_comb_o = value[19];
        force pdl_frame_tb.u_frame.u_compare_matrix.cmp_pair_q_o = value[18:7];
        force pdl_frame_tb.u_frame.u_compare_matrix.cmp_enable_q_o = value[6:1];
        force pdl_frame_tb.u_frame.u_compare_matrix.cmp_expect_q_o = value[0];
      end
      "voter": begin
        force pdl_frame_tb.u_frame.u_voter.voter_path_push_o = value[98];
        force pdl_frame_tb.u_frame.u_voter.voter_path_select_o = value[97:96];
        force pdl_frame_tb.u_frame.u_voter.voter_err_o = value[95:4];
        force pdl_frame_tb.u_frame.u_voter.voter_seq_named_o = value[3:0];
      end
      "sequencer": begin
        force pdl_frame_tb.u_frame.u_sequencer.seq_port_win_o = value[765:502];
        force pdl_frame_tb.u_frame.u_sequencer.seq_port_ctrl_o = value[501:482];
        force pdl_frame_tb.u_frame.u_sequencer.seq_core_ctrl_o = value[481:450];
        force pdl_frame_tb.u_frame.u_sequencer.seq_vote_ctrl_o = value[449:436];
        force pdl_frame_tb.u_frame.u_sequencer.seq_cmp_enable_o = value[435:430];
        force pdl_frame_tb.u_frame.u_sequencer.seq_port_lock_o = value[429:422];
        force pdl_frame_tb.u_frame.u_sequencer.seq_port_status_o = value[421:166];
        force pdl_frame_tb.u_frame.u_sequencer.seq_stat_o = value[165:92];
        force pdl_frame_tb.u_frame.u_sequencer.seq_err_o = value[91:0];
      end
      "firewall": begin
        force pdl_frame_tb.u_frame.u_firewall.fw_active_o = value[1022:95];
        force pdl_frame_tb.u_frame.u_firewall.fw_refuse_all_o = value[94];
        force pdl_frame_tb.u_frame.u_firewall.fw_stat_o = value[93:92];
        force pdl_frame_tb.u_frame.u_firewall.fw_err_o = value[91:0];
      end
      "fw_stage0": begin
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.in_ready_o = value[91];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.out_valid_o = value[90];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.out_ax_o = value[89:15];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.out_par_o = value[14:5];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.out_window_o = value[4];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.allow_t_o = value[3];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.allow_c_o = value[2];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.busy_o = value[1];
        force pdl_frame_tb.u_frame.gen_port[0].u_port.u_fw_stage.err_copy_o = value[0];
      end
      "fw_stage1": begin
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.in_ready_o = value[91];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.out_valid_o = value[90];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.out_ax_o = value[89:15];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.out_par_o = value[14:5];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.out_window_o = value[4];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.allow_t_o = value[3];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.allow_c_o = value[2];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.busy_o = value[1];
        force pdl_frame_tb.u_frame.gen_port[1].u_port.u_fw_stage.err_copy_o = value[0];
      end
      "fw_stage2": begin
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.in_ready_o = value[91];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.out_valid_o = value[90];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.out_ax_o = value[89:15];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.out_par_o = value[14:5];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.out_window_o = value[4];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.allow_t_o = value[3];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.allow_c_o = value[2];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.busy_o = value[1];
        force pdl_frame_tb.u_frame.gen_port[2].u_port.u_fw_stage.err_copy_o = value[0];
      end
      "fw_stage3": begin
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.in_ready_o = value[91];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.out_valid_o = value[90];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.out_ax_o = value[89:15];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.out_par_o = value[14:5];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.out_window_o = value[4];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.allow_t_o = value[3];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.allow_c_o = value[2];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.busy_o = value[1];
        force pdl_frame_tb.u_frame.gen_port[3].u_port.u_fw_stage.err_copy_o = value[0];
      end
      default: $fatal(1, "unknown replay unit %s", unit);
    endcase
  endtask

endmodule
