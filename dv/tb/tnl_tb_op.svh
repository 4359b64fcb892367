// =============================================================================
// tnl_tb_op.svh : one memory micro-op as the core model sees it
// =============================================================================

class tnl_op;

  // ===========================================================================
  // Program fields, kept when the op is fetched again after a flush
  // ===========================================================================
  int unsigned     hart;
  int unsigned     serial;
  int unsigned     program_index;
  uop_type_e       kind = UOP_LOAD;
  bit              is_store;        // plain store: kind is UOP_STORE
  amo_op_e         amo_op;
  bit              aq;
  bit              rl;
  logic [3:0]      fence_pred;      // {I, O, R, W}
  logic [3:0]      fence_succ;
  bit              fence_tso;
  mem_size_e       size;
  bit              sign;
  bit              fp;
  logic [XLEN-1:0] vaddr;
  logic [XLEN-1:0] base;
  logic [11:0]     offset;
  logic [XLEN-1:0] store_data;
  bit              fresh_data = 1'b1;
  bit              data_assigned;
  string           label;

  // Directed control: minimum cycles after dispatch, or held until released
  int unsigned     load_delay;
  int unsigned     sta_delay;
  int unsigned     std_delay;
  bit              hold_load;
  bit              hold_sta;
  bit              hold_std;
  bit              hold_commit;
  int              force_pipe = -1;
  bit              no_refetch;
  longint          pc = -1;          // fixed PC of a static instruction, else from the program index

  // ===========================================================================
  // Translation at dispatch
  // ===========================================================================
  int unsigned          bytes;
  logic [PA_BITS-1:0]   byte_paddr[8];
  bit                   exp_exc;
  exc_cause_e           exp_cause;
  logic [XLEN-1:0]      exp_tval;
  logic [XLEN-1:0]      second_part_vaddr;
  bit                   split;
  bit                   io;

  // ===========================================================================
  // Run state
  // ===========================================================================
  rob_tag_t             rob;
  lq_tag_t              lq;
  sq_tag_t              sq;
  logic [PREG_BITS-1:0] dest;
  bit                   tags_known;
  longint               dispatch_cycle = -1;
  int unsigned          dispatch_seq;
  bit                   load_issued;
  bit                   sta_issued;
  bit                   std_issued;
  longint               issue_cycle = -1;
  longint               sta_cycle = -1;
  longint               std_cycle = -1;
  int                   issue_pipe = -1;
  longint               first_wakeup_cycle = -1;
  bit                   completed;
  longint               complete_cycle = -1;
  bit                   exc;
  exc_cause_e           cause;
  logic [XLEN-1:0]      tval;
  bit                   wb_valid;
  logic [XLEN-1:0]      wb_data;
  longint               wb_cycle = -1;
  int unsigned          wb_seq;
  bit                   killed;
  longint               kill_cycle = -1;
  bit                   committed;
  longint               commit_cycle = -1;
  int unsigned          flush_requests;

  // Atomics and I/O
  bit                   effect_known;     // AMO or passing SC entered in the reference model
  longint               effect_cycle = -1;
  logic [XLEN-1:0]      expected_result;
  bit                   effect_deferred;  // AMO on a line with refused stores in doubt
  bit                   walk_window;      // nonint_o rose for a store-type walk of this op
  int                   walk_id = -1;     // ID of that walk once the walker took it
  int unsigned          effect_seq;
  logic [63:0]          unchanged_old[$]; // values a window AMO may have read, see close_window_atomic
  longint               unchanged_cycle[$];
  bit                   io_matched;
  tnl_io_access         io_access;

  function tnl_op refetch(int unsigned new_serial);
    tnl_op copy = new();
    copy.hart          = hart;
    copy.serial        = new_serial;
    copy.program_index = program_index;
    copy.kind          = kind;
    copy.is_store      = is_store;
    copy.amo_op        = amo_op;
    copy.aq            = aq;
    copy.rl            = rl;
    copy.fence_pred    = fence_pred;
    copy.fence_succ    = fence_succ;
    copy.fence_tso     = fence_tso;
    copy.size          = size;
    copy.sign          = sign;
    copy.fp            = fp;
    copy.vaddr         = vaddr;
    copy.base          = base;
    copy.offset        = offset;
    copy.store_data    = store_data;
    copy.fresh_data    = fresh_data;
    copy.data_assigned = data_assigned;
    copy.load_delay    = load_delay;
    copy.sta_delay     = sta_delay;
    copy.std_delay     = std_delay;
    copy.label         = label;
    copy.force_pipe    = force_pipe;
    copy.pc            = pc;
    return copy;
  endfunction

  function int unsigned size_bytes();
    return 1 << size;
  endfunction

  function bit takes_lq();
    return kind != UOP_STORE;
  endfunction

  function bit takes_sq();
    return kind inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  function bit issues_load();
    return kind inside {UOP_LOAD, UOP_AMO, UOP_LR, UOP_SC};
  endfunction

  function bit issues_data();
    return kind inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  function bit writes_rd();
    return kind inside {UOP_LOAD, UOP_AMO, UOP_LR, UOP_SC};
  endfunction

  function bit store_like();
    return kind inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  function bit at_head();
    return kind inside {UOP_AMO, UOP_LR, UOP_SC, UOP_FENCE} || (kind == UOP_LOAD && io);
  endfunction

  function string describe();
    string text;
    case (kind)
      UOP_LOAD:  text = "load";
      UOP_STORE: text = "store";
      UOP_AMO:   text = $sformatf("amo%s.%s", amo_name(amo_op), choose(size == SIZE_4, "w", "d"));
      UOP_LR:    text = $sformatf("lr.%s", choose(size == SIZE_4, "w", "d"));
      UOP_SC:    text = $sformatf("sc.%s", choose(size == SIZE_4, "w", "d"));
      default:   text = $sformatf("fence %b,%b%s", fence_pred, fence_succ, choose(fence_tso, " tso", ""));
    endcase
    if (aq) text = {text, ".aq"};
    if (rl) text = {text, ".rl"};
    if (io) text = {text, " io"};
    if (label != "") text = {text, " ", label};
    if (kind == UOP_FENCE) return {text, $sformatf(" #%0d rob=%s", serial, rob_str(rob))};
    text = {text, $sformatf(" #%0d rob=%s va=%h size=%0d", serial, rob_str(rob), vaddr, size_bytes())};
    if (kind == UOP_LOAD && sign) text = {text, " signed"};
    if (kind == UOP_LOAD && fp) text = {text, " fp"};
    return text;
  endfunction

endclass
