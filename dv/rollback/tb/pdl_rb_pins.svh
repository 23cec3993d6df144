// Checker pins (lock, phase and error-event pairs) and the APB requester

typedef enum int {
  PIN_EVENT,
  PIN_EVENT_CODE_00,
  PIN_EVENT_CODE_11,
  PIN_LOCK_CODE_00,
  PIN_LOCK_CODE_11,
  PIN_PHASE_STUCK,
  PIN_PHASE_00,
  PIN_PHASE_11
} rb_pin_fault_e;

class rb_pins;
  bit phase;
  bit locked;
  logic [1:0] lock_pair;
  logic [1:0] phase_pair;
  logic [1:0] event_pair;
  // Scheduled one-cycle codes, by the cycle in which the pins show them
  rb_pin_fault_e schedule[longint unsigned][$];

  function new();
    phase = 0;
    locked = 0;
    phase_pair = 2'b01;
    lock_pair = 2'b01;
    event_pair = 2'b01;
  endfunction

  function void at(longint unsigned when, rb_pin_fault_e kind);
    schedule[when].push_back(kind);
  endfunction

  // Next cycle's pins, from the edge that ends this one. A stuck phase shows last cycle's
  // value again, and the phase alternates on from there.
  function void step();
    logic [1:0] reference;
    rb_pin_fault_e faults[$];
    longint unsigned when;
    bit stuck;
    when = cycle + 1;
    if (schedule.exists(when)) begin
      faults = schedule[when];
      schedule.delete(when);
    end
    stuck = 0;
    foreach (faults[i]) if (faults[i] == PIN_PHASE_STUCK) stuck = 1;
    if (!stuck) phase = !phase;
    reference = phase ? 2'b10 : 2'b01;
    phase_pair = reference;
    lock_pair = locked ? ~reference : reference;
    event_pair = reference;
    foreach (faults[i]) begin
      case (faults[i])
        PIN_EVENT: event_pair = ~reference;
        PIN_EVENT_CODE_00: event_pair = 2'b00;
        PIN_EVENT_CODE_11: event_pair = 2'b11;
        PIN_LOCK_CODE_00: lock_pair = 2'b00;
        PIN_LOCK_CODE_11: lock_pair = 2'b11;
        PIN_PHASE_00: phase_pair = 2'b00;
        PIN_PHASE_11: phase_pair = 2'b11;
        default: ;
      endcase
    end
  endfunction
endclass

class rb_apb_item;
  logic [11:0] addr;
  bit write;
  logic [31:0] data;
  logic [3:0] strb;
  logic [31:0] rdata;
  bit slverr;
  bit done;
  longint unsigned access_cycle;

  function new(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strb);
    this.addr = addr;
    this.write = write;
    this.data = data;
    this.strb = strb;
  endfunction
endclass

class rb_apb;
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  rb_rng rng;
  rb_apb_item queue[$];
  rb_apb_item current;
  apb_phase_e phase;
  apb_req_t drive;
  // With nothing queued, EPOCH is read over and over, so the scoreboard follows the state
  bit poll;

  function new();
    rng = new(64'h0a0b_0c0d);
    drive = '0;
    phase = APB_IDLE;
  endfunction

  function void reset();
    drive = '0;
    phase = APB_IDLE;
    if (current != null) begin
      current.done = 1;
      current.slverr = 1;
    end
    current = null;
  endfunction

  function void setup(rb_apb_item item, output apb_req_t next);
    current = item;
    next.paddr = item.addr | 12'(rng.below(4));
    next.pwrite = item.write;
    next.pwdata = item.write ? item.data : 32'(rng.next());
    next.pstrb = item.write ? item.strb : 4'h0;
    next.pprot = 3'(rng.next());
    next.psel = 1;
    next.penable = 0;
  endfunction

  function void step(apb_rsp_t rsp);
    apb_req_t next;
    next = drive;
    case (phase)
      APB_SETUP: begin
        next.penable = 1;
        phase = APB_ACCESS;
      end
      APB_ACCESS: begin
        if (rsp.pready) begin
          current.rdata = rsp.prdata;
          current.slverr = rsp.pslverr;
          current.access_cycle = cycle;
          current.done = 1;
          current = null;
          next.psel = 0;
          next.penable = 0;
          phase = APB_IDLE;
        end
      end
      default: ;
    endcase
    if (phase == APB_IDLE) begin
      if (queue.size() != 0) begin
        setup(queue.pop_front(), next);
        phase = APB_SETUP;
      end else if (poll) begin
        rb_apb_item item;
        item = new(RB_REG_EPOCH, 0, 0, 0);
        setup(item, next);
        phase = APB_SETUP;
      end else begin
        next.psel = 0;
        next.penable = 0;
        next.pwdata = 32'(rng.next());
      end
    end
    drive = next;
  endfunction
endclass
