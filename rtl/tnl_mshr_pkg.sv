// =============================================================================
// tnl_mshr_pkg.sv : MSHR entry types
// =============================================================================

package tnl_mshr_pkg;
  import tnl_pkg::*;

  // ===========================================================================
  // Widths sized for the largest configuration
  // ===========================================================================
  localparam int unsigned SLOT_BITS = 3;  // early-grant slots up to 5
  localparam int unsigned MAX_SLOTS = 5;
  localparam int unsigned MAX_OWNERS = 1 << SB_IDX_BITS;
  localparam int unsigned HOLD_CYCLES = 8;
  localparam int unsigned VICTIM_ID_BITS = TXN_ID_BITS;  // victim entries up to 64

  // ===========================================================================
  // Entry state
  // ===========================================================================
  typedef enum logic [3:0] {
    PHASE_PROBE        = 4'd0,
    PHASE_PROBE_BUSY   = 4'd1,
    PHASE_VICTIM       = 4'd2,
    PHASE_VICTIM_BUSY  = 4'd3,
    PHASE_REQUEST      = 4'd4,  // way reserved, REQ not sent
    PHASE_GRANT        = 4'd5,  // way reserved, grant or copies outstanding
    PHASE_INSTALL      = 4'd6,
    PHASE_INSTALL_BUSY = 4'd7,
    PHASE_DONE         = 4'd8
  } mshr_phase_e;

  typedef enum logic [1:0] {
    VICTIM_NONE      = 2'd0,
    VICTIM_WRITEBACK = 2'd1,
    VICTIM_EVICT     = 2'd2,
    VICTIM_SENT      = 2'd3
  } mshr_victim_e;

  typedef enum logic [1:0] {
    INTAKE_NONE  = 2'd0,
    INTAKE_ALLOC = 2'd1,
    INTAKE_MERGE = 2'd2,
    INTAKE_QUEUE = 2'd3   // new miss queue entry or merged into one
  } mshr_intake_e;

  // Lookup of a queued ownership request ahead of its MSHR
  typedef enum logic [1:0] {
    QUEUE_PROBE_NONE    = 2'd0,
    QUEUE_PROBE_BUSY    = 2'd1,
    QUEUE_PROBE_PRESENT = 2'd2,  // line was in the cache: the MSHR probes again
    QUEUE_PROBE_ABSENT  = 2'd3   // line is not in the cache: REQ at allocation
  } queue_probe_e;

  // A miss or ownership request waiting for an MSHR
  typedef struct packed {
    logic                      valid;
    logic [LINE_ADDR_BITS-1:0] line;
    logic [MAX_OWNERS-1:0]     owners;
    logic                      loads;    // loads wait on this entry
    lq_tag_t                   oldest;   // oldest of those loads
    queue_probe_e              probe;
    logic                      blocked;  // line is a victim until its WbAck
    logic [VICTIM_ID_BITS-1:0] blocker;
  } queue_entry_t;

  typedef struct packed {
    logic                      valid;
    mshr_phase_e               phase;
    l2_req_op_e                op;
    logic [LINE_ADDR_BITS-1:0] line;
    logic                      way_valid;     // way is reserved by this entry
    logic [WAY_BITS-1:0]       way;
    logic                      sent;          // REQ sent, grant not complete
    logic                      answered;      // a beat or the Grant of the REQ has come
    logic                      granted;       // grant complete, not yet installed
    logic                      slot_valid;    // early-grant slot held
    logic [SLOT_BITS-1:0]      slot;
    logic [LINE_BEATS-1:0]     held;          // beats in the slot not yet copied
    mesi_e                     state;
    logic                      error;
    logic                      no_data;       // Grant: set the state only
    logic                      ack_pending;
    logic                      wake_pending;
    logic                      follow;        // request again with op after ack and wake
    logic                      own_ready;
    logic                      own_error;
    logic                      bus_due;       // refused store grant owed to bus_error_o
    logic [MAX_OWNERS-1:0]     owners;
    logic [WBB_ID_BITS-1:0]    victim_wbb;    // reserved for the victim choice in flight
    logic [VICTIM_ID_BITS-1:0] victim_id;
    logic                      blocked;       // line is victim blocker until its WbAck
    logic [VICTIM_ID_BITS-1:0] blocker;
  } mshr_entry_t;

  // An evicted line, guarded until its WbAck
  typedef struct packed {
    logic                      valid;
    mshr_victim_e              state;  // VICTIM_NONE while the victim choice is in flight
    logic [LINE_ADDR_BITS-1:0] line;
    logic [WBB_ID_BITS-1:0]    wbb;
  } victim_entry_t;

endpackage
