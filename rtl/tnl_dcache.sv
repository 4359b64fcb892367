// =============================================================================
// tnl_dcache.sv : L1 data cache, banks, tags and port arbitration
// =============================================================================

module tnl_dcache
  import tnl_pkg::*;
#(
    parameter int unsigned DCACHE_WAYS = DEF_DCACHE_WAYS,
    parameter int unsigned DCACHE_SETS = DEF_DCACHE_SETS,
    parameter int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    parameter int unsigned SB_ENTRIES  = DEF_SB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Load ports
    input  dc_load_req_t [LOAD_PIPES-1:0]               load_req_i,
    output logic         [LOAD_PIPES-1:0]               load_gnt_o,
    input  logic         [LOAD_PIPES-1:0][PPN_BITS-1:0] load_ppn_i,
    output dc_load_rsp_t [LOAD_PIPES-1:0]               load_rsp_o,

    // Fill beats
    input dc_fill_t fill_i,

    // Store-buffer drain
    input  dc_drain_req_t                  drain_i,
    output logic            [DC_BANKS-1:0] drain_gnt_o,
    output dc_drain_rdata_t                drain_rdata_o,
    input  dc_lock_t                       sb_lock_i,
    input  dc_lock_t                       amo_lock_i,
    output lock_wait_t                     lock_wait_o,

    // Lines the store buffer keeps from victim choice, and its head's line
    input sb_keep_t [SB_ENTRIES-1:0] keep_i,
    input logic                      sb_head_ready_i,

    // Coherence operations
    input  coh_req_t coh_req_i,
    output logic     coh_ready_o,
    output coh_rsp_t coh_rsp_o,

    // Invalidations and downgrades for the LQ and SB
    output line_event_t line_event_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned WAY_W = $clog2(DCACHE_WAYS);
  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned HIGH_BITS = SET_BITS - SET_W;
  localparam int unsigned HIGH_W = (HIGH_BITS > 0) ? HIGH_BITS : 1;
  localparam int unsigned COPIES = LOAD_PIPES + 1;
  localparam int unsigned COH_COPY = LOAD_PIPES;
  localparam int unsigned BEAT_BANKS = DC_BANKS / LINE_BEATS;

  function automatic logic [HIGH_W-1:0] high_index(logic [SET_BITS-1:0] index);
    return HIGH_W'({{SET_BITS{1'b0}}, index} >> SET_W);
  endfunction

  function automatic logic [XLEN-1:0] bit_mask(logic [WORD_BYTES-1:0] byte_mask);
    logic [XLEN-1:0] mask;
    for (int unsigned index = 0; index < WORD_BYTES; index++) begin
      mask[index*8+:8] = {8{byte_mask[index]}};
    end
    return mask;
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Array and coherence wires
  // ===========================================================================
  logic  [   DC_BANKS-1:0]                                bank_read;
  logic  [   DC_BANKS-1:0][      SET_W-1:0]               bank_read_row;
  logic  [   DC_BANKS-1:0][DCACHE_WAYS-1:0][    XLEN-1:0] bank_data;
  logic  [   DC_BANKS-1:0]                                bank_write;
  logic  [   DC_BANKS-1:0][      SET_W-1:0]               bank_write_row;
  logic  [   DC_BANKS-1:0][      WAY_W-1:0]               bank_write_way;
  logic  [   DC_BANKS-1:0][       XLEN-1:0]               bank_write_mask;
  logic  [   DC_BANKS-1:0][       XLEN-1:0]               bank_write_data;

  logic  [     COPIES-1:0]                                tag_read;
  logic  [     COPIES-1:0][      SET_W-1:0]               tag_read_set;
  logic  [     COPIES-1:0][DCACHE_WAYS-1:0][TAG_BITS-1:0] tag_rows;
  logic                                                   tag_write;
  logic  [      SET_W-1:0]                                tag_write_set;
  logic  [DCACHE_WAYS-1:0][   TAG_BITS-1:0]               tag_write_row;

  logic                                                   coh_data_read;
  logic  [      SET_W-1:0]                                coh_data_read_set;
  mesi_e [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]               line_state;
  logic  [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][  HIGH_W-1:0] line_high;
  logic                                                   drain_block;

  logic  [ LOAD_PIPES-1:0]                                touch_q;
  logic  [ LOAD_PIPES-1:0][      SET_W-1:0]               touch_set_q;
  logic  [ LOAD_PIPES-1:0][      WAY_W-1:0]               touch_way_q;

  // ===========================================================================
  // Load S1: tag port and bank read arbitration
  // ===========================================================================
  // The coherence line read takes every bank, then a drain read takes its
  // bank. Otherwise the oldest load asking for a bank sets its row, and any
  // load asking for the same row shares the read. Loads are ranked by age, not
  // by pipe, so that a lower pipe streaming younger loads through a bank
  // cannot hold a higher pipe's older load off it.
  logic  [   DC_BANKS-1:0]                                bank_claimed;
  logic  [   DC_BANKS-1:0]                                drain_read_gnt;
  logic  [ LOAD_PIPES-1:0]                                load_first;

  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_first[pipe] = load_req_i[pipe].valid;
      for (int unsigned other = 0; other < LOAD_PIPES; other++) begin
        if (other != pipe && load_req_i[other].valid
            && load_req_i[other].bank == load_req_i[pipe].bank
            && lq_older(load_req_i[other].lq, load_req_i[pipe].lq)) begin
          load_first[pipe] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    bank_claimed  = '0;
    bank_read_row = '0;
    if (coh_data_read) begin
      bank_claimed = '1;
      for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
        bank_read_row[bank] = coh_data_read_set;
      end
    end
    for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
      if (drain_read_gnt[bank]) begin
        bank_claimed[bank]  = 1'b1;
        bank_read_row[bank] = drain_i.set[SET_W-1:0];
      end
    end
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (load_first[pipe] && !bank_claimed[load_req_i[pipe].bank]) begin
        bank_claimed[load_req_i[pipe].bank]  = 1'b1;
        bank_read_row[load_req_i[pipe].bank] = load_req_i[pipe].set[SET_W-1:0];
      end
    end
  end

  always_comb begin
    bank_read = (coh_data_read ? '1 : '0) | drain_read_gnt;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_gnt_o[pipe] = active_q && load_req_i[pipe].valid && !tag_write
                         && (bank_read_row[load_req_i[pipe].bank]
                             == load_req_i[pipe].set[SET_W-1:0]);
      tag_read[pipe] = load_gnt_o[pipe];
      tag_read_set[pipe] = load_req_i[pipe].set[SET_W-1:0];
      if (load_gnt_o[pipe]) begin
        bank_read[load_req_i[pipe].bank] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Load S2: tag compare and way select
  // ===========================================================================
  logic [LOAD_PIPES-1:0]                   s2_valid_q;
  logic [LOAD_PIPES-1:0][DC_BANK_BITS-1:0] s2_bank_q;
  logic [LOAD_PIPES-1:0][    SET_BITS-1:0] s2_index_q;
  logic [LOAD_PIPES-1:0][ DCACHE_WAYS-1:0] s2_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= '0;
      s2_bank_q  <= '0;
      s2_index_q <= '0;
    end else begin
      s2_valid_q <= load_gnt_o;
      for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_gnt_o[pipe]) begin
          s2_bank_q[pipe]  <= load_req_i[pipe].bank;
          s2_index_q[pipe] <= load_req_i[pipe].set;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      logic [ SET_W-1:0] row;
      logic [HIGH_W-1:0] high;
      row              = s2_index_q[pipe][SET_W-1:0];
      high             = high_index(s2_index_q[pipe]);
      load_rsp_o[pipe] = '0;

      // Tag, state and the index bits above the set
      for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
        s2_hit[pipe][way] = s2_valid_q[pipe] && (line_state[row][way] != MESI_I)
                            && (tag_rows[pipe][way] == load_ppn_i[pipe])
                            && (line_high[row][way] == high);
        if (s2_hit[pipe][way]) begin
          load_rsp_o[pipe].way |= WAY_BITS'(way);
          load_rsp_o[pipe].state = mesi_e'(load_rsp_o[pipe].state | line_state[row][way]);
          load_rsp_o[pipe].data |= bank_data[s2_bank_q[pipe]][way];
        end
      end
      load_rsp_o[pipe].hit = |s2_hit[pipe];
    end
  end

  // Replacement touch, applied one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q     <= '0;
      touch_set_q <= '0;
      touch_way_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        touch_q[pipe]     <= |s2_hit[pipe];
        touch_set_q[pipe] <= s2_index_q[pipe][SET_W-1:0];
        touch_way_q[pipe] <= load_rsp_o[pipe].way[WAY_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Bank writes: fill beats, then drains
  // ===========================================================================
  // Loads never take a write port, so an urgent drain ranks with a normal
  // one and the urgent flag is not needed here
  logic unused_drain_urgent;

  assign unused_drain_urgent = drain_i.urgent;

  dc_fill_t                          fill_q;
  logic     [DC_BANKS-1:0]           fill_next;
  logic     [DC_BANKS-1:0]           drain_valid_q;
  logic     [   SET_W-1:0]           drain_set_q;
  logic     [   WAY_W-1:0]           drain_way_q;
  logic     [DC_BANKS-1:0][XLEN-1:0] drain_mask_q;
  logic     [DC_BANKS-1:0][XLEN-1:0] drain_data_q;

  always_comb begin
    for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
      fill_next[bank] = fill_i.valid && (fill_i.beat == 1'(bank / BEAT_BANKS));
      drain_read_gnt[bank] = active_q && drain_i.read && drain_i.valid[bank] && !coh_data_read &&
                             !drain_block;
      drain_gnt_o[bank]    = drain_i.read ? drain_read_gnt[bank] :
                             (active_q && drain_i.valid[bank] && !fill_next[bank] && !drain_block);
    end
  end

  // ===========================================================================
  // Drain read: word returned two cycles after the grant
  // ===========================================================================
  logic                               read_s1_q;
  logic            [DC_BANK_BITS-1:0] read_bank_q;
  logic            [       WAY_W-1:0] read_way_q;
  dc_drain_rdata_t                    drain_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q     <= 1'b0;
      read_bank_q   <= '0;
      read_way_q    <= '0;
      drain_rdata_q <= '0;
    end else begin
      read_s1_q <= drain_read_gnt != '0;
      for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
        if (drain_read_gnt[bank]) begin
          read_bank_q <= DC_BANK_BITS'(bank);
        end
      end
      if (drain_read_gnt != '0) begin
        read_way_q <= drain_i.way[WAY_W-1:0];
      end
      drain_rdata_q.valid <= read_s1_q;
      if (read_s1_q) begin
        drain_rdata_q.data <= bank_data[read_bank_q][read_way_q];
      end
    end
  end

  assign drain_rdata_o = drain_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      drain_valid_q <= '0;
      drain_set_q   <= '0;
      drain_way_q   <= '0;
      drain_mask_q  <= '0;
      drain_data_q  <= '0;
    end else begin
      fill_q.valid  <= fill_i.valid && active_q;
      drain_valid_q <= drain_i.read ? '0 : drain_gnt_o;
      if (fill_i.valid) begin
        fill_q.set  <= fill_i.set;
        fill_q.way  <= fill_i.way;
        fill_q.beat <= fill_i.beat;
        fill_q.data <= fill_i.data;
      end
      if (drain_gnt_o != '0 && !drain_i.read) begin
        drain_set_q <= drain_i.set[SET_W-1:0];
        drain_way_q <= drain_i.way[WAY_W-1:0];
        for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
          drain_mask_q[bank] <= bit_mask(drain_i.mask[bank]);
          drain_data_q[bank] <= drain_i.data[bank];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
      if (fill_q.valid && (fill_q.beat == 1'(bank / BEAT_BANKS))) begin
        bank_write[bank]      = 1'b1;
        bank_write_row[bank]  = fill_q.set[SET_W-1:0];
        bank_write_way[bank]  = fill_q.way[WAY_W-1:0];
        bank_write_mask[bank] = '1;
        bank_write_data[bank] = fill_q.data[(bank%BEAT_BANKS)*XLEN+:XLEN];
      end else begin
        bank_write[bank]      = drain_valid_q[bank];
        bank_write_row[bank]  = drain_set_q;
        bank_write_way[bank]  = drain_way_q;
        bank_write_mask[bank] = drain_mask_q[bank];
        bank_write_data[bank] = drain_data_q[bank];
      end
    end
  end

  // ===========================================================================
  // Arrays and coherence pipe
  // ===========================================================================
  tnl_dcache_data #(
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (bank_read),
      .read_row_i  (bank_read_row),
      .read_data_o (bank_data),
      .write_i     (bank_write),
      .write_row_i (bank_write_row),
      .write_way_i (bank_write_way),
      .write_mask_i(bank_write_mask),
      .write_data_i(bank_write_data)
  );

  tnl_dcache_tags #(
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS),
      .COPIES     (COPIES)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (tag_read),
      .read_set_i  (tag_read_set),
      .read_tags_o (tag_rows),
      .write_i     (tag_write),
      .write_set_i (tag_write_set),
      .write_tags_i(tag_write_row)
  );

  tnl_dcache_coh #(
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS),
      .LOAD_PIPES (LOAD_PIPES),
      .SB_ENTRIES (SB_ENTRIES)
  ) u_coh (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .coh_req_i        (coh_req_i),
      .coh_ready_o      (coh_ready_o),
      .coh_rsp_o        (coh_rsp_o),
      .line_event_o     (line_event_o),
      .tag_read_o       (tag_read[COH_COPY]),
      .tag_read_set_o   (tag_read_set[COH_COPY]),
      .tag_row_i        (tag_rows[COH_COPY]),
      .tag_write_o      (tag_write),
      .tag_write_set_o  (tag_write_set),
      .tag_write_row_o  (tag_write_row),
      .data_read_o      (coh_data_read),
      .data_read_set_o  (coh_data_read_set),
      .data_i           (bank_data),
      .sb_lock_i        (sb_lock_i),
      .amo_lock_i       (amo_lock_i),
      .lock_wait_o      (lock_wait_o),
      .drain_write_i    (drain_valid_q != '0),
      .drain_write_set_i(drain_set_q),
      .drain_write_way_i(drain_way_q),
      .drain_set_i      (drain_i.set[SET_W-1:0]),
      .drain_block_o    (drain_block),
      .keep_i           (keep_i),
      .head_ready_i     (sb_head_ready_i),
      .load_touch_i     (touch_q),
      .load_touch_set_i (touch_set_q),
      .load_touch_way_i (touch_way_q),
      .state_o          (line_state),
      .high_o           (line_high)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `include "tnl_assert.svh"

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_check
    `TNL_ASSERT_ONEHOT0(load_hit_onehot, s2_hit[pipe])
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_rank
    `TNL_ASSERT(oldest_load_granted,
                (active_q && load_first[pipe] && !tag_write && !coh_data_read
                 && !drain_read_gnt[load_req_i[pipe].bank]) |-> load_gnt_o[pipe])
  end

  `TNL_ASSERT(fill_way_in_range, fill_i.valid |-> (int'(fill_i.way) < DCACHE_WAYS))
  `TNL_ASSERT(fill_into_invalid_way,
              fill_i.valid |-> (line_state[fill_i.set[SET_W-1:0]][fill_i.way[WAY_W-1:0]] == MESI_I))
  `TNL_ASSERT(drain_way_in_range, (drain_i.valid != '0) |-> (int'(drain_i.way) < DCACHE_WAYS))
  `TNL_ASSERT(drain_read_one_bank, drain_i.read |-> $onehot(drain_i.valid))
  `TNL_ASSERT(
      drain_read_owned_line,
      (drain_read_gnt != '0) |-> (line_state[drain_i.set[SET_W-1:0]][drain_i.way[WAY_W-1:0]] inside {MESI_E, MESI_M}))
  `TNL_ASSERT(
      fill_drain_write_conflict,
      (fill_q.valid && (drain_valid_q != '0)) |-> ((drain_valid_q & (fill_q.beat ? 8'hf0 : 8'h0f)) == '0))

  if (DCACHE_SETS != (1 << SET_W) || DCACHE_SETS < 2 || DCACHE_SETS > 64) begin : g_bad_sets
    $error("DCACHE_SETS must be a power of two from 2 to 64");
  end
  if (DCACHE_WAYS < 2 || DCACHE_WAYS > MAX_WAYS) begin : g_bad_ways
    $error("DCACHE_WAYS must be from 2 to 16");
  end
  if (LOAD_PIPES < 1 || LOAD_PIPES > MAX_PIPES) begin : g_bad_pipes
    $error("LOAD_PIPES must be from 1 to 3");
  end

endmodule
