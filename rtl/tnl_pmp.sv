// =============================================================================
// tnl_pmp.sv : PMP and PMA check for one port
// =============================================================================

`include "tnl_assert.svh"

// Assertions disable on rst_ni, which Verilator counts as a synchronous use
// of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module tnl_pmp
  import tnl_pkg::*;
#(
    parameter  int unsigned PMP_ENTRIES = DEF_PMP_ENTRIES,
    parameter  int unsigned PMA_REGIONS = DEF_PMA_REGIONS,
    localparam int unsigned PMP_SLOTS   = (PMP_ENTRIES == 0) ? 1 : PMP_ENTRIES
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  priv_e                                            priv_i,
    input  pmp_cfg_t    [  PMP_SLOTS-1:0]                    pmp_cfg_i,
    input  logic        [  PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr_i,
    input  pma_region_t [PMA_REGIONS-1:0]                    pma_i,
    input  pmp_req_t                                         req_i,
    output pmp_rsp_t                                         rsp_o
);

  localparam logic [1:0] PMP_OFF = 2'd0;
  localparam logic [1:0] PMP_TOR = 2'd1;
  localparam logic [1:0] PMP_NA4 = 2'd2;
  localparam logic [1:0] PMP_NAPOT = 2'd3;

  // ===========================================================================
  // S2: byte range and compares
  // ===========================================================================
  logic                     last_upper;
  logic [PMP_ADDR_BITS-1:0] first_granule;
  logic [PMP_ADDR_BITS-1:0] last_granule;

  // The range is clipped to the 8-byte word of the first byte
  always_comb begin
    case (req_i.size)
      SIZE_1:  last_upper = req_i.paddr[2];
      SIZE_2:  last_upper = req_i.paddr[2] || (req_i.paddr[1:0] == 2'd3);
      SIZE_4:  last_upper = req_i.paddr[2] || (req_i.paddr[1:0] != 2'd0);
      default: last_upper = 1'b1;
    endcase
  end

  assign first_granule = req_i.paddr[PA_BITS-1:2];
  assign last_granule  = {req_i.paddr[PA_BITS-1:3], last_upper};

  logic [PMP_SLOTS-1:0] first_ge_d;
  logic [PMP_SLOTS-1:0] last_ge_d;
  logic [PMP_SLOTS-1:0] first_napot_d;
  logic [PMP_SLOTS-1:0] last_napot_d;
  logic [PMP_SLOTS-1:0] first_ge_q;
  logic [PMP_SLOTS-1:0] last_ge_q;
  logic [PMP_SLOTS-1:0] first_napot_q;
  logic [PMP_SLOTS-1:0] last_napot_q;

  for (genvar i = 0; i < PMP_SLOTS; i++) begin : g_pmp_compare
    logic [PMP_ADDR_BITS-1:0] care;

    // NAPOT ignores the trailing ones of pmpaddr and the zero above them
    always_comb begin
      logic ones_below;
      care       = '1;
      ones_below = 1'b1;
      if (pmp_cfg_i[i].mode == PMP_NAPOT) begin
        care[0] = 1'b0;
        for (int b = 1; b < PMP_ADDR_BITS; b++) begin
          ones_below = ones_below && pmp_addr_i[i][b-1];
          care[b]    = !ones_below;
        end
      end
    end

    assign first_ge_d[i]    = first_granule >= pmp_addr_i[i];
    assign last_ge_d[i]     = last_granule >= pmp_addr_i[i];
    assign first_napot_d[i] = ((first_granule ^ pmp_addr_i[i]) & care) == '0;
    assign last_napot_d[i]  = ((last_granule ^ pmp_addr_i[i]) & care) == '0;
  end

  logic [PMA_REGIONS-1:0] pma_hit_d;
  logic [PMA_REGIONS-1:0] pma_hit_q;

  for (genvar r = 0; r < PMA_REGIONS; r++) begin : g_pma_compare
    assign pma_hit_d[r] = pma_i[r].valid
        && (((req_i.paddr[PA_BITS-1:PAGE_BITS] ^ pma_i[r].base) & pma_i[r].mask) == '0);
  end

  access_e access_q;
  logic    valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      access_q      <= ACCESS_LOAD;
      first_ge_q    <= '0;
      last_ge_q     <= '0;
      first_napot_q <= '0;
      last_napot_q  <= '0;
      pma_hit_q     <= '0;
    end else begin
      valid_q       <= req_i.valid;
      access_q      <= req_i.access;
      first_ge_q    <= first_ge_d;
      last_ge_q     <= last_ge_d;
      first_napot_q <= first_napot_d;
      last_napot_q  <= last_napot_d;
      pma_hit_q     <= pma_hit_d;
    end
  end

  // ===========================================================================
  // S3: priority and permission
  // ===========================================================================
  logic [PMP_SLOTS-1:0] first_in;
  logic [PMP_SLOTS-1:0] last_in;

  for (genvar i = 0; i < PMP_SLOTS; i++) begin : g_pmp_match
    logic first_above;
    logic last_above;

    if (i == 0) begin : g_base
      assign first_above = 1'b1;
      assign last_above  = 1'b1;
    end else begin : g_prev
      assign first_above = first_ge_q[i-1];
      assign last_above  = last_ge_q[i-1];
    end

    always_comb begin
      case (pmp_cfg_i[i].mode)
        PMP_TOR: begin
          first_in[i] = first_above && !first_ge_q[i];
          last_in[i]  = last_above && !last_ge_q[i];
        end
        PMP_NA4, PMP_NAPOT: begin
          first_in[i] = first_napot_q[i];
          last_in[i]  = last_napot_q[i];
        end
        default: begin
          first_in[i] = 1'b0;
          last_in[i]  = 1'b0;
        end
      endcase
    end
  end

  // The lowest-numbered matching entry decides. Neighbouring ranges of
  // entries are merged in pairs, the lower range deciding wherever it
  // matches, so the verdict passes log2(PMP_ENTRIES) muxes rather than a
  // chain of one per entry.
  logic pmp_fault;

  if (PMP_ENTRIES == 0) begin : g_no_pmp
    assign pmp_fault = 1'b0;

    logic unused_pmp;
    assign unused_pmp = ^{first_in, last_in, priv_i, access_q, pmp_cfg_i};
  end else begin : g_pmp
    logic [PMP_ENTRIES-1:0] entry_match;
    logic [PMP_ENTRIES-1:0] entry_fault;

    for (genvar i = 0; i < PMP_ENTRIES; i++) begin : g_verdict
      logic machine_free;
      logic allowed;

      assign machine_free = (priv_i == PRIV_M) && !pmp_cfg_i[i].lock;

      always_comb begin
        case (access_q)
          ACCESS_LOAD:  allowed = pmp_cfg_i[i].r;
          ACCESS_STORE: allowed = pmp_cfg_i[i].w;
          default:      allowed = pmp_cfg_i[i].r && pmp_cfg_i[i].w;
        endcase
      end

      assign entry_match[i] = first_in[i] || last_in[i];
      assign entry_fault[i] = !(first_in[i] && last_in[i]) || (!machine_free && !allowed);
    end

    always_comb begin
      logic [PMP_ENTRIES-1:0] range_match;
      logic [PMP_ENTRIES-1:0] range_fault;

      range_match = entry_match;
      range_fault = entry_fault;
      for (int unsigned width = 1; width < PMP_ENTRIES; width = 2 * width) begin
        for (int unsigned low = 0; low + width < PMP_ENTRIES; low = low + 2 * width) begin
          range_fault[low] = range_match[low] ? range_fault[low] : range_fault[low+width];
          range_match[low] = range_match[low] || range_match[low+width];
        end
      end
      pmp_fault = range_match[0] ? range_fault[0] : (priv_i != PRIV_M);
    end
  end

  // Lowest-numbered matching region. PMA_NONE is zero, so the attribute of
  // the one region picked is OR-ed out of the others.
  pma_attr_e attr;
  logic [PMA_REGIONS-1:0] region_first;

  for (genvar r = 0; r < PMA_REGIONS; r++) begin : g_region_first
    if (r == 0) begin : g_lowest
      assign region_first[r] = pma_hit_q[r];
    end else begin : g_above
      assign region_first[r] = pma_hit_q[r] && (pma_hit_q[r-1:0] == '0);
    end
  end

  always_comb begin
    attr = PMA_NONE;
    for (int r = 0; r < PMA_REGIONS; r++) begin
      attr = pma_attr_e'(attr | ({$bits(pma_attr_e){region_first[r]}} & pma_i[r].attr));
    end
  end

  assign rsp_o.fault = valid_q && pmp_fault;
  assign rsp_o.attr  = valid_q ? attr : PMA_NONE;

  `TNL_ASSERT_KNOWN(rsp_known, rsp_o)

  logic unused_cfg;
  assign unused_cfg = ^{pmp_cfg_i[0].reserved, pmp_cfg_i[0].x, PMP_OFF};

endmodule
// verilator lint_on SYNCASYNCNET
