// Run control, logging and the random generator of the rollback unit testbench

longint unsigned cycle;
int unsigned error_count;
int unsigned error_limit = 20;
string first_error = "";
string test_name = "";
bit quiet;

function automatic void tb_error(string message);
  error_count++;
  if (first_error == "") first_error = message;
  $display("ERROR %0d: %s", cycle, message);
endfunction

function automatic void tb_info(string message);
  if (!quiet) $display("INFO %0d: %s", cycle, message);
endfunction

// The run's seed comes from +SEED, so each generator is seeded at time 0 without an order
// among the initial blocks
function automatic longint unsigned seed_number();
  longint unsigned value;
  if (!$value$plusargs("SEED=%d", value)) value = 1;
  return value;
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

// xorshift64, so that both simulators draw the same values
class rb_rng;
  bit [63:0] state;

  function new(bit [63:0] salt);
    state = rng_mix(salt, seed_number());
  endfunction

  function bit [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : int'(next() % 64'(limit));
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// Address of beat k of a burst, as AXI defines it
function automatic axi_addr_t beat_address(axi_ax_t ax, int unsigned beat);
  axi_addr_t bytes;
  axi_addr_t aligned;
  axi_addr_t span;
  axi_addr_t addr;
  bytes = axi_addr_t'(1) << ax.size;
  aligned = ax.addr & ~(bytes - 1);
  if (beat == 0 || ax.burst == AXI_BURST_FIXED) return ax.addr;
  addr = aligned + axi_addr_t'(beat) * bytes;
  if (ax.burst == AXI_BURST_WRAP) begin
    span = axi_addr_t'(int'(ax.len) + 1) * bytes;
    addr = (ax.addr & ~(span - 1)) | ((aligned + axi_addr_t'(beat) * bytes) & (span - 1));
  end
  return addr;
endfunction

// Byte lanes that beat k of a burst may strobe
function automatic axi_strb_t beat_lanes(axi_ax_t ax, int unsigned beat);
  axi_addr_t addr;
  int unsigned bytes;
  int unsigned first;
  int unsigned low;
  axi_strb_t lanes;
  addr = beat_address(ax, beat);
  bytes = 1 << ax.size;
  low = int'(addr[3:0]) & ~(bytes - 1);
  first = int'(addr[3:0]);
  lanes = '0;
  for (int unsigned b = low; b < low + bytes && b < AXI_STRB_W; b++) if (b >= first) lanes[b] = 1;
  return lanes;
endfunction

function automatic longint unsigned line_of(axi_addr_t addr);
  return longint'(addr[AXI_ADDR_W-1:RB_OFFSET_W]);
endfunction

function automatic int unsigned set_of_line(longint unsigned line);
  return int'(line % TB_BUFFER_SETS);
endfunction

function automatic int unsigned set_of(axi_addr_t addr);
  return set_of_line(line_of(addr));
endfunction

// Default contents of memory that nobody wrote
function automatic logic [127:0] memory_fill(longint unsigned line);
  return {rng_mix(64'h3c3c, line), rng_mix(64'hc3c3, line)};
endfunction
