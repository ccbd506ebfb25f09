// Gate-list engine definitions

package ul_txsched_gcl_pkg;
  import ul_pkg::*;

  // Offsets within a cycle stay below the longest cycle of 10^9 ns
  localparam int unsigned OFFSET_W = 30;
  localparam int unsigned CYCLE_NS_W = 30;

  // Open time after an entry, all ones when the gate never closes
  localparam int unsigned OPEN_W = 31;
  localparam logic [OPEN_W-1:0] OPEN_FOREVER = '1;

  // Prefix sums of up to 128 intervals of 32 bits
  localparam int unsigned SUM_W = 40;

  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned LEN_W = GCL_INDEX_W + 1;

  // Change time search margins
  localparam logic [FLAT_NS_W-1:0] COMMIT_LEAD_NS = FLAT_NS_W'(4096);
  localparam logic [FLAT_NS_W-1:0] CHANGE_GUARD_NS = FLAT_NS_W'(64);

  // A re-derivation looks this far ahead, past the end of its own search
  localparam logic [FLAT_NS_W-1:0] SYNC_LEAD_NS = FLAT_NS_W'(256);

  localparam logic [FLAT_NS_W-1:0] NEVER_NS = '1;

  // Cycles by which the gate outputs follow the lead time
  localparam int unsigned GCL_DELAY = 7;

  // The engine runs this far ahead of time ahead, so that its report is current when a slot is
  // judged three cycles later, also when it takes a cycle start up to four cycles late. The
  // extra five 10G byte times keep the lead time 17 ns past the slot time without a slew.
  localparam int unsigned LATE_START_CYCLES = 4;
  localparam int unsigned GATE_REPORT_CYCLES = GCL_DELAY + 3 + LATE_START_CYCLES;
  localparam longint unsigned LEAD_SPAN = (2 * GATE_REPORT_CYCLES + 3) * INCR_BOUND / 2
      + 5 * ((5 * INCR_BOUND) >> 4);
  localparam int unsigned LEAD_VALUE_NS = int'((LEAD_SPAN + (64'd1 << FRAC_W) - 1) >> FRAC_W);
  localparam logic [FLAT_NS_W-1:0] LEAD_NS = FLAT_NS_W'(LEAD_VALUE_NS);

  // A change locks 4,096 ns of time ahead before its time, past the old list's extension
  localparam logic [FLAT_NS_W-1:0] CHANGE_LOCK_NS = FLAT_NS_W'(4096) - LEAD_NS;

  // A no-list gate write that closes a class takes effect this far ahead
  localparam logic [FLAT_NS_W-1:0] ADMIN_CLOSE_NS = FLAT_NS_W'(4096);

  // Shortest executed entry and cycle that the engine follows at its fixed delay, at +1000 ppm
  // with a forward slew, and the cycles from a commit to the end of its check
  localparam int unsigned GCL_MIN_ENTRY_NS = 8;
  localparam int unsigned GCL_MIN_CYCLE_NS = 22;
  localparam int unsigned GCL_CHECK_CYCLES = 272;

  // Catch-up after a re-derivation. The engine takes a cycle start as soon as the lead time
  // reaches it, so it walks at most one cycle of two cycles an entry, and the entries of the next
  // cycle that the lead time has passed.
  localparam int unsigned CATCH_UP_CYCLES = 320;

  // One list entry as held in a bank
  typedef struct packed {
    logic [NUM_CLASSES-1:0][OPEN_W-1:0] open_after;
    logic [OFFSET_W-1:0]                end_offset;
    logic [INTERVAL_W-1:0]              interval;
    logic [NUM_CLASSES-1:0]             gates;
  } gcl_entry_t;

  localparam int unsigned ENTRY_W = $bits(gcl_entry_t);

  // Pending change, as seen by the close pipeline
  typedef enum logic [1:0] {
    CHANGE_NONE    = 2'd0,
    CHANGE_UNKNOWN = 2'd1,
    CHANGE_KNOWN   = 2'd2
  } change_e;

  // Add an open time to an absolute time, keeping never as never
  function automatic logic [FLAT_NS_W-1:0] add_open(input logic [FLAT_NS_W-1:0] at,
                                                    input logic [OPEN_W-1:0] open_time);
    if (open_time == OPEN_FOREVER) begin
      return NEVER_NS;
    end
    return at + FLAT_NS_W'(open_time);
  endfunction

  // Cycle and entry times of the engine can lie before time zero after a re-derivation, so they
  // are held in two's complement and compared as signed. Flat times stay below 2^63.
  function automatic logic not_before(input logic [FLAT_NS_W-1:0] at,
                                      input logic [FLAT_NS_W-1:0] limit);
    return $signed(at) >= $signed(limit);
  endfunction

  // Report an opening before time zero as time zero
  function automatic logic [FLAT_NS_W-1:0] from_zero(input logic [FLAT_NS_W-1:0] at);
    return at[FLAT_NS_W-1] ? '0 : at;
  endfunction

endpackage
