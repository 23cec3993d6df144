// Local answers of a port to reserved window accesses and firewall refusals
//
// One read and one write can wait here at a time, each decoded when it is taken. JOIN,
// EXIT, REQUEST and SELFTEST are shown on port_ctrl_win_o until a control unit answers,
// while STATUS and illegal accesses are answered here. An answer goes to the source only
// once the port has nothing of the same kind outstanding at the interconnect.
module pdl_port_local
  import pdl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  logic        clear_i,
    // Read side
    input  logic        read_take_i,
    // verilator lint_off UNUSEDSIGNAL
    // An answer needs only the ID, the offset, the length and the size
    input  axi_ax_t     read_ax_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        reads_idle_i,
    input  logic        read_beat_i,
    output logic        read_busy_o,
    output logic        read_select_o,
    output axi_r_t      read_beat_o,
    // Write side
    input  logic        write_take_i,
    // verilator lint_off UNUSEDSIGNAL
    input  axi_ax_t     write_ax_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        write_refused_i,
    input  logic        write_data_valid_i,
    input  logic        write_data_last_i,
    input  axi_data_t   write_data_i,
    input  logic        writes_idle_i,
    input  logic        write_beat_i,
    output logic        write_busy_o,
    output logic        write_select_o,
    output axi_b_t      write_beat_o,
    // Control units
    input  win_status_t seq_port_status_i,
    output win_req_t    port_ctrl_win_o,
    input  win_rsp_t    seq_port_win_i,
    input  win_rsp_t    err_port_win_i
);

  typedef enum logic [1:0] {
    PRESENT_NONE  = 2'd0,
    PRESENT_READ  = 2'd1,
    PRESENT_WRITE = 2'd2
  } present_e;

  typedef struct packed {
    logic valid;
    win_op_e op;
    axi_id_t id;
    logic [7:0] len;
    logic [7:0] beat;
    logic answered;
    logic error;
    logic [63:0] data;
    logic select;
  } read_slot_t;

  typedef struct packed {
    logic valid;
    win_op_e op;
    axi_id_t id;
    logic lane;
    logic data_done;
    logic answered;
    logic error;
    logic [63:0] data;
    logic select;
  } write_slot_t;

  read_slot_t read_q;
  read_slot_t read_d;
  write_slot_t write_q;
  write_slot_t write_d;
  present_e present_q;
  present_e present_d;

  // Accesses that wait for a control unit
  function automatic logic read_waits(logic valid, logic answered, win_op_e op);
    return valid && !answered && (op == WIN_JOIN || op == WIN_EXIT);
  endfunction

  function automatic logic write_waits(logic valid, logic data_done, logic answered, win_op_e op);
    return valid && data_done && !answered && (op == WIN_REQUEST || op == WIN_SELFTEST);
  endfunction

  logic read_shown;
  logic write_shown;
  win_rsp_t answer;
  logic read_last;

  assign read_shown = present_q == PRESENT_READ && read_waits(
      read_q.valid, read_q.answered, read_q.op
  );
  assign write_shown = present_q == PRESENT_WRITE && write_waits(
      write_q.valid, write_q.data_done, write_q.answered, write_q.op
  );
  assign answer = (write_shown && write_q.op == WIN_SELFTEST) ? err_port_win_i : seq_port_win_i;
  assign read_last = read_q.beat == read_q.len;

  // The answer valid comes late from the control units, so we form the next state for both
  // of its values and pick one last
  read_slot_t [1:0] read_n;
  write_slot_t [1:0] write_n;
  present_e [1:0] present_n;

  for (genvar taken = 0; taken < 2; taken++) begin : gen_taken
    logic taken_valid;

    assign taken_valid = (read_shown || write_shown) && 1'(taken);

    // Read slot
    always_comb begin
      read_n[taken] = read_q;

      if (read_take_i) begin
        read_n[taken] = '0;
        read_n[taken].valid = 1'b1;
        read_n[taken].op = win_decode(read_ax_i.addr[11:3], read_ax_i.len, read_ax_i.size, 1'b0);
        read_n[taken].id = read_ax_i.id;
        read_n[taken].len = read_ax_i.len;
      end else if (read_q.valid && !read_q.answered) begin
        if (read_q.op == WIN_STATUS) begin
          read_n[taken].answered = 1'b1;
          read_n[taken].data = seq_port_status_i;
        end else if (read_q.op == WIN_ILLEGAL) begin
          read_n[taken].answered = 1'b1;
          read_n[taken].error = 1'b1;
        end else if (read_shown && taken_valid) begin
          read_n[taken].answered = 1'b1;
          read_n[taken].error = answer.error;
          read_n[taken].data = answer.data;
        end
      end

      if (read_q.select && read_beat_i) begin
        read_n[taken].beat = read_q.beat + 8'd1;
        if (read_last) read_n[taken].valid = 1'b0;
      end

      if (flush_i || clear_i) read_n[taken].valid = 1'b0;
      read_n[taken].select = read_n[taken].valid && read_n[taken].answered && reads_idle_i;
    end

    // Write slot
    always_comb begin
      write_n[taken] = write_q;

      if (write_take_i) begin
        write_n[taken] = '0;
        write_n[taken].valid = 1'b1;
        write_n[taken].op = write_refused_i ? WIN_ILLEGAL :
            win_decode(write_ax_i.addr[11:3], write_ax_i.len, write_ax_i.size, 1'b1);
        write_n[taken].id = write_ax_i.id;
        write_n[taken].lane = write_ax_i.addr[3];
      end

      if (write_data_valid_i) begin
        write_n[taken].data = write_n[taken].lane ? write_data_i[127:64] : write_data_i[63:0];
        if (write_data_last_i) write_n[taken].data_done = 1'b1;
      end

      if (write_q.valid && write_q.data_done && !write_q.answered) begin
        if (write_q.op == WIN_ILLEGAL) begin
          write_n[taken].answered = 1'b1;
          write_n[taken].error = 1'b1;
        end else if (write_shown && taken_valid) begin
          write_n[taken].answered = 1'b1;
          write_n[taken].error = answer.error;
        end
      end

      if (write_q.select && write_beat_i) write_n[taken].valid = 1'b0;

      if (flush_i || clear_i) write_n[taken].valid = 1'b0;
      write_n[taken].select = write_n[taken].valid && write_n[taken].answered && writes_idle_i;
    end

    // Presentation to the control units, the older access keeps it until answered
    always_comb begin
      present_n[taken] = PRESENT_NONE;
      if (present_q == PRESENT_READ && read_waits(
              read_n[taken].valid, read_n[taken].answered, read_n[taken].op
          ))
        present_n[taken] = PRESENT_READ;
      else if (present_q == PRESENT_WRITE && write_waits(
              write_n[taken].valid,
              write_n[taken].data_done,
              write_n[taken].answered,
              write_n[taken].op
          ))
        present_n[taken] = PRESENT_WRITE;
      else if (read_waits(read_n[taken].valid, read_n[taken].answered, read_n[taken].op))
        present_n[taken] = PRESENT_READ;
      else if (write_waits(
              write_n[taken].valid,
              write_n[taken].data_done,
              write_n[taken].answered,
              write_n[taken].op
          ))
        present_n[taken] = PRESENT_WRITE;
    end
  end

  assign read_d = answer.valid ? read_n[1] : read_n[0];
  assign write_d = answer.valid ? write_n[1] : write_n[0];
  assign present_d = answer.valid ? present_n[1] : present_n[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q    <= '0;
      write_q   <= '0;
      present_q <= PRESENT_NONE;
    end else begin
      read_q    <= read_d;
      write_q   <= write_d;
      present_q <= present_d;
    end
  end

  always_comb begin
    port_ctrl_win_o = '0;
    if (read_shown) begin
      port_ctrl_win_o.valid = 1'b1;
      port_ctrl_win_o.op = read_q.op;
    end else if (write_shown) begin
      port_ctrl_win_o.valid = 1'b1;
      port_ctrl_win_o.op = write_q.op;
      port_ctrl_win_o.data = write_q.data;
    end
  end

  // Response beats, the 64-bit word repeated in both halves
  assign read_busy_o = read_q.valid;
  assign read_select_o = read_q.select;
  assign read_beat_o = '{
          id: read_q.id,
          data: {2{read_q.data}},
          resp: read_q.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          last: read_last
      };

  assign write_busy_o = write_q.valid;
  assign write_select_o = write_q.select;
  assign write_beat_o = '{id: write_q.id, resp: write_q.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY};

endmodule
