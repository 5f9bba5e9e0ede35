// =============================================================================
// sl_ram_view.sv: synthesis view of the RAM wrappers
// =============================================================================

// Arrays above MacroBits go to a RAM box, which synthesis times by the Liberty
// model of the ASAP7 macros. Smaller arrays keep the flop array of the wrapper.

// -----------------------------------------------------------------------------
// Single-port RAM
// -----------------------------------------------------------------------------

module sl_ram_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned MacroBits = 4096;

  if (Width * Depth > MacroBits) begin : g_macro
    sl_ram_1rw_macro #(
        .Width(Width),
        .Depth(Depth)
    ) u_macro (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule

// -----------------------------------------------------------------------------
// Two-port RAM
// -----------------------------------------------------------------------------

module sl_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned MacroBits = 4096;

  if (Width * Depth > MacroBits) begin : g_macro
    sl_ram_1r1w_macro #(
        .Width(Width),
        .Depth(Depth)
    ) u_macro (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
