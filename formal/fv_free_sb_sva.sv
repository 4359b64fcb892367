// =============================================================================
// fv_free_sb_sva.sv : store-buffer entries freed, for simulation
// =============================================================================

module fv_free_sb_sva
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 4,
    parameter int unsigned IDX_BITS   = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic        [SB_ENTRIES-1:0]                     valid_q,
    input logic        [SB_ENTRIES-1:0]                     linger_q,
    input logic        [SB_ENTRIES-1:0]                     owned_q,
    input logic        [SB_ENTRIES-1:0]                     io_q,
    input logic        [SB_ENTRIES-1:0]                     atomic_q,
    input logic        [SB_ENTRIES-1:0]                     denied_q,
    input logic                                             head_done,
    input logic        [SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_q,
    input logic        [  IDX_BITS-1:0]                     head_q,
    input logic                                             started_q,
    input logic                                             atomic_active_q,
    input own_req_t                                         own_req_o,
    input logic                                             own_req_ready_i,
    input own_rsp_t                                         own_rsp_i,
    input own_drop_t                                        own_drop_i,
    input line_event_t                                      line_event_i,
    input dc_drain_req_t                                    drain_o,
    input logic        [  DC_BANKS-1:0]                     drain_gnt_i,
    input dc_lock_t                                         lock_o,
    input lock_wait_t                                       lock_wait_i,
    input io_store_t                                        io_store_o,
    input logic                                             io_store_done_i,
    input dc_drain_rdata_t                                  drain_rdata_i,
    input sb_atomic_write_t                                 atomic_write_i,
    input sb_atomic_req_t                                   atomic_req_i,
    input logic                                             atomic_req_ready_o,
    input sb_atomic_rsp_t                                   atomic_rsp_o
);

  // ===========================================================================
  // Bounds
  // ===========================================================================
  // The environment bounds and the bounds under test of fv_free_sb. The
  // bounds are checked only where the environment kept its own bounds, and a
  // free after the head has left is checked everywhere.
  localparam int unsigned READY_WAIT   = 1;
  localparam int unsigned RSP_WAIT     = 2;
  localparam int unsigned REFUSE_RUN   = 2;
  localparam int unsigned SNOOP_WAIT   = 2;
  localparam int unsigned IO_WAIT      = 2;
  localparam int unsigned AMO_WAIT     = 2;
  localparam int unsigned LOSS_MAX     = 1;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned DROP_WAIT    = 2;

  localparam int unsigned ASK_WAIT      = 2 * (READY_WAIT + 1) + 1 + RSP_WAIT + 1;
  localparam int unsigned DRAIN_WAIT    = REFUSE_RUN + 2;
  localparam int unsigned YIELD_WAIT    = SNOOP_WAIT + 3;
  localparam int unsigned ATOMIC_WAIT   = DRAIN_WAIT + READ_LATENCY + AMO_WAIT + DRAIN_WAIT;
  localparam int unsigned STORE_TENURE  = YIELD_WAIT + (LOSS_MAX + 1) * (ASK_WAIT + DRAIN_WAIT);
  localparam int unsigned ATOMIC_TENURE = STORE_TENURE + ATOMIC_WAIT;
  localparam int unsigned IO_TENURE     = IO_WAIT + 1;
  localparam int unsigned QUEUE_WAIT    = (SB_ENTRIES - 1) * (STORE_TENURE + 1);

  // ===========================================================================
  // Environment watch
  // ===========================================================================
  logic                      head_live;
  logic                      head_open;
  logic [LINE_ADDR_BITS-1:0] head_line;
  logic                      any_grant;
  logic                      rsp_to_head;
  logic                      owed_event;
  logic                      head_loss;
  logic                      unfair;

  int unsigned               ready_wait;
  int unsigned               rsp_wait     [SB_ENTRIES];
  int unsigned               drop_wait    [SB_ENTRIES];
  logic        [SB_ENTRIES-1:0] asked;
  int unsigned               refused      [DC_BANKS];
  int unsigned               io_wait;
  int unsigned               read_wait;
  logic                      reading;
  logic                      write_due;
  int unsigned               write_wait;
  logic                      atomic_rmw;
  logic                      owed;
  logic [LINE_ADDR_BITS-1:0] owed_line;
  int unsigned               owed_wait;
  logic [LINE_ADDR_BITS-1:0] locked_line;
  int unsigned               losses;
  logic [IDX_BITS-1:0]       loss_head;

  assign head_live = valid_q[head_q] && !linger_q[head_q];
  assign head_open = head_live && !started_q;
  assign head_line = line_q[head_q];
  assign any_grant = (drain_o.valid & drain_gnt_i) != '0;
  assign rsp_to_head = own_rsp_i.valid && own_rsp_i.owned && (own_rsp_i.entry[IDX_BITS-1:0] == head_q);
  assign owed_event = owed && line_event_i.valid && (line_event_i.line == owed_line);
  assign head_loss = line_event_i.valid && !owed_event && head_open && (owned_q[head_q] || rsp_to_head)
                  && (line_event_i.line == head_line);

  // A cycle in which the environment went past one of its bounds
  always_comb begin
    unfair = 1'b0;
    if (own_req_o.valid && !own_req_ready_i && (ready_wait >= READY_WAIT)) unfair = 1'b1;
    if (own_rsp_i.valid && !(own_rsp_i.owned ^ own_rsp_i.error)) unfair = 1'b1;
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (asked[e] && (rsp_wait[e] >= RSP_WAIT)
          && !(own_rsp_i.valid && (own_rsp_i.entry[IDX_BITS-1:0] == IDX_BITS'(e)))) begin
        unfair = 1'b1;
      end
      if (denied_q[e] && (drop_wait[e] >= DROP_WAIT) && !(own_drop_i.valid && (own_drop_i.line == line_q[e]))) begin
        unfair = 1'b1;
      end
    end
    for (int b = 0; b < DC_BANKS; b++) begin
      if (drain_o.valid[b] && !drain_gnt_i[b] && (refused[b] >= REFUSE_RUN)) unfair = 1'b1;
    end
    if (io_store_o.valid && !io_store_done_i && (io_wait >= IO_WAIT)) unfair = 1'b1;
    if (reading && !drain_rdata_i.valid && (read_wait >= READ_LATENCY)) unfair = 1'b1;
    if (write_due && !atomic_write_i.valid && (write_wait >= AMO_WAIT)) unfair = 1'b1;
    if (lock_wait_i.valid && !(lock_o.valid && (lock_wait_i.line == locked_line))) unfair = 1'b1;
    if (lock_wait_i.valid && owed && (lock_wait_i.line != owed_line)) unfair = 1'b1;
    if (owed && !owed_event && (owed_wait >= SNOOP_WAIT)) unfair = 1'b1;
    if (head_loss && (((loss_head == head_q) ? losses : 0) >= LOSS_MAX)) unfair = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait <= 0;
      asked      <= '0;
      io_wait    <= 0;
      reading    <= 1'b0;
      write_due  <= 1'b0;
      owed       <= 1'b0;
      losses     <= 0;
      loss_head  <= '0;
      for (int e = 0; e < SB_ENTRIES; e++) rsp_wait[e] <= 0;
      for (int e = 0; e < SB_ENTRIES; e++) drop_wait[e] <= 0;
      for (int b = 0; b < DC_BANKS; b++) refused[b] <= 0;
    end else begin
      ready_wait <= (own_req_o.valid && !own_req_ready_i) ? ready_wait + 1 : 0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (asked[e]) rsp_wait[e] <= rsp_wait[e] + 1;
        drop_wait[e] <= denied_q[e] ? drop_wait[e] + 1 : 0;
      end
      if (own_rsp_i.valid) begin
        asked[own_rsp_i.entry[IDX_BITS-1:0]] <= 1'b0;
      end
      if (own_req_o.valid && own_req_ready_i) begin
        asked[own_req_o.entry[IDX_BITS-1:0]]    <= 1'b1;
        rsp_wait[own_req_o.entry[IDX_BITS-1:0]] <= 1;
      end
      for (int b = 0; b < DC_BANKS; b++) begin
        refused[b] <= (drain_o.valid[b] && !drain_gnt_i[b]) ? refused[b] + 1 : 0;
      end
      io_wait <= (io_store_o.valid && !io_store_done_i) ? io_wait + 1 : 0;

      // Atomic read and new word
      if (atomic_req_i.valid && atomic_req_ready_o) begin
        atomic_rmw <= (atomic_req_i.kind == ATOMIC_RMW);
      end
      if (drain_o.read && any_grant) begin
        reading   <= 1'b1;
        read_wait <= 1;
      end else if (drain_rdata_i.valid) begin
        reading <= 1'b0;
      end else if (reading) begin
        read_wait <= read_wait + 1;
      end
      if (drain_rdata_i.valid && atomic_rmw) begin
        write_due  <= 1'b1;
        write_wait <= 1;
      end else if (atomic_write_i.valid || !atomic_active_q) begin
        write_due <= 1'b0;
      end else if (write_due) begin
        write_wait <= write_wait + 1;
      end

      // Snoop waiting on the lock
      if (any_grant) begin
        locked_line <= head_line;
      end
      if (owed_event) begin
        owed <= 1'b0;
      end else if (lock_wait_i.valid && !owed) begin
        owed      <= 1'b1;
        owed_line <= lock_wait_i.line;
        owed_wait <= 0;
      end else if (owed && !(lock_o.valid && (lock_o.set == owed_line[SET_BITS-1:0]))) begin
        owed_wait <= owed_wait + 1;
      end

      loss_head <= head_q;
      losses    <= ((loss_head == head_q) ? losses : 0) + (head_loss ? 1 : 0);
    end
  end

  // ===========================================================================
  // Ages
  // ===========================================================================
  // As in fv_free_sb, the wait counter is cleared only by the free. An entry
  // or a head tenure is fair while the environment kept its bounds.
  int unsigned           wait_cycles[SB_ENTRIES];
  int unsigned           left      [SB_ENTRIES];
  logic [SB_ENTRIES-1:0] fair;
  int unsigned           head_age;
  logic                  head_fair;
  logic [  IDX_BITS-1:0] head_last;
  int unsigned           tenure;
  int unsigned           fair_frees;

  always_comb begin
    tenure = STORE_TENURE;
    if (atomic_q[head_q]) begin
      tenure = ATOMIC_TENURE;
    end else if (io_q[head_q]) begin
      tenure = IO_TENURE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair      <= '1;
      head_age  <= 0;
      head_fair <= 1'b1;
      head_last <= '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        wait_cycles[e] <= 0;
        left[e]        <= 0;
      end
    end else begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (!valid_q[e]) begin
          wait_cycles[e] <= 0;
          left[e]        <= 0;
          fair[e]        <= !unfair;
        end else begin
          if (head_q != IDX_BITS'(e)) wait_cycles[e] <= wait_cycles[e] + 1;
          if (head_done && (head_q == IDX_BITS'(e))) left[e] <= 1;
          else if (left[e] != 0) left[e] <= left[e] + 1;
          if (unfair) fair[e] <= 1'b0;
        end
      end
      head_last <= head_q;
      if (!head_live || (head_q != head_last)) begin
        head_age  <= 0;
        head_fair <= !unfair;
      end else begin
        head_age <= head_age + 1;
        if (unfair) head_fair <= 1'b0;
      end
    end
  end

  initial fair_frees = 0;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (rst_ni && valid_q[e] && linger_q[e] && fair[e]) begin
        fair_frees <= fair_frees + 1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry
    a_reaches_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q[e] && fair[e]) |-> (wait_cycles[e] <= QUEUE_WAIT))
    else $error("%m: entry %0d waited %0d cycles behind older entries, bound %0d", e, wait_cycles[e], QUEUE_WAIT);

    a_freed_after_leaving :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[e] |-> (left[e] <= 1))
    else $error("%m: entry %0d still valid %0d cycles after it left the head", e, left[e]);
  end

  a_head_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_live && (head_q == head_last) && head_fair) |-> (head_age <= tenure))
  else $error("%m: head entry %0d live for %0d cycles, bound %0d", head_q, head_age, tenure);

  // A run in which the environment never kept its bounds checked nothing
  final begin
    $display("fv_free_sb_sva: %0d entries freed within the environment bounds", fair_frees);
    if (fair_frees == 0) begin
      $display("TEST FAILED fv_free_sb_sva: no entry lived within the environment bounds");
    end
  end

endmodule

bind tnl_sb fv_free_sb_sva #(.SB_ENTRIES(SB_ENTRIES)) u_fv_free_sb_sva (.*);
