// Expectation model and transaction classes of the port unit testbench
package pdl_port_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  typedef enum int {
    DEST_NOC,
    DEST_WINDOW,
    DEST_REFUSED
  } dest_e;

  // One request of the source with everything the model predicts for it
  class port_txn;
    int unsigned tag;
    bit write;
    axi_ax_t ax;
    axi_w_t beats[$];
    dest_e dest;
    win_op_e op;
    logic [63:0] word;
    logic [1:0] resp;
    bit bad_ax_parity;
    bit bad_w_parity;
    bit handed;
    longint unsigned handed_cycle;
    granule_t handed_base;
    longint unsigned shown_cycle;
    bit shown;
    longint unsigned decided_cycle;
    bit decided;
    longint unsigned answered_cycle;
    bit answered;
  endclass

  // One W beat of a request
  class w_item;
    port_txn txn;
    int unsigned index;
    axi_w_t beat;
    longint unsigned handed_cycle;
    bit orphan;
  endclass

  // An AW as seen on the interconnect, with the W beats it has received
  class noc_write;
    axi_ax_t ax;
    bit accepted;
    int unsigned beats;
    bit scheduled;
    bit answered;
  endclass

  // Generator, one xorshift stream so that both simulators draw the same values
  class rng_c;
    logic [63:0] state;

    function new(logic [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function logic [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : int'(next() % 64'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  function automatic logic [63:0] mix(logic [63:0] a, logic [63:0] b);
    logic [63:0] x;
    x = a ^ (b * 64'h9E37_79B9_7F4A_7C15);
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  // Interconnect model: responses are a function of the request
  function automatic axi_r_t noc_read_beat(axi_ax_t ar, int unsigned beat);
    axi_r_t r;
    r.id   = ar.id;
    r.data = {mix(64'(ar.addr), 64'(beat)), mix(64'(ar.id), 64'(ar.addr) + 64'(beat))};
    r.resp = (ar.addr[5:4] == 2'b11 && beat == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    r.last = beat == int'(ar.len);
    return r;
  endfunction

  function automatic axi_b_t noc_write_answer(axi_ax_t aw);
    axi_b_t b;
    b.id   = aw.id;
    b.resp = aw.addr[6] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    return b;
  endfunction

  // Reserved window as specified: single beat, at most 8 bytes, offsets in 8-byte words
  function automatic bit in_window(axi_addr_t addr, granule_t base);
    return addr[39:12] == base;
  endfunction

  function automatic win_op_e window_op(axi_ax_t ax, bit write);
    logic [11:0] offset;
    offset = {ax.addr[11:3], 3'b000};
    if (ax.len != 0 || ax.size > 3) return WIN_ILLEGAL;
    case (offset)
      12'h000: return write ? WIN_ILLEGAL : WIN_JOIN;
      12'h008: return write ? WIN_ILLEGAL : WIN_EXIT;
      12'h010: return write ? WIN_REQUEST : WIN_ILLEGAL;
      12'h018: return write ? WIN_ILLEGAL : WIN_STATUS;
      12'h020: return write ? WIN_SELFTEST : WIN_ILLEGAL;
      default: return WIN_ILLEGAL;
    endcase
  endfunction

  // Firewall: a write into any enabled region is refused, or every write on a parity error
  function automatic bit fw_refuses(axi_addr_t addr, fw_set_t set, bit refuse_all);
    logic [27:0] granule;
    granule = addr[39:12];
    if (refuse_all) return 1'b1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (set.region[r].enable && granule >= set.region[r].base && granule <= set.region[r].limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Control unit stand-ins, answers chosen from the access itself
  function automatic logic [63:0] exit_code(axi_id_t id);
    case (id % 3)
      0: return WIN_CODE_SUCCESS;
      1: return WIN_CODE_REJECT;
      default: return WIN_CODE_BUSY;
    endcase
  endfunction

  function automatic bit request_refused(logic [63:0] word);
    return word[1:0] != 2'd2;
  endfunction

  // Parity the deskew would send along with a payload
  function automatic req_par_t source_parity(axi_req_t req);
    req_par_t par;
    par.aw = ax_parity(req.aw_valid ? req.aw : '0);
    par.w  = w_parity(req.w_valid ? req.w : '0);
    par.ar = ax_parity(req.ar_valid ? req.ar : '0);
    return par;
  endfunction

endpackage
