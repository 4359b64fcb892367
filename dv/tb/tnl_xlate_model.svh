// =============================================================================
// tnl_xlate_model.svh : Sv39 page tables, PMP and PMA of the testbench
// =============================================================================

typedef struct packed {
  logic                v;
  logic                r;
  logic                w;
  logic                x;
  logic                u;
  logic                g;
  logic                a;
  logic                d;
  logic                access_fault;
  logic [PPN_BITS-1:0] ppn;
} tb_pte_t;

typedef struct {
  bit                 page_fault;
  bit                 access_fault;
  logic [PA_BITS-1:0] paddr;
  pma_attr_e          attr;
} tb_xlate_t;

// Leaf PTEs of one root, by level
class tnl_page_table;
  tb_pte_t leaf[3][int unsigned];
endclass

class tnl_xlate_model;

  // ===========================================================================
  // Translation state driven onto the top
  // ===========================================================================
  satp_t       satp;
  priv_e       priv = PRIV_M;
  bit          mxr;
  bit          sum;
  pmp_cfg_t    pmp_cfg[64];
  logic [PMP_ADDR_BITS-1:0] pmp_addr[64];
  pma_region_t pma[16];
  int unsigned pmp_entries;
  int unsigned pma_regions;

  // ===========================================================================
  // Leaf PTEs by level, keyed by the VPN bits above the page
  // ===========================================================================
  // Level 2 is keyed by VPN[26:18], level 1 by VPN[26:9], level 0 by VPN.
  tb_pte_t leaf[3][int unsigned];

  // Tables of the roots not in use, by root PPN
  tnl_page_table other_roots[longint unsigned];

  function new(int unsigned pmp_entries, int unsigned pma_regions);
    this.pmp_entries = pmp_entries;
    this.pma_regions = pma_regions;
    satp = '0;
    for (int i = 0; i < 64; i++) begin
      pmp_cfg[i]  = '0;
      pmp_addr[i] = '0;
    end
    for (int i = 0; i < 16; i++) pma[i] = '0;
  endfunction

  // ===========================================================================
  // Configuration helpers
  // ===========================================================================
  function void set_pma(int index, logic [PA_BITS-1:0] base, int unsigned size_log2, pma_attr_e attr);
    pma[index].valid = 1'b1;
    pma[index].base  = base[PA_BITS-1:PAGE_BITS];
    pma[index].mask  = ~((32'd1 << (size_log2 - PAGE_BITS)) - 1);
    pma[index].attr  = attr;
  endfunction

  function void set_pmp_napot(int index, logic [PA_BITS-1:0] base, int unsigned size_log2, bit r, bit w);
    pmp_cfg[index]      = '0;
    pmp_cfg[index].mode = 2'd3;
    pmp_cfg[index].r    = r;
    pmp_cfg[index].w    = w;
    pmp_addr[index]     = (base >> 2) | ((42'd1 << (size_log2 - 3)) - 1);
  endfunction

  function void set_pmp_tor(int index, logic [PA_BITS-1:0] top, bit r, bit w);
    pmp_cfg[index]      = '0;
    pmp_cfg[index].mode = 2'd1;
    pmp_cfg[index].r    = r;
    pmp_cfg[index].w    = w;
    pmp_cfg[index].x    = 1'b1;
    pmp_addr[index]     = top >> 2;
  endfunction

  // NAPOT with every address bit set covers the whole physical space
  function void set_pmp_all(int index, bit r, bit w);
    pmp_cfg[index]      = '0;
    pmp_cfg[index].mode = 2'd3;
    pmp_cfg[index].r    = r;
    pmp_cfg[index].w    = w;
    pmp_cfg[index].x    = 1'b1;
    pmp_addr[index]     = '1;
  endfunction

  // Default memory map: 256 MiB of memory at 0x8000_0000, I/O at 0x1000_0000
  function void default_map();
    set_pma(0, 44'h0_8000_0000, 28, PMA_MEM);
    set_pma(1, 44'h0_1000_0000, 28, PMA_IO);
    if (pmp_entries > 0) set_pmp_tor(0, 44'hf_ffff_ffff_fc, 1'b1, 1'b1);
  endfunction

  function void set_bare_machine();
    satp = '0;
    priv = PRIV_M;
  endfunction

  function void set_sv39(logic [ASID_BITS-1:0] asid, priv_e mode);
    satp.mode = 4'd8;
    satp.asid = asid;
    satp.ppn  = 44'h8_0000;
    priv      = mode;
  endfunction

  // A new root brings in its own tables, empty on first use, and puts the
  // current ones aside under the old root
  function void set_satp(satp_t value);
    if (value.ppn != satp.ppn) begin
      tnl_page_table kept = new();
      for (int level = 0; level < 3; level++) kept.leaf[level] = leaf[level];
      other_roots[longint'(satp.ppn)] = kept;
      for (int level = 0; level < 3; level++) leaf[level].delete();
      if (other_roots.exists(longint'(value.ppn))) begin
        for (int level = 0; level < 3; level++) leaf[level] = other_roots[longint'(value.ppn)].leaf[level];
        other_roots.delete(longint'(value.ppn));
      end
    end
    satp = value;
  endfunction

  function void map_page(int level, logic [XLEN-1:0] vaddr, logic [PA_BITS-1:0] paddr,
                         bit r = 1, bit w = 1, bit u = 0, bit a = 1, bit d = 1, bit g = 0);
    tb_pte_t pte;
    pte = '0;
    pte.v = 1'b1;
    pte.r = r;
    pte.w = w;
    pte.u = u;
    pte.a = a;
    pte.d = d;
    pte.g = g;
    pte.ppn = paddr[PA_BITS-1:PAGE_BITS];
    leaf[level][leaf_key(level, vaddr[38:12])] = pte;
  endfunction

  function void set_leaf(int level, logic [XLEN-1:0] vaddr, tb_pte_t pte);
    leaf[level][leaf_key(level, vaddr[38:12])] = pte;
  endfunction

  function void unmap_page(int level, logic [XLEN-1:0] vaddr);
    int unsigned key = leaf_key(level, vaddr[38:12]);
    if (leaf[level].exists(key)) leaf[level].delete(key);
  endfunction

  static function int unsigned leaf_key(int level, logic [VPN_BITS-1:0] vpn);
    case (level)
      2:       return vpn[26:18];
      1:       return vpn[26:9];
      default: return vpn;
    endcase
  endfunction

  // ===========================================================================
  // Walk: the leaf for a VPN, with structural faults only
  // ===========================================================================
  function bit find_leaf(logic [VPN_BITS-1:0] vpn, output tb_pte_t pte, output int level);
    pte   = '0;
    level = 0;
    for (int lvl = 2; lvl >= 0; lvl--) begin
      int unsigned key = leaf_key(lvl, vpn);
      if (leaf[lvl].exists(key)) begin
        pte   = leaf[lvl][key];
        level = lvl;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A walk fails without a leaf, with an invalid or reserved leaf, or with a
  // misaligned superpage
  function bit walk_faults(bit found, tb_pte_t pte, int level);
    if (!found || !pte.v) return 1'b1;
    if (pte.w && !pte.r) return 1'b1;
    if (level == 1 && pte.ppn[8:0] != 0) return 1'b1;
    if (level == 2 && pte.ppn[17:0] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function logic [PA_BITS-1:0] leaf_paddr(tb_pte_t pte, int level, logic [XLEN-1:0] vaddr);
    case (level)
      2:       return {pte.ppn[31:18], vaddr[29:0]};
      1:       return {pte.ppn[31:9], vaddr[20:0]};
      default: return {pte.ppn, vaddr[11:0]};
    endcase
  endfunction

  // ===========================================================================
  // PMP and PMA on a physical range
  // ===========================================================================
  function bit pmp_entry_match(int index, logic [PA_BITS-1:0] paddr);
    logic [PA_BITS+1:0] low;
    logic [PA_BITS+1:0] high;
    logic [PA_BITS+1:0] address;
    int                 ones;
    address = {2'b00, paddr};
    case (pmp_cfg[index].mode)
      2'd1: begin
        low  = (index == 0) ? '0 : {pmp_addr[index-1], 2'b00};
        high = {pmp_addr[index], 2'b00};
        return address >= low && address < high;
      end
      2'd2: begin
        low = {pmp_addr[index], 2'b00};
        return address >= low && address < low + 4;
      end
      2'd3: begin
        ones = 0;
        while (ones < PMP_ADDR_BITS && pmp_addr[index][ones]) ones++;
        if (ones >= PMP_ADDR_BITS) return 1'b1;
        low  = {pmp_addr[index], 2'b00} & ~((46'd1 << (ones + 3)) - 1);
        high = low + (46'd1 << (ones + 3));
        return address >= low && address < high;
      end
      default: return 1'b0;
    endcase
  endfunction

  function bit pmp_denies(logic [PA_BITS-1:0] paddr, int unsigned bytes, bit is_store);
    for (int index = 0; index < int'(pmp_entries); index++) begin
      int matched = 0;
      for (int i = 0; i < int'(bytes); i++) matched += pmp_entry_match(index, paddr + i);
      if (matched == 0) continue;
      if (matched != int'(bytes)) return 1'b1;
      if (priv == PRIV_M && !pmp_cfg[index].lock) return 1'b0;
      return is_store ? !pmp_cfg[index].w : !pmp_cfg[index].r;
    end
    return (priv != PRIV_M) && (pmp_entries > 0);
  endfunction

  function pma_attr_e pma_attr(logic [PA_BITS-1:0] paddr);
    for (int index = 0; index < int'(pma_regions); index++) begin
      if (pma[index].valid && (((paddr[PA_BITS-1:PAGE_BITS] ^ pma[index].base) & pma[index].mask) == 0)) begin
        return pma[index].attr;
      end
    end
    return PMA_NONE;
  endfunction

  // ===========================================================================
  // Translate one part (bytes inside one 8-byte word)
  // ===========================================================================
  function tb_xlate_t translate(logic [XLEN-1:0] vaddr, int unsigned bytes, bit is_store, bit needs_read = 0);
    tb_xlate_t result;
    tb_pte_t   pte;
    int        level;
    bit        found;
    result.page_fault   = 1'b0;
    result.access_fault = 1'b0;
    result.paddr        = '0;
    result.attr         = PMA_NONE;
    if (satp.mode == 4'd8 && priv != PRIV_M) begin
      if (vaddr[63:39] != {25{vaddr[38]}}) begin
        result.page_fault = 1'b1;
        return result;
      end
      found = find_leaf(vaddr[38:12], pte, level);
      if (walk_faults(found, pte, level)) begin
        result.page_fault = 1'b1;
        return result;
      end
      if (pte.access_fault) begin
        result.access_fault = 1'b1;
        return result;
      end
      if (priv == PRIV_U && !pte.u) result.page_fault = 1'b1;
      if (priv == PRIV_S && pte.u && !sum) result.page_fault = 1'b1;
      if (is_store && !pte.w) result.page_fault = 1'b1;
      if ((!is_store || needs_read) && !(pte.r || (pte.x && mxr))) result.page_fault = 1'b1;
      if (result.page_fault) return result;
      result.paddr = leaf_paddr(pte, level, vaddr);
    end else begin
      if (vaddr[63:44] != 0) begin
        result.access_fault = 1'b1;
        return result;
      end
      result.paddr = vaddr[PA_BITS-1:0];
    end
    result.attr = pma_attr(result.paddr);
    if (result.attr == PMA_NONE) result.access_fault = 1'b1;
    if (pmp_denies(result.paddr, bytes, is_store)) result.access_fault = 1'b1;
    return result;
  endfunction

  // Whole access: parts at 8-byte boundaries, first faulting part reported
  function void translate_op(tnl_op op);
    logic [XLEN-1:0] part_vaddr[2];
    int unsigned     part_bytes[2];
    int unsigned     parts;
    int unsigned     total;
    int unsigned     filled;
    tb_xlate_t       result;
    bit              store_like;
    total   = op.size_bytes();
    op.bytes = total;
    part_vaddr[0] = op.vaddr;
    if (int'(op.vaddr[2:0]) + int'(total) > 8) begin
      parts         = 2;
      part_bytes[0] = 8 - op.vaddr[2:0];
      part_bytes[1] = total - part_bytes[0];
      part_vaddr[1] = {op.vaddr[XLEN-1:3] + 1'b1, 3'b000};
    end else begin
      parts         = 1;
      part_bytes[0] = total;
      part_bytes[1] = 0;
      part_vaddr[1] = '0;
    end
    op.split             = (parts == 2);
    op.second_part_vaddr = part_vaddr[1];
    op.exp_exc           = 1'b0;
    op.exp_cause         = EXC_LOAD_ACCESS;
    op.exp_tval          = '0;
    op.io                = 1'b0;
    if (op.kind == UOP_FENCE) return;
    store_like = op.store_like();

    // Atomics must be naturally aligned
    if (op.kind != UOP_LOAD && op.kind != UOP_STORE && (op.vaddr & (total - 1)) != 0) begin
      op.exp_exc   = 1'b1;
      op.exp_tval  = op.vaddr;
      op.exp_cause = (op.kind == UOP_LR) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      return;
    end

    filled = 0;
    for (int part = 0; part < int'(parts); part++) begin
      result = translate(part_vaddr[part], part_bytes[part], store_like, op.kind == UOP_AMO);
      if (result.page_fault || result.access_fault) begin
        op.exp_exc   = 1'b1;
        op.exp_tval  = part_vaddr[part];
        if (result.page_fault) op.exp_cause = store_like ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
        else op.exp_cause = store_like ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
        return;
      end
      // I/O: plain and naturally aligned accesses only
      if (result.attr == PMA_IO) begin
        if (!(op.kind inside {UOP_LOAD, UOP_STORE}) || (op.vaddr & (total - 1)) != 0 || parts == 2) begin
          op.exp_exc   = 1'b1;
          op.exp_tval  = part_vaddr[part];
          op.exp_cause = store_like ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
          return;
        end
        op.io = 1'b1;
      end
      for (int i = 0; i < int'(part_bytes[part]); i++) begin
        op.byte_paddr[filled] = result.paddr + i;
        filled++;
      end
    end
  endfunction

endclass
