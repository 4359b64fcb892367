// =============================================================================
// tb_amo_sb.sv : atomics unit and store buffer together
// =============================================================================

`timescale 1ns / 1ps

module tb_amo_sb;
  import tnl_pkg::*;

  parameter int unsigned LRSC_WINDOW = 32;
  parameter int unsigned SB_ENTRIES  = 4;
  parameter int unsigned OPS         = 3000;

  localparam int unsigned ROB_SIZE = 512;
  localparam int unsigned LINES    = 4;
  localparam int unsigned STALL    = 500;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic             clk;
  logic             rst_n;
  rob_tag_t         commit_ptr;
  flush_t           flush;
  logic             nonint;
  head_op_t         head_op;
  head_result_t     head_result;
  logic             head_result_ready;
  logic             drain_wait;
  amo_sta_req_t     sta_req;
  logic             sta_ready;
  sq_head_t         sq_head;
  sb_atomic_req_t   atomic_req;
  logic             atomic_req_ready;
  sb_atomic_rsp_t   atomic_rsp;
  sb_atomic_write_t atomic_write;
  dc_lock_t         amo_lock;
  sq_commit_t       commit;
  own_req_t         own_req;
  own_rsp_t         own_rsp;
  dc_drain_req_t    drain;
  logic [DC_BANKS-1:0] drain_gnt;
  dc_drain_rdata_t  drain_rdata;
  dc_lock_t         sb_lock;
  logic             sb_empty;
  io_store_t        io_store;

  tnl_amo #(
      .LRSC_WINDOW(LRSC_WINDOW)
  ) u_amo (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .commit_ptr_i       (commit_ptr),
      .kill_i             (1'b0),
      .flush_i            (flush),
      .nonint_o           (nonint),
      .head_op_i          (head_op),
      .head_result_o      (head_result),
      .head_result_ready_i(head_result_ready),
      .drained_i          (sb_empty),
      .drain_wait_o       (drain_wait),
      .amo_sta_req_o      (sta_req),
      .amo_sta_ready_i    (sta_ready),
      .sq_head_i          (sq_head),
      .atomic_req_o       (atomic_req),
      .atomic_req_ready_i (atomic_req_ready),
      .atomic_rsp_i       (atomic_rsp),
      .atomic_write_o     (atomic_write),
      .amo_lock_o         (amo_lock),
      .lock_wait_i        ('0),
      .line_event_i       ('0)
  );

  tnl_sb #(
      .SB_ENTRIES(SB_ENTRIES),
      .LOAD_PIPES(1)
  ) u_sb (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .commit_i          (commit),
      .commit_ready_o    (),
      .fwd_req_i         ('0),
      .fwd_ppn_i         ('0),
      .fwd_rsp_o         (),
      .own_req_o         (own_req),
      .own_req_ready_i   (1'b1),
      .own_rsp_i         (own_rsp),
      .own_drop_i        ('0),
      .line_event_i      ('0),
      .drain_o           (drain),
      .drain_gnt_i       (drain_gnt),
      .lock_o            (sb_lock),
      .keep_o            (),
      .atomic_req_i      (atomic_req),
      .atomic_req_ready_o(atomic_req_ready),
      .atomic_write_i    (atomic_write),
      .atomic_rsp_o      (atomic_rsp),
      .drain_rdata_i     (drain_rdata),
      .io_store_o        (io_store),
      .io_store_done_i   (1'b0),
      .lock_wait_i       ('0),
      .sfence_wait_i     (1'b0),
      .barrier_wait_i    (drain_wait),
      .empty_o           (sb_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Memory, cache and reference
  // ===========================================================================
  // The cache model owns every line at once, grants every bank, writes at the
  // grant and returns a read in the cycle after its grant.
  logic [63:0] mem      [logic [40:0]];
  logic [63:0] ref_mem  [logic [40:0]];
  logic [37:0] pool     [LINES];
  int          cycle;
  int          errors;
  int          own_due;
  own_req_t    own_pending;
  bit          read_pending;
  logic [40:0] read_addr;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic rob_tag_t rob_tag(longint rob);
    return '{wrap: 1'((rob / ROB_SIZE) % 2), idx: ROB_IDX_BITS'(rob % ROB_SIZE)};
  endfunction

  function automatic logic [63:0] word_of(logic [40:0] addr);
    if (!mem.exists(addr)) begin
      mem[addr]     = {$urandom, $urandom};
      ref_mem[addr] = mem[addr];
    end
    return mem[addr];
  endfunction

  function automatic logic [63:0] loaded(bit word, bit upper, logic [63:0] value);
    logic [31:0] half;
    if (!word) return value;
    half = upper ? value[63:32] : value[31:0];
    return {{32{half[31]}}, half};
  endfunction

  function automatic logic [63:0] apply(amo_op_e op, bit word, bit upper, logic [63:0] old, logic [63:0] b);
    logic [63:0] a;
    logic [63:0] r;
    logic [63:0] bx;
    a  = loaded(word, upper, old);
    bx = word ? {{32{b[31]}}, b[31:0]} : b;
    case (op)
      AMO_SWAP: r = bx;
      AMO_ADD:  r = a + bx;
      AMO_XOR:  r = a ^ bx;
      AMO_AND:  r = a & bx;
      AMO_OR:   r = a | bx;
      AMO_MIN:  r = ($signed(a) < $signed(bx)) ? a : bx;
      AMO_MAX:  r = ($signed(a) > $signed(bx)) ? a : bx;
      AMO_MINU: r = (a < bx) ? a : bx;
      default:  r = (a > bx) ? a : bx;
    endcase
    if (!word) return r;
    return upper ? {r[31:0], old[31:0]} : {old[63:32], r[31:0]};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      own_pending  <= '0;
      read_pending <= 0;
    end else begin
      // Ownership answered a few cycles after the request
      if (own_req.valid && !own_pending.valid) begin
        own_pending <= own_req;
        own_due     <= cycle + 2 + $urandom_range(4);
      end else if (own_pending.valid && cycle >= own_due) begin
        own_pending <= '0;
      end

      // Drain writes and the one-bank read
      read_pending <= 0;
      for (int w = 0; w < DC_BANKS; w++) begin
        if (drain.valid[w] && drain_gnt[w]) begin
          logic [40:0] a;
          a = {pool_line(drain.set), 3'(w)};
          void'(word_of(a));
          if (drain.read) begin
            read_pending <= 1;
            read_addr    <= a;
          end else begin
            for (int b = 0; b < 8; b++) begin
              if (drain.mask[w][b]) mem[a][8*b+:8] = drain.data[w][8*b+:8];
            end
          end
        end
      end
    end
  end

  // Lines differ in their set, so the drain's set names the line
  function automatic logic [37:0] pool_line(logic [SET_BITS-1:0] set);
    for (int i = 0; i < LINES; i++) if (pool[i][5:0] == set) return pool[i];
    return '0;
  endfunction

  always_comb begin
    own_rsp = '0;
    if (own_pending.valid && cycle >= own_due) begin
      own_rsp.valid = 1'b1;
      own_rsp.entry = own_pending.entry;
      own_rsp.line  = own_pending.line;
      own_rsp.owned = 1'b1;
      own_rsp.way   = WAY_BITS'(pool_index(own_pending.line));
    end
    drain_gnt         = drain.valid;
    drain_rdata       = '0;
    drain_rdata.valid = read_pending;
    drain_rdata.data  = read_pending ? mem[read_addr] : '0;
  end

  function automatic int pool_index(logic [37:0] line);
    for (int i = 0; i < LINES; i++) if (pool[i] == line) return i;
    return 0;
  endfunction

  // ===========================================================================
  // Ops at the head
  // ===========================================================================
  typedef enum int {
    K_AMO,
    K_LR,
    K_SC
  } kind_e;

  int  n_amo;
  int  n_lr;
  int  n_sc_pass;
  int  n_sc_fail;
  int  n_prompt;
  int  max_path;
  int  lr_done_at;

  // One op through the head: present, serve its address pass, take the
  // result and commit it. Returns the result data.
  task automatic run_op(kind_e kind, amo_op_e op, logic [40:0] addr, bit word, bit upper, logic [63:0] operand,
                        longint rob, output logic [63:0] data);
    int start;
    int addr_at;
    bit sta_done;
    head_op = '0;
    head_op.valid    = 1'b1;
    head_op.rob      = rob_tag(rob);
    head_op.lq       = '{wrap: 1'b0, idx: LQ_IDX_BITS'(rob % 64)};
    head_op.sq       = '{wrap: 1'b0, idx: SQ_IDX_BITS'(rob % 48)};
    head_op.uop_type = (kind == K_AMO) ? UOP_AMO : (kind == K_LR) ? UOP_LR : UOP_SC;
    head_op.amo_op   = op;
    head_op.word     = addr;
    head_op.mask     = word ? (upper ? 8'hf0 : 8'h0f) : 8'hff;
    head_op.size     = word ? SIZE_4 : SIZE_8;
    head_op.vaddr    = {23'h0, addr};
    head_op.dest     = 8'(rob);
    start = cycle;
    sta_done = 0;
    addr_at = -1;
    forever begin
      sta_ready = 1'b1;
      sq_head = '0;
      if (kind != K_LR) begin
        sq_head.valid      = 1'b1;
        sq_head.sq         = head_op.sq;
        sq_head.data       = operand;
        sq_head.data_valid = 1'b1;
        sq_head.addr_done  = sta_done && cycle >= addr_at;
      end
      head_result_ready = 1'b1;
      #2;
      if (sta_req.valid && !sta_done) begin
        sta_done = 1;
        addr_at  = cycle + 7;
      end
      if (head_result.valid) begin
        data = head_result.data;
        if (head_result.exc) fail("exception without an error");
        @(posedge clk);
        #1;
        cycle++;
        break;
      end
      @(posedge clk);
      #1;
      cycle++;
      if (cycle - start > STALL) begin
        fail("op never completed");
        break;
      end
    end
    head_op = '0;
    head_result_ready = 1'b0;
    sq_head = '0;
    repeat (2) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    commit_ptr = rob_tag(rob + 1);
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    int unsigned seed;
    longint      rob;
    logic [63:0] data;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < LINES; i++) pool[i] = {$urandom, 6'(i * 9 + 1)};
    cycle = 0;
    errors = 0;
    rob = 0;
    max_path = 0;
    commit_ptr = '0;
    flush = '0;
    head_op = '0;
    head_result_ready = 1'b0;
    sta_ready = 1'b0;
    sq_head = '0;
    commit = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    for (int i = 0; i < OPS; i++) begin
      logic [40:0] addr;
      bit          word;
      bit          upper;
      logic [63:0] operand;
      amo_op_e     op;
      addr    = {pool[$urandom_range(LINES - 1)], 3'($urandom_range(7))};
      word    = $urandom_range(1);
      upper   = word && $urandom_range(1);
      operand = {$urandom, $urandom};
      op      = amo_op_e'($urandom_range(8));
      void'(word_of(addr));
      if ($urandom_range(1) != 0) begin
        // AMO: old value back, new value in memory
        logic [63:0] want;
        want = loaded(word, upper, ref_mem[addr]);
        run_op(K_AMO, op, addr, word, upper, operand, rob++, data);
        ref_mem[addr] = apply(op, word, upper, ref_mem[addr], operand);
        if (data !== want) fail($sformatf("AMO %0d result %016x expected %016x", op, data, want));
        n_amo++;
      end else begin
        // Constrained LR/SC pair with nothing in between: the SC must pass
        logic [63:0] want;
        int          lr_end;
        want = loaded(word, upper, ref_mem[addr]);
        run_op(K_LR, AMO_SWAP, addr, word, upper, '0, rob++, data);
        lr_end = cycle;
        if (data !== want) fail($sformatf("LR result %016x expected %016x", data, want));
        n_lr++;
        run_op(K_SC, AMO_SWAP, addr, word, upper, operand, rob++, data);
        if (cycle - lr_end > max_path) max_path = cycle - lr_end;
        n_prompt++;
        if (data === 64'd0) begin
          n_sc_pass++;
          ref_mem[addr] = apply(AMO_SWAP, word, upper, ref_mem[addr], operand);
        end else begin
          n_sc_fail++;
          fail("prompt SC after its LR failed");
        end
      end
    end

    foreach (ref_mem[a]) begin
      if (mem[a] !== ref_mem[a]) fail($sformatf("word %011x holds %016x expected %016x", a, mem[a], ref_mem[a]));
    end
    $display("window %0d sb %0d: AMO %0d LR %0d SC pass %0d fail %0d, longest LR end to SC end %0d cycles",
             LRSC_WINDOW, SB_ENTRIES, n_amo, n_lr, n_sc_pass, n_sc_fail, max_path);
    if (errors == 0) $display("TEST PASSED tb_amo_sb");
    else $display("TEST FAILED tb_amo_sb: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (OPS * 200 + 10000) @(posedge clk);
    $display("TEST FAILED tb_amo_sb: watchdog");
    $finish;
  end

endmodule
