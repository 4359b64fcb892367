// =============================================================================
// tnl_mp_ref_model.svh : home reference model with four-hart refusal rules
// =============================================================================

class tnl_mp_ref_model extends tnl_ref_model;

  tnl_mp_hart  hart[MP_HARTS];

  // Refused ownership grants of atomics
  int unsigned               atomic_refusals;

  // A store-buffer grant is refused as in the base model. With no store
  // pending, the request can only be that of the AMO or LR at the head of the
  // hart, which must then end in an access fault. An AMO or LR removed after
  // it issued may have left a request behind, which only the completion of a
  // later one of the hart rules out, because the store buffer takes an atomic
  // only when it is empty.
  virtual function bit refusal_allowed(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart_index);
    tnl_mp_op head = null;
    bit       atomic_waits;
    if (hart_index >= MP_HARTS) return 1'b0;
    if (hart[hart_index].rob.size() != 0) head = hart[hart_index].rob[0];
    atomic_waits = head != null && head.kind inside {UOP_AMO, UOP_LR} && !head.io && head.load_issued && !head.completed &&
                   line_of(head.addr[PA_BITS-1:0]) == line;
    if (pending_count(line, hart_index) != 0) begin
      if (atomic_waits) return 1'b0;
      return super.refusal_allowed(line, hart_index);
    end
    if (!atomic_waits || head.refused || hart[hart_index].atomic_orphan) return 1'b0;
    head.refused = 1'b1;
    atomic_refusals++;
    return 1'b1;
  endfunction

  // A refused fill of the hart for this line was open in the cycles given
  function bit refused_between(int unsigned hart_index, logic [LINE_ADDR_BITS-1:0] line, longint first, longint last);
    tnl_line_state state;
    if (!lines.exists(longint'(line))) return 1'b0;
    state = lines[longint'(line)];
    return fill_refused_between(state, hart_index, first, last);
  endfunction

endclass
