// =============================================================================
// sl_ram_1r1w.sv: two-port RAM, behavioural model
// =============================================================================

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
    sl_ram_macro_1r1w #(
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

    // Write port
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read port
    // A read of the address being written returns X in simulation, as the
    // macros do not define it. Callers forward the write data themselves.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
`ifndef SYNTHESIS
        if (we_i && (waddr_i == raddr_i)) begin
          rdata_q <= 'x;
        end else begin
          rdata_q <= mem_q[raddr_i];
        end
`else
        rdata_q <= mem_q[raddr_i];
`endif
      end
    end

    assign rdata_o = rdata_q;
  end

  // Assertions
  `SL_ASSERT_KNOWN(WeKnown, we_i, clk_i, 1'b1)
  `SL_ASSERT_KNOWN(ReKnown, re_i, clk_i, 1'b1)
  `SL_ASSERT(WaddrKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `SL_ASSERT(RaddrKnown, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `SL_ASSERT(WaddrInRange, we_i |-> ({1'b0, waddr_i} < (AddrW + 1)'(Depth)), clk_i, 1'b1)
  `SL_ASSERT(RaddrInRange, re_i |-> ({1'b0, raddr_i} < (AddrW + 1)'(Depth)), clk_i, 1'b1)

endmodule
