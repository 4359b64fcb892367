// =============================================================================
// tnl_ram_1rw.sv : one-port RAM wrapper, ASAP7 macro or flops
// =============================================================================

module tnl_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  localparam int unsigned TAG_MACRO_DEPTH = 64;
  localparam int unsigned TAG_MACRO_WIDTH = 256;
  localparam int unsigned SSIT_MACRO_DEPTH = 256;
  localparam int unsigned SSIT_MACRO_WIDTH = 32;
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  // A shallower array too large for flops (a tag array with fewer than 64
  // sets) uses the low rows of the 64-row macro
  localparam bit USE_TAG_MACRO = (DEPTH <= TAG_MACRO_DEPTH) && (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam bit USE_SSIT_MACRO = (DEPTH == SSIT_MACRO_DEPTH) && (DEPTH * WIDTH > FLOP_MAX_BITS);

  if (USE_TAG_MACRO || USE_SSIT_MACRO) begin : g_macro
    localparam int unsigned SLICE_WIDTH = USE_TAG_MACRO ? TAG_MACRO_WIDTH : SSIT_MACRO_WIDTH;
    localparam int unsigned SLICES = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;
    localparam int unsigned PAD_WIDTH = SLICES * SLICE_WIDTH;

    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_pad;

    localparam int unsigned MACRO_ADDR_BITS = USE_TAG_MACRO ? $clog2(
        TAG_MACRO_DEPTH
    ) : $clog2(
        SSIT_MACRO_DEPTH
    );

    logic [MACRO_ADDR_BITS-1:0] macro_addr;
    logic                       unused_pad;

    assign macro_addr = MACRO_ADDR_BITS'(addr_i);
    assign wdata_pad  = PAD_WIDTH'(wdata_i);
    assign rdata_o    = rdata_pad[WIDTH-1:0];
    assign unused_pad = ^rdata_pad;

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      if (USE_TAG_MACRO) begin : g_tag
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (enable_i),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[slice*SLICE_WIDTH+:SLICE_WIDTH]),
            .rd_out (rdata_pad[slice*SLICE_WIDTH+:SLICE_WIDTH])
        );
      end else begin : g_ssit
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (enable_i),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[slice*SLICE_WIDTH+:SLICE_WIDTH]),
            .rd_out (rdata_pad[slice*SLICE_WIDTH+:SLICE_WIDTH])
        );
      end
    end
  end else begin : g_flops
    // Small arrays only: the flow refuses memories over FLOP_MAX_BITS
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

`ifndef SYNTHESIS
    initial begin
      assert (DEPTH * WIDTH <= FLOP_MAX_BITS)
      else $fatal(1, "%m: %0dx%0d has no macro and is too large for flops", DEPTH, WIDTH);
    end
`endif
  end

  logic unused_addr;
  assign unused_addr = ^addr_i[ADDR_BITS-1:0];

endmodule
