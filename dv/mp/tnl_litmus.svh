// =============================================================================
// tnl_litmus.svh : litmus programs and outcome tables
// =============================================================================

class tnl_litmus_op;
  int unsigned hart;
  uop_type_e   kind;
  int unsigned location;
  int unsigned value;        // store: 1 or 2, read: 0
  int          register_index = -1;
  amo_op_e     amo_op = AMO_SWAP;
  bit          aq;
  bit          rl;
  logic [3:0]  pred;
  logic [3:0]  succ;
endclass

// One iteration: its locations, the values stored there and the registers read
class tnl_litmus_run;
  logic [PA_BITS-1:0] location[$];
  logic [31:0]        stored[int unsigned][int unsigned];
  string              outcome;
endclass

class tnl_litmus_test;

  string        name;
  string        pattern;
  int unsigned  locations;
  int unsigned  registers;
  bit           final_values;
  tnl_litmus_op steps[$];
  string        forbidden[$];
  string        relaxed[$];
  int unsigned  counts[string];
  int unsigned  iterations;

  function new(string name, string pattern, int unsigned locations);
    this.name      = name;
    this.pattern   = pattern;
    this.locations = locations;
  endfunction

  // ===========================================================================
  // Program builders
  // ===========================================================================
  function tnl_litmus_op add(int unsigned hart, uop_type_e kind, int unsigned location);
    tnl_litmus_op op = new();
    op.hart     = hart;
    op.kind     = kind;
    op.location = location;
    steps.push_back(op);
    return op;
  endfunction

  function void st(int unsigned hart, int unsigned location, int unsigned value);
    tnl_litmus_op op = add(hart, UOP_STORE, location);
    op.value = value;
  endfunction

  function void ld(int unsigned hart, int unsigned location, int index);
    tnl_litmus_op op = add(hart, UOP_LOAD, location);
    op.register_index = index;
    if (index + 1 > int'(registers)) registers = index + 1;
  endfunction

  function void lr(int unsigned hart, int unsigned location, int index, bit aq, bit rl);
    tnl_litmus_op op = add(hart, UOP_LR, location);
    op.register_index = index;
    op.aq             = aq;
    op.rl             = rl;
    if (index + 1 > int'(registers)) registers = index + 1;
  endfunction

  function void amoswap(int unsigned hart, int unsigned location, int unsigned value, bit aq, bit rl);
    tnl_litmus_op op = add(hart, UOP_AMO, location);
    op.value  = value;
    op.amo_op = AMO_SWAP;
    op.aq     = aq;
    op.rl     = rl;
  endfunction

  function void fence(int unsigned hart, logic [3:0] pred, logic [3:0] succ);
    tnl_litmus_op op = add(hart, UOP_FENCE, 0);
    op.pred = pred;
    op.succ = succ;
  endfunction

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  function int unsigned harts();
    int unsigned count = 0;
    foreach (steps[i]) if (steps[i].hart + 1 > count) count = steps[i].hart + 1;
    return count;
  endfunction

  function void record(string outcome);
    if (!counts.exists(outcome)) counts[outcome] = 0;
    counts[outcome]++;
    iterations++;
  endfunction

  function bit is_forbidden(string outcome);
    foreach (forbidden[i]) if (forbidden[i] == outcome) return 1'b1;
    return 1'b0;
  endfunction

  function bit is_relaxed(string outcome);
    foreach (relaxed[i]) if (relaxed[i] == outcome) return 1'b1;
    return 1'b0;
  endfunction

  // The table goes to the log with a MEASURE prefix so that make test shows it
  function int unsigned report();
    int unsigned seen_forbidden = 0;
    $display("MEASURE litmus %-16s %0d iterations", name, iterations);
    foreach (counts[outcome]) begin
      string kind = is_forbidden(outcome) ? "FORBIDDEN" : is_relaxed(outcome) ? "relaxed, allowed" : "allowed";
      $display("MEASURE litmus %-16s %-28s %6d  %s", name, outcome, counts[outcome], kind);
      if (is_forbidden(outcome)) seen_forbidden += counts[outcome];
    end
    foreach (relaxed[i]) begin
      if (!counts.exists(relaxed[i])) $display("MEASURE litmus %-16s %-28s %6d  relaxed, allowed, not seen", name, relaxed[i], 0);
    end
    foreach (forbidden[i]) begin
      if (!counts.exists(forbidden[i])) $display("MEASURE litmus %-16s %-28s %6d  forbidden, not seen", name, forbidden[i], 0);
    end
    return seen_forbidden;
  endfunction

endclass

// =============================================================================
// Catalogue
// =============================================================================
localparam logic [3:0] SET_R  = 4'b0010;
localparam logic [3:0] SET_W  = 4'b0001;
localparam logic [3:0] SET_RW = 4'b0011;

function automatic tnl_litmus_test litmus_by_name(string name);
  tnl_litmus_test test;
  case (name)
    // Message passing, x = 0, y = 1
    "mp", "mp_fence", "mp_rlaq": begin
      test = new(name, "mp", 2);
      test.st(0, 0, 1);
      if (name == "mp_fence") test.fence(0, SET_W, SET_W);
      if (name == "mp_rlaq") test.amoswap(0, 1, 1, 1'b0, 1'b1);
      else test.st(0, 1, 1);
      if (name == "mp_rlaq") test.lr(1, 1, 0, 1'b1, 1'b0);
      else test.ld(1, 1, 0);
      if (name == "mp_fence") test.fence(1, SET_R, SET_R);
      test.ld(1, 0, 1);
      if (name == "mp") test.relaxed.push_back("r0=1 r1=0");
      else test.forbidden.push_back("r0=1 r1=0");
    end

    // Store buffering
    "sb", "sb_fence", "sb_amo": begin
      test = new(name, "sb", 2);
      for (int h = 0; h < 2; h++) begin
        if (name == "sb_amo") test.amoswap(h, h, 1, 1'b1, 1'b1);
        else test.st(h, h, 1);
        if (name == "sb_fence") test.fence(h, SET_RW, SET_RW);
        test.ld(h, 1 - h, h);
      end
      if (name == "sb") test.relaxed.push_back("r0=0 r1=0");
      else test.forbidden.push_back("r0=0 r1=0");
    end

    // Load buffering
    "lb", "lb_fence", "lb_rl": begin
      test = new(name, "lb", 2);
      for (int h = 0; h < 2; h++) begin
        test.ld(h, h, h);
        if (name == "lb_fence") test.fence(h, SET_R, SET_W);
        if (name == "lb_rl") test.amoswap(h, 1 - h, 1, 1'b0, 1'b1);
        else test.st(h, 1 - h, 1);
      end
      if (name == "lb") test.relaxed.push_back("r0=1 r1=1");
      else test.forbidden.push_back("r0=1 r1=1");
    end

    // Independent reads of independent writes
    "iriw", "iriw_fence", "iriw_aq": begin
      test = new(name, "iriw", 2);
      test.st(0, 0, 1);
      test.st(1, 1, 1);
      for (int reader = 0; reader < 2; reader++) begin
        int unsigned first = reader;
        if (name == "iriw_aq") test.lr(2 + reader, first, 2 * reader, 1'b1, 1'b0);
        else test.ld(2 + reader, first, 2 * reader);
        if (name == "iriw_fence") test.fence(2 + reader, SET_R, SET_R);
        test.ld(2 + reader, 1 - first, 2 * reader + 1);
      end
      if (name == "iriw") test.relaxed.push_back("r0=1 r1=0 r2=1 r3=0");
      else test.forbidden.push_back("r0=1 r1=0 r2=1 r3=0");
    end

    // Two writers, two locations, final values decide
    "2+2w", "2+2w_fence", "2+2w_rl": begin
      test = new(name, "2+2w", 2);
      test.final_values = 1'b1;
      for (int h = 0; h < 2; h++) begin
        test.st(h, h, 1);
        if (name == "2+2w_fence") test.fence(h, SET_W, SET_W);
        if (name == "2+2w_rl") test.amoswap(h, 1 - h, 2, 1'b0, 1'b1);
        else test.st(h, 1 - h, 2);
      end
      if (name == "2+2w") test.relaxed.push_back("x=1 y=1");
      else test.forbidden.push_back("x=1 y=1");
    end

    // Same-address read-read coherence
    "corr", "corr_amo": begin
      test = new(name, "corr", 1);
      if (name == "corr_amo") test.amoswap(0, 0, 1, 1'b0, 1'b0);
      else test.st(0, 0, 1);
      test.ld(1, 0, 0);
      test.ld(1, 0, 1);
      test.forbidden.push_back("r0=1 r1=0");
    end

    default: test = null;
  endcase
  return test;
endfunction
