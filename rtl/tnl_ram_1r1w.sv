// =============================================================================
// tnl_ram_1r1w.sv : one-read one-write RAM wrapper with bit mask
// =============================================================================

module tnl_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wmask_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;

  if (DEPTH == MACRO_DEPTH && WIDTH == MACRO_WIDTH) begin : g_macro
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (waddr_i),
        .wmask_in (wmask_i),
        .wdata_in (wdata_i)
    );
  end else begin : g_flops
    // Proof-size arrays: read returns the old word on a same-row write
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_q <= mem_q[raddr_i];
      end
      if (write_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
