// =============================================================================
// sl_buf_banks.sv: cell data and link RAM banks
// =============================================================================

module sl_buf_banks
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_n_i,
    input  sl_buf_rd_req_t                       rd_req_i,
    input  sl_buf_wr_req_t                       wr_req_i,
    input  sl_buf_walk_req_t                     walk_req_i  [NumWalkPorts],
    output logic              [NumWalkPorts-1:0] walk_grant_o,
    output sl_buf_rd_resp_t                      rd_resp_o,
    output sl_buf_walk_resp_t                    walk_resp_o [NumWalkPorts]
);

  `include "sl_assert.svh"

  localparam int unsigned LinkW = $bits(sl_link_t);

  // ===========================================================================
  // Request registers
  // ===========================================================================

  logic                    rd_valid_q;
  logic     [    CtxW-1:0] rd_ctx_q;
  logic     [   CellW-1:0] rd_cell_q;
  logic                    wr_valid_q;
  logic     [   CellW-1:0] wr_cell_q;
  logic     [CellBits-1:0] wr_data_q;
  sl_link_t                wr_link_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_req_i.valid;
      wr_valid_q <= wr_req_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_i.valid) begin
      rd_ctx_q  <= rd_req_i.ctx;
      rd_cell_q <= rd_req_i.index;
    end
    if (wr_req_i.valid) begin
      wr_cell_q <= wr_req_i.index;
      wr_data_q <= wr_req_i.data;
      wr_link_q <= wr_req_i.link;
    end
  end

  // ===========================================================================
  // Walker grants
  // ===========================================================================

  // Link reads of the walker go only to banks that the cell read and the cell
  // write leave idle in this cycle.
  for (genvar p = 0; p < NumWalkPorts; p++) begin : g_grant
    logic rd_clash;
    logic wr_clash;
    assign rd_clash = rd_valid_q && bank_of(rd_cell_q) == bank_of(walk_req_i[p].index);
    assign wr_clash = wr_valid_q && bank_of(wr_cell_q) == bank_of(walk_req_i[p].index);
    assign walk_grant_o[p] = walk_req_i[p].valid && !rd_clash && !wr_clash;
  end

  // ===========================================================================
  // Bank array
  // ===========================================================================

  logic     [CellBits-1:0] data_rdata[NumBanks];
  sl_link_t                link_rdata[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic                    rd_hit;
    logic                    wr_hit;
    logic [NumWalkPorts-1:0] walk_hit;
    logic [        RowW-1:0] data_addr;
    logic [        RowW-1:0] link_addr;
    logic [       LinkW-1:0] link_word;

    assign rd_hit = rd_valid_q && bank_of(rd_cell_q) == BankW'(b);
    assign wr_hit = wr_valid_q && bank_of(wr_cell_q) == BankW'(b);
    for (genvar p = 0; p < NumWalkPorts; p++) begin : g_walk_hit
      assign walk_hit[p] = walk_grant_o[p] && bank_of(walk_req_i[p].index) == BankW'(b);
    end

    assign data_addr = rd_hit ? row_of(rd_cell_q) : row_of(wr_cell_q);

    always_comb begin
      link_addr = row_of(wr_cell_q);
      if (rd_hit) begin
        link_addr = row_of(rd_cell_q);
      end else if (!wr_hit) begin
        for (int p = NumWalkPorts - 1; p >= 0; p--) begin
          if (walk_hit[p]) begin
            link_addr = row_of(walk_req_i[p].index);
          end
        end
      end
    end

    sl_ram_1rw #(
        .Width(CellBits),
        .Depth(CellsPerBank)
    ) u_data (
        .clk_i  (clk_i),
        .req_i  (rd_hit || wr_hit),
        .we_i   (wr_hit),
        .addr_i (data_addr),
        .wdata_i(wr_data_q),
        .rdata_o(data_rdata[b])
    );

    sl_ram_1rw #(
        .Width(LinkW),
        .Depth(CellsPerBank)
    ) u_link (
        .clk_i  (clk_i),
        .req_i  (rd_hit || wr_hit || (|walk_hit)),
        .we_i   (wr_hit),
        .addr_i (link_addr),
        .wdata_i(wr_link_q),
        .rdata_o(link_word)
    );

    assign link_rdata[b] = sl_link_t'(link_word);

`ifndef SYNTHESIS
    `SL_ASSERT_NEVER(a_bank_rd_wr, rd_hit && wr_hit, clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_bank_walk_two, &walk_hit, clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_bank_walk_busy, (|walk_hit) && (rd_hit || wr_hit), clk_i, rst_n_i)
`endif
  end

  // ===========================================================================
  // Response registers
  // ===========================================================================

  logic                        rd_pend_q;
  logic     [        CtxW-1:0] rd_pend_ctx_q;
  logic     [       CellW-1:0] rd_pend_cell_q;
  logic     [NumWalkPorts-1:0] walk_pend_q;
  logic     [      ChainW-1:0] walk_pend_chain_q [NumWalkPorts];
  logic     [       BankW-1:0] walk_pend_bank_q  [NumWalkPorts];

  logic                        rd_resp_valid_q;
  logic     [        CtxW-1:0] rd_resp_ctx_q;
  logic     [       CellW-1:0] rd_resp_cell_q;
  logic     [    CellBits-1:0] rd_resp_data_q;
  sl_link_t                    rd_resp_link_q;
  logic     [NumWalkPorts-1:0] walk_resp_valid_q;
  logic     [      ChainW-1:0] walk_resp_chain_q [NumWalkPorts];
  sl_link_t                    walk_resp_link_q  [NumWalkPorts];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_pend_q         <= 1'b0;
      walk_pend_q       <= '0;
      rd_resp_valid_q   <= 1'b0;
      walk_resp_valid_q <= '0;
    end else begin
      rd_pend_q         <= rd_valid_q;
      walk_pend_q       <= walk_grant_o;
      rd_resp_valid_q   <= rd_pend_q;
      walk_resp_valid_q <= walk_pend_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_pend_ctx_q  <= rd_ctx_q;
    rd_pend_cell_q <= rd_cell_q;
    for (int p = 0; p < NumWalkPorts; p++) begin
      walk_pend_chain_q[p] <= walk_req_i[p].chain;
      walk_pend_bank_q[p]  <= bank_of(walk_req_i[p].index);
    end
    if (rd_pend_q) begin
      rd_resp_ctx_q  <= rd_pend_ctx_q;
      rd_resp_cell_q <= rd_pend_cell_q;
      rd_resp_data_q <= data_rdata[bank_of(rd_pend_cell_q)];
      rd_resp_link_q <= link_rdata[bank_of(rd_pend_cell_q)];
    end
    for (int p = 0; p < NumWalkPorts; p++) begin
      if (walk_pend_q[p]) begin
        walk_resp_chain_q[p] <= walk_pend_chain_q[p];
        walk_resp_link_q[p]  <= link_rdata[walk_pend_bank_q[p]];
      end
    end
  end

  assign rd_resp_o.valid = rd_resp_valid_q;
  assign rd_resp_o.ctx   = rd_resp_ctx_q;
  assign rd_resp_o.index = rd_resp_cell_q;
  assign rd_resp_o.data  = rd_resp_data_q;
  assign rd_resp_o.link  = rd_resp_link_q;

  for (genvar p = 0; p < NumWalkPorts; p++) begin : g_walk_resp
    assign walk_resp_o[p].valid = walk_resp_valid_q[p];
    assign walk_resp_o[p].chain = walk_resp_chain_q[p];
    assign walk_resp_o[p].link  = walk_resp_link_q[p];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT_NEVER(a_rd_wr_same_bank, rd_valid_q && wr_valid_q && bank_of(rd_cell_q) == bank_of(
                   wr_cell_q), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_walk_same_bank, walk_req_i[0].valid && walk_req_i[1].valid && bank_of(
                   walk_req_i[0].index) == bank_of(walk_req_i[1].index), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_rd_resp_known, rd_resp_o.valid, clk_i, rst_n_i)
  `SL_ASSERT(a_rd_link_known, rd_resp_o.valid |-> !$isunknown(rd_resp_o.link), clk_i, rst_n_i)
`endif

endmodule
