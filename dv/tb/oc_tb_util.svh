// =============================================================================
// oc_tb_util.svh : messages, error count and small helpers
// =============================================================================

longint unsigned tb_cycle;
logic tb_irq;
string tb_test_name = "none";
int unsigned tb_errors;
int unsigned tb_max_errors = 20;
int unsigned tb_verbosity;
longint unsigned tb_known_checks;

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

// -----------------------------------------------------------------------------
// Arithmetic
// -----------------------------------------------------------------------------
function automatic int sat12(int value);
  if (value > 2047) return 2047;
  if (value < -2048) return -2048;
  return value;
endfunction

function automatic int sext12(logic [11:0] value);
  return int'(signed'(value));
endfunction

// Register word of a signed 12-bit Es/N0 value
function automatic logic [31:0] esn0_word(int value_q4);
  return {20'h0, 12'(value_q4)};
endfunction

function automatic bit sf_after_or_at(sf_t a, sf_t b);
  sf_t diff = a - b;
  return !diff[SfW-1];
endfunction

function automatic int unsigned ceil_div(longint unsigned num, longint unsigned den);
  return int'((num + den - 1) / den);
endfunction

function automatic string rc_name(result_e code);
  case (code)
    RcOk:            return "OK";
    RcCommitLate:    return "COMMIT_LATE";
    RcCommitPending: return "COMMIT_PENDING";
    RcCapacity:      return "CAPACITY";
    RcRange:         return "RANGE";
    RcTidBusy:       return "TID_BUSY";
    RcTidAbsent:     return "TID_ABSENT";
    RcBadOpcode:     return "BAD_OPCODE";
    default:         return "?";
  endcase
endfunction

function automatic int unsigned urand_range(int unsigned low, int unsigned high);
  if (high <= low) return low;
  return low + ($urandom % (high - low + 1));
endfunction

function automatic bit chance(int unsigned percent);
  return ($urandom % 100) < percent;
endfunction
