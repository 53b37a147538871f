// =============================================================================
// oc_demod_tb_util.svh : messages, error count and small helpers
// =============================================================================

longint unsigned tb_cycle;
string           tb_test_name = "none";
int unsigned     tb_errors;
int unsigned     tb_max_errors = 20;
int unsigned     tb_verbosity;
longint unsigned tb_max_cycles = 4_000_000;

// -----------------------------------------------------------------------------
// Messages
// -----------------------------------------------------------------------------
function automatic void tb_error(string source, string text);
  tb_errors++;
  $display("%0d ERROR [%s] %s", tb_cycle, source, text);
  if (tb_errors >= tb_max_errors) begin
    $display("FAIL %s stopped after %0d errors", tb_test_name, tb_errors);
    $fatal(1, "too many errors");
  end
endfunction

function automatic void tb_note(int unsigned level, string source, string text);
  if (level <= tb_verbosity) $display("%0d [%s] %s", tb_cycle, source, text);
endfunction

// One measured figure, in the form the README tables are filled from
function automatic void tb_figure(string name, string value);
  $display("FIGURE %s %s", name, value);
endfunction

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
function automatic int unsigned urand_range(int unsigned low, int unsigned high);
  if (high <= low) return low;
  return low + ($urandom % (high - low + 1));
endfunction

function automatic bit chance(int unsigned percent);
  return ($urandom % 100) < percent;
endfunction

// Uniform over (0, 1), never 0 or 1
function automatic real uniform();
  return (real'($urandom) + 0.5) / 4294967296.0;
endfunction

function automatic real uniform_range(real low, real high);
  return low + (high - low) * uniform();
endfunction

// -----------------------------------------------------------------------------
// Arithmetic
// -----------------------------------------------------------------------------
function automatic int sext(logic [31:0] value, int unsigned width);
  logic [31:0] shifted;
  shifted = value << (32 - width);
  return $signed(shifted) >>> (32 - width);
endfunction

function automatic real db_to_ratio(real db);
  return 10.0 ** (db / 10.0);
endfunction

function automatic real ratio_to_db(real ratio);
  return 10.0 * $log10(ratio);
endfunction

// 8-bit serial distance of a ahead of b, negative when behind
function automatic int sf_ahead(logic [7:0] a, logic [7:0] b);
  logic [7:0] diff;
  diff = a - b;
  return diff < 128 ? int'(diff) : int'(diff) - 256;
endfunction

function automatic string status_name(int unsigned code);
  case (code)
    0:       return "OK";
    1:       return "MISSED";
    2:       return "LATE";
    3:       return "GAP";
    4:       return "OVERRUN";
    5:       return "NO_EPOCH";
    default: return "?";
  endcase
endfunction

// Interrupt pin, copied by the testbench top
logic tb_irq;

// -----------------------------------------------------------------------------
// Ring monitor results
// -----------------------------------------------------------------------------
// A region event holds the ring count of its first beat, a window end the
// count after its last stored beat.
typedef struct {
  longint      cycle;
  int unsigned carrier;
  int unsigned count;
  int unsigned status;
  bit          skip;
} tb_ring_event_t;

bit             tb_ring_monitor;
int unsigned    tb_ring_occupancy_max;
int unsigned    tb_ring_occupancy_carrier;
int unsigned    tb_ring_faults;
tb_ring_event_t tb_ring_regions[$];
tb_ring_event_t tb_ring_ends[$];

// Beats from the ingest's oldest needed count to the newest stored, of the
// last edge, as the ingest's full check counts them, and their highest value
int unsigned    tb_ring_behind  [64];
int unsigned    tb_ring_count_max;

// Regions and window ends of one carrier, in order
function automatic void tb_ring_windows(int unsigned carrier, ref tb_ring_event_t regions[$],
                                        ref tb_ring_event_t ends[$]);
  regions.delete();
  ends.delete();
  foreach (tb_ring_regions[i])
    if (tb_ring_regions[i].carrier == carrier) regions.push_back(tb_ring_regions[i]);
  foreach (tb_ring_ends[i])
    if (tb_ring_ends[i].carrier == carrier) ends.push_back(tb_ring_ends[i]);
endfunction
