// =============================================================================
// sl_cls_lookup.sv: one lookup lane
// =============================================================================

`include "sl_assert.svh"

module sl_cls_lookup
  import sl_pkg::*;
  import sl_cls_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_n_i,
    input  logic           [  NumPorts-1:0]               port_up_i,
    // header from the arbiter
    input  logic                                          in_valid_i,
    // Timestamp and lane fields serve the watchdog, not the lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_hdr_rec_t                                   in_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [     PortW-1:0]               in_port_i,
    // per-port settings
    input  logic           [  NumPorts-1:0][NumPorts-1:0] default_mask_i,
    input  logic           [  NumPorts-1:0][ PcpMapW-1:0] pcp_map_i,
    // key table state
    input  logic           [   NumSets-1:0][ NumWays-1:0] valid_a_i,
    input  logic           [   NumSets-1:0][ NumWays-1:0] valid_b_i,
    input  logic           [    NumOvf-1:0]               ovf_valid_i,
    input  sl_cls_entry_t  [    NumOvf-1:0]               ovf_entry_i,
    // forwarding entries
    input  logic           [NumStreams-1:0]               fwd_valid_i,
    input  logic                                          fwd_we_i,
    input  logic           [   StreamW-1:0]               fwd_waddr_i,
    input  sl_cls_fwd_t                                   fwd_wdata_i,
    input  logic                                          fwd_wvalid_i,
    // table port of the install engine
    input  sl_cls_tbl_op_t                                op_i,
    output logic                                          busy_o,
    output sl_cls_row_t                                   row_a_o,
    output sl_cls_row_t                                   row_b_o,
    // results
    output logic                                          res_valid_o,
    output sl_cls_out_t                                   res_o,
    input  logic                                          res_ready_i,
    output logic                                          release_o,
    output logic           [     PortW-1:0]               release_port_o,
    // watchdog judge request and its verdict
    output logic                                          jq_valid_o,
    output sl_wd_judge_t                                  jq_o,
    input  sl_wd_verdict_t                                jv_i
);

  // Header fields kept past the hash stage
  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    logic                 void_rec;
    logic                 preemptable;
    logic [PcpW-1:0]      pcp;
    logic                 rtag_valid;
    logic [HandleW-1:0]   rtag_handle;
    logic [SeqW-1:0]      rtag_seq;
    sl_tstamp_t           ts;
  } meta_t;

  // ===========================================================================
  // Hash stage
  // ===========================================================================

  sl_cls_key_t hash_key;
  logic        hash_lookup;
  meta_t       hash_meta;

  assign hash_key.da           = in_hdr_i.da;
  assign hash_key.vid          = in_hdr_i.vlan_valid ? in_hdr_i.vlan_tci[VidW-1:0] : '0;
  assign hash_lookup           = !in_hdr_i.void_rec && !in_hdr_i.rtag_valid;

  assign hash_meta.frame_num   = in_hdr_i.frame_num;
  assign hash_meta.void_rec    = in_hdr_i.void_rec;
  assign hash_meta.preemptable = in_hdr_i.preemptable;
  assign hash_meta.pcp         = in_hdr_i.vlan_valid ? in_hdr_i.vlan_tci[15:13] : '0;
  assign hash_meta.rtag_valid  = in_hdr_i.rtag_valid;
  assign hash_meta.rtag_handle = in_hdr_i.rtag_handle;
  assign hash_meta.rtag_seq    = in_hdr_i.rtag_seq;
  assign hash_meta.ts          = in_hdr_i.ts;

  logic                    read_valid_q;
  meta_t                   read_hdr_q;
  logic        [PortW-1:0] read_port_q;
  logic                    read_lookup_q;
  sl_cls_key_t             read_key_q;
  logic        [ SetW-1:0] read_set_a_q;
  logic        [ SetW-1:0] read_set_b_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_valid_q  <= 1'b0;
      read_lookup_q <= 1'b0;
    end else begin
      read_valid_q  <= in_valid_i;
      read_lookup_q <= in_valid_i && hash_lookup;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      read_hdr_q   <= hash_meta;
      read_port_q  <= in_port_i;
      read_key_q   <= hash_key;
      read_set_a_q <= hash_a(hash_key);
      read_set_b_q <= hash_b(hash_key);
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // The lane owns the table port whenever it looks up a key. The install
  // engine is given the port in every other cycle.
  logic lane_read;
  logic op_take;

  assign lane_read = read_lookup_q;
  assign busy_o    = lane_read;
  assign op_take   = op_i.req && !lane_read;

  logic            ram_a_req;
  logic            ram_a_we;
  logic [SetW-1:0] ram_a_addr;
  logic            ram_b_req;
  logic            ram_b_we;
  logic [SetW-1:0] ram_b_addr;

  assign ram_a_req  = lane_read || (op_take && !(op_i.write && op_i.table_b));
  assign ram_a_we   = op_take && op_i.write && !op_i.table_b && !lane_read;
  assign ram_a_addr = lane_read ? read_set_a_q : op_i.set_a;
  assign ram_b_req  = lane_read || (op_take && !(op_i.write && !op_i.table_b));
  assign ram_b_we   = op_take && op_i.write && op_i.table_b && !lane_read;
  assign ram_b_addr = lane_read ? read_set_b_q : op_i.set_b;

  sl_ram_1rw #(
      .Width(RowW),
      .Depth(NumSets)
  ) u_table_a (
      .clk_i  (clk_i),
      .req_i  (ram_a_req),
      .we_i   (ram_a_we),
      .addr_i (ram_a_addr),
      .wdata_i(op_i.row),
      .rdata_o(row_a_o)
  );

  sl_ram_1rw #(
      .Width(RowW),
      .Depth(NumSets)
  ) u_table_b (
      .clk_i  (clk_i),
      .req_i  (ram_b_req),
      .we_i   (ram_b_we),
      .addr_i (ram_b_addr),
      .wdata_i(op_i.row),
      .rdata_o(row_b_o)
  );

  // Overflow entries and valid bits are taken in the cycle of the RAM read,
  // so a lookup sees one state of the tables
  logic [ NumOvf-1:0] ovf_hit;
  logic [StreamW-1:0] ovf_stream;

  always_comb begin
    ovf_stream = '0;
    for (int unsigned i = 0; i < NumOvf; i++) begin
      ovf_hit[i] = ovf_valid_i[i] && (ovf_entry_i[i].key == read_key_q);
      ovf_stream |= {StreamW{ovf_hit[i]}} & ovf_entry_i[i].stream;
    end
  end

  logic                      cmp_valid_q;
  meta_t                     cmp_hdr_q;
  logic        [  PortW-1:0] cmp_port_q;
  logic                      cmp_lookup_q;
  sl_cls_key_t               cmp_key_q;
  logic        [NumWays-1:0] cmp_valid_a_q;
  logic        [NumWays-1:0] cmp_valid_b_q;
  logic                      cmp_ovf_hit_q;
  logic        [StreamW-1:0] cmp_ovf_stream_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      cmp_hdr_q        <= read_hdr_q;
      cmp_port_q       <= read_port_q;
      cmp_lookup_q     <= read_lookup_q;
      cmp_key_q        <= read_key_q;
      cmp_valid_a_q    <= valid_a_i[read_set_a_q];
      cmp_valid_b_q    <= valid_b_i[read_set_b_q];
      cmp_ovf_hit_q    <= |ovf_hit;
      cmp_ovf_stream_q <= ovf_stream;
    end
  end

  // ===========================================================================
  // Compare stage
  // ===========================================================================

  logic [NumWays-1:0] hit_a;
  logic [NumWays-1:0] hit_b;
  logic               key_hit;
  logic [StreamW-1:0] key_stream;
  logic               rtag_in_range;
  logic               cand_valid;
  logic [StreamW-1:0] cand_stream;

  always_comb begin
    key_stream = cmp_ovf_stream_q;
    for (int unsigned w = 0; w < NumWays; w++) begin
      hit_a[w] = cmp_valid_a_q[w] && (row_a_o[w].key == cmp_key_q);
      hit_b[w] = cmp_valid_b_q[w] && (row_b_o[w].key == cmp_key_q);
      key_stream |= {StreamW{hit_a[w]}} & row_a_o[w].stream;
      key_stream |= {StreamW{hit_b[w]}} & row_b_o[w].stream;
    end
    key_hit = cmp_lookup_q && ((|hit_a) || (|hit_b) || cmp_ovf_hit_q);

    rtag_in_range = (cmp_hdr_q.rtag_handle >> StreamW) == '0;
    if (cmp_hdr_q.void_rec) begin
      cand_valid = 1'b0;
    end else if (cmp_hdr_q.rtag_valid) begin
      cand_valid = rtag_in_range;
    end else begin
      cand_valid = key_hit;
    end
    cand_stream = cmp_hdr_q.rtag_valid ? cmp_hdr_q.rtag_handle[StreamW-1:0] : key_stream;
  end

  // ===========================================================================
  // Forwarding read stage
  // ===========================================================================

  // The stream is registered before the forwarding RAM so that no path runs
  // from one macro through the compare into the next
  logic                sel_valid_q;
  // The handle leaves this stage as sel_stream_q
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t               sel_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [  PortW-1:0] sel_port_q;
  logic                sel_cand_q;
  logic  [StreamW-1:0] sel_stream_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sel_valid_q <= 1'b0;
      sel_cand_q  <= 1'b0;
    end else begin
      sel_valid_q <= cmp_valid_q;
      sel_cand_q  <= cmp_valid_q && cand_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_valid_q) begin
      sel_hdr_q    <= cmp_hdr_q;
      sel_port_q   <= cmp_port_q;
      sel_stream_q <= cand_stream;
    end
  end

  // A forwarding entry written in the read cycle is taken from the write port,
  // together with its valid bit, so the entry is never mixed
  logic        fwd_bypass;
  logic        fwd_valid_now;
  sl_cls_fwd_t fwd_rdata;

  assign fwd_bypass    = fwd_we_i && (fwd_waddr_i == sel_stream_q);
  assign fwd_valid_now = fwd_bypass ? fwd_wvalid_i : fwd_valid_i[sel_stream_q];

  sl_ram_1r1w #(
      .Width($bits(sl_cls_fwd_t)),
      .Depth(NumStreams)
  ) u_fwd (
      .clk_i  (clk_i),
      .we_i   (fwd_we_i),
      .waddr_i(fwd_waddr_i),
      .wdata_i(fwd_wdata_i),
      .re_i   (sel_cand_q && !fwd_bypass),
      .raddr_i(sel_stream_q),
      .rdata_o(fwd_rdata)
  );

  logic                      out_valid_q;
  // The handle leaves this stage as out_stream_q
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                     out_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  PortW-1:0] out_port_q;
  logic                      out_cand_q;
  logic        [StreamW-1:0] out_stream_q;
  logic                      out_fwd_valid_q;
  logic                      out_bypass_q;
  sl_cls_fwd_t               out_bypass_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= sel_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_q) begin
      out_hdr_q         <= sel_hdr_q;
      out_port_q        <= sel_port_q;
      out_cand_q        <= sel_cand_q;
      out_stream_q      <= sel_stream_q;
      out_fwd_valid_q   <= fwd_valid_now;
      out_bypass_q      <= fwd_bypass;
      out_bypass_data_q <= fwd_wdata_i;
    end
  end

  // ===========================================================================
  // Result stage
  // ===========================================================================

  sl_cls_fwd_t                fwd_entry;
  logic                       is_stream;
  logic        [NumPorts-1:0] ingress_bit;
  sl_cls_out_t                result;

  always_comb begin
    fwd_entry                = out_bypass_q ? out_bypass_data_q : fwd_rdata;
    is_stream                = out_cand_q && out_fwd_valid_q;
    ingress_bit              = NumPorts'(1) << out_port_q;

    result                   = '0;
    result.port              = out_port_q;
    result.preemptable       = out_hdr_q.preemptable;
    result.result.frame_num  = out_hdr_q.frame_num;
    result.result.verdict    = VerdictNone;
    result.result.rtag_valid = out_hdr_q.rtag_valid;
    result.result.rtag_seq   = out_hdr_q.rtag_seq;
    if (out_hdr_q.void_rec) begin
      result.result.egress_mask = '0;
    end else if (is_stream) begin
      result.result.egress_mask     = fwd_entry.mask & ~ingress_bit;
      result.result.queue_id        = fwd_entry.queue_id;
      result.result.is_stream       = 1'b1;
      result.result.stream          = out_stream_q;
      result.result.tag_mask        = fwd_entry.tag_mask;
      result.result.seq_gen         = fwd_entry.seq_gen;
      result.result.seq_recover     = fwd_entry.seq_recover;
      result.result.drop_on_verdict = fwd_entry.drop_on_verdict;
    end else begin
      result.result.egress_mask = default_mask_i[out_port_q] & ~ingress_bit;
      result.result.queue_id    = pcp_map_i[out_port_q][out_hdr_q.pcp*QueueW+:QueueW];
    end
  end

  // ===========================================================================
  // Watchdog judge request
  // ===========================================================================

  // The request leaves from the forwarding read stage, because the watchdog
  // needs only the stream and its valid bit, and not the entry
  assign jq_valid_o     = sel_valid_q;
  assign jq_o.port      = sel_port_q;
  assign jq_o.frame_num = sel_hdr_q.frame_num;
  assign jq_o.void_rec  = sel_hdr_q.void_rec;
  assign jq_o.is_stream = sel_cand_q && fwd_valid_now && !sel_hdr_q.void_rec;
  assign jq_o.stream    = sel_stream_q;
  assign jq_o.ts        = sel_hdr_q.ts;

  // ===========================================================================
  // Verdict stages
  // ===========================================================================

  // The result waits here for the verdict of its judge request, which comes
  // back exactly WdJudgeLatency cycles after the request and so one stage
  // fewer after the result
  localparam int unsigned WaitStages = WdJudgeLatency - 1;

  logic        [WaitStages-1:0] wait_valid_q;
  sl_cls_out_t                  wait_res_q   [WaitStages];
  sl_cls_out_t                  judged;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wait_valid_q <= '0;
    end else begin
      wait_valid_q <= {wait_valid_q[WaitStages-2:0], out_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      wait_res_q[0] <= result;
    end
    for (int unsigned i = 1; i < WaitStages; i++) begin
      if (wait_valid_q[i-1]) begin
        wait_res_q[i] <= wait_res_q[i-1];
      end
    end
  end

  always_comb begin
    judged                   = wait_res_q[WaitStages-1];
    judged.result.verdict    = jv_i.verdict;
    judged.result.wd_pending = jv_i.pending;
    judged.result.wd_window  = jv_i.window;
  end

  // ===========================================================================
  // Result FIFO
  // ===========================================================================

  logic        fifo_valid;
  sl_cls_out_t fifo_head;
  logic        fifo_full;
  logic        fifo_pop;
  logic        head_kept;
  logic        drop_head;
  logic        held_q;

  sl_cls_res_fifo #(
      .Depth(ResFifoDepth)
  ) u_res_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (wait_valid_q[WaitStages-1]),
      .data_i (judged),
      .pop_i  (fifo_pop),
      .valid_o(fifo_valid),
      .data_o (fifo_head),
      .full_o (fifo_full)
  );

  // A result whose port went down is dropped at the head, unless it is
  // already offered, in which case it stays until taken. An on-time result is
  // still offered, because the queue manager reports its frame's failure to
  // the watchdog.
  assign head_kept   = port_up_i[fifo_head.port] || fifo_head.result.wd_pending;
  assign res_valid_o = fifo_valid && (head_kept || held_q);
  assign drop_head   = fifo_valid && !head_kept && !held_q;
  assign fifo_pop    = (res_valid_o && res_ready_i) || drop_head;
  assign res_o       = fifo_head;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_q <= 1'b0;
    end else begin
      held_q <= res_valid_o && !res_ready_i;
    end
  end

  assign release_o      = fifo_pop;
  assign release_port_o = fifo_head.port;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_HANDSHAKE(a_res_hold, res_valid_o, res_ready_i, res_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_res_known, res_valid_o ? res_o : '0, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_push_full, wait_valid_q[WaitStages-1] && fifo_full && !fifo_pop, clk_i,
                   rst_n_i)
  `SL_ASSERT_KNOWN(a_verdict_known, wait_valid_q[WaitStages-1] ? jv_i : '0, clk_i, rst_n_i)
  `SL_ASSERT(a_ovf_onehot, !read_lookup_q || $onehot0(ovf_hit), clk_i, rst_n_i)
  `SL_ASSERT(a_key_onehot, !(cmp_valid_q && cmp_lookup_q) || $onehot0({hit_a, hit_b, cmp_ovf_hit_q}
                                                                         ), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_op_collision, op_i.req && lane_read, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_fwd_valid_known, sel_cand_q ? fwd_valid_now : 1'b0, clk_i, rst_n_i)

endmodule
