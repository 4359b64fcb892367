// =============================================================================
// tnl_pkg.sv : shared parameters, structs and enums
// =============================================================================

package tnl_pkg;

  // ===========================================================================
  // Fixed architecture sizes
  // ===========================================================================
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_BITS = 39;
  localparam int unsigned PA_BITS = 44;
  localparam int unsigned PAGE_BITS = 12;
  localparam int unsigned PPN_BITS = PA_BITS - PAGE_BITS;  // 32
  localparam int unsigned VPN_BITS = VA_BITS - PAGE_BITS;  // 27
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_BITS = 6;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned WORD_OFF_BITS = 3;
  localparam int unsigned LINE_WORDS = LINE_BYTES / WORD_BYTES;  // 8
  localparam int unsigned LINE_ADDR_BITS = PA_BITS - LINE_OFF_BITS;  // 38
  localparam int unsigned WORD_ADDR_BITS = PA_BITS - WORD_OFF_BITS;  // 41
  localparam int unsigned TAG_BITS = PA_BITS - PAGE_BITS;  // 32
  localparam int unsigned BEAT_BITS = 256;
  localparam int unsigned LINE_BEATS = 2;
  localparam int unsigned ASID_BITS = 16;

  // Data array: one bank per word of the line, selected by PA[5:3]
  localparam int unsigned DC_BANKS = 8;
  localparam int unsigned DC_BANK_BITS = 3;

  // ===========================================================================
  // Widths sized for the largest configuration
  // ===========================================================================
  localparam int unsigned ROB_IDX_BITS = 9;  // ROB_ENTRIES up to 512
  localparam int unsigned LQ_IDX_BITS = 7;  // LQ_ENTRIES up to 128
  localparam int unsigned SQ_IDX_BITS = 7;  // SQ_ENTRIES up to 96
  localparam int unsigned LQ_CNT_BITS = 8;  // 0 to 128
  localparam int unsigned SQ_CNT_BITS = 7;  // 0 to 96
  localparam int unsigned SB_IDX_BITS = 4;  // SB_ENTRIES up to 16
  localparam int unsigned MSHR_ID_BITS = 5;  // MSHR_ENTRIES up to 32
  localparam int unsigned WBB_ID_BITS = 2;  // WBB_ENTRIES up to 4
  localparam int unsigned WALK_ID_BITS = 2;  // PTW_WALKS up to 4
  localparam int unsigned WAY_BITS = 4;  // DCACHE_WAYS up to 16
  localparam int unsigned MAX_WAYS = 16;
  localparam int unsigned SET_BITS = 6;  // DCACHE_SETS up to 64
  localparam int unsigned PREG_BITS = 8;  // destination register tag
  localparam int unsigned SSID_BITS = 6;  // store-set ID, LFST of 64
  localparam int unsigned TXN_ID_BITS = 6;  // L2 transaction ID
  localparam int unsigned SNOOP_ID_BITS = 8;  // L2 snoop ID
  localparam int unsigned MAX_PIPES = 3;
  localparam int unsigned DISPATCH_WIDTH = 4;
  localparam int unsigned RETIRE_WIDTH = 4;
  localparam int unsigned PMP_ADDR_BITS = PA_BITS - 2;  // pmpaddr holds PA[43:2]

  // ===========================================================================
  // Default build
  // ===========================================================================
  localparam int unsigned DEF_LQ_ENTRIES = 64;
  localparam int unsigned DEF_SQ_ENTRIES = 48;
  localparam int unsigned DEF_SB_ENTRIES = 16;
  localparam int unsigned DEF_LOAD_PIPES = 2;
  localparam int unsigned DEF_MSHR_ENTRIES = 16;
  localparam int unsigned DEF_WBB_ENTRIES = 4;
  localparam int unsigned DEF_MISS_QUEUE_ENTRIES = 8;
  localparam int unsigned DEF_DCACHE_WAYS = 8;
  localparam int unsigned DEF_DCACHE_SETS = 64;
  localparam int unsigned DEF_DTLB_ENTRIES = 48;
  localparam int unsigned DEF_PTW_WALKS = 4;
  localparam int unsigned DEF_ROB_ENTRIES = 256;
  localparam int unsigned DEF_PMP_ENTRIES = 16;
  localparam int unsigned DEF_PMA_REGIONS = 8;
  localparam int unsigned DEF_LRSC_WINDOW = 64;

  // ===========================================================================
  // Age tags: index plus wrap bit
  // ===========================================================================
  typedef struct packed {
    logic                    wrap;
    logic [ROB_IDX_BITS-1:0] idx;
  } rob_tag_t;

  typedef struct packed {
    logic                   wrap;
    logic [LQ_IDX_BITS-1:0] idx;
  } lq_tag_t;

  typedef struct packed {
    logic                   wrap;
    logic [SQ_IDX_BITS-1:0] idx;
  } sq_tag_t;

  // ===========================================================================
  // Enums
  // ===========================================================================
  typedef enum logic [2:0] {
    UOP_LOAD  = 3'd0,
    UOP_STORE = 3'd1,
    UOP_AMO   = 3'd2,
    UOP_LR    = 3'd3,
    UOP_SC    = 3'd4,
    UOP_FENCE = 3'd5
  } uop_type_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // log2 of the access size in bytes
  typedef enum logic [1:0] {
    SIZE_1 = 2'd0,
    SIZE_2 = 2'd1,
    SIZE_4 = 2'd2,
    SIZE_8 = 2'd3
  } mem_size_e;

  // RISC-V exception codes
  typedef enum logic [3:0] {
    EXC_LOAD_MISALIGNED  = 4'd4,
    EXC_LOAD_ACCESS      = 4'd5,
    EXC_STORE_MISALIGNED = 4'd6,
    EXC_STORE_ACCESS     = 4'd7,
    EXC_LOAD_PAGE        = 4'd13,
    EXC_STORE_PAGE       = 4'd15
  } exc_cause_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef enum logic [1:0] {
    PMA_NONE = 2'd0,
    PMA_MEM  = 2'd1,
    PMA_IO   = 2'd2
  } pma_attr_e;

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef enum logic [1:0] {
    ACCESS_LOAD  = 2'd0,
    ACCESS_STORE = 2'd1,
    ACCESS_AMO   = 2'd2
  } access_e;

  typedef enum logic [0:0] {
    FLUSH_ORDER     = 1'b0,
    FLUSH_LOAD_LOAD = 1'b1
  } flush_cause_e;

  // Why a load left the pipe without finishing
  typedef enum logic [3:0] {
    WAIT_NONE        = 4'd0,  // finished
    WAIT_RETRY       = 4'd1,  // bank or tag-port conflict, MSHR set busy: replay at once
    WAIT_STORE_DATA  = 4'd2,  // blocking store's data not arrived (ID = SQ index)
    WAIT_STORE_LEAVE = 4'd3,  // partial cover or atomic source: wait until store leaves the SQ
    WAIT_STORE_ADDR  = 4'd4,  // predicted dependence on an unresolved store
    WAIT_WALK        = 4'd5,  // DTLB miss (ID = walk ID)
    WAIT_WALK_SLOT   = 4'd6,  // no free walk slot: any walk completion
    WAIT_MSHR        = 4'd7,  // cache miss (ID = MSHR ID)
    WAIT_MSHR_FULL   = 4'd8,  // no MSHR: any MSHR release
    WAIT_BARRIER     = 4'd9,  // FENCE or aq barrier
    WAIT_HEAD        = 4'd10  // executes at the ROB head
  } wait_reason_e;

  typedef enum logic [2:0] {
    FWD_BLOCK_NONE    = 3'd0,
    FWD_BLOCK_DATA    = 3'd1,  // youngest covering store has no data yet
    FWD_BLOCK_PARTIAL = 3'd2,  // stores cover only part of the load
    FWD_BLOCK_ATOMIC  = 3'd3,  // overlapping entry is an AMO or SC
    FWD_BLOCK_ADDR    = 3'd4   // predicted store has no address yet
  } fwd_block_e;

  // ===========================================================================
  // Small helpers
  // ===========================================================================

  // a older than b. The same index with the other wrap bit counts as older,
  // because b is then a boundary (a tail or a pointer) one full lap ahead.
  function automatic logic rob_older(rob_tag_t a, rob_tag_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  function automatic logic lq_older(lq_tag_t a, lq_tag_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  function automatic logic sq_older(sq_tag_t a, sq_tag_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  // Byte mask of an access inside its 8-byte word, before any split
  function automatic logic [15:0] size_mask(mem_size_e size, logic [2:0] offset);
    logic [15:0] base;
    case (size)
      SIZE_1:  base = 16'h0001;
      SIZE_2:  base = 16'h0003;
      SIZE_4:  base = 16'h000f;
      default: base = 16'h00ff;
    endcase
    return base << offset;
  endfunction

  // ===========================================================================
  // Top level: dispatch and issue
  // ===========================================================================
  typedef struct packed {
    uop_type_e       uop_type;
    amo_op_e         amo_op;
    logic            aq;
    logic            rl;
    logic [3:0]      fence_pred;  // {I, O, R, W}
    logic [3:0]      fence_succ;  // {I, O, R, W}
    logic            fence_tso;
    rob_tag_t        rob;
    logic [XLEN-1:0] pc;
  } dispatch_uop_t;

  typedef struct packed {
    uop_type_e            uop_type;  // load, AMO, LR or SC
    lq_tag_t              lq;
    sq_tag_t              sq;        // SQ tail at dispatch
    rob_tag_t             rob;
    logic [PREG_BITS-1:0] dest;
    logic [XLEN-1:0]      base;
    logic [11:0]          offset;    // sign-extended immediate
    mem_size_e            size;
    logic                 sign;
    logic                 fp;
  } issue_load_t;

  typedef struct packed {
    sq_tag_t         sq;
    rob_tag_t        rob;
    logic [XLEN-1:0] base;
    logic [11:0]     offset;
    mem_size_e       size;
  } issue_sta_t;

  typedef struct packed {
    sq_tag_t         sq;
    logic [XLEN-1:0] data;
  } issue_std_t;

  // ===========================================================================
  // Top level: results to the core
  // ===========================================================================
  typedef struct packed {
    logic                 valid;
    logic [PREG_BITS-1:0] dest;
  } wakeup_t;

  typedef struct packed {
    logic                 valid;
    logic                 cancel;
    logic [PREG_BITS-1:0] dest;
    rob_tag_t             rob;
    logic [XLEN-1:0]      data;
  } writeback_t;

  typedef struct packed {
    logic            valid;
    rob_tag_t        rob;
    logic            exc;
    exc_cause_e      cause;
    logic [XLEN-1:0] tval;
  } completion_t;

  typedef struct packed {
    logic         valid;
    flush_cause_e cause;
    rob_tag_t     rob;
  } flush_request_t;

  // ===========================================================================
  // Top level: translation state
  // ===========================================================================
  typedef struct packed {
    logic [3:0]           mode;  // 0 Bare, 8 Sv39
    logic [ASID_BITS-1:0] asid;
    logic [43:0]          ppn;
  } satp_t;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    logic [1:0] mode;      // 0 OFF, 1 TOR, 2 NA4, 3 NAPOT
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  typedef struct packed {
    logic                valid;
    logic [PPN_BITS-1:0] base;   // PA[43:12]
    logic [PPN_BITS-1:0] mask;   // bits that must match base
    pma_attr_e           attr;
  } pma_region_t;

  typedef struct packed {
    logic                 vaddr_valid;
    logic [VA_BITS-1:0]   vaddr;
    logic                 asid_valid;
    logic [ASID_BITS-1:0] asid;
  } sfence_t;

  typedef struct packed {
    logic [VPN_BITS-1:0]     vpn;
    logic [ASID_BITS-1:0]    asid;
    access_e access;
    logic [WALK_ID_BITS-1:0] id;
  } walk_req_t;

  typedef struct packed {
    logic [WALK_ID_BITS-1:0] id;
    logic [PPN_BITS-1:0]     ppn;
    logic [1:0]              level;         // 0 4 KiB, 1 2 MiB, 2 1 GiB
    logic                    r;
    logic                    w;
    logic                    x;
    logic                    u;
    logic                    g;
    logic                    a;
    logic                    d;
    logic                    page_fault;
    logic                    access_fault;
  } walk_rsp_t;

  // ===========================================================================
  // Top level: L2 channels
  // ===========================================================================
  typedef enum logic [2:0] {
    REQ_READ_SHARED   = 3'd0,
    REQ_READ_UNIQUE   = 3'd1,
    REQ_UPGRADE       = 3'd2,
    REQ_READ_NOSNOOP  = 3'd3,
    REQ_WRITE_NOSNOOP = 3'd4
  } l2_req_op_e;

  typedef struct packed {
    l2_req_op_e             op;
    logic [TXN_ID_BITS-1:0] id;
    logic [PA_BITS-1:0]     addr;  // line address for cacheable, byte address otherwise
    mem_size_e              size;
    logic [7:0]             mask;
    logic [XLEN-1:0]        data;
  } l2_req_t;

  typedef enum logic [1:0] {
    RSP_SNOOP     = 2'd0,
    RSP_WRITEBACK = 2'd1,
    RSP_EVICT     = 2'd2
  } l2_rsp_op_e;

  typedef struct packed {
    l2_rsp_op_e                op;
    logic [TXN_ID_BITS-1:0]    id;        // victim ID for WriteBack and Evict
    logic [SNOOP_ID_BITS-1:0]  snoop_id;
    logic [LINE_ADDR_BITS-1:0] line;
    logic                      shared;    // snoop response final state: 1 S, 0 I
    logic                      has_data;
    logic                      beat;
    logic                      last;
    logic [BEAT_BITS-1:0]      data;
  } l2_rsp_t;

  typedef enum logic [0:0] {
    SNP_SHARED     = 1'b0,
    SNP_INVALIDATE = 1'b1
  } l2_snp_op_e;

  typedef struct packed {
    l2_snp_op_e                op;
    logic [SNOOP_ID_BITS-1:0]  snoop_id;
    logic [LINE_ADDR_BITS-1:0] line;
  } l2_snp_t;

  typedef enum logic [0:0] {
    GNT_DATA      = 1'b0,
    GNT_READ_DATA = 1'b1
  } l2_gnt_op_e;

  typedef struct packed {
    l2_gnt_op_e             op;
    logic [TXN_ID_BITS-1:0] id;
    mesi_e                  state;  // S, E or M for GrantData
    logic                   error;
    logic                   beat;
    logic                   last;
    logic [BEAT_BITS-1:0]   data;   // ReadData in [63:0]
  } l2_gnt_t;

  typedef enum logic [1:0] {
    ACK_GRANT     = 2'd0,  // Upgrade granted, state M
    ACK_WB_ACK    = 2'd1,  // WriteBack or Evict taken, id is the victim ID
    ACK_WRITE_ACK = 2'd2   // WriteNoSnoop done
  } l2_ack_op_e;

  // ACK in: always accepted, one message per cycle
  typedef struct packed {
    l2_ack_op_e             op;
    logic [TXN_ID_BITS-1:0] id;
    logic                   error;
  } l2_ack_in_t;

  // ACK out: GrantAck for the MSHR ID of a grant, always accepted
  typedef struct packed {logic [TXN_ID_BITS-1:0] id;} l2_ack_out_t;

  // ===========================================================================
  // Inside: allocation and flush
  // ===========================================================================
  // Merged flush: the ROB flush, or a kill of every uncommitted op
  typedef struct packed {
    logic     valid;
    rob_tag_t rob;    // kill this op and every younger one
  } flush_t;

  typedef struct packed {
    logic          valid;
    lq_tag_t       lq;
    sq_tag_t       sq;     // SQ tail at dispatch: older stores lie before it
    dispatch_uop_t uop;
  } lq_alloc_t;

  typedef struct packed {
    logic      valid;
    sq_tag_t   sq;
    uop_type_e uop_type;
    logic      rl;
    rob_tag_t  rob;
  } sq_alloc_t;

  // ===========================================================================
  // Inside: load pipe and load queue
  // ===========================================================================
  // Load entering S0 again from the LQ
  typedef struct packed {
    logic                 valid;
    lq_tag_t              lq;
    sq_tag_t              sq;
    rob_tag_t             rob;
    logic [PREG_BITS-1:0] dest;
    logic [XLEN-1:0]      vaddr;
    mem_size_e            size;
    logic                 sign;
    logic                 fp;
    logic                 exc;       // complete with this exception, skip the access
    exc_cause_e           cause;
    logic [XLEN-1:0]      tval;
    uop_type_e            uop_type;  // load, AMO, LR or SC
    logic                 done;      // result from the ROB head: complete with data
    logic                 wb;        // done: write the destination register
    logic [XLEN-1:0]      data;      // done: extended result
  } lq_replay_t;

  // Written by the pipe in S1: what a replay needs
  typedef struct packed {
    logic                 valid;
    lq_tag_t              lq;
    logic [PREG_BITS-1:0] dest;
    logic [XLEN-1:0]      vaddr;
    mem_size_e            size;
    logic                 sign;
    logic                 fp;
  } lq_issue_upd_t;

  // One access part: an 8-byte word and its byte mask
  typedef struct packed {
    logic                      valid;
    logic [WORD_ADDR_BITS-1:0] word;   // PA[43:3]
    logic [7:0]                mask;
  } mem_part_t;

  // Load in S2 with a translated address, for the store CAM window
  typedef struct packed {
    logic      valid;
    lq_tag_t   lq;
    rob_tag_t  rob;
    logic      part;   // second pass of a split load
    mem_part_t addr;
  } lq_probe_t;

  // Outcome of one pass, written by the pipe at the end of S3
  typedef struct packed {
    logic            valid;
    lq_tag_t         lq;
    logic            part;         // second pass of a split load
    mem_part_t       addr;
    wait_reason_e    wait_reason;  // WAIT_NONE: the pass finished
    logic [6:0]      wait_id;      // SQ index, walk ID or MSHR ID
    logic            completed;    // writeback and completion sent
    logic            exc;
    exc_cause_e      cause;
    logic [XLEN-1:0] tval;
    logic            fwd_valid;    // took bytes from the SQ
    sq_tag_t         fwd_oldest;   // oldest SQ store it took bytes from
    logic            read_memory;  // took bytes from the SB or the cache
    logic            io;           // WAIT_HEAD: an I/O load
  } lq_result_t;

  // ===========================================================================
  // Inside: store-address pipe, SQ and LQ search
  // ===========================================================================
  typedef struct packed {
    logic            valid;
    sq_tag_t         sq;
    rob_tag_t        rob;
    mem_part_t       part0;
    mem_part_t       part1;       // valid for an 8-byte-crossing store
    pma_attr_e       attr;
    logic            exc;
    exc_cause_e      cause;
    logic [XLEN-1:0] tval;
    logic            dirty_wait;  // translated, but D must be set once the store is oldest
    logic [XLEN-1:0] vaddr;       // first byte, for the re-issue
    mem_size_e       size;
  } sta_update_t;

  typedef struct packed {
    logic    valid;
    sq_tag_t sq;
  } sta_search_done_t;

  // ===========================================================================
  // Inside: forwarding from the SQ and the SB
  // ===========================================================================
  // Sent in S1; the PPN follows in S2
  typedef struct packed {
    logic                 valid;
    sq_tag_t              sq;          // stores before this tag are older
    logic [PAGE_BITS-4:0] word_off;    // PA[11:3]
    logic [7:0]           mask;
    logic                 pred_valid;  // load waits for this store's address
    sq_tag_t              pred_sq;
  } fwd_req_t;

  typedef struct packed {
    logic [7:0]      mask;        // bytes supplied
    logic [XLEN-1:0] data;        // supplied bytes in place
    fwd_block_e      block;
    sq_tag_t         block_sq;    // store the load waits on
    logic            src_valid;
    sq_tag_t         src_oldest;  // oldest store that supplied a byte
  } sq_fwd_rsp_t;

  typedef struct packed {
    logic [7:0]      mask;
    logic [XLEN-1:0] data;
  } sb_fwd_rsp_t;

  // Committed store moving from the SQ head into the SB
  typedef struct packed {
    logic            valid;
    mem_part_t       part0;
    mem_part_t       part1;
    logic [XLEN-1:0] data0;    // bytes in place within part0's word
    logic [XLEN-1:0] data1;
    pma_attr_e       attr;
    logic            barrier;  // release: do not merge across it
  } sq_commit_t;

  // ===========================================================================
  // Inside: translation ports
  // ===========================================================================
  // S1 lookup
  typedef struct packed {
    logic            valid;
    logic [XLEN-1:0] vaddr;
    access_e access;
    rob_tag_t        rob;    // a store-type walk only for the oldest op
    lq_tag_t         lq;
  } dtlb_req_t;

  typedef struct packed {
    logic hit;
    logic [PPN_BITS-1:0] ppn;  // 4 KiB frame of vaddr
    logic page_fault;
    logic access_fault;  // walker access fault
    logic miss;  // wait on walk_id, or on any walk if no_slot
    logic no_slot;
    logic [WALK_ID_BITS-1:0] walk_id;
    logic dirty_wait;  // store hit a page with D clear and is not the oldest op
  } dtlb_rsp_t;

  // S2 PMP and PMA check, result in S3
  typedef struct packed {
    logic               valid;
    logic [PA_BITS-1:0] paddr;  // first byte
    mem_size_e          size;
    access_e access;
  } pmp_req_t;

  typedef struct packed {
    logic      fault;
    pma_attr_e attr;
  } pmp_rsp_t;

  // A faulting walk is not kept in the DTLB, so its waiting loads take the
  // fault from this event
  typedef struct packed {
    logic                    valid;
    logic [WALK_ID_BITS-1:0] id;
    logic                    page_fault;
    logic                    access_fault;
  } walk_done_t;

  // ===========================================================================
  // Inside: data cache ports
  // ===========================================================================
  // S1 load read, ranked by the age of its LQ entry
  typedef struct packed {
    logic                    valid;
    logic [SET_BITS-1:0]     set;
    logic [DC_BANK_BITS-1:0] bank;
    lq_tag_t                 lq;
  } dc_load_req_t;

  // S2 result against the PPN given in S2
  typedef struct packed {
    logic                hit;
    logic [WAY_BITS-1:0] way;
    mesi_e               state;
    logic [XLEN-1:0]     data;
  } dc_load_rsp_t;

  // Fill beat straight into the reserved way
  typedef struct packed {
    logic                 valid;
    logic [SET_BITS-1:0]  set;
    logic [WAY_BITS-1:0]  way;
    logic                 beat;   // 0 writes banks 0 to 3, 1 writes banks 4 to 7
    logic [BEAT_BITS-1:0] data;
  } dc_fill_t;

  // Store-buffer drain: one word per bank the entry still needs
  typedef struct packed {
    logic [DC_BANKS-1:0]           valid;
    logic [SET_BITS-1:0]           set;
    logic [WAY_BITS-1:0]           way;
    logic [DC_BANKS-1:0][7:0]      mask;
    logic [DC_BANKS-1:0][XLEN-1:0] data;
    logic                          urgent;  // ranks above loads
    logic                          read;    // one bank, no write: return the word
  } dc_drain_req_t;

  // Word read by a drain request with read set
  typedef struct packed {
    logic            valid;
    logic [XLEN-1:0] data;
  } dc_drain_rdata_t;

  // A snoop found its line locked and will be retried
  typedef struct packed {
    logic                      valid;
    logic [LINE_ADDR_BITS-1:0] line;
  } lock_wait_t;

  typedef struct packed {
    logic                valid;
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
  } dc_lock_t;

  // Way of a line that a store-buffer entry holds and has not yet drained
  typedef struct packed {
    logic                valid;
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
  } sb_keep_t;

  // A coherence operation accepted in cycle h answers in h + COH_LATENCY
  localparam int unsigned COH_LATENCY = 3;

  typedef enum logic [2:0] {
    COH_PROBE      = 3'd0,  // look up the line, change nothing
    COH_SNP_SHARED = 3'd1,  // downgrade to S, data if M
    COH_SNP_INVAL  = 3'd2,  // invalidate, data if M
    COH_VICTIM     = 3'd3,  // choose a victim way by PLRU, capture and invalidate it
    COH_INSTALL    = 3'd4,  // write the tag row and state after the last fill beat
    COH_SET_STATE  = 3'd5   // change the state of a present line (Upgrade grant)
  } coh_op_e;

  typedef struct packed {
    logic                              valid;
    coh_op_e                           op;
    logic [MSHR_ID_BITS-1:0]           id;       // returned with the response
    logic [LINE_ADDR_BITS-1:0]         line;
    logic [WAY_BITS-1:0]               way;      // COH_INSTALL, COH_SET_STATE
    logic [MAX_WAYS-1:0] exclude;                // COH_VICTIM: reserved ways
    logic [MAX_WAYS-1:0]               waiting;  // COH_PROBE, COH_VICTIM: reserved, grant not in
    logic                              granted;  // COH_VICTIM: the requester's grant is in
    mesi_e                             state;    // COH_INSTALL, COH_SET_STATE
    logic [MAX_WAYS-1:0][TAG_BITS-1:0] row;      // COH_INSTALL: current tags of the set
  } coh_req_t;

  typedef struct packed {
    logic                              valid;
    coh_op_e                           op;
    logic [MSHR_ID_BITS-1:0]           id;
    logic                              retry;  // line locked or no victim way: send again
    logic                              hit;
    logic [WAY_BITS-1:0]               way;
    mesi_e                             state;  // state before the operation
    logic [TAG_BITS-1:0]               tag;    // victim tag
    logic [LINE_BYTES*8-1:0]           data;   // line when the old state was M
    logic [MAX_WAYS-1:0][TAG_BITS-1:0] row;    // COH_PROBE, COH_VICTIM: tags of the set
  } coh_rsp_t;

  typedef enum logic [0:0] {
    LINE_EVENT_INVAL     = 1'b0,  // snoop invalidation or eviction
    LINE_EVENT_DOWNGRADE = 1'b1   // M or E to S
  } line_event_e;

  typedef struct packed {
    logic                      valid;
    line_event_e               kind;
    logic [LINE_ADDR_BITS-1:0] line;
  } line_event_t;

  // ===========================================================================
  // Inside: MSHR ports
  // ===========================================================================
  typedef enum logic [1:0] {
    MISS_WAIT  = 2'd0,  // allocated or merged: wait on id
    MISS_FULL  = 2'd1,  // no MSHR: wait for any release
    MISS_RETRY = 2'd2   // set busy or fill finishing now: replay at once
  } miss_status_e;

  typedef struct packed {
    logic                      valid;
    logic [LINE_ADDR_BITS-1:0] line;
    lq_tag_t                   lq;
  } miss_req_t;

  // MISS_WAIT on an ID with its top bit set waits on a miss queue entry
  typedef struct packed {
    miss_status_e          status;
    logic [MSHR_ID_BITS:0] id;
  } miss_rsp_t;

  // Fill finished (or failed): wake loads waiting on id
  typedef struct packed {
    logic                      valid;
    logic [MSHR_ID_BITS-1:0]   id;
    logic                      error;
    logic [LINE_ADDR_BITS-1:0] line;
    mesi_e                     state;
    logic [WAY_BITS-1:0]       way;
  } mshr_wake_t;

  // A miss queue entry took an MSHR: loads waiting on the entry wait on id
  typedef struct packed {
    logic                    valid;
    logic [MSHR_ID_BITS-1:0] entry;
    logic [MSHR_ID_BITS-1:0] id;
  } miss_grant_t;

  // Ownership request of a store-buffer entry
  typedef struct packed {
    logic                      valid;
    logic [SB_IDX_BITS-1:0]    entry;
    logic [LINE_ADDR_BITS-1:0] line;
    logic                      head;   // oldest committed store: may use the reserved MSHR
  } own_req_t;

  typedef struct packed {
    logic                      valid;
    logic [SB_IDX_BITS-1:0]    entry;
    logic [LINE_ADDR_BITS-1:0] line;
    logic                      owned;  // line is M or E in way
    logic [WAY_BITS-1:0]       way;
    logic                      error;  // request refused by the L2
  } own_rsp_t;

  // Refused ownership grant, in the cycle of its bus_error_o pulse
  typedef struct packed {
    logic                      valid;
    logic [LINE_ADDR_BITS-1:0] line;
  } own_drop_t;

  typedef struct packed {
    logic               valid;
    logic [PA_BITS-1:0] addr;
  } bus_error_t;

  // ===========================================================================
  // Inside: ops at the ROB head (AMO, LR, SC, FENCE, I/O load)
  // ===========================================================================
  // LQ head entry, shown once it is the oldest uncommitted op and resolved
  typedef struct packed {
    logic                      valid;
    lq_tag_t                   lq;
    rob_tag_t                  rob;
    uop_type_e                 uop_type;
    amo_op_e                   amo_op;
    logic                      aq;
    logic                      rl;
    logic [3:0]                fence_pred;  // {I, O, R, W}, TSO already expanded
    logic [3:0]                fence_succ;
    logic                      io;          // I/O load
    logic [XLEN-1:0]           vaddr;
    logic [WORD_ADDR_BITS-1:0] word;        // PA[43:3]
    logic [7:0]                mask;
    mem_size_e                 size;
    logic                      sign;
    logic                      fp;
    logic [PREG_BITS-1:0]      dest;
    sq_tag_t                   sq;          // SQ tail at dispatch: an AMO's or SC's own entry
  } head_op_t;

  // Result of a head op, sent through a load pipe slot
  typedef struct packed {
    logic                 valid;
    lq_tag_t              lq;
    rob_tag_t             rob;
    logic [PREG_BITS-1:0] dest;
    logic                 wb;     // write the destination register
    logic [XLEN-1:0]      data;   // extended
    logic                 exc;
    exc_cause_e           cause;
    logic [XLEN-1:0]      tval;
  } head_result_t;

  // Oldest barrier not yet done: younger loads must not complete
  typedef struct packed {
    logic    valid;
    lq_tag_t lq;
  } lq_barrier_t;

  // ===========================================================================
  // Inside: store-set predictor
  // ===========================================================================
  // Store predicted for a dispatched load, at most two cycles after dispatch
  typedef struct packed {
    logic    valid;
    lq_tag_t lq;
    sq_tag_t sq;
  } mdp_pred_t;

  // Ordering violation between a load and a store
  typedef struct packed {
    logic    valid;
    lq_tag_t lq;
    sq_tag_t sq;
  } mdp_train_t;

  // Prediction of one LQ entry, looked up by the pipe in S0
  typedef struct packed {
    logic    valid;
    sq_tag_t sq;
  } store_pred_t;

  // ===========================================================================
  // Inside: uncached path
  // ===========================================================================
  typedef enum logic [0:0] {
    IO_READ  = 1'b0,
    IO_WRITE = 1'b1
  } io_op_e;

  // ReadNoSnoop or WriteNoSnoop, one in flight
  typedef struct packed {
    logic               valid;
    io_op_e             op;
    logic [PA_BITS-1:0] addr;   // first byte
    mem_size_e          size;
    logic [7:0]         mask;   // byte lanes of the word
    logic [XLEN-1:0]    data;   // bytes in place
  } io_req_t;

  // ReadData or WriteAck
  typedef struct packed {
    logic            valid;
    io_op_e          op;
    logic            error;
    logic [XLEN-1:0] data;   // ReadData bytes in place
  } io_rsp_t;

  // I/O store at the store-buffer head
  typedef struct packed {
    logic                      valid;
    logic [WORD_ADDR_BITS-1:0] word;
    logic [7:0]                mask;
    logic [XLEN-1:0]           data;
  } io_store_t;

  // ===========================================================================
  // tnl_pipe: stage records
  // ===========================================================================
  // One pass through the pipe. A head result makes no access and carries its
  // data in vaddr.
  typedef struct packed {
    logic                 valid;
    uop_type_e            uop;
    lq_tag_t              lq;
    sq_tag_t              sq;
    rob_tag_t             rob;
    logic [PREG_BITS-1:0] dest;
    logic [XLEN-1:0]      vaddr;       // address of this pass
    logic [2:0]           offset;      // byte offset in the first word
    mem_size_e            size;
    logic                 sign;
    logic                 fp;
    logic                 split;
    logic                 part;
    logic                 bounce;
    logic                 exc;
    exc_cause_e           cause;
    logic [XLEN-1:0]      tval;
    logic                 dirty_wait;
    logic                 done;        // head result
    logic                 wb;
  } pipe_pass_t;

  // Byte sources captured at the end of S2
  typedef struct packed {
    logic [7:0]      sq_mask;
    logic [XLEN-1:0] sq_data;
    logic [7:0]      sb_mask;
    logic [XLEN-1:0] sb_data;
    logic [XLEN-1:0] dc_data;
    logic            fwd_valid;
    sq_tag_t         fwd_oldest;
    logic            read_memory;
  } pipe_merge_t;

  // Outcome of S1 and S2, registered into S3
  typedef struct packed {
    pipe_pass_t          pass;
    logic                translated;
    wait_reason_e        wait_reason;
    logic [6:0]          wait_id;
    logic                miss;
    logic [PPN_BITS-1:0] ppn;
    pipe_merge_t         merge;
    logic                wake;
  } pipe_lookup_t;

  function automatic logic pipe_killed(logic valid, rob_tag_t rob, flush_t flush);
    return valid && flush.valid && !rob_older(rob, flush.rob);
  endfunction

  // Byte mask of one pass: the low word, or the high word of a split access
  function automatic logic [7:0] pipe_pass_mask(mem_size_e size, logic [2:0] offset, logic part);
    logic [15:0] mask;
    mask = size_mask(size, offset);
    return part ? mask[15:8] : mask[7:0];
  endfunction

  // AMO, LR and SC resolve their address in a load pipe and execute at the head
  function automatic logic pipe_head_op(uop_type_e uop);
    return uop inside {UOP_AMO, UOP_LR, UOP_SC};
  endfunction

  // Off the natural alignment of its size
  function automatic logic pipe_misaligned(logic [2:0] offset, mem_size_e size);
    logic [2:0] low;
    low = 3'((4'd1 << size) - 4'd1);
    return (offset & low) != 3'd0;
  endfunction

  // Atomics: tnl_amo, tnl_sq and tnl_sb
  // ===========================================================================
  // Address pass of an AMO or SC through the store-address pipe
  typedef struct packed {
    logic            valid;
    sq_tag_t         sq;
    rob_tag_t        rob;
    logic [XLEN-1:0] vaddr;
    mem_size_e       size;
  } amo_sta_req_t;

  // SQ head entry as the atomics unit sees it
  typedef struct packed {
    logic            valid;
    sq_tag_t         sq;
    logic            addr_done;   // address written and LQ searched, or a fault
    logic            data_valid;
    logic [XLEN-1:0] data;        // as issued, not shifted into lanes
    logic            exc;
    exc_cause_e      cause;
    logic [XLEN-1:0] tval;
  } sq_head_t;

  typedef enum logic [1:0] {
    ATOMIC_RMW   = 2'd0,  // AMO: read the word, then write the word sent back
    ATOMIC_READ  = 2'd1,  // LR: read the word only
    ATOMIC_WRITE = 2'd2   // SC that passed: write under the held line
  } atomic_kind_e;

  typedef struct packed {
    logic                      valid;
    atomic_kind_e              kind;
    logic [WORD_ADDR_BITS-1:0] word;
    logic [7:0]                mask;
    logic [XLEN-1:0]           data;   // ATOMIC_WRITE: bytes in place
    logic                      held;   // line held by amo_lock: no ownership request
    logic [WAY_BITS-1:0]       way;    // way of the held line
  } sb_atomic_req_t;

  typedef struct packed {
    logic                valid;
    logic                done;   // the entry has left: written, read-only, or refused
    logic                error;  // ownership refused by the L2
    logic [XLEN-1:0]     data;   // old word
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
  } sb_atomic_rsp_t;

  // New word of an AMO, same word and mask as its request
  typedef struct packed {
    logic            valid;
    logic [XLEN-1:0] data;
  } sb_atomic_write_t;

  typedef enum logic [3:0] {
    HEAD_IDLE       = 4'd0,
    HEAD_DRAIN      = 4'd1,   // waiting for the drain (and an LR for its line)
    HEAD_ADDRESS    = 4'd2,   // AMO or SC address pass requested
    HEAD_ADDR_WAIT  = 4'd3,   // waiting for the SQ head to show the pass done
    HEAD_ARM        = 4'd4,   // non-interruptible from here on
    HEAD_SEND       = 4'd5,
    HEAD_READ_WAIT  = 4'd6,
    HEAD_WRITE      = 4'd8,
    HEAD_WRITE_WAIT = 4'd9,
    HEAD_RESULT     = 4'd10,
    HEAD_COMMIT     = 4'd11
  } head_state_e;

endpackage
