// Testbench types, logging, core programs and the behavioral core model
package pdl_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  // Run control
  longint unsigned cycle;
  int unsigned error_count;
  int unsigned error_limit = 20;
  string first_error = "";
  string test_name = "";
  bit [63:0] global_seed = 64'h1;
  bit quiet;

  function automatic void tb_error(string message);
    error_count++;
    if (first_error == "") first_error = message;
    $display("ERROR %0d: %s", cycle, message);
  endfunction

  function automatic void tb_info(string message);
    if (!quiet) $display("INFO %0d: %s", cycle, message);
  endfunction

  // xorshift64, used by every model so that runs repeat exactly in both simulators
  function automatic bit [63:0] rng_next(ref bit [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic bit [63:0] rng_mix(bit [63:0] a, bit [63:0] b);
    bit [63:0] value;
    value = a ^ (b * 64'h9E37_79B9_7F4A_7C15);
    value ^= value >> 29;
    value *= 64'hBF58_476D_1CE4_E5B9;
    value ^= value >> 32;
    if (value == 0) value = 64'h1;
    return value;
  endfunction

  // Start of one generator, from the run's +SEED and a salt of its own. The plusarg is read
  // here rather than passed on, so a generator made at time 0 needs no order among the
  // initial blocks.
  function automatic longint unsigned seed_number();
    longint unsigned value;
    if (!$value$plusargs("SEED=%d", value)) value = 1;
    return value;
  endfunction

  function automatic bit [63:0] test_seed(bit [63:0] salt);
    return rng_mix(salt, seed_number());
  endfunction

  // Address map of the testbench
  localparam axi_addr_t BOOT_BASE = 40'h00_8000_0000;
  localparam axi_addr_t DATA_BASE = 40'h00_1000_0000;
  localparam axi_addr_t SLVERR_BASE = 40'h00_E000_0000;
  localparam axi_addr_t DECERR_BASE = 40'h00_E100_0000;
  localparam axi_addr_t ERROR_SPAN = 40'h00_0100_0000;
  localparam axi_addr_t SAFETY_BASE = 40'h00_4000_0000;
  localparam axi_addr_t SLOW_BASE = 40'h00_5000_0000;

  // The program a core runs is picked by bits 15:8 of the reset vector it sees
  function automatic axi_addr_t program_vector(int unsigned index);
    return BOOT_BASE | axi_addr_t'(index << 8);
  endfunction

  // Core program operations
  typedef enum logic [4:0] {
    OP_END,
    OP_TRAFFIC,
    OP_FENCE,
    OP_DELAY,
    OP_REQUEST,
    OP_JOIN,
    OP_EXIT,
    OP_STATUS,
    OP_SELFTEST,
    OP_WAIT_CALL,
    OP_WFI,
    OP_READ,
    OP_WRITE,
    OP_WINDOW,
    OP_GOTO,
    OP_SET,
    OP_IF_CALL,
    OP_IF_MEIP,
    OP_MAILBOX
  } op_e;

  // Traffic flags (b of OP_TRAFFIC)
  localparam int unsigned TF_READS = 1 << 0;
  localparam int unsigned TF_WRITES = 1 << 1;
  localparam int unsigned TF_BURSTS = 1 << 2;
  localparam int unsigned TF_WFIRST = 1 << 3;
  localparam int unsigned TF_ERRORS = 1 << 4;
  localparam int unsigned TF_SAFETY = 1 << 5;
  localparam int unsigned TF_SMALL = 1 << 6;
  localparam int unsigned TF_DENSE = 1 << 7;
  localparam int unsigned TF_DEEP = 1 << 8;
  localparam int unsigned TF_SLOW = 1 << 9;
  localparam int unsigned TF_MIXED = TF_READS | TF_WRITES | TF_BURSTS | TF_WFIRST;

  // Write ordering of OP_WRITE and OP_WINDOW (d)
  localparam int unsigned WO_AW_FIRST = 0;
  localparam int unsigned WO_W_FIRST = 1;
  localparam int unsigned WO_TOGETHER = 2;

  // OP_SET keys
  localparam int unsigned SET_RREADY = 0;
  localparam int unsigned SET_BREADY = 1;
  localparam int unsigned SET_ISSUE = 2;
  localparam int unsigned SET_BURST = 3;
  // RREADY held low on the cycles whose bits are set in {c, b}, bit 0 being the cycle d cycles
  // after the step's own output cycle. The mask follows the core's own time, so every member of
  // a group holds RREADY in the same cycle of its view.
  localparam int unsigned SET_RREADY_MASK = 4;

  // OP_EXIT b[3]: after a BUSY answer, read EXIT again in the next cycle if nothing is
  // outstanding; b[4]: a write presented d cycles after the first EXIT read is issued; b[5]:
  // after a BUSY answer, present the retry d cycles after the BUSY handshake; b[6], with b[5]:
  // present a STATUS read in that cycle instead, and the retry once it is answered. A nonzero
  // a is the address of the step's EXIT reads, which then stays put across a WIN_BASE write,
  // as it does for software that keeps its own copy of the window address.
  localparam int unsigned EXIT_RETRY_AT_ONCE = 8;
  localparam int unsigned EXIT_LATE_WRITE = 16;
  localparam int unsigned EXIT_RETRY_AFTER = 32;
  localparam int unsigned EXIT_STATUS_FIRST = 64;

  typedef struct packed {
    op_e kind;
    logic [63:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
  } core_op_t;

  localparam int unsigned NUM_PROGRAMS = 32;
  localparam int unsigned PROGRAM_LEN = 32;

  // Program memory shared by every core, written by the test before the cores start
  core_op_t program_rom[NUM_PROGRAMS][PROGRAM_LEN];
  granule_t rom_window = WIN_BASE_RESET;

  // WIN_BASE as each core's program reads it
  granule_t program_window[NUM_CORES];

  function automatic void program_clear(int unsigned index);
    for (int i = 0; i < PROGRAM_LEN; i++) program_rom[index][i] = '{OP_END, 0, 0, 0, 0};
  endfunction

  // One command per core for a free core's OP_MAILBOX step. A command is taken only by the core
  // it names and only before that core's next warm reset, so group members never take one.
  core_op_t mailbox_op[NUM_CORES];
  bit mailbox_valid[NUM_CORES];
  int unsigned mailbox_resets[NUM_CORES];

  function automatic void program_set(int unsigned index, int unsigned step, op_e kind,
                                      logic [63:0] a = 0, logic [31:0] b = 0, logic [31:0] c = 0,
                                      logic [31:0] d = 0);
    program_rom[index][step] = '{kind, a, b, c, d};
  endfunction

  // Divergence hook kinds
  typedef enum int {
    INJECT_NONE,
    INJECT_PAYLOAD,
    INJECT_VALID,
    INJECT_RREADY,
    INJECT_BREADY,
    INJECT_HALTED,
    INJECT_WFI,
    INJECT_STATE,
    INJECT_EXIT
  } inject_e;

  // Answers a core received for its window accesses
  typedef enum int {
    TAG_NONE,
    TAG_JOIN,
    TAG_EXIT,
    TAG_REQUEST,
    TAG_STATUS,
    TAG_SELFTEST,
    TAG_WINDOW
  } tag_e;

  typedef struct packed {
    tag_e tag;
    logic [1:0] resp;
    logic [127:0] data;
    longint unsigned when;
  } answer_t;

  typedef struct packed {
    axi_ax_t ax;
    tag_e tag;
    int unsigned order;
    longint unsigned not_before;
  } issue_t;

  typedef struct packed {
    axi_w_t w;
    int unsigned write_seq;
    int unsigned order;
  } beat_t;

  typedef struct packed {
    axi_id_t id;
    int unsigned beats;
    tag_e tag;
  } pending_t;

  // Behavioral core. Everything it does is a function of its sampled inputs, the global seed,
  // the program memory and the hart ID and reset vector it saw when it left warm reset, so two
  // cores fed the same inputs behave identically.
  class pdl_core_model;
    int unsigned index;

    // Program and identity
    bit running;
    bit reset_q;
    axi_addr_t vector_q;
    logic [63:0] hart_q;
    int unsigned program_index;
    int unsigned pc;
    int unsigned phase;
    longint unsigned remaining;
    longint unsigned local_cycle;
    bit [63:0] rng;
    int unsigned traffic_flags;
    int unsigned rready_percent;
    int unsigned bready_percent;
    int unsigned issue_percent;
    logic [1:0] burst_kind;
    bit [63:0] rready_mask;
    longint unsigned rready_mask_at;
    // Cycle of the mask's bit 0 as the tests count cycles, read by them only
    longint unsigned rready_mask_cycle;
    int unsigned retry_wait;

    // Output registers, payload kept while valid is low
    axi_req_t req;
    logic halted;
    logic wfi;

    // Transfers waiting to be presented
    issue_t ar_queue[$];
    issue_t aw_queue[$];
    beat_t w_queue[$];
    tag_e ar_tag_q;
    int unsigned aw_seq_q;
    int unsigned write_seq_next;
    int unsigned aw_done;

    // Outstanding transfers
    pending_t reads[$];
    pending_t writes[$];

    // Results seen by the program
    answer_t answers[$];
    answer_t last_answer;
    int unsigned unexpected;
    int unsigned resets_seen;

    // Mailbox command being run in place of the OP_MAILBOX step
    bit mail_active;
    core_op_t mail_op;

    // Divergence hook
    inject_e inject_kind;
    bit corrupt_next;
    bit spurious_read;

    // Sampled inputs and the tags of the transfers on the bus
    logic meip_q, mtip_q, msip_q;
    tag_e aw_queue_tag;

    function new(int unsigned index);
      this.index = index;
      rng = test_seed(64'h57a1e + index);
      req = '0;
      // Stale payload from power-up
      req.aw.addr = axi_addr_t'(draw());
      req.ar.addr = axi_addr_t'(draw());
      req.w.data = {draw(), draw()};
      req.aw.id = axi_id_t'(draw());
      req.ar.id = axi_id_t'(draw());
      rready_percent = 80;
      bready_percent = 80;
      issue_percent = 60;
      burst_kind = AXI_BURST_INCR;
    endfunction

    function automatic bit [63:0] draw();
      return rng_next(rng);
    endfunction

    function automatic bit chance(int unsigned percent);
      return (draw() % 100) < percent;
    endfunction

    function automatic int unsigned outstanding();
      return reads.size() + writes.size() + ar_queue.size() + aw_queue.size() + w_queue.size() +
          int'(req.ar_valid) + int'(req.aw_valid) + int'(req.w_valid);
    endfunction

    function automatic axi_addr_t window_address(logic [11:0] offset);
      return {program_window[index], offset};
    endfunction

    function automatic axi_addr_t data_address();
      axi_addr_t base;
      base = DATA_BASE + axi_addr_t'({hart_q[7:0], 20'h0});
      return base + axi_addr_t'({draw() % 4096, 4'h0});
    endfunction

    // Transfer generation
    function automatic void push_read(axi_ax_t ar, tag_e tag);
      issue_t item;
      item = '0;
      item.ax = ar;
      item.tag = tag;
      ar_queue.push_back(item);
    endfunction

    function automatic void push_write(axi_ax_t aw, tag_e tag, int unsigned order,
                                       logic [127:0] first_data, bit window);
      issue_t item;
      beat_t beat;
      item = '0;
      item.ax = aw;
      item.tag = tag;
      item.order = order;
      item.not_before = (order == WO_W_FIRST) ? local_cycle + 1 + (draw() % 4) : 0;
      aw_queue.push_back(item);
      for (int unsigned i = 0; i <= aw.len; i++) begin
        beat = '0;
        beat.write_seq = write_seq_next;
        beat.order = order;
        if (window) begin
          beat.w.data = first_data;
          beat.w.strb = (aw.addr[3]) ? 16'hFF00 : 16'h00FF;
        end else begin
          beat.w.data = (i == 0 && first_data != 0) ? first_data : {draw(), draw()};
          beat.w.strb = (traffic_flags & TF_SMALL) ? axi_strb_t'(draw()) : '1;
        end
        beat.w.last = (i == aw.len);
        w_queue.push_back(beat);
      end
      write_seq_next++;
    endfunction

    function automatic axi_ax_t make_ax(axi_addr_t addr, int unsigned len, int unsigned id,
                                        int unsigned size);
      axi_ax_t ax;
      ax = '0;
      ax.id = axi_id_t'(id);
      ax.addr = addr;
      ax.len = 8'(len);
      ax.size = 3'(size);
      ax.burst = AXI_BURST_INCR;
      if ((burst_kind == AXI_BURST_FIXED && len > 0 && len < 16) ||
          (burst_kind == AXI_BURST_WRAP && len inside {1, 3, 7, 15})) begin
        ax.burst = burst_kind;
        if (burst_kind == AXI_BURST_WRAP) ax.addr = addr & ~axi_addr_t'((1 << size) - 1);
      end
      ax.cache = 4'h2;
      ax.prot = 3'(draw() % 8);
      ax.qos = 4'(draw() % 4);
      return ax;
    endfunction

    function automatic void random_transfer();
      bit is_write;
      axi_addr_t addr;
      int unsigned len;
      int unsigned size;
      int unsigned order;
      int unsigned pick;
      axi_ax_t ax;
      if ((traffic_flags & TF_READS) && (traffic_flags & TF_WRITES)) is_write = draw() % 2;
      else is_write = (traffic_flags & TF_WRITES) != 0;
      addr = data_address();
      pick = draw() % 100;
      if ((traffic_flags & TF_ERRORS) && pick < 8) addr = SLVERR_BASE + axi_addr_t'(draw() % 4096 * 16);
      else if ((traffic_flags & TF_ERRORS) && pick < 16)
        addr = DECERR_BASE + axi_addr_t'(draw() % 4096 * 16);
      else if ((traffic_flags & TF_SAFETY) && pick < 30)
        addr = SAFETY_BASE + axi_addr_t'(draw() % 8192 * 16);
      else if ((traffic_flags & TF_SLOW) && pick < 40) addr = SLOW_BASE + axi_addr_t'(draw() % 256 * 16);
      len = (traffic_flags & TF_BURSTS) ? ((draw() % 4 == 0) ? draw() % 16 : draw() % 4) : 0;
      size = 4;
      if ((traffic_flags & TF_SMALL) && draw() % 2) begin
        size = draw() % 5;
        addr = addr + axi_addr_t'(draw() % 16);
        addr = addr & ~axi_addr_t'((1 << size) - 1);
      end
      ax = make_ax(addr, len, draw() % 8, size);
      if (is_write) begin
        pick = draw() % 4;
        order = (!(traffic_flags & TF_WFIRST)) ? WO_AW_FIRST :
            (pick == 0) ? WO_W_FIRST : (pick == 1) ? WO_TOGETHER : WO_AW_FIRST;
        push_write(ax, TAG_NONE, order, 0, 0);
      end else push_read(ax, TAG_NONE);
    endfunction

    function automatic void window_read(logic [11:0] offset, tag_e tag, int unsigned id);
      push_read(make_ax(window_address(offset), 0, id, 3), tag);
    endfunction

    function automatic void window_write(logic [11:0] offset, tag_e tag, logic [63:0] data,
                                         int unsigned id, int unsigned order);
      logic [127:0] lane;
      lane = offset[3] ? {data, 64'h0} : {64'h0, data};
      push_write(make_ax(window_address(offset), 0, id, 3), tag, order, lane, 1);
    endfunction

    function automatic void hook(inject_e kind);
      inject_kind = kind;
    endfunction

    // Answers to window accesses
    function automatic void record(tag_e tag, logic [1:0] resp, logic [127:0] data);
      answer_t answer;
      answer.tag = tag;
      answer.resp = resp;
      answer.data = data;
      answer.when = cycle;
      answers.push_back(answer);
      last_answer = answer;
      if (phase == 1 && tag != TAG_NONE) phase = 2;
    endfunction

    // Program step, once per cycle while running and not halted
    function automatic void run_program();
      core_op_t op;
      if (pc >= PROGRAM_LEN) return;
      op = mail_active ? mail_op : program_rom[program_index][pc];
      case (op.kind)
        OP_END: begin
          wfi = (op.a == 0) && (outstanding() == 0);
        end
        OP_TRAFFIC: begin
          if (phase == 0) begin
            remaining = op.a;
            traffic_flags = op.b;
            phase = 1;
          end
          if ((op.a == 0 || remaining > 0) && ar_queue.size() + aw_queue.size() < 2 &&
              reads.size() < ((traffic_flags & TF_DEEP) ? 24 : 8) &&
              writes.size() < ((traffic_flags & TF_DEEP) ? 24 : 8) &&
              chance((traffic_flags & TF_DENSE) ? 95 : issue_percent)) begin
            random_transfer();
            if (remaining > 0) remaining--;
          end
          if (op.a != 0 && remaining == 0) next_op();
        end
        OP_FENCE: if (outstanding() == 0) next_op();
        OP_DELAY: begin
          if (phase == 0) begin
            remaining = op.a;
            phase = 1;
          end
          if (remaining == 0) next_op();
          else remaining--;
        end
        OP_REQUEST: begin
          if (phase == 0) begin
            window_write(WIN_OFS_REQUEST, TAG_REQUEST, op.a, op.c, op.d);
            phase = 1;
          end else if (phase == 2) next_op();
        end
        OP_JOIN: begin
          if (phase == 0) begin
            window_read(WIN_OFS_JOIN, TAG_JOIN, op.c);
            if (op.b != 0) random_write_now();
            phase = 1;
          end else if (phase == 2) next_op();
        end
        OP_EXIT: begin
          // b[0] and b[1]: a read and a write right behind the first EXIT read; b[2]: the next
          // step runs in the cycle the SUCCESS answer is taken, so its request is presented in
          // the release cycle
          if (phase == 0) begin
            exit_read(op);
            if (remaining != 64'hE1 && op.b[0]) push_read(make_ax(data_address(), 1, 2, 4), TAG_NONE);
            if (remaining != 64'hE1 && op.b[1]) random_write_now();
            if (remaining != 64'hE1 && op.b[4]) begin
              random_write_now();
              aw_queue[aw_queue.size() - 1].not_before = local_cycle + op.d;
            end
            remaining = 64'hE1;
            phase = 1;
          end else if (phase == 2) begin
            if (last_answer.data[63:0] == WIN_CODE_BUSY) begin
              if (op.b[3] && outstanding() == 0) begin
                exit_read(op);
                phase = 1;
              end else if (op.b[5]) begin
                retry_wait = (op.d > 1) ? op.d - 1 : 0;
                if (retry_wait == 0) retry_after_busy(op);
                else phase = 4;
              end else phase = 3;
            end else begin
              next_op();
              if (op.b[2] && last_answer.data[63:0] == WIN_CODE_SUCCESS) run_program();
            end
          end else if (phase == 3 && outstanding() == 0) phase = 0;

          // Retry or STATUS read due d cycles after the BUSY handshake, then the retry behind it
          else if (phase == 4) begin
            retry_wait--;
            if (retry_wait == 0) retry_after_busy(op);
          end else if (phase == 5 && outstanding() == 0) begin
            exit_read(op);
            phase = 1;
          end
        end
        OP_STATUS: begin
          if (phase == 0) begin
            window_read(WIN_OFS_STATUS, TAG_STATUS, op.c);
            phase = 1;
          end else if (phase == 2) next_op();
        end
        OP_SELFTEST: begin
          if (phase == 0) begin
            window_write(WIN_OFS_SELFTEST, TAG_SELFTEST, op.a, op.c, op.d);
            phase = 1;
          end else if (phase == 2) next_op();
        end
        OP_WAIT_CALL: if (msip_q) next_op();
        OP_WFI: begin
          if (phase == 0) phase = 1;
          wfi = 1;
          if (meip_q || mtip_q || msip_q) begin
            wfi = 0;
            next_op();
          end
        end
        OP_READ: begin
          push_read(make_ax(op.a[AXI_ADDR_W-1:0], op.b, op.c, 4), TAG_NONE);
          next_op();
        end
        OP_WRITE: begin
          push_write(make_ax(op.a[AXI_ADDR_W-1:0], op.b, op.c, 4), TAG_NONE, op.d, 0, 0);
          next_op();
        end
        OP_WINDOW: begin
          // a: offset; b[0]: write, b[15:8]: len, b[18:16]: size; c: id; d: order
          if (phase == 0) begin
            if (op.b[0]) begin
              push_write(make_ax(window_address(op.a[11:0]), op.b[15:8], op.c, op.b[18:16]),
                         TAG_WINDOW, op.d, {2{64'h5A5A_0000_0000_0001}}, 1);
            end else begin
              push_read(make_ax(window_address(op.a[11:0]), op.b[15:8], op.c, op.b[18:16]),
                        TAG_WINDOW);
            end
            phase = 1;
          end else if (phase == 2) next_op();
        end
        OP_GOTO: begin
          pc = op.a;
          phase = 0;
        end
        OP_IF_CALL: begin
          if (msip_q) begin
            pc = op.a;
            phase = 0;
          end else next_op();
        end
        OP_IF_MEIP: begin
          if (meip_q) begin
            pc = op.a;
            phase = 0;
          end else next_op();
        end
        OP_MAILBOX: begin
          if (mailbox_valid[index] && mailbox_resets[index] == resets_seen) begin
            mailbox_valid[index] = 0;
            mail_op = mailbox_op[index];
            mail_active = 1;
            phase = 0;
          end else next_op();
        end
        OP_SET: begin
          case (op.a)
            SET_RREADY: rready_percent = op.b;
            SET_BREADY: bready_percent = op.b;
            SET_BURST: burst_kind = op.b[1:0];
            SET_RREADY_MASK: begin
              rready_mask = {op.c, op.b};
              rready_mask_at = local_cycle + 1 + op.d;
              rready_mask_cycle = cycle + 1 + op.d;
            end
            default: issue_percent = op.b;
          endcase
          next_op();
        end
        default: next_op();
      endcase
    endfunction

    // Retry after a BUSY answer, or the STATUS read ahead of it
    function automatic void retry_after_busy(core_op_t op);
      if (op.b[6]) begin
        window_read(WIN_OFS_STATUS, TAG_STATUS, op.c);
        phase = 5;
      end else begin
        exit_read(op);
        phase = 1;
      end
    endfunction

    function automatic void exit_read(core_op_t op);
      if (op.a != 0) push_read(make_ax(op.a[AXI_ADDR_W-1:0], 0, op.c, 3), TAG_EXIT);
      else window_read(WIN_OFS_EXIT, TAG_EXIT, op.c);
    endfunction

    function automatic void random_write_now();
      push_write(make_ax(data_address(), 0, 1, 4), TAG_NONE, WO_AW_FIRST, 0, 0);
    endfunction

    function automatic void next_op();
      mail_active = 0;
      pc++;
      phase = 0;
      remaining = 0;
    endfunction

    // One clock edge: take the inputs sampled at the edge, update the state and the outputs
    function automatic void step(axi_rsp_t rsp, logic reset, logic halt_req, logic meip,
                                 logic mtip, logic msip, axi_addr_t vector, logic [63:0] hart_id);
      bit ar_done, aw_done_now, w_done, r_done, b_done;
      local_cycle++;

      if (reset !== 1'b0) begin
        req.aw_valid = 0;
        req.w_valid = 0;
        req.ar_valid = 0;
        req.r_ready = 0;
        req.b_ready = 0;
        halted = 0;
        wfi = 0;
        running = 0;
        reset_q = 1;
        vector_q = vector;
        hart_q = hart_id;
        ar_queue.delete();
        aw_queue.delete();
        w_queue.delete();
        reads.delete();
        writes.delete();
        corrupt_next = 0;
        spurious_read = 0;
        inject_kind = INJECT_NONE;
        mail_active = 0;
        rready_mask = 0;
        rready_mask_cycle = 0;
        return;
      end

      if (reset_q) begin
        reset_q = 0;
        running = 1;
        resets_seen++;
        program_index = (vector_q[15:8] < NUM_PROGRAMS) ? vector_q[15:8] : 0;
        pc = 0;
        phase = 0;
        local_cycle = 0;
        write_seq_next = 0;
        aw_done = 0;
        rng = rng_mix(rng_mix(global_seed, hart_q), {24'h0, vector_q});
        rready_percent = 80;
        bready_percent = 80;
        issue_percent = 60;
        burst_kind = AXI_BURST_INCR;
        answers.delete();
      end
      if (!running) return;

      meip_q = meip;
      mtip_q = mtip;
      msip_q = msip;

      // Handshakes of the cycle that ended
      ar_done = req.ar_valid && rsp.ar_ready;
      aw_done_now = req.aw_valid && rsp.aw_ready;
      w_done = req.w_valid && rsp.w_ready;
      r_done = rsp.r_valid && req.r_ready;
      b_done = rsp.b_valid && req.b_ready;

      if (ar_done) begin
        reads.push_back('{req.ar.id, int'(req.ar.len) + 1, ar_tag_q});
        req.ar_valid = 0;
      end
      if (aw_done_now) begin
        writes.push_back('{req.aw.id, 1, aw_queue_tag});
        aw_done++;
        req.aw_valid = 0;
      end
      if (w_done) req.w_valid = 0;
      if (r_done) take_read(rsp.r);
      if (b_done) take_write(rsp.b);

      // Inputs also steer the program, so a wrong input shows up as divergence
      rng ^= {61'h0, meip, mtip, msip};
      if (r_done) rng = rng_mix(rng, rsp.r.data[63:0] ^ rsp.r.data[127:64]);

      apply_hook();

      if (!halt_req) run_program();
      present(halt_req);

      req.r_ready = chance(rready_percent);
      if (rready_mask != 0 && local_cycle + 1 >= rready_mask_at &&
          local_cycle + 1 - rready_mask_at < 64 && rready_mask[local_cycle+1-rready_mask_at])
        req.r_ready = 0;
      req.b_ready = chance(bready_percent);
      halted = halt_req && !req.ar_valid && !req.aw_valid && !req.w_valid;
      if (program_rom[program_index][pc].kind != OP_WFI &&
          program_rom[program_index][pc].kind != OP_END)
        wfi = 0;
      finish_hook();
    endfunction

    function automatic void take_read(axi_r_t r);
      for (int i = 0; i < reads.size(); i++) begin
        if (reads[i].id == r.id) begin
          reads[i].beats--;
          if (reads[i].beats == 0) begin
            if (!r.last) unexpected++;
            if (reads[i].tag != TAG_NONE) record(reads[i].tag, r.resp, r.data);
            reads.delete(i);
          end else if (r.last) unexpected++;
          return;
        end
      end
      unexpected++;
    endfunction

    function automatic void take_write(axi_b_t b);
      for (int i = 0; i < writes.size(); i++) begin
        if (writes[i].id == b.id) begin
          if (writes[i].tag != TAG_NONE) record(writes[i].tag, b.resp, 0);
          writes.delete(i);
          return;
        end
      end
      unexpected++;
    endfunction

    // Drive the next transfer on every idle channel
    function automatic void present(bit halt_req);
      if (!req.ar_valid && !halt_req) begin
        if (spurious_read) begin
          req.ar = make_ax(data_address(), 0, 0, 4);
          req.ar_valid = 1;
          ar_tag_q = TAG_NONE;
          spurious_read = 0;
        end else if (ar_queue.size() > 0) begin
          req.ar = ar_queue[0].ax;
          ar_tag_q = ar_queue[0].tag;
          void'(ar_queue.pop_front());
          if (corrupt_next) begin
            req.ar.addr[4] = ~req.ar.addr[4];
            corrupt_next = 0;
          end
          req.ar_valid = 1;
        end
      end
      if (!req.aw_valid && !halt_req && aw_queue.size() > 0 &&
          local_cycle >= aw_queue[0].not_before) begin
        req.aw = aw_queue[0].ax;
        aw_queue_tag = aw_queue[0].tag;
        void'(aw_queue.pop_front());
        if (corrupt_next) begin
          req.aw.addr[4] = ~req.aw.addr[4];
          corrupt_next = 0;
        end
        req.aw_valid = 1;
      end
      if (!req.w_valid && !halt_req && w_queue.size() > 0 &&
          (w_queue[0].order != WO_AW_FIRST || w_queue[0].write_seq < aw_done)) begin
        req.w = w_queue[0].w;
        void'(w_queue.pop_front());
        req.w_valid = 1;
      end
    endfunction

    function automatic void apply_hook();
      case (inject_kind)
        INJECT_PAYLOAD: corrupt_next = 1;
        INJECT_VALID: spurious_read = 1;
        INJECT_STATE: rng ^= 64'h1 << 17;
        INJECT_EXIT: window_read(WIN_OFS_EXIT, TAG_NONE, 9);
        default: ;
      endcase
      if (inject_kind inside {INJECT_PAYLOAD, INJECT_VALID, INJECT_STATE, INJECT_EXIT})
        inject_kind = INJECT_NONE;
    endfunction

    // One-cycle flips of output state bits
    function automatic void finish_hook();
      case (inject_kind)
        INJECT_RREADY: req.r_ready = ~req.r_ready;
        INJECT_BREADY: req.b_ready = ~req.b_ready;
        INJECT_HALTED: halted = ~halted;
        INJECT_WFI: wfi = ~wfi;
        default: ;
      endcase
      inject_kind = INJECT_NONE;
    endfunction
  endclass

  pdl_core_model cores[NUM_CORES];

  // APB transfers queued by the tests for the APB requester
  class pdl_apb_item;
    logic [11:0] addr;
    logic write;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] rdata;
    logic slverr;
    bit done;

    function new(logic [11:0] addr, logic write, logic [31:0] data, logic [3:0] strb);
      this.addr = addr;
      this.write = write;
      this.data = data;
      this.strb = strb;
    endfunction
  endclass

  pdl_apb_item apb_queue[$];

  // Set by a test to keep queued transfers back, for example while rst_ni is low
  bit apb_hold;

  // Interconnect behaviour of one port, set by the test
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_SLOW,
    READY_STALL
  } ready_mode_e;

  class pdl_port_config;
    ready_mode_e aw_mode = READY_RANDOM;
    ready_mode_e w_mode = READY_RANDOM;
    ready_mode_e ar_mode = READY_RANDOM;
    int unsigned ready_percent = 70;
    int unsigned min_latency = 1;
    int unsigned max_latency = 12;
    int unsigned slow_latency = 400;
    bit interleave = 1;
    bit survive_reset;

    function automatic void set_all(ready_mode_e mode);
      aw_mode = mode;
      w_mode = mode;
      ar_mode = mode;
    endfunction
  endclass

  pdl_port_config port_config[NUM_CORES];

  function automatic bit in_range(axi_addr_t addr, axi_addr_t base, axi_addr_t span);
    return addr >= base && addr < base + span;
  endfunction

  // Response of the interconnect for an address
  function automatic logic [1:0] memory_resp(axi_addr_t addr);
    if (in_range(addr, SLVERR_BASE, ERROR_SPAN)) return AXI_RESP_SLVERR;
    if (in_range(addr, DECERR_BASE, ERROR_SPAN)) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  // Decoded safety-manager pins
  typedef struct packed {
    logic phase;
    logic [NUM_CORES-1:0] integrity;
    logic [NUM_CORES-1:0] availability;
    logic [NUM_CORES-1:0] locked;
    logic [NUM_CORES-1:0] lock_valid;
  } sm_view_t;

  sm_view_t sm_view;

  // Firewall view for the interconnect check, kept by the reference model
  fw_region_t fw_active[NUM_REGIONS];
  fw_region_t fw_previous[NUM_REGIONS];
  longint unsigned fw_changed;
  granule_t win_base_view = WIN_BASE_RESET;
  granule_t win_base_previous = WIN_BASE_RESET;
  longint unsigned win_changed;

  function automatic bit region_hit(fw_region_t regions[NUM_REGIONS], axi_addr_t addr);
    granule_t granule;
    granule = addr[AXI_ADDR_W-1:12];
    for (int n = 0; n < NUM_REGIONS; n++)
      if (regions[n].enable && granule >= regions[n].base && granule <= regions[n].limit)
        return 1;
    return 0;
  endfunction

endpackage
