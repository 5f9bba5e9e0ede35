// =============================================================================
// sl_buf_refcount.sv: multicast reference counts per head cell
// =============================================================================

module sl_buf_refcount
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_n_i,
    input  logic                        set_valid_i,
    input  logic        [    CellW-1:0] set_head_i,
    input  logic        [      PortW:0] set_count_i,
    input  logic        [NumDecSrc-1:0] dec_valid_i,
    input  sl_buf_rel_t                 dec_i       [NumDecSrc],
    output logic                        dec_ready_o,
    output logic                        zero_valid_o,
    output sl_buf_rel_t                 zero_o,
    input  logic                        zero_ready_i
);

  `include "sl_assert.svh"

  localparam int unsigned DecDepth = 4;
  localparam int unsigned DecCntW = $clog2(DecDepth) + 1;
  localparam int unsigned ZeroDepth = 8;
  localparam int unsigned ZeroCntW = $clog2(ZeroDepth) + 1;

  // Sixteen counts share one RAM word, so the array fills its macros. Every
  // update rewrites the whole word, and forwarding works on words.
  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned WordW = Lanes * RefW;
  localparam int unsigned Words = NumCells / Lanes;
  localparam int unsigned WordAddrW = CellW - LaneW;

  typedef logic [Lanes-1:0][RefW-1:0] word_t;

  typedef struct packed {
    logic                  valid;
    logic                  set;
    logic [CellW-1:0]      head;
    logic [RefW-1:0]       count;
    logic [FrameCellW-1:0] ncells;
  } op_t;

  typedef struct packed {
    logic                 valid;
    logic [WordAddrW-1:0] addr;
    word_t                word;
  } wr_t;

  // ===========================================================================
  // Decrement queue
  // ===========================================================================

  sl_buf_rel_t               dec_q     [DecDepth];
  logic        [DecCntW-1:0] dec_cnt_q;
  sl_buf_rel_t               dec_d     [DecDepth];
  logic                      dec_pop;
  logic        [DecCntW-1:0] dec_base;

  assign dec_ready_o = dec_cnt_q <= DecCntW'(DecDepth - NumDecSrc);

  always_comb begin
    dec_base = dec_cnt_q - DecCntW'(dec_pop);
    for (int i = 0; i < DecDepth; i++) begin
      dec_d[i] = dec_q[i];
      if (dec_pop && i + 1 < DecDepth) begin
        dec_d[i] = dec_q[i+1];
      end
    end
    if (dec_valid_i[0] && dec_ready_o) begin
      dec_d[dec_base[DecCntW-2:0]] = dec_i[0];
    end
    if (dec_valid_i[1] && dec_ready_o) begin
      dec_d[dec_base[DecCntW-2:0]+(DecCntW-1)'(dec_valid_i[0])] = dec_i[1];
    end
  end

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  // Stage 0 reads the RAM, stage 1 computes from the read word or from a
  // write still in flight, stage 2 writes and stage 3 remembers the last
  // write because a read in the same cycle as that write is undefined.
  op_t                          s0_q;
  op_t                          s1_q;
  wr_t                          s2_q;
  logic        [     CellW-1:0] s2_head_q;
  logic                         s2_zero_q;
  logic        [FrameCellW-1:0] s2_ncells_q;
  wr_t                          s3_q;
  op_t                          s0_d;
  word_t                        ram_rdata;
  word_t                        s1_word;
  logic        [      RefW-1:0] s1_value;
  logic        [      RefW-1:0] s1_next;
  word_t                        s1_new_word;
  logic                         credit;

  sl_buf_rel_t                  zero_q      [ZeroDepth];
  logic        [  ZeroCntW-1:0] zero_cnt_q;
  logic        [  ZeroCntW-1:0] in_flight;

  always_comb begin
    in_flight = ZeroCntW'(s0_q.valid && !s0_q.set) + ZeroCntW'(s1_q.valid && !s1_q.set) +
        ZeroCntW'(s2_q.valid && s2_zero_q);
    credit = zero_cnt_q + in_flight < ZeroCntW'(ZeroDepth);
    dec_pop = !set_valid_i && (dec_cnt_q != '0) && credit;
    s0_d = '0;
    if (set_valid_i) begin
      s0_d.valid = 1'b1;
      s0_d.set   = 1'b1;
      s0_d.head  = set_head_i;
      s0_d.count = RefW'(set_count_i);
    end else if (dec_pop) begin
      s0_d.valid  = 1'b1;
      s0_d.head   = dec_q[0].head;
      s0_d.ncells = dec_q[0].ncells;
    end
  end

  sl_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (s2_q.valid),
      .waddr_i(s2_q.addr),
      .wdata_i(s2_q.word),
      .re_i   (s0_q.valid),
      .raddr_i(s0_q.head[CellW-1:LaneW]),
      .rdata_o(ram_rdata)
  );

  // Lanes of a word that no frame uses may hold any value, and are written
  // back as read
  always_comb begin
    s1_word = ram_rdata;
    if (s2_q.valid && s2_q.addr == s1_q.head[CellW-1:LaneW]) begin
      s1_word = s2_q.word;
    end else if (s3_q.valid && s3_q.addr == s1_q.head[CellW-1:LaneW]) begin
      s1_word = s3_q.word;
    end
    s1_value                          = s1_word[s1_q.head[LaneW-1:0]];
    s1_next                           = s1_q.set ? s1_q.count : s1_value - 1'b1;
    s1_new_word                       = s1_word;
    s1_new_word[s1_q.head[LaneW-1:0]] = s1_next;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      dec_cnt_q <= '0;
      s0_q      <= '0;
      s1_q      <= '0;
      s2_q      <= '0;
      s2_zero_q <= 1'b0;
      s3_q      <= '0;
    end else begin
      dec_cnt_q <= dec_base + DecCntW'(dec_valid_i[0] && dec_ready_o) +
          DecCntW'(dec_valid_i[1] && dec_ready_o);
      s0_q <= s0_d;
      s1_q <= s0_q;
      s2_q.valid <= s1_q.valid;
      s2_q.addr <= s1_q.head[CellW-1:LaneW];
      s2_q.word <= s1_new_word;
      s2_zero_q <= s1_q.valid && !s1_q.set && s1_next == '0;
      s3_q <= s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_q       <= dec_d;
    s2_ncells_q <= s1_q.ncells;
    s2_head_q   <= s1_q.head;
  end

  // ===========================================================================
  // Zero queue toward the walker
  // ===========================================================================

  sl_buf_rel_t                zero_d    [ZeroDepth];
  logic        [ZeroCntW-1:0] zero_base;
  logic                       zero_pop;

  assign zero_valid_o = zero_cnt_q != '0;
  assign zero_o = zero_q[0];
  assign zero_pop = zero_valid_o && zero_ready_i;

  always_comb begin
    zero_base = zero_cnt_q - ZeroCntW'(zero_pop);
    for (int i = 0; i < ZeroDepth; i++) begin
      zero_d[i] = zero_q[i];
      if (zero_pop && i + 1 < ZeroDepth) begin
        zero_d[i] = zero_q[i+1];
      end
    end
    if (s2_q.valid && s2_zero_q) begin
      zero_d[zero_base[ZeroCntW-2:0]].head   = s2_head_q;
      zero_d[zero_base[ZeroCntW-2:0]].ncells = s2_ncells_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      zero_cnt_q <= '0;
    end else begin
      zero_cnt_q <= zero_base + ZeroCntW'(s2_q.valid && s2_zero_q);
    end
  end

  always_ff @(posedge clk_i) begin
    zero_q <= zero_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT(a_set_range, set_valid_i |-> set_count_i != '0 && set_count_i < (PortW + 1)'(NumPorts),
             clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_underflow, s1_q.valid && !s1_q.set && s1_value == '0, clk_i, rst_n_i)
  `SL_ASSERT(a_value_known, s1_q.valid && !s1_q.set |-> !$isunknown(s1_value), clk_i, rst_n_i)
  `SL_ASSERT(a_dec_bound, dec_cnt_q <= DecCntW'(DecDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_zero_bound, zero_cnt_q <= ZeroCntW'(ZeroDepth), clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_zero_hs, zero_valid_o, zero_ready_i, zero_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_set_known, set_valid_i, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_dec_known, dec_valid_i, clk_i, rst_n_i)
`endif

endmodule
