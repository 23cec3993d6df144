// Top-level testbench of the lockstep frame
module pdl_frame_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_tb_pkg::*;
  import pdl_ref_pkg::*;

  // 600 MHz, with the one picosecond left over in the low phase
  localparam realtime PERIOD = 1.667ns;
  localparam realtime HIGH = 0.833ns;

  logic clk;
  logic rst_ni;

  // Core side
  axi_req_t [NUM_CORES-1:0] core_frame_req;
  axi_rsp_t [NUM_CORES-1:0] frame_core_rsp;
  core_mask_t core_frame_halted;
  core_mask_t core_frame_wfi;
  core_mask_t frame_core_reset;
  core_mask_t frame_core_halt_req;
  core_mask_t frame_core_meip;
  core_mask_t frame_core_mtip;
  core_mask_t frame_core_msip;
  axi_addr_t [NUM_CORES-1:0] frame_core_reset_vector;
  logic [NUM_CORES-1:0][63:0] frame_core_hart_id;

  // Port side
  axi_req_t [NUM_CORES-1:0] frame_port_req;
  axi_rsp_t [NUM_CORES-1:0] port_frame_rsp;

  // Platform
  core_mask_t plat_meip;
  core_mask_t plat_mtip;
  core_mask_t plat_msip;
  core_mask_t plat_halt_req;
  core_mask_t plat_reset_req;
  axi_addr_t [NUM_CORES-1:0] plat_reset_vector;
  logic [NUM_CORES-1:0][63:0] plat_hart_id;
  logic plat_join_trigger;

  // Safety manager and configuration
  logic [NUM_CORES-1:0][1:0] frame_sm_integrity;
  logic [NUM_CORES-1:0][1:0] frame_sm_availability;
  logic [NUM_CORES-1:0][1:0] frame_sm_lock;
  logic [1:0] frame_sm_phase;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  initial clk = 0;
  always begin
    #(PERIOD - HIGH);
    clk = 1;
    #(HIGH);
    clk = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  pdl_frame u_frame (
      .clk_i                    (clk),
      .rst_ni                   (rst_ni),
      .core_frame_req_i         (core_frame_req),
      .frame_core_rsp_o         (frame_core_rsp),
      .core_frame_halted_i      (core_frame_halted),
      .core_frame_wfi_i         (core_frame_wfi),
      .frame_core_reset_o       (frame_core_reset),
      .frame_core_halt_req_o    (frame_core_halt_req),
      .frame_core_meip_o        (frame_core_meip),
      .frame_core_mtip_o        (frame_core_mtip),
      .frame_core_msip_o        (frame_core_msip),
      .frame_core_reset_vector_o(frame_core_reset_vector),
      .frame_core_hart_id_o     (frame_core_hart_id),
      .frame_port_req_o         (frame_port_req),
      .port_frame_rsp_i         (port_frame_rsp),
      .plat_frame_meip_i        (plat_meip),
      .plat_frame_mtip_i        (plat_mtip),
      .plat_frame_msip_i        (plat_msip),
      .plat_frame_halt_req_i    (plat_halt_req),
      .plat_frame_reset_req_i   (plat_reset_req),
      .plat_frame_reset_vector_i(plat_reset_vector),
      .plat_frame_hart_id_i     (plat_hart_id),
      .plat_frame_join_trigger_i(plat_join_trigger),
      .frame_sm_integrity_o     (frame_sm_integrity),
      .frame_sm_availability_o  (frame_sm_availability),
      .frame_sm_lock_o          (frame_sm_lock),
      .frame_sm_phase_o         (frame_sm_phase),
      .apb_frame_req_i          (apb_req),
      .frame_apb_rsp_o          (apb_rsp)
  );

  // Cores and interconnect
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    pdl_core_bfm #(
        .INDEX(c)
    ) u_core (
        .clk_i         (clk),
        .rsp_i         (frame_core_rsp[c]),
        .reset_i       (frame_core_reset[c]),
        .halt_req_i    (frame_core_halt_req[c]),
        .meip_i        (frame_core_meip[c]),
        .mtip_i        (frame_core_mtip[c]),
        .msip_i        (frame_core_msip[c]),
        .reset_vector_i(frame_core_reset_vector[c]),
        .hart_id_i     (frame_core_hart_id[c]),
        .req_o         (core_frame_req[c]),
        .halted_o      (core_frame_halted[c]),
        .wfi_o         (core_frame_wfi[c])
    );

    pdl_axi_mem_bfm #(
        .PORT(c)
    ) u_memory (
        .clk_i  (clk),
        .rst_ni (rst_ni),
        .req_i  (frame_port_req[c]),
        .rsp_o  (port_frame_rsp[c]),
        .lock_i (frame_sm_lock[c]),
        .phase_i(frame_sm_phase)
    );
  end

  pdl_irq_bfm #(
      .PERIOD(PERIOD)
  ) u_irq (
      .meip_o   (plat_meip),
      .mtip_o   (plat_mtip),
      .msip_o   (plat_msip),
      .trigger_o(plat_join_trigger)
  );

  pdl_sm_monitor u_sm_monitor (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .integrity_i   (frame_sm_integrity),
      .availability_i(frame_sm_availability),
      .lock_i        (frame_sm_lock),
      .phase_i       (frame_sm_phase)
  );

  pdl_cover u_cover (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .core_req_i      (core_frame_req),
      .core_rsp_i      (frame_core_rsp),
      .core_reset_i    (frame_core_reset),
      .core_meip_i     (frame_core_meip),
      .core_mtip_i     (frame_core_mtip),
      .core_msip_i     (frame_core_msip),
      .port_req_i      (frame_port_req),
      .port_rsp_i      (port_frame_rsp),
      .plat_reset_req_i(plat_reset_req),
      .integrity_i     (frame_sm_integrity),
      .availability_i  (frame_sm_availability),
      .lock_i          (frame_sm_lock),
      .phase_i         (frame_sm_phase),
      .apb_req_i       (apb_req),
      .apb_rsp_i       (apb_rsp),
      .model           (model)
  );

  pdl_apb_bfm u_apb (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  // Reference model and scoreboard
  pdl_ref_model model;
  pdl_targets targets;
  pdl_scoreboard scoreboard;
  pdl_obs obs;
  bit checking;

  initial begin
    model = new();
    targets = new();
    scoreboard = new(model, targets);
    obs = new();
  end

  always @(posedge clk) begin
    if (checking) begin
      obs.rst_ni = rst_ni;
      for (int c = 0; c < NUM_CORES; c++) begin
        obs.core_req[c] = core_frame_req[c];
        obs.core_rsp[c] = frame_core_rsp[c];
        obs.halted[c] = core_frame_halted[c];
        obs.wfi[c] = core_frame_wfi[c];
        obs.core_reset[c] = frame_core_reset[c];
        obs.halt_req[c] = frame_core_halt_req[c];
        obs.meip[c] = frame_core_meip[c];
        obs.mtip[c] = frame_core_mtip[c];
        obs.msip[c] = frame_core_msip[c];
        obs.vector[c] = frame_core_reset_vector[c];
        obs.hart[c] = frame_core_hart_id[c];
        obs.port_req[c] = frame_port_req[c];
        obs.port_rsp[c] = port_frame_rsp[c];
        obs.plat_meip[c] = plat_meip[c];
        obs.plat_mtip[c] = plat_mtip[c];
        obs.plat_msip[c] = plat_msip[c];
        obs.plat_halt[c] = plat_halt_req[c];
        obs.plat_reset[c] = plat_reset_req[c];
        obs.plat_vector[c] = plat_reset_vector[c];
        obs.plat_hart[c] = plat_hart_id[c];
        obs.integrity[c] = frame_sm_integrity[c];
        obs.availability[c] = frame_sm_availability[c];
        obs.lock[c] = frame_sm_lock[c];
      end
      obs.trigger = plat_join_trigger;
      obs.phase = frame_sm_phase;
      obs.apb_req = apb_req;
      obs.apb_rsp = apb_rsp;
      scoreboard.sample(obs, cycle);
      if (error_count >= error_limit) finish_test();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers for the tests

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // rst_ni asserts at any point in a cycle and releases on a clock edge
  task automatic frame_reset_assert(realtime offset = 0.4ns);
    @(negedge clk);
    #(offset);
    rst_ni = 0;
  endtask

  task automatic frame_reset(int unsigned hold = 4, realtime offset = 0.4ns);
    frame_reset_assert(offset);
    cycles(hold);
    rst_ni <= 1;
    @(posedge clk);
  endtask

  task automatic wait_cores_running(int unsigned limit = 64);
    int unsigned waited;
    waited = 0;
    while (frame_core_reset !== '0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic platform_reset(int unsigned core, int unsigned length);
    plat_reset_req[core] <= 1;
    cycles(length);
    plat_reset_req[core] <= 0;
  endtask

  // APB transfers go through the requester's queue
  task automatic reg_access(pdl_apb_item item);
    apb_queue.push_back(item);
    while (!item.done) @(posedge clk);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    pdl_apb_item item;
    item = new(addr, 1, data, strb);
    reg_access(item);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    pdl_apb_item item;
    item = new(addr, 0, 0, 0);
    reg_access(item);
    data = item.rdata;
  endtask

  // A value fixed by the specification, in addition to the model's check of every read
  task automatic reg_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if (((data ^ value) & mask) != 0)
      tb_error($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, value, mask));
  endtask

  task automatic wait_until_idle(int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (waited < limit) begin
      bit idle;
      idle = 1;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (frame_core_reset[c] !== 1'b1 &&
            (!cores[c].running || cores[c].outstanding() != 0 ||
             program_rom[cores[c].program_index][cores[c].pc].kind != OP_END))
          idle = 0;
      end
      if (idle) return;
      @(posedge clk);
      waited++;
    end
    tb_error("cores did not finish their programs");
  endtask

  // Wait for a condition on the cores, with a bound
  task automatic wait_answers(int unsigned core, int unsigned count, int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (cores[core].answers.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cores[core].answers.size() < count)
      tb_error($sformatf("core %0d got %0d window answers, expected %0d", core,
                         cores[core].answers.size(), count));
  endtask

  task automatic wait_reset_state(int unsigned core, logic level, int unsigned limit = 4000);
    int unsigned waited;
    waited = 0;
    while (frame_core_reset[core] !== level && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (frame_core_reset[core] !== level)
      tb_error($sformatf("core %0d warm reset did not become %b", core, level));
  endtask

  task automatic wait_lock(int unsigned port, logic locked, int unsigned limit = 4000);
    int unsigned waited;
    waited = 0;
    while (sm_view.locked[port] !== locked && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (sm_view.locked[port] !== locked)
      tb_error($sformatf("port %0d lock did not become %b", port, locked));
  endtask

  function automatic logic [127:0] answer_code(logic [63:0] code);
    return {code, code};
  endfunction

  function automatic void expect_answer(int unsigned core, int unsigned index, tag_e tag,
                                        logic [1:0] resp, logic [63:0] code, bit check_code = 1);
    answer_t answer;
    if (cores[core].answers.size() <= index) begin
      tb_error($sformatf("core %0d has no window answer %0d", core, index));
      return;
    end
    answer = cores[core].answers[index];
    if (answer.tag != tag || answer.resp != resp || (check_code && answer.data[63:0] != code))
      tb_error($sformatf("core %0d answer %0d: %s resp %0d data %h, expected %s resp %0d data %h",
                         core, index, answer.tag.name(), answer.resp, answer.data[63:0],
                         tag.name(), resp, code));
  endfunction

  function automatic void inject(int unsigned core, inject_e kind, longint unsigned when);
    scoreboard.injected_core = core;
    scoreboard.injected_at = when;
    case (core)
      0: gen_core[0].u_core.schedule(kind, when);
      1: gen_core[1].u_core.schedule(kind, when);
      2: gen_core[2].u_core.schedule(kind, when);
      default: gen_core[3].u_core.schedule(kind, when);
    endcase
  endfunction

  // Common start: programs for every core, then the frame reset
  task automatic boot(int unsigned program0, int unsigned program1, int unsigned program2,
                      int unsigned program3);
    plat_reset_vector[0] = program_vector(program0);
    plat_reset_vector[1] = program_vector(program1);
    plat_reset_vector[2] = program_vector(program2);
    plat_reset_vector[3] = program_vector(program3);
    frame_reset();
    wait_cores_running();
    cycles(2);
  endtask

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_WIN_BASE = 12'h008;
  localparam logic [11:0] REG_RESTORE_LO = 12'h00C;
  localparam logic [11:0] REG_RESTORE_HI = 12'h010;
  localparam logic [11:0] REG_ELIGIBLE = 12'h014;
  localparam logic [11:0] REG_JOIN_CFG = 12'h018;
  localparam logic [11:0] REG_JOIN_CMD = 12'h01C;
  localparam logic [11:0] REG_JOIN_STATUS = 12'h020;
  localparam logic [11:0] REG_GROUP_STATUS = 12'h024;
  localparam logic [11:0] REG_GROUP0 = 12'h028;
  localparam logic [11:0] REG_GROUP1 = 12'h02C;
  localparam logic [11:0] REG_TIMER_BARRIER = 12'h030;
  localparam logic [11:0] REG_TIMER_DRAIN = 12'h034;
  localparam logic [11:0] REG_TIMER_RESET = 12'h038;
  localparam logic [11:0] REG_TIMER_RELEASE = 12'h03C;
  localparam logic [11:0] REG_TIMER_EXIT = 12'h040;
  localparam logic [11:0] REG_TIMER_QUIESCE = 12'h044;
  localparam logic [11:0] REG_HEARTBEAT = 12'h048;
  localparam logic [11:0] REG_CYCLE_LO = 12'h04C;
  localparam logic [11:0] REG_CYCLE_HI = 12'h050;
  localparam logic [11:0] REG_ERR_STATUS = 12'h060;
  localparam logic [11:0] REG_ERR_PORT = 12'h064;
  localparam logic [11:0] REG_ERR_FIRST = 12'h068;
  localparam logic [11:0] REG_ERR_STAMP_LO = 12'h06C;
  localparam logic [11:0] REG_ERR_STAMP_HI = 12'h070;
  localparam logic [11:0] REG_SAFE_RELEASE = 12'h080;
  localparam logic [11:0] REG_ISOLATED = 12'h084;
  localparam logic [11:0] REG_ISO_RELEASE = 12'h088;
  localparam logic [11:0] REG_SELFTEST_EXP_LO = 12'h08C;
  localparam logic [11:0] REG_SELFTEST_EXP_HI = 12'h090;
  localparam logic [11:0] REG_SELFTEST_STATUS = 12'h094;
  localparam logic [11:0] REG_CST_CTRL = 12'h0A0;
  localparam logic [11:0] REG_CST_STATUS = 12'h0A4;
  localparam logic [11:0] REG_FW_CTRL = 12'h0C0;
  localparam logic [11:0] REG_FW_STATUS = 12'h0C4;

  logic [11:0] error_registers[] = '{REG_JOIN_STATUS, REG_GROUP_STATUS, REG_GROUP0, REG_GROUP1,
                                     REG_ERR_STATUS, REG_ERR_PORT, REG_ERR_FIRST,
                                     REG_ERR_STAMP_LO, REG_ISOLATED, REG_SELFTEST_STATUS};

  function automatic logic [11:0] region_reg(int unsigned n, int unsigned field);
    return 12'h100 + 12'(16 * n + 4 * field);
  endfunction

  // Standard programs, picked through the reset vectors
  localparam int unsigned PROG_IDLE = 0;
  localparam int unsigned PROG_TRAFFIC = 1;
  localparam int unsigned PROG_ENDLESS = 2;
  localparam int unsigned PROG_JOINER = 3;
  localparam int unsigned PROG_REQUEST2 = 4;
  localparam int unsigned PROG_REQUEST3 = 5;
  localparam int unsigned PROG_LOCKED = 6;
  localparam int unsigned PROG_LOCKED_BUSY = 7;
  localparam int unsigned PROG_LOCKED_ENDLESS = 8;
  localparam int unsigned PROG_SELFTEST_OK = 9;
  localparam int unsigned PROG_SELFTEST_BAD = 10;
  localparam int unsigned PROG_FIRST_READ = 11;
  localparam int unsigned PROG_WFI = 12;
  localparam int unsigned PROG_LOCKED_SHORT = 13;
  localparam int unsigned PROG_TEST = 20;

  localparam logic [63:0] SIGNATURE = 64'h5E1F_7E57_C0DE_0001;
  localparam logic [63:0] SIGNATURE_BAD = 64'h5E1F_7E57_C0DE_0BAD;

  function automatic void standard_programs();
    for (int i = 0; i < NUM_PROGRAMS; i++) program_clear(i);

    program_set(PROG_TRAFFIC, 0, OP_TRAFFIC, 200, TF_MIXED);
    program_set(PROG_TRAFFIC, 1, OP_FENCE);

    program_set(PROG_ENDLESS, 0, OP_TRAFFIC, 0, TF_MIXED);

    program_set(PROG_JOINER, 0, OP_TRAFFIC, 30, TF_MIXED);
    program_set(PROG_JOINER, 1, OP_WAIT_CALL);
    program_set(PROG_JOINER, 2, OP_FENCE);
    program_set(PROG_JOINER, 3, OP_STATUS);
    program_set(PROG_JOINER, 4, OP_JOIN);
    program_set(PROG_JOINER, 5, OP_TRAFFIC, 30, TF_MIXED);
    program_set(PROG_JOINER, 6, OP_FENCE);

    program_set(PROG_REQUEST2, 0, OP_TRAFFIC, 30, TF_MIXED);
    program_set(PROG_REQUEST2, 1, OP_FENCE);
    program_set(PROG_REQUEST2, 2, OP_REQUEST, 2);
    program_set(PROG_REQUEST2, 3, OP_WAIT_CALL);
    program_set(PROG_REQUEST2, 4, OP_FENCE);
    program_set(PROG_REQUEST2, 5, OP_JOIN);
    program_set(PROG_REQUEST2, 6, OP_TRAFFIC, 30, TF_MIXED);
    program_set(PROG_REQUEST2, 7, OP_FENCE);

    for (int i = 0; i < 8; i++) program_rom[PROG_REQUEST3][i] = program_rom[PROG_REQUEST2][i];
    program_set(PROG_REQUEST3, 2, OP_REQUEST, 3);

    program_set(PROG_LOCKED, 0, OP_STATUS);
    program_set(PROG_LOCKED, 1, OP_TRAFFIC, 120, TF_MIXED);
    program_set(PROG_LOCKED, 2, OP_FENCE);
    program_set(PROG_LOCKED, 3, OP_EXIT);
    program_set(PROG_LOCKED, 4, OP_STATUS);
    program_set(PROG_LOCKED, 5, OP_TRAFFIC, 30, TF_MIXED);
    program_set(PROG_LOCKED, 6, OP_FENCE);

    program_set(PROG_LOCKED_BUSY, 0, OP_STATUS);
    program_set(PROG_LOCKED_BUSY, 1, OP_TRAFFIC, 40, TF_MIXED);
    program_set(PROG_LOCKED_BUSY, 2, OP_FENCE);
    program_set(PROG_LOCKED_BUSY, 3, OP_READ, SLOW_BASE, 0, 3);
    program_set(PROG_LOCKED_BUSY, 4, OP_EXIT);
    program_set(PROG_LOCKED_BUSY, 5, OP_TRAFFIC, 20, TF_MIXED);
    program_set(PROG_LOCKED_BUSY, 6, OP_FENCE);

    program_set(PROG_LOCKED_ENDLESS, 0, OP_STATUS);
    program_set(PROG_LOCKED_ENDLESS, 1, OP_TRAFFIC, 0, TF_MIXED);

    program_set(PROG_SELFTEST_OK, 0, OP_SELFTEST, SIGNATURE);
    program_set(PROG_SELFTEST_OK, 1, OP_TRAFFIC, 20, TF_MIXED);
    program_set(PROG_SELFTEST_OK, 2, OP_FENCE);

    program_set(PROG_SELFTEST_BAD, 0, OP_SELFTEST, SIGNATURE_BAD);
    program_set(PROG_SELFTEST_BAD, 1, OP_DELAY, 20);
    program_set(PROG_SELFTEST_BAD, 2, OP_SELFTEST, SIGNATURE);
    program_set(PROG_SELFTEST_BAD, 3, OP_TRAFFIC, 10, TF_MIXED);
    program_set(PROG_SELFTEST_BAD, 4, OP_FENCE);

    program_set(PROG_FIRST_READ, 0, OP_READ, DATA_BASE + 40'h100, 0, 5);
    program_set(PROG_FIRST_READ, 1, OP_TRAFFIC, 60, TF_MIXED);
    program_set(PROG_FIRST_READ, 2, OP_FENCE);

    program_set(PROG_WFI, 0, OP_TRAFFIC, 10, TF_MIXED);
    program_set(PROG_WFI, 1, OP_WFI);
    program_set(PROG_WFI, 2, OP_GOTO, 0);

    program_set(PROG_LOCKED_SHORT, 0, OP_TRAFFIC, 40, TF_MIXED);
    program_set(PROG_LOCKED_SHORT, 1, OP_FENCE);
    program_set(PROG_LOCKED_SHORT, 2, OP_EXIT);
    program_set(PROG_LOCKED_SHORT, 3, OP_TRAFFIC, 20, TF_MIXED);
    program_set(PROG_LOCKED_SHORT, 4, OP_FENCE);
  endfunction

  // New programs for running cores: vectors change only while the cores are out of warm reset
  task automatic restart_cores(int unsigned program0, int unsigned program1, int unsigned program2,
                               int unsigned program3);
    wait_cores_running();
    @(negedge clk);
    plat_reset_vector[0] = program_vector(program0);
    plat_reset_vector[1] = program_vector(program1);
    plat_reset_vector[2] = program_vector(program2);
    plat_reset_vector[3] = program_vector(program3);
    plat_reset_req <= '1;
    cycles(3);
    plat_reset_req <= '0;
    cycles(3);
    wait_cores_running();
    cycles(2);
  endtask

  task automatic set_restore(int unsigned program_index);
    axi_addr_t vector;
    vector = program_vector(program_index);
    reg_write(REG_RESTORE_LO, vector[31:0]);
    reg_write(REG_RESTORE_HI, {24'h0, vector[39:32]});
  endtask

  // Wait for a group state as the model follows it from the pins
  task automatic wait_group(int unsigned group, group_state_e state, int unsigned limit = 6000);
    int unsigned waited;
    waited = 0;
    while (model.group_state[group] != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.group_state[group] != state)
      tb_error($sformatf("group %0d did not reach %s (still %s)", group, state.name(),
                         model.group_state[group].name()));
    cycles(4);
  endtask

  task automatic wait_join_idle(int unsigned limit = 6000);
    int unsigned waited;
    waited = 0;
    while ((model.join_state != JOIN_IDLE || model.request_at.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.join_state != JOIN_IDLE) tb_error("join did not return to idle");
  endtask

  // Release a group from the safe state and bring its cores back through the self-test
  task automatic recover(int unsigned group, core_mask_t cores, int unsigned program_index);
    for (int c = 0; c < NUM_CORES; c++)
      if (cores[c]) plat_reset_vector[c] = program_vector(program_index);
    reg_read_all_errors();
    reg_write(REG_ERR_PORT, 32'h0000_0F0F);
    reg_write(REG_SAFE_RELEASE, 32'(1 << group));
    cycles(4);
    reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
    reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
    reg_write(REG_ISO_RELEASE, 32'(cores));
    cycles(300);
    reg_read_all_errors();
  endtask

  task automatic reg_read_all_errors();
    logic [31:0] data;
    foreach (error_registers[i]) reg_read(error_registers[i], data);
  endtask

  `include "pdl_pin_events.svh"
  `include "pdl_fault_paths.svh"

  // ---------------------------------------------------------------------------------------------
  // Tests

  `include "top_free.svh"
  `include "top_pair.svh"
  `include "top_triple.svh"
  `include "top_firewall.svh"
  `include "top_errors.svh"
  // The tests that force nets inside the units need the RTL hierarchy, so a run on a netlist
  // (PDL_NETLIST) leaves them out
`ifndef PDL_NETLIST
  `include "top_group_cases.svh"
  `include "top_faults.svh"
`endif
  `include "top_exit_tail.svh"
  `include "top_exit_race.svh"
  `include "top_exit_answer.svh"
  `include "top_exit_busy.svh"
  `include "top_random.svh"
`ifndef PDL_NETLIST
  `include "top_fw_protect.svh"
  `include "top_cmp_idle.svh"
  `include "top_seq_outputs.svh"
`endif
  `include "top_repairs.svh"
  `include "top_exit_base.svh"

  // Each group of tests runs from its own process, which keeps Verilator's generated code for
  // one process small. Verilator also copies a task's body into every call, so a group whose
  // tests share one task picks the arguments in its case and calls the task once after it.
  bit test_go;
  int unsigned groups_total;
  int unsigned groups_done;
  bit test_found;

  `define PDL_TEST_GROUP(GROUP) \
    initial begin \
      bit found; \
      groups_total++; \
      wait (test_go); \
      GROUP(test_name, found); \
      if (found) test_found = 1; \
      groups_done++; \
    end

  `PDL_TEST_GROUP(free_tests)
  `PDL_TEST_GROUP(pair_tests)
  `PDL_TEST_GROUP(triple_tests)
  `PDL_TEST_GROUP(firewall_tests)
  `PDL_TEST_GROUP(error_tests)
`ifndef PDL_NETLIST
  `PDL_TEST_GROUP(group_case_tests)
  `PDL_TEST_GROUP(fault_tests)
`endif
  `PDL_TEST_GROUP(exit_tail_tests)
  `PDL_TEST_GROUP(exit_race_tests)
  `PDL_TEST_GROUP(exit_answer_tests)
  `PDL_TEST_GROUP(exit_busy_tests)
  `PDL_TEST_GROUP(random_tests)
`ifndef PDL_NETLIST
  `PDL_TEST_GROUP(fw_protect_tests)
  `PDL_TEST_GROUP(cmp_idle_tests)
  `PDL_TEST_GROUP(seq_output_tests)
`endif
  `PDL_TEST_GROUP(repair_tests)
  `PDL_TEST_GROUP(exit_base_tests)

  task automatic run_test(string name);
    test_go = 1;
    wait (groups_done == groups_total);
    if (!test_found) tb_error($sformatf("unknown test %s", name));
  endtask

  int unsigned watchdog;

  task automatic finish_test();
    scoreboard.final_check();
    targets.report();
    $display("INFO: %0d cycles, %0d transfers, %0d window or local answers, %0d register reads checked",
             cycle, scoreboard.transfers, scoreboard.local_answers, scoreboard.register_reads);
    for (int c = 0; c < NUM_CORES; c++)
      $display("INFO: core %0d program %0d step %0d, %0d answers, %0d resets, %0d unexpected responses",
               c, cores[c].program_index, cores[c].pc, cores[c].answers.size(),
               cores[c].resets_seen, cores[c].unexpected);
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1);
    end
  endtask

  initial begin
    rst_ni = 1;
    checking = 0;
    plat_halt_req = '0;
    plat_reset_req = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      plat_reset_vector[c] = program_vector(PROG_IDLE);
      plat_hart_id[c] = 64'h100 + c;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 200000;
    quiet = $test$plusargs("QUIET");
    global_seed = test_seed(64'h9d1);
    u_irq.seed(global_seed);
    standard_programs();

    // A real falling edge, so that the asynchronous reset acts at once
    #0.2ns;
    rst_ni = 0;
    #0.1ns;
    checking = 1;
    fork
      begin
        run_test(test_name);
        cycles(20);
      end
      begin
        cycles(watchdog);
        tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog));
      end
    join_any
    finish_test();
  end

endmodule
