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
  bit              is_store;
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
  int              force_pipe = -1;
  bit              no_refetch;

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

  function tnl_op refetch(int unsigned new_serial);
    tnl_op copy = new();
    copy.hart          = hart;
    copy.serial        = new_serial;
    copy.program_index = program_index;
    copy.is_store      = is_store;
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
    return copy;
  endfunction

  function int unsigned size_bytes();
    return 1 << size;
  endfunction

  function string describe();
    string text;
    text = choose(is_store, "store", "load");
    if (label != "") text = {text, " ", label};
    text = {text, $sformatf(" #%0d rob=%s va=%h size=%0d", serial, rob_str(rob), vaddr, size_bytes())};
    if (!is_store && sign) text = {text, " signed"};
    if (!is_store && fp) text = {text, " fp"};
    return text;
  endfunction

endclass
