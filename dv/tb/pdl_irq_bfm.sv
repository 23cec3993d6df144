// Platform interrupt controller and join trigger, asynchronous to the cluster clock
module pdl_irq_bfm
  import pdl_pkg::*;
  import pdl_tb_pkg::*;
#(
    parameter realtime PERIOD = 1.667ns
) (
    output core_mask_t meip_o,
    output core_mask_t mtip_o,
    output core_mask_t msip_o,
    output logic       trigger_o
);
  timeunit 1ns;
  timeprecision 1ps;

  // Lines left to random toggling, one bit per core and kind
  core_mask_t random_meip;
  core_mask_t random_mtip;
  core_mask_t random_msip;
  int unsigned min_hold = 20;
  int unsigned max_hold = 300;
  // Set before any initial block runs, so the test's seed() is never overwritten
  bit [63:0] rng = 64'h1234_5678_9abc_def1;

  initial begin
    meip_o = '0;
    mtip_o = '0;
    msip_o = '0;
    trigger_o = 0;
    random_meip = '0;
    random_mtip = '0;
    random_msip = '0;
  end

  function automatic void seed(bit [63:0] value);
    rng = rng_mix(value, 64'h1e0);
  endfunction

  // Wait a random number of clock periods plus a fraction, so edges fall anywhere in a cycle
  task automatic wander();
    int unsigned cycles;
    int unsigned fraction;
    cycles = min_hold + (rng_next(rng) % (max_hold - min_hold + 1));
    fraction = rng_next(rng) % 1000;
    #(PERIOD * cycles + PERIOD * fraction / 1000.0);
  endtask

  task automatic toggle_process(int unsigned kind, int unsigned core);
    forever begin
      wander();
      case (kind)
        0: if (random_meip[core]) meip_o[core] = ~meip_o[core];
        1: if (random_mtip[core]) mtip_o[core] = ~mtip_o[core];
        default: if (random_msip[core]) msip_o[core] = ~msip_o[core];
      endcase
    end
  endtask

  initial begin
    #1ns;
    for (int k = 0; k < 3; k++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic int kind = k;
        automatic int core = c;
        fork
          toggle_process(kind, core);
        join_none
      end
    end
  end

  function automatic void set_random(core_mask_t meip, core_mask_t mtip, core_mask_t msip);
    random_meip = meip;
    random_mtip = mtip;
    random_msip = msip;
  endfunction

  function automatic void quiet_all();
    random_meip = '0;
    random_mtip = '0;
    random_msip = '0;
    meip_o = '0;
    mtip_o = '0;
    msip_o = '0;
  endfunction

  task automatic drive(int unsigned kind, int unsigned core, logic value, realtime offset = 0ns);
    #(offset);
    case (kind)
      0: meip_o[core] = value;
      1: mtip_o[core] = value;
      default: msip_o[core] = value;
    endcase
  endtask

  task automatic pulse_trigger(int unsigned periods, realtime offset = 0.3ns);
    #(offset);
    trigger_o = 1;
    #(PERIOD * periods);
    trigger_o = 0;
  endtask

endmodule
