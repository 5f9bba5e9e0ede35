// =============================================================================
// sl_ram_1rw.sv: single-port RAM, behavioural model
// =============================================================================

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

  `include "sl_assert.svh"

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned MacroBits = 4096;

  // Arrays above MacroBits go to RAM macros in synthesis and layout
`ifdef SL_RAM_MACROS
  localparam bit MacrosOn = 1'b1;
`else
  localparam bit MacrosOn = 1'b0;
`endif
  localparam bit UseMacros = MacrosOn && (Width * Depth > MacroBits);

  if (UseMacros) begin : g_macro
    sl_ram_macro_1rw #(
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

    // Storage and read port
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

  // Assertions
  `SL_ASSERT_KNOWN(ReqKnown, req_i, clk_i, 1'b1)
  `SL_ASSERT(WeKnown, req_i |-> !$isunknown(we_i), clk_i, 1'b1)
  `SL_ASSERT(AddrKnown, req_i |-> !$isunknown(addr_i), clk_i, 1'b1)
  `SL_ASSERT(AddrInRange, req_i |-> ({1'b0, addr_i} < (AddrW + 1)'(Depth)), clk_i, 1'b1)

endmodule
