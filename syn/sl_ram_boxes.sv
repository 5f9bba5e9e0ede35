// =============================================================================
// sl_ram_boxes.sv: port-only RAM boxes for the list of RAM shapes
// =============================================================================

module sl_ram_1rw_macro #(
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
endmodule

module sl_ram_1r1w_macro #(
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
endmodule
